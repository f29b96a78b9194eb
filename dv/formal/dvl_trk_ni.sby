[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I. dvl_trk_ni.v dvl_trk_ni_formal.sv --top dvl_trk_ni_formal
prep -top dvl_trk_ni_formal
setundef -anyseq

[files]
../../rtl/dvl_defs.vh
../../rtl/dvl_params.vh
../../rtl/dvl_trk_ni.v
dvl_trk_ni_formal.sv
