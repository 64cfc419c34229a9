`verilator_config

// Scheduler, collected in test-itr
coverage_off -file "*rtl/itr/*"
