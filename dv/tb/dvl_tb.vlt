`verilator_config

// testbench classes mix int, longint and narrow fields freely
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
lint_off -rule WIDTHEXPAND -file "*dv/checkers/dvl_port_checker.sv"
lint_off -rule WIDTHTRUNC -file "*dv/checkers/dvl_port_checker.sv"
