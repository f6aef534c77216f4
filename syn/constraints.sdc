# Curassow-SLS timing constraints

# Clock at 575 MHz, in picoseconds as in the ASAP7 libraries
set clock_period 1739
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port budgets as shares of the period
set input_max [expr {$clock_period * 0.20}]
set input_min [expr {$clock_period * 0.05}]
set output_max [expr {$clock_period * 0.20}]
set output_min [expr {$clock_period * 0.00}]

set data_inputs [all_inputs -no_clocks]

# Inputs, the reset among them, and outputs
set_input_delay -max $input_max -clock clk_i $data_inputs
set_input_delay -min $input_min -clock clk_i $data_inputs
set_output_delay -max $output_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

# Name the top. Synthesis reads this file before it names the design, so take the top
# from its script there.
if {[info exists ::top]} {
  set top_name $::top
} else {
  set top_name [current_design]
}

# Find the reset synchronizer, which only the builds and glue hold. A unit that lacks it
# gets rst_ni from the synchronizer of its build, so its reset is timed as a flop-driven input.
set sync_flops [get_cells -quiet -hierarchical *u_rst_sync*sync_q*]
set holds_sync [regexp {^(cur_build_.+|cur_unit_glue)$} $top_name]
if {$holds_sync && [llength $sync_flops] == 0} {
  error "constraints: no reset synchronizer flops found in $top_name"
}
if {!$holds_sync && [llength $sync_flops] > 0} {
  error "constraints: $top_name holds reset synchronizer flops but times rst_ni as a flop-driven input"
}

# Cut the raw reset into the synchronizer's clears only. The port is asserted
# asynchronously and released through the synchronizer, so these checks have no clock.
if {$holds_sync} {
  set sync_clears {}
  set cleared_flops {}
  foreach pin [all_registers -async_pins] {
    set pin_name [get_full_name $pin]
    if {[string match *u_rst_sync*sync_q* $pin_name]} {
      lappend sync_clears $pin
      lappend cleared_flops [string range $pin_name 0 [expr {[string last / $pin_name] - 1}]]
    }
  }
  if {[llength [lsort -unique $cleared_flops]] != [llength $sync_flops]} {
    error "constraints: [llength [lsort -unique $cleared_flops]] of [llength $sync_flops] synchronizer flops in $top_name have a clear"
  }
  set_false_path -from [get_ports rst_ni] -to $sync_clears
}
