[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I. dvl_tlb_array.v dvl_tlb_array_formal.sv --top dvl_tlb_array_formal
prep -top dvl_tlb_array_formal
setundef -anyseq

[files]
../../rtl/dvl_defs.vh
../../rtl/dvl_tlb_array.v
dvl_tlb_array_formal.sv
