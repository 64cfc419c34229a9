`verilator_config

// Testbench code. Cover properties of the cgf_cov_* checkers are still counted, because
// coverage_off drops only line and branch points.
coverage_off -file "*dv/*"
