`verilator_config

// testbench and build wrappers
coverage_off -file "dv/*"
coverage_off -file "syn/*"
