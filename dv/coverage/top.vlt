`verilator_config

// The large units are collected in their own unit testbenches. Instrumenting them here as well
// would add more build and run time to the two top testbenches than the unit builds pay.
coverage_off -file "*rtl/syn/*"
coverage_off -file "*rtl/bch/*"
coverage_off -file "*rtl/itr/*"
coverage_off -file "*rtl/rvt/*"
coverage_off -file "*rtl/buf/*"
coverage_off -file "*rtl/enc/*"
coverage_off -file "*rtl/rs/*"
coverage_off -file "*rtl/include/*"
