[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang dvl_skid.v dvl_formal_skid_ref.sv dvl_skid_formal.sv --top dvl_skid_formal
prep -top dvl_skid_formal
setundef -anyseq

[files]
../../rtl/dvl_skid.v
dvl_formal_skid_ref.sv
dvl_skid_formal.sv
