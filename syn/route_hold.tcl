# Detailed route hook: hold and limits on extracted wires, mended by an ECO

source [file join [file dirname [info script]] hold_corners.tcl]

# Same extraction as the final report, so the hook sees the figures that the
# release check will read.
proc kl_extract { name } {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $::env(RESULTS_DIR)/$name.spef
  read_spef $::env(RESULTS_DIR)/$name.spef
}

proc kl_needs_repair {} {
  foreach corner $::env(CORNERS) {
    set slack [kl_worst_hold $corner]
    if { $slack ne "" && $slack < 0 } {
      return 1
    }
  }
  expr { [sta::max_slew_violation_count] > 0 || [sta::max_capacitance_violation_count] > 0 }
}

define_process_corner -ext_model_index 0 X
kl_extract 5_2_route_extracted
kl_report_hold routed

# The ECO runs only where the routed design misses hold or a limit. The
# router then keeps every sound wire and routes the nets that the repair
# and the placement touched.
if { [kl_needs_repair] } {
  set_dont_use $::env(DONT_USE_CELLS)
  global_route -start_incremental
  kl_repair_hold_corners
  detailed_placement
  global_route -end_incremental

  # the router options of the flow's own detailed route
  detailed_route {*}$::all_args

  kl_extract 5_2_route_repaired
  kl_report_hold repaired
}
