# Synthesis of one top and its timing at the ASAP7 slow corner
#
#   gatesyn tools/synth.tcl ROOT LIST TOP OUT THREADS

lassign $argv root list top out threads
set platform $::env(FLOW_HOME)/platforms/asap7
set macros {
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34
  fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}

# Expand a file list: paths count from the list, -F nests, -G sets parameters.
proc read_list {path} {
  set folder [file dirname [file normalize $path]]
  set handle [open $path]
  set words [regsub -all -line {//.*$} [read $handle] ""]
  close $handle
  foreach word $words {
    if {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { read_rtl -include [file join $folder $dir] }
      }
    } elseif {[string match -G* $word]} {
      read_rtl -parameter [string range $word 2 end]
    } elseif {$word eq "-F" || $word eq "-f"} {
      set nested 1
    } elseif {[info exists nested]} {
      unset nested
      read_list [file join $folder $word]
    } else {
      read_rtl [file join $folder $word]
    }
  }
}

# libraries: standard cells first, since the first sets the units
set_thread_count $threads
# The multi-bit flop libraries (*_FAKE) belong to flop clustering, which the
# flow leaves off, so only the five slow-corner cell libraries are read.
foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty [lindex [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] 0]
}
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

read_rtl -top $top -ignore_assertions
read_list $list
link_design $top
read_sdc $root/syn/kl_top.sdc

synthesize -stages $out/stages
write_netlist $out/$top.v

report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 50 -format end > $out/endpoints.txt
report_checks > $out/worst_path.txt
report_estimate -path_count 20 > $out/estimate.txt

# Worst paths from register to register and through the ports, with ideal
# clocks. A unit run splits the period at its ports, so these tell a path
# that only the unit's own budget fails from one that fails in the block.
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] > $out/register_path.txt
report_checks -from [all_inputs -no_clocks] > $out/input_path.txt
report_checks -to [all_outputs] > $out/output_path.txt

# Lane table flops, in all and for each copy, added to results.txt. A copy
# that synthesis merged into another shows as a missing line or a low count.
# Registers are named from the top, so a top other than kl_lane_tbl is
# counted through its instance u_lane_tbl. A unit without one says so in a
# line of its own, and kl_top or kl_lane_tbl without a copy stops the run.
proc count_lane_table {top path} {
  set handle [open $path a]
  set prefix [expr {$top eq "kl_lane_tbl" ? "" : "u_lane_tbl."}]
  set shared 0
  set copies [dict create]
  foreach cell [all_registers -cells] {
    set name [get_full_name $cell]
    if {![string match "${prefix}*" $name]} {
      continue
    }
    set inner [string range $name [string length $prefix] end]
    if {[regexp {^g_pair\[([0-9]+)\]\.u_pair[./]} $inner -> pair]} {
      dict incr copies $pair
    } else {
      incr shared
    }
  }
  if {[dict size $copies] == 0} {
    if {$top ni {kl_top kl_lane_tbl}} {
      puts $handle "lane table flops not counted in $top, which holds no lane table copy"
      close $handle
      return
    }
    close $handle
    error "no lane table copy among the registers of the netlist"
  }
  set total $shared
  dict for {pair count} $copies {
    incr total $count
  }
  puts $handle "lane table flops $total"
  puts $handle "lane table flops outside the copies $shared"
  foreach pair [lsort -integer [dict keys $copies]] {
    puts $handle "lane table copy $pair flops [dict get $copies $pair]"
  }
  close $handle
}

count_lane_table $top $out/results.txt

# Named paths of a list FILE.f, read from FILE.paths beside it. A line gives
# a name, the registers that start the path and the registers that end it,
# split by |, each as names with * and ? (brackets are part of the name).
# The worst path of each goes to path_NAME.txt and its slack to results.txt.
# A pattern that finds no register, or a pair without a timed path, stops
# the run.
proc report_named_paths {paths_file out} {
  set names [dict create]
  foreach cell [all_registers -cells] {
    dict set names [get_full_name $cell] $cell
  }
  set handle [open $paths_file]
  set lines [split [read $handle] "\n"]
  close $handle
  set results [open $out/results.txt a]
  foreach line $lines {
    set line [string trim [regsub {#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    set parts [split $line |]
    if {[llength $parts] != 3} {
      close $results
      error "$paths_file: '$line' is not NAME | FROM | TO"
    }
    set name [string trim [lindex $parts 0]]
    foreach side {from to} part [lrange $parts 1 2] {
      set cells($side) {}
      foreach pattern $part {
        set glob [string map {[ \\[ ] \\]} $pattern]
        set found [dict values [dict filter $names key $glob]]
        if {[llength $found] == 0} {
          close $results
          error "$paths_file: no register matches '$pattern' of path $name"
        }
        lappend cells($side) {*}$found
      }
    }
    report_checks -from $cells(from) -to $cells(to) > $out/path_$name.txt
    set report [open $out/path_$name.txt]
    set first [gets $report]
    close $report
    if {![regexp {^Endpoint .*, slack ([-0-9.]+)$} $first -> slack]} {
      close $results
      error "no timed path $name from [lindex $parts 1] to [lindex $parts 2]"
    }
    puts $results "path $name slack $slack"
  }
  close $results
}

set paths_file [file rootname $list].paths
if {[file exists $paths_file]} {
  report_named_paths $paths_file $out
}
