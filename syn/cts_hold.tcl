# Clock tree hook: hold repair at every corner, then legal placement

source [file join [file dirname [info script]] hold_corners.tcl]

kl_repair_hold_corners
detailed_placement
check_placement -verbose
kl_report_hold placed
