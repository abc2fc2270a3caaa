# Hold repair at each corner in turn, for the layout hooks

proc kl_worst_hold { corner } {
  set worst ""
  foreach path [find_timing_paths -path_delay min -corner $corner -group_path_count 1] {
    set slack [get_property $path slack]
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
  }
  return $worst
}

proc kl_report_hold { label } {
  foreach corner $::env(CORNERS) {
    puts "hold_corners $label $corner worst hold [kl_worst_hold $corner]"
  }
  puts "hold_corners $label slew violations [sta::max_slew_violation_count]\
    capacitance violations [sta::max_capacitance_violation_count]"
}

# The flow's repair leaves the worst ends at exactly the margin, and routing
# takes part of that at BC. Running the repair again with each corner in turn
# as the scene of commands buffers more of the ends that meet hold narrowly.
# The slew and load repair then mends the inputs of the new hold buffers, and
# a last hold pass takes back what that cost.
proc kl_repair_hold_corners {} {
  set corners $::env(CORNERS)
  set margin $::env(KL_HOLD_MARGIN)
  kl_report_hold before

  foreach corner $corners {
    set_scene $corner
    repair_timing -hold -hold_margin $margin -verbose
  }

  foreach corner $corners {
    set_scene $corner
    repair_design -slew_margin $::env(SLEW_MARGIN) -cap_margin $::env(CAP_MARGIN) -verbose
  }

  foreach corner $corners {
    set_scene $corner
    repair_timing -hold -hold_margin $margin -verbose
  }

  set_scene [lindex $corners 0]
  kl_report_hold after
}
