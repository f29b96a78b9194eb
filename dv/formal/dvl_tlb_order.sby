[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DDVL_FORMAL_STORE_ORDER -GSIG_W=4 -I. dvl_tlb_array.v dvl_tlb_park.v dvl_tlb_attr.v dvl_tlb_st.v dvl_tlb_walk.v dvl_tlb_ld.v dvl_tlb.v dvl_tlb_formal.sv --top dvl_tlb_formal
prep -top dvl_tlb_formal
setundef -anyseq

[files]
../../rtl/dvl_defs.vh
../../rtl/dvl_params.vh
../../rtl/dvl_func.vh
../../rtl/dvl_tlb_func.vh
../../rtl/dvl_tlb_array.v
../../rtl/dvl_tlb_park.v
../../rtl/dvl_tlb_attr.v
../../rtl/dvl_tlb_st.v
../../rtl/dvl_tlb_walk.v
../../rtl/dvl_tlb_ld.v
../../rtl/dvl_tlb.v
dvl_tlb_formal.sv
