[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I. dvl_skid.v dvl_trk_ni.v dvl_trk_match.v dvl_trk_match_formal.sv --top dvl_trk_match_formal
prep -top dvl_trk_match_formal
setundef -anyseq

[files]
../../rtl/dvl_defs.vh
../../rtl/dvl_params.vh
../../rtl/dvl_func.vh
../../rtl/dvl_skid.v
../../rtl/dvl_trk_ni.v
../../rtl/dvl_trk_match.v
dvl_trk_match_formal.sv
