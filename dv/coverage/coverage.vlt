`verilator_config
// the testbench and the checkers are not measured
coverage_off -file "dv/*"
