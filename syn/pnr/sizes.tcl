# generic gates and flops of every module of one build, hierarchy kept, to choose what is laid out
yosys -import

read_slang -F $::env(PNR_FILELIST) --top dvl_top --keep-hierarchy
hierarchy -check -top dvl_top
synth -top dvl_top -noshare -noabc
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
tee -q -o $::env(PNR_SIZES) stat
