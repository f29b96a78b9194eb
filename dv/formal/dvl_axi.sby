[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I. dvl_skid.v dvl_axi.v dvl_formal_skid_ref.sv dvl_axi_formal.sv --top dvl_axi_formal
prep -top dvl_axi_formal
setundef -anyseq

[files]
../../rtl/dvl_defs.vh
../../rtl/dvl_params.vh
../../rtl/dvl_func.vh
../../rtl/dvl_skid.v
../../rtl/dvl_axi.v
dvl_formal_skid_ref.sv
dvl_axi_formal.sv
