`verilator_config

// TESTBENCH
coverage_off -file "dv/*"
