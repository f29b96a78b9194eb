function automatic dvl_test_base dvl_make_test(string name);
  dvl_test_base test;
  case (name)
    "us_load": begin
      dvl_test_us_load t = new();
      test = t;
    end
    "us_store": begin
      dvl_test_us_store t = new();
      test = t;
    end
    "no_access": begin
      dvl_test_no_access t = new();
      test = t;
    end
    "line_fault": begin
      dvl_test_line_fault t = new();
      test = t;
    end
    "tlb_pages": begin
      dvl_test_tlb_pages t = new();
      test = t;
    end
    "backpressure": begin
      dvl_test_backpressure t = new();
      test = t;
    end
    "whole_mask": begin
      dvl_test_whole_mask t = new();
      test = t;
    end
    "store_nomerge": begin
      dvl_test_store_nomerge t = new();
      test = t;
    end
    "reset_mid", "reset_ready": begin
      dvl_test_reset_mid t = new();
      t.ready_in_reset = name == "reset_ready";
      test = t;
    end
    "us_flush": begin
      dvl_test_us_flush t = new();
      test = t;
    end
    "cases": begin
      dvl_test_cases t = new();
      test = t;
    end
    "random_mix", "random_contiguous": begin
      dvl_test_random_mix t = new();
      t.contiguous_only = name == "random_contiguous";
      test = t;
    end
    "seg_fault", "seg_straddle": begin
      dvl_test_seg_fault t = new();
      t.straddle = name == "seg_straddle";
      test = t;
    end
    "us_fault": begin
      dvl_test_seg_fault t = new();
      t.forms = '{FORM_UNIT};
      t.nf_min = 1;
      t.nf_max = 1;
      t.rounds = 8;
      test = t;
    end
    "elem_fault": begin
      dvl_test_seg_fault t = new();
      t.forms = '{FORM_STRIDE, FORM_INDEX};
      t.nf_min = 1;
      t.nf_max = 1;
      t.rounds = 4;
      test = t;
    end
    "whole_mask_fault": begin
      dvl_test_whole_mask_fault t = new();
      test = t;
    end
    "ff_resume", "ff_resume_seg": begin
      dvl_test_ff_resume t = new();
      t.segments = name == "ff_resume_seg";
      test = t;
    end
    "ni_order", "ni_store": begin
      dvl_test_ni_order t = new();
      t.stores_only = name == "ni_store";
      test = t;
    end
    "ni_error_beat": begin
      dvl_test_ni_error_beat t = new();
      test = t;
    end
    "decerr_reload": begin
      dvl_test_decerr_reload t = new();
      test = t;
    end
    "attr_table": begin
      dvl_test_attr_table t = new();
      test = t;
    end
    "random_faults", "random_faults_contiguous": begin
      dvl_test_random_faults t = new();
      t.contiguous_only = name == "random_faults_contiguous";
      test = t;
    end
    "random_dense": begin
      dvl_test_random_dense t = new();
      test = t;
    end
    "perf_stream", "perf_stream_misaligned", "perf_stream_4k": begin
      dvl_test_perf_stream t = new();
      t.misaligned = name == "perf_stream_misaligned";
      t.small_pages = name == "perf_stream_4k";
      test = t;
    end
    "perf_gather", "perf_gather_miss", "perf_gather_store": begin
      dvl_test_perf_gather t = new();
      t.tlb_misses = name == "perf_gather_miss";
      t.store_every = name == "perf_gather_store" ? 8 : 0;
      test = t;
    end
    "perf_store": begin
      dvl_test_perf_store t = new();
      test = t;
    end
    "walk_access", "fault_unit", "fault_stride", "fault_index": begin
      dvl_test_class_fault t = new();
      t.walk_only = name == "walk_access";
      if (name == "fault_stride") begin
        t.classes.push_back(FAULT_CLASS_STRIDE_UP);
        t.classes.push_back(FAULT_CLASS_STRIDE_DOWN);
        t.classes.push_back(FAULT_CLASS_STRIDE_ZERO);
      end else if (name == "fault_index") begin
        t.classes.push_back(FAULT_CLASS_INDEX_ORDERED);
        t.classes.push_back(FAULT_CLASS_INDEX_UNORDERED);
      end else t.classes.push_back(FAULT_CLASS_UNIT);
      test = t;
    end
    "seg_overlap": begin
      dvl_test_seg_overlap t = new();
      test = t;
    end
    "falling_beat": begin
      dvl_test_falling_beat t = new();
      test = t;
    end
    "sfence_walk": begin
      dvl_test_sfence_walk t = new();
      test = t;
    end
    "asid_switch": begin
      dvl_test_asid_switch t = new();
      test = t;
    end
    "flush_decerr": begin
      dvl_test_flush_decerr t = new();
      test = t;
    end
    "walk_order": begin
      dvl_test_walk_order t = new();
      test = t;
    end
    "alias": begin
      dvl_test_alias t = new();
      test = t;
    end
    "superpage": begin
      dvl_test_superpage t = new();
      test = t;
    end
    "prefetch_fault": begin
      dvl_test_prefetch_fault t = new();
      test = t;
    end
    "gather_line": begin
      dvl_test_gather_line t = new();
      test = t;
    end
    "index_repeat": begin
      dvl_test_index_repeat t = new();
      test = t;
    end
    "flush_contiguous", "flush_mix", "flush_unsegmented": begin
      dvl_test_flush_storm t = new();
      t.contiguous_only = name == "flush_contiguous";
      t.no_segment = name == "flush_unsegmented";
      test = t;
    end
    "seg_boundary", "whole_mask_boundary", "seg_straddle_second": begin
      dvl_test_check_fault t = new();
      if (name == "whole_mask_boundary") t.set = CHECK_WHOLE_MASK;
      else if (name == "seg_straddle_second") t.set = CHECK_STRADDLE;
      else t.set = CHECK_SEGMENT;
      test = t;
    end
    "ni_first_miss": begin
      dvl_test_ni_first_miss t = new();
      test = t;
    end
    "random_xlate": begin
      dvl_test_random_xlate t = new();
      test = t;
    end
    "stale_xlate": begin
      dvl_test_stale_xlate t = new();
      test = t;
    end
    "sq_recycle": begin
      dvl_test_sq_recycle t = new();
      test = t;
    end
    "drain_decerr": begin
      dvl_test_drain_decerr t = new();
      test = t;
    end
    "burst_error": begin
      dvl_test_burst_error t = new();
      test = t;
    end
    "masked_sparse": begin
      dvl_test_masked_sparse t = new();
      test = t;
    end
    "burst_stall": begin
      dvl_test_burst_stall t = new();
      test = t;
    end
    "aw_after_w": begin
      dvl_test_aw_after_w t = new();
      test = t;
    end
    "store_flush": begin
      dvl_test_store_flush t = new();
      test = t;
    end
    "rows_flush": begin
      dvl_test_rows_flush t = new();
      test = t;
    end
    "reset_burst": begin
      dvl_test_reset_burst t = new();
      test = t;
    end
    "error_next": begin
      dvl_test_error_next t = new();
      test = t;
    end
    "error_rows": begin
      dvl_test_error_rows t = new();
      test = t;
    end
    "whole_vl0": begin
      dvl_test_whole_vl0 t = new();
      test = t;
    end
    "alias_super": begin
      dvl_test_alias_super t = new();
      test = t;
    end
    "ni_seg_error": begin
      dvl_test_ni_seg_error t = new();
      test = t;
    end
    "burst_load": begin
      dvl_test_burst_load t = new();
      test = t;
    end
    "store_repage": begin
      dvl_test_store_repage t = new();
      test = t;
    end
    "ni_bare": begin
      dvl_test_ni_bare t = new();
      test = t;
    end
    "ni_error_line": begin
      dvl_test_ni_error_line t = new();
      test = t;
    end
    "noncanonical": begin
      dvl_test_noncanonical t = new();
      test = t;
    end
    "load_ahead", "load_ahead_4k", "load_ahead_mix", "load_overlap": begin
      dvl_test_load_ahead t = new();
      t.small_pages = name == "load_ahead_4k";
      t.mixed = name == "load_ahead_mix" || name == "load_overlap";
      t.overlap = name == "load_overlap";
      test = t;
    end
    "line_share": begin
      dvl_test_line_share t = new();
      test = t;
    end
    "scatter_error": begin
      dvl_test_scatter_error t = new();
      test = t;
    end
    "store_intake": begin
      dvl_test_store_intake t = new();
      test = t;
    end
    "line_crowd": begin
      dvl_test_line_crowd t = new();
      test = t;
    end
    "perf_triad": begin
      dvl_test_perf_triad t = new();
      test = t;
    end
    default: return null;
  endcase
  test.name = name;
  return test;
endfunction
