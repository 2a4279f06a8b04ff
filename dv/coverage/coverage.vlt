`verilator_config

// Testbench and models stay out of the counts
coverage_off -file "*dv/*"
