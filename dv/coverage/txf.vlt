`verilator_config

// Encoder, collected in test-enc
coverage_off -file "*rtl/enc/*"
