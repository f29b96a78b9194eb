# the flow's netlist with each cell replaced by its liberty function, for verilator
yosys -import

# cell functions
foreach lib $::env(PNR_GATE_LIBS) {
  read_liberty -ignore_miss_func -setattr liberty_cell $lib
}
read_verilog $::env(PNR_GATE_NETLIST)
hierarchy -check -top dvl_top
tee -q -o $::env(PNR_GATE_STAT) stat dvl_top

# an ff group becomes one flop for each of its two state variables, and the one that no cell
# output reads is removed inside the cell model before flattening
opt_clean -purge A:liberty_cell

flatten -noscopeinfo
select -assert-none dvl_top/t:* {dvl_top/t:$_*} %d
set cells [llength [split [string trim [tee -q -s result.string select -list dvl_top/c:*]] "\n"]]

# names only, so every cell of the flattened top must survive
opt_clean -purge
select -assert-count $cells dvl_top/c:*
tee -q -a $::env(PNR_GATE_STAT) stat dvl_top

write_verilog -noattr $::env(PNR_GATE_OUT)
