+incdir+../../../rtl
../../../rtl/dvl_ram_1r1w.v
../../../rtl/dvl_skid.v
../../../rtl/dvl_trk_match.v
../../../rtl/dvl_trk_head.v
../../../rtl/dvl_trk_ni.v
../../../rtl/dvl_trk.v
../../checkers/dvl_trk_checker.sv
dvl_trk_tb.sv
