`verilator_config

// the queue model and the written-byte map are procedural testbench code
lint_off -rule BLKSEQ -file "*dv/checkers/dvl_ldal_checker.sv"
// the checker takes the whole build parameter set and uses only some
lint_off -rule UNUSEDPARAM -file "*dv/checkers/dvl_ldal_checker.sv"
