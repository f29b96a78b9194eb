+incdir+.
dvl_ram_1r1w.v
dvl_opq_lq.v
dvl_opq_sq.v
dvl_opq_cpl.v
dvl_opq.v
dvl_agen_gen.v
dvl_agen_rows.v
dvl_agen_runs.v
dvl_agen_elem_addr.v
dvl_agen_elem.v
dvl_agen.v
dvl_tlb_walk.v
dvl_tlb_ld.v
dvl_tlb_st.v
dvl_tlb.v
dvl_trk.v
dvl_ldal_wbq.v
dvl_ldal_lane.v
dvl_ldal.v
dvl_ldal_word.v
dvl_ldal_gather.v
dvl_ldal_seg.v
dvl_skid.v
dvl_stb_rows.v
dvl_stb_burst.v
dvl_stb_asm.v
dvl_stb_elem.v
dvl_stb.v
dvl_axi.v
dvl_tlb_array.v
dvl_tlb_park.v
dvl_tlb_attr.v
dvl_trk_match.v
dvl_trk_head.v
dvl_trk_ni.v
dvl_top.v
