# Cagayan-FEC timing constraints, ASAP7 (times in ps)
set clk_period 3125
set io_max [expr {0.2 * $clk_period}]

# A unit's inputs come from flops of its neighbours, which hang on the same balanced clock tree as
# its own capture flops. The earliest input change therefore trails the ideal edge by that tree's
# insertion delay, which we take as 200 ps at the fast corner, plus 50 ps of clock to output.
# Without it, hold repair at the clock tree step pads every input path by the whole tree delay.
set tree_insertion_min 200
set io_min [expr {$tree_insertion_min + 50}]

create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# rst_n is asserted asynchronously and released through cgf_rst_sync, so the port itself
# has no timing relation to clk. Recovery and removal inside the block are checked from the
# synchronizer flops once the reset tree is buffered.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
