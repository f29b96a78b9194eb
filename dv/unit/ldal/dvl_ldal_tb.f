+incdir+../../../rtl
../../../rtl/dvl_ldal_word.v
../../../rtl/dvl_ldal_gather.v
../../../rtl/dvl_ldal_seg.v
../../../rtl/dvl_ldal_wbq.v
../../../rtl/dvl_ldal_lane.v
../../../rtl/dvl_ldal.v
../../checkers/dvl_ldal_checker.sv
dvl_ldal_tb.sv
