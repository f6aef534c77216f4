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

# Inputs and outputs
set_input_delay -max $input_max -clock clk_i $data_inputs
set_input_delay -min $input_min -clock clk_i $data_inputs
set_output_delay -max $output_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

# The external reset is asserted asynchronously and released through the
# reset synchronizer, so no timing from the port into the block is meaningful.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
