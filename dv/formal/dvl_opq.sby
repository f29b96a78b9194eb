[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I. dvl_opq_lq.v dvl_opq_sq.v dvl_opq_cpl.v dvl_opq.v dvl_opq_formal.sv --top dvl_opq_formal
prep -top dvl_opq_formal
setundef -anyseq

[files]
../../rtl/dvl_defs.vh
../../rtl/dvl_params.vh
../../rtl/dvl_func.vh
../../rtl/dvl_opq_lq.v
../../rtl/dvl_opq_sq.v
../../rtl/dvl_opq_cpl.v
../../rtl/dvl_opq.v
dvl_opq_formal.sv
