`verilator_config

// every checker takes the full build parameter set of the unit it is bound to
lint_off -rule UNUSEDPARAM -file "*dv/checkers/*.sv"

// scoreboard-style bookkeeping on queues and bit vectors is procedural testbench code
lint_off -rule BLKSEQ -file "*dv/checkers/dvl_axi_checker.sv"
lint_off -rule BLKSEQ -file "*dv/checkers/dvl_tlb_checker.sv"

// the checker's port list mirrors the unit's, and some ports are only there for binding by name
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/dvl_axi_checker.sv"

// burst lengths are compared against integer expressions of the build sizes
lint_off -rule WIDTHEXPAND -file "*dv/checkers/dvl_axi_checker.sv"
lint_off -rule WIDTHTRUNC -file "*dv/checkers/dvl_axi_checker.sv"

// the reset check is armed by a flag that starts clear at time zero, before any clock edge
lint_off -rule PROCASSINIT -file "*dv/checkers/dvl_port_checker.sv"
lint_off -rule PROCASSINIT -file "*dv/checkers/dvl_axi_checker.sv"
