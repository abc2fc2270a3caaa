# Global route hook: hold repair at every corner on routed estimates

source [file join [file dirname [info script]] hold_corners.tcl]

global_route -start_incremental
kl_repair_hold_corners
detailed_placement
global_route -end_incremental
check_placement -verbose

estimate_parasitics -global_routing
kl_report_hold rerouted
write_guides $::env(RESULTS_DIR)/route.guide
