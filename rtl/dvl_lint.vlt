`verilator_config

// every unit takes the whole build parameter set and the shared derived sizes, and uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/dvl_*.v"
lint_off -rule UNUSEDPARAM -file "*rtl/dvl_params.vh"
