+incdir+.
dvl_ram_1r1w.v
dvl_opq.v
dvl_agen.v
dvl_tlb.v
dvl_trk.v
dvl_ldal.v
dvl_stb.v
dvl_axi.v
dvl_top.v
