[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I. dvl_skid.v dvl_trk_head.v dvl_trk_head_formal.sv --top dvl_trk_head_formal
prep -top dvl_trk_head_formal
setundef -anyseq

[files]
../../rtl/dvl_defs.vh
../../rtl/dvl_params.vh
../../rtl/dvl_skid.v
../../rtl/dvl_trk_head.v
dvl_trk_head_formal.sv
