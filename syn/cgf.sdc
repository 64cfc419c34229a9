# Cagayan-FEC timing constraints, ASAP7 (times in ps)
set clk_period 3125
set io_max [expr {0.2 * $clk_period}]
set io_min 50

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
