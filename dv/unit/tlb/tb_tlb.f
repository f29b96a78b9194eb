+incdir+../../../rtl
../../../rtl/dvl_tlb_array.v
../../../rtl/dvl_tlb_park.v
../../../rtl/dvl_tlb_attr.v
../../../rtl/dvl_tlb_walk.v
../../../rtl/dvl_tlb_ld.v
../../../rtl/dvl_tlb_st.v
../../../rtl/dvl_tlb.v
../../checkers/dvl_tlb_checker.sv
../../checkers/dvl_tlb_park_checker.sv
tb_tlb.sv
