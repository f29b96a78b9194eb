`verilator_config

// the bookkeeping of outstanding reads and writes is procedural testbench code on queues
lint_off -rule BLKSEQ -file "*dv/checkers/dvl_port_checker.sv"
