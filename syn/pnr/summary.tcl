# Layout summary per corner

set summary_file $::env(REPORTS_DIR)/6_summary.rpt
set summary [open $summary_file w]
set block [ord::get_db_block]

# Count logic cells, flops and macros, and their area
set physical_only [find_physical_only_masters]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set flops 0
set macros 0
set placed_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set placed_area [expr {$placed_area + $area}]
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
    set placed_area [expr {$placed_area + $area}]
    if {[$master isSequential]} {
      incr flops
    }
  }
}
puts $summary "cells $cells"
puts $summary "flops $flops"
puts $summary "macros $macros"

# Report the core area in square microns and the share that cells and macros take
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary [format "core_area %.1f" $core_area]
puts $summary [format "utilization %.1f" [expr {100.0 * $placed_area / $core_area}]]

# Count nets with two or more pins and no wire, the clock nets among them
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"

# Report the clock period, and whether every port has its delays, every register a clock and
# every endpoint a check, with the gaps in a report of their own
puts $summary [format "clock_period %.2f" [get_property [get_clocks clk_i] period]]
set complete [check_setup -verbose -no_clock -unconstrained_endpoints -no_input_delay \
                -no_output_delay -loops > $::env(REPORTS_DIR)/6_check_setup.rpt]
puts $summary "constraints_complete $complete"

# Report slack per corner in picoseconds
foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  foreach {check side} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $side] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $side] * 1e12}]
    puts $summary [format "%s_%s_ws %.2f" [string tolower $corner] $check $worst]
    puts $summary [format "%s_%s_tns %.2f" [string tolower $corner] $check $total]
  }
}

# Count the registers' set and clear pins that a signal drives, apart from tie cells
set reset_pins 0
set sync_clears 0
foreach pin [all_registers -async_pins] {
  set drivers [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin] -filter "direction == output"]
  set tied 1
  foreach driver $drivers {
    if {![string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
      set tied 0
    }
  }
  if {$tied && [llength [get_ports -quiet -of_objects [get_nets -quiet -of_objects $pin]]] > 0} {
    set tied 0
  }
  if {$tied} {
    continue
  }
  incr reset_pins
  if {[string match *u_rst_sync*sync_q* [get_full_name $pin]]} {
    incr sync_clears
  }
}
puts $summary "reset_pins $reset_pins"
puts $summary "sync_clears $sync_clears"

# Report recovery and removal per corner, with the number of pins that each checks
set reset_file $::env(REPORTS_DIR)/6_reset_checks.rpt
report_check_types -recovery -removal > $reset_file
foreach corner $::env(CORNERS) {
  foreach {check side} {recovery max removal min} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $side -scenes $corner \
                -group_path_count [expr {$reset_pins + 1}] -endpoint_path_count 1 -sort_by_slack]
    set key "[string tolower $corner]_$check"
    puts $summary "${key}_pins [llength $ends]"
    if {[llength $ends] > 0} {
      puts $summary [format "%s_ws %.2f" $key [expr {[[lindex $ends 0] slack] * 1e12}]]
    } else {
      puts $summary "${key}_ws none"
    }
  }
  report_checks -path_group asynchronous -path_delay min_max -scenes $corner >> $reset_file
  if {[llength [get_ports -quiet rst_ni]] > 0} {
    report_checks -from [get_ports rst_ni] -to [all_outputs] -path_delay min_max -scenes $corner \
      >> $reset_file
  }
}

close $summary
puts "summary: $summary_file"
