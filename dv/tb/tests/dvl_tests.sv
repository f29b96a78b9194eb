// unit-stride loads of every eew and lmul, both policies, masked and unmasked
class dvl_test_us_load extends dvl_test_base;
  virtual function void configure(dvl_env env);
    int count;
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 32);
    mild_backpressure(env);
    count = sweep(env, 0);
    while (count++ < op_count) env.add(random_unit(env, 0, 1));
  endfunction
endclass

// unit-stride stores of every eew and lmul mixed with loads over one window, so loads see older stores
class dvl_test_us_store extends dvl_test_base;
  virtual function void configure(dvl_env env);
    int count;
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 8);
    mild_backpressure(env);
    count = sweep(env, 1);
    while (count++ < op_count) env.add(random_unit(env, env.rng.chance(55), 1));
  endfunction
endclass

// vstart > 0, vl = 0, vstart >= vl and all-masked ops of every class
class dvl_test_no_access extends dvl_test_base;
  function dvl_op_item special(dvl_env env);
    dvl_op_item item;
    dvl_uop op;
    int kind;
    int vlmax;
    int evl;
    int sew;
    int vlmul;
    int eew;
    bit [7:0] zeros[$];
    item = random_unit(env, env.rng.chance(50), 1);
    op = item.op;
    kind = env.rng.range(0, 6);
    case (kind)
      1: op.mop = 2'b10;
      2: op.mop = env.rng.chance(50) ? 2'b01 : 2'b11;
      3: begin
        op.umop = 5'b01000;
        op.nf = 3'((1 << env.rng.range(0, 3)) - 1);
        op.vm = 1;
        if (op.store) op.width = 3'b000;
      end
      4: begin
        op.umop = 5'b01011;
        op.width = 3'b000;
        op.vm = 1;
      end
      5: if (!op.store) op.umop = 5'b10000;
      6: begin
        eew = dvl_op_util::width_eew(op.width);
        for (int nf = 7; nf > 0; nf--) begin
          if (dvl_op_util::legal_vtype(eew, dvl_op_util::sew(op), dvl_op_util::lmul8(op.vlmul), nf, 0)) begin
            op.nf = 3'(env.rng.range(1, nf));
            break;
          end
        end
      end
      default: ;
    endcase
    if (dvl_op_util::indexed(op) &&
        !dvl_op_util::legal_vtype(dvl_op_util::width_eew(op.width), dvl_op_util::sew(op),
                                  dvl_op_util::lmul8(op.vlmul), 0, 1))
      op.mop = 2'b00;
    if (op.mop == 2'b10) op.rs2 = u64_t'(env.rng.range(-64, 64));
    vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
    if (dvl_op_util::whole(op)) vlmax = env.cfg.vlen;
    case (env.rng.range(0, 3))
      0: begin
        op.vl = 0;
        op.vstart = 0;
      end
      1: begin
        op.vl = env.rng.range(0, vlmax);
        evl = dvl_op_util::evl(op, env.cfg.vlenb());
        op.vstart = env.rng.range(evl, evl + 4);
      end
      2: begin
        op.vl = env.rng.range(1, vlmax);
        evl = dvl_op_util::evl(op, env.cfg.vlenb());
        op.vstart = evl > 1 ? env.rng.range(1, evl - 1) : 0;
      end
      default: begin
        op.vl = env.rng.range(1, vlmax);
        op.vstart = 0;
        if (!dvl_op_util::whole(op) && !dvl_op_util::mask_op(op)) begin
          op.vm = 0;
          repeat (env.cfg.vlenb()) zeros.push_back(8'h00);
          item.v0_data = zeros;
        end
      end
    endcase
    if (op.vstart > env.cfg.vlen - 1) op.vstart = env.cfg.vlen - 1;

    // the indices and the stride stay inside the window
    if (dvl_op_util::indexed(op)) begin
      int idx_eew;
      idx_eew = dvl_op_util::width_eew(op.width);
      for (int i = 0; i < dvl_op_util::index_regs(op) * env.cfg.vlenb(); i += idx_eew / 8) begin
        u64_t index;
        index = u64_t'(env.rng.range(0, 1024)) & ~u64_t'(dvl_op_util::sew(op) / 8 - 1);
        for (int b = 0; b < idx_eew / 8; b++) item.vs2_data.push_back(index[8*b+:8]);
      end
    end
    op.rs1 = region_va + u64_t'(env.rng.range(2048, region_bytes - 8192)) & ~u64_t'(63);
    return item;
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 16);
    mild_backpressure(env);
    for (int i = 0; i < op_count; i++) begin
      if (env.rng.chance(10)) begin
        // the first active element faults on the unmapped page past the window
        item = random_unit(env, env.rng.chance(60), 1);
        item.op.rs1 = region_va + u64_t'(region_bytes) + u64_t'(env.rng.range(0, 63) * 64);
        item.op.vstart = 0;
        env.add(item);
      end else if (env.rng.chance(70)) env.add(special(env));
      else env.add(random_unit(env, env.rng.chance(50), 1));
    end
  endfunction
endclass

// misaligned base whose op runs into a faulting line: a page fault or an axi error on its first element
class dvl_test_line_fault extends dvl_test_base;
  virtual function void configure(dvl_env env);
    u64_t va;
    u64_t line_va;
    u64_t pa;
    dvl_uop op;
    int eew;
    int elems_before;
    int vl;
    int vlmax;
    int lines_before;
    int below;
    int kind;
    int page;
    apply_plusargs();
    start_paging(env, 4'd8, 64'h0010_0000);
    region_va = 64'h0000_0020_0000_0000;
    region_bytes = 64 * 4096;
    mild_backpressure(env);
    page = 0;
    for (int n = 0; n < 24; n++) begin
      eew = 8 << (n % 4);
      kind = (n / 8) % 3;

      // two mapped pages, and for a page fault an unmapped third one
      va = region_va + (u64_t'(page) << 12);
      pa = 64'h0500_0000 + (u64_t'(page) << 12);
      pt.map(va, pa, 0, FLAGS_RW);
      pt.map(va + 4096, pa + 4096, 0, FLAGS_RW);
      env.fill_random(pa, 8192);
      if (kind == 0) line_va = va + 8192;
      else begin
        line_va = va + 4096 + u64_t'(env.rng.range(1, 60)) * 64;
        env.errs.resp[pa + (line_va - va)] = kind == 1 ? 2'b11 : 2'b10;
        if (env.cfg.beat_bytes() < 64) env.errs.resp[pa + (line_va - va) + u64_t'(env.cfg.beat_bytes())] = 2'b11;
      end
      page += 3;

      // start a few lines back, a few elements short of a line end
      below = eew / 8 * env.rng.range(1, eew == 64 ? 7 : 3);
      lines_before = env.rng.range(0, 3);
      op = unit_op(0, eew, eew, 3, 0, 0, line_va - u64_t'(lines_before * 64 + below));
      vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
      elems_before = (lines_before * 64 + below) / (eew / 8);
      if (elems_before >= vlmax) begin
        lines_before = 0;
        op.rs1 = line_va - u64_t'(below);
        elems_before = below / (eew / 8);
      end
      vl = elems_before + env.rng.range(1, 64 / (eew / 8));
      if (vl > vlmax) vl = vlmax;
      op.vl = vl;
      op.vta = env.rng.chance(50);
      op.vma = env.rng.chance(50);
      op.vm = !env.rng.chance(20);
      if (n % 2 == 1) op.umop = 5'b10000;
      env.add(item_of(op));

      // a younger load on a good page follows, and is flushed and sent again after a trap
      begin
        u64_t saved_va;
        int saved_bytes;
        saved_va = region_va;
        saved_bytes = region_bytes;
        region_va = va;
        region_bytes = 4096;
        env.add(random_unit(env, 0, 0));
        region_va = saved_va;
        region_bytes = saved_bytes;
      end
    end
  endfunction
endclass

// tlb misses over 4 KB, 2 MB and 1 GB pages, in sv39 and then sv48 after an idle csr change
class dvl_test_tlb_pages extends dvl_test_base;
  u64_t va_4k;
  u64_t va_2m;
  u64_t va_1g;
  int pages_4k;

  function dvl_op_item paged_op(dvl_env env);
    dvl_op_item item;
    int which;
    which = env.rng.range(0, 3);
    if (which < 2) begin
      region_va = va_4k;
      region_bytes = pages_4k * 4096;
    end else if (which == 2) begin
      region_va = va_2m + u64_t'(env.rng.range(0, 511)) * 4096;
      region_bytes = 8192;
    end else begin
      region_va = va_1g + (u64_t'(env.rng.range(0, 262143)) << 12);
      region_bytes = 8192;
    end
    item = random_unit(env, env.rng.chance(40), 1);
    if (item.op.rs1 + 64'd2048 > region_va + u64_t'(region_bytes)) item.op.rs1 = region_va;
    return item;
  endfunction

  function void build_tree(dvl_env env, bit [3:0] mode, u64_t table_pa, u64_t va_base);
    start_paging(env, mode, table_pa);
    va_4k = va_base;
    va_2m = va_base + 64'h0100_0000;
    va_1g = va_base + 64'h4000_0000;
    pages_4k = 160;
    map_pages(env, va_4k, pages_4k, 64'h0400_0000, 64'h0100_0000, 0);
    pt.map(va_2m, 64'h0200_0000, 1, FLAGS_RW);
    pt.map(va_1g, 64'h4000_0000, 2, FLAGS_RW);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item csr;
    u64_t root39;
    u64_t root48;
    bit [15:0] asid48;
    apply_plusargs();
    mild_backpressure(env);
    env.knobs.ptw_lat_min = 20;
    env.knobs.ptw_lat_max = 60;

    build_tree(env, 4'd9, 64'h0030_0000, 64'h0000_7f80_0000_0000);
    root48 = pt.root_ppn();
    asid48 = env.xcfg.asid;
    build_tree(env, 4'd8, 64'h0010_0000, 64'h0000_0010_0000_0000);
    root39 = pt.root_ppn();

    for (int i = 0; i < op_count / 2; i++) env.add(paged_op(env));

    csr = new();
    csr.kind = ITEM_CSR;
    csr.satp_mode = 4'd9;
    csr.root_ppn = root48;
    csr.asid = asid48;
    csr.priv = 2'd1;
    env.add(csr);
    va_4k = 64'h0000_7f80_0000_0000;
    va_2m = va_4k + 64'h0100_0000;
    va_1g = va_4k + 64'h4000_0000;
    for (int i = 0; i < op_count / 2; i++) env.add(paged_op(env));
  endfunction
endclass

// every channel stalls often and answers late
class dvl_test_backpressure extends dvl_test_base;
  virtual function void configure(dvl_env env);
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 16);
    heavy_backpressure(env);
    repeat (op_count) env.add(random_unit(env, env.rng.chance(45), 1));
  endfunction
endclass

// whole-register ops ignore vl, vtype and the mask; mask ops use ceil(vl / 8) bytes
class dvl_test_whole_mask extends dvl_test_base;
  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_uop op;
    int evl;
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 16);
    mild_backpressure(env);
    for (int i = 0; i < op_count; i++) begin
      item = random_unit(env, env.rng.chance(45), 0);
      op = item.op;
      if (env.rng.chance(60)) begin
        op.umop = 5'b01000;
        op.nf = 3'((1 << env.rng.range(0, 3)) - 1);
        op.width = op.store ? 3'b000 : dvl_op_util::eew_width(8 << env.rng.range(0, 3));
        op.vm = 1;
        op.vl = env.rng.range(0, env.cfg.vlen);
        op.vsew = 3'(env.rng.range(0, 3));
        op.vlmul = 3'(env.rng.range(0, 7));
        if (op.vlmul == 3'd4) op.vlmul = 3'd0;
      end else begin
        op.umop = 5'b01011;
        op.width = 3'b000;
        op.vm = 1;
        op.vl = env.rng.range(0, env.cfg.vlen);
      end
      evl = dvl_op_util::evl(op, env.cfg.vlenb());
      op.vstart = 0;
      if (env.rng.chance(25)) op.vstart = env.rng.range(0, evl + 2);
      if (op.vstart > env.cfg.vlen - 1) op.vstart = env.cfg.vlen - 1;
      op.rs1 = random_base(env, dvl_op_util::width_eew(op.width), 8 * env.cfg.vlenb());
      op.rs1 = op.rs1 & ~u64_t'(dvl_op_util::width_eew(op.width) / 8 - 1);
      env.add(item);
    end
  endfunction
endclass

class dvl_rearm_stall extends dvl_action;
  u64_t line;
  int from_beat;
  bit first_hit;
  bit first_by_write;
  bit first_timed_out;

  virtual function void apply(dvl_env env);
    first_hit = env.stall_hit;
    first_by_write = env.stall_released_by_write;
    first_timed_out = env.stall_timed_out;
    env.knobs.stall_line = line;
    env.knobs.stall_from_beat = from_beat;
    env.stall_hit = 0;
    env.stall_release = 0;
    env.stall_released_by_write = 0;
    env.stall_timed_out = 0;
    env.stall_release_cycle = -1;
  endfunction
endclass

// a read of line x stalls in memory while a store to x completes; a younger load must see the store
class dvl_test_store_nomerge extends dvl_test_base;
  dvl_rearm_stall rearm;
  bit beat_case;

  function dvl_uop bytes_op(bit store, u64_t base, int bytes);
    return unit_op(store, 8, 8, 3, bytes, 0, base);
  endfunction

  virtual function void configure(dvl_env env);
    u64_t x1;
    u64_t x2;
    dvl_op_item item;
    dvl_op_item drain;
    apply_plusargs();
    use_bare(env, 64'h0600_0000 + (u64_t'(env.rng.range(0, 255)) << 12), 4096, 1);
    no_backpressure(env);
    env.knobs.rd_lat_min = 8;
    env.knobs.rd_lat_max = 8;
    env.knobs.stall_line_en = 1;
    x1 = region_va + 64'h200;
    x2 = region_va + 64'h800;

    // beats 1 and up of x1 stall after the first load took beat 0
    beat_case = env.cfg.beat_bytes() < 64;
    if (beat_case) begin
      env.knobs.stall_line = x1;
      env.knobs.stall_from_beat = 1;
      env.add(item_of(bytes_op(0, x1, 16)));
      env.add(item_of(bytes_op(1, x1 + 48, 16)));
      env.add(item_of(bytes_op(0, x1 + 48, 16)));
      drain = new();
      drain.kind = ITEM_DRAIN;
      env.add(drain);
    end else begin
      env.knobs.stall_line = x2;
      env.knobs.stall_from_beat = 0;
    end

    // the whole read of x2 stalls and its load is flushed
    rearm = new();
    rearm.line = x2;
    rearm.from_beat = 0;
    item = new();
    item.kind = ITEM_ACTION;
    item.action = rearm;
    env.add(item);
    item = item_of(bytes_op(0, x2, 64));
    item.flush_on_stall = 1;
    env.add(item);
    env.add(item_of(bytes_op(1, x2 + 48, 16)));
    env.add(item_of(bytes_op(0, x2 + 48, 16)));
    env.add(item_of(bytes_op(0, x2, 64)));
  endfunction

  virtual function void final_check(dvl_env env);
    if (beat_case) begin
      if (!rearm.first_hit) env.fail("store_nomerge: the read of the first line was never stalled");
      else if (!rearm.first_by_write)
        env.fail("store_nomerge: the first load never completed while beats 1 and up of its line were stalled, so the store could not complete before the stall ended");
    end
    if (!env.stall_hit) env.fail("store_nomerge: the read of the flushed load was never stalled");
    else if (!env.stall_released_by_write)
      env.fail("store_nomerge: the store to the stalled line never completed while the flushed read was stalled");
  endfunction
endclass

// reset with walks outstanding, then a new program whose first op is offered in the first cycle;
// with ready_in_reset three such resets, each with every neighbour ready high while it is held
class dvl_test_reset_mid extends dvl_test_base;
  bit ready_in_reset;

  virtual function void configure(dvl_env env);
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 64);
    mild_backpressure(env);
    env.knobs.ptw_lat_min = 40;
    env.knobs.ptw_lat_max = 120;
    env.knobs.reset_mid = 1;
    env.knobs.reset_min_cycle = 150;
    if (ready_in_reset) begin
      env.knobs.ready_in_reset = 1;
      env.knobs.reset_count = 3;
      env.knobs.reset_cycles = 6;
    end
    repeat (op_count) env.add(random_unit(env, env.rng.chance(50), 1));
  endfunction

  virtual function void after_reset(dvl_env env);
    repeat (op_count / 2) env.add(random_unit(env, env.rng.chance(50), 1));
  endfunction

  virtual function void final_check(dvl_env env);
    if (env.resets != env.knobs.reset_count)
      env.fail($sformatf("%s: %0d resets with walks outstanding, %0d planned", name, env.resets,
                         env.knobs.reset_count));
    if (!env.first_cycle_offer) env.fail($sformatf("%s: no op was offered in the first cycle after reset", name));
    if (ready_in_reset && env.ready_resets != env.knobs.reset_count + 1)
      env.fail($sformatf("%s: %0d of %0d resets held every ready high and every valid low for two cycles or more",
                         name, env.ready_resets, env.knobs.reset_count + 1));
    $display("%s: %0d resets, %0d with every ready high in reset", name, env.resets, env.ready_resets);
  endfunction
endclass

// random flushes, some followed by sfence.vma, over unit-stride traffic
class dvl_test_us_flush extends dvl_test_base;
  virtual function void configure(dvl_env env);
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 16);
    mild_backpressure(env);
    env.knobs.flush_permille = 15;
    env.knobs.sfence_after_flush_pct = 30;
    repeat (op_count) env.add(random_unit(env, env.rng.chance(45), 1));
  endfunction
endclass

// every class of op from the shared generator, with flushes, fences and backpressure
class dvl_test_random_mix extends dvl_test_base;
  dvl_op_gen gen;
  bit contiguous_only;
  bit faults;
  bit mask_kinds;
  bit error_kinds;
  int masks[string];

  // 2,000 ops of the server build need more than the default run limit, because scatters drain one
  // write per element and flushes and traps send many ops twice, so the limit grows with the op count
  function void budget(dvl_env env);
    if (500 * longint'(op_count) > env.knobs.max_cycles) env.knobs.max_cycles = 500 * longint'(op_count);
  endfunction

  // source contents of the generated op, placed group-relative for the issue logic
  function void take_sources(dvl_env env, dvl_uop op, dvl_op_item item);
    int vlenb;
    int data_regs;
    int index_regs;
    int active;
    string kind;
    vlenb = env.cfg.vlenb();
    data_regs = dvl_op_util::data_regs(op);
    index_regs = dvl_op_util::index_regs(op);
    if (!op.vm) repeat (vlenb) item.v0_data.push_back(env.rng.byte8());
    if (index_regs > 0) repeat (index_regs * vlenb) item.vs2_data.push_back(env.rng.byte8());
    dvl_op_util::place_sources(gen, op, item, vlenb);

    // masks as generated, by their active elements from vstart to vl
    if (!op.vm && op.vstart < op.vl) begin
      active = 0;
      for (int e = op.vstart; e < op.vl; e++) active += item.v0_data[e/8][e%8];
      kind = (active == 0) ? "none_active" : (active == op.vl - op.vstart) ? "all_active" : "some_active";
      if (masks.exists(kind)) masks[kind]++;
      else masks[kind] = 1;
    end
  endfunction

  virtual function void configure(dvl_env env);
    dvl_uop op;
    dvl_op_item item;
    dvl_op_kind_e kind;
    op_count = 2000;
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 32);
    mild_backpressure(env);
    budget(env);
    env.knobs.flush_permille = 4;
    env.knobs.sfence_after_flush_pct = 25;
    gen = new(env.cfg);
    gen.add_window(region_va, region_va + u64_t'(region_bytes));
    gen.segment_pct = contiguous_only ? 0 : 15;
    gen.index_max = 16 * 1024;
    for (int i = 0; i < op_count; i++) begin
      kind = dvl_op_kind_e'(env.rng.range(0, 7));
      if (contiguous_only)
        case (env.rng.range(0, 3))
          0: kind = DVL_OP_UNIT;
          1: kind = DVL_OP_WHOLE;
          2: kind = DVL_OP_MASK;
          default: kind = DVL_OP_FF;
        endcase
      op = null;
      for (int attempt = 0; attempt < 20 && op == null; attempt++) op = gen.gen(kind, env.rng.chance(40));
      if (op == null) continue;
      item = item_of(op);
      take_sources(env, op, item);
      op.vd = -1;
      op.vs2 = -1;
      op.v0 = -1;
      env.add(item);
    end
  endfunction

  // kinds every run must produce; field counts, widths, trims, misaligned faults and axi errors need
  // 1,000 ops, and only a variant with a dense error map promises each error kind on reads and writes
  virtual function void promise(dvl_random_cover coverage, dvl_env env);
    string forms[$];
    string segment_forms[$];
    forms = '{"unit", "whole", "mask"};
    if (!contiguous_only) forms = '{"unit", "stride", "idxu", "idxo", "whole", "mask"};
    segment_forms = '{"unit", "stride", "idxu", "idxo"};

    // classes
    foreach (forms[f]) begin
      coverage.promise({"class.", forms[f], ".load"});
      coverage.promise({"class.", forms[f], ".store"});
    end
    coverage.promise("class.ff.load");
    if (!contiguous_only) begin
      foreach (segment_forms[f]) begin
        coverage.promise({"class.seg_", segment_forms[f], ".load"});
        coverage.promise({"class.seg_", segment_forms[f], ".store"});
      end
      coverage.promise("class.seg_ff.load");
    end

    // fields and widths
    if (op_count >= 1000) begin
      if (!contiguous_only) begin
        segment_forms.push_back("ff");
        foreach (segment_forms[f]) for (int nf = 2; nf <= 8; nf++)
          coverage.promise($sformatf("nf.%s.%0d", segment_forms[f], nf));
      end
      for (int nf = 1; nf <= 8; nf *= 2) coverage.promise($sformatf("nf.whole.%0d", nf));
      forms.push_back("ff");
      foreach (forms[f])
        if (forms[f] != "mask")
          for (int eew = 8; eew <= 64; eew *= 2) coverage.promise($sformatf("eew.%s.%0d", forms[f], eew));
    end

    // policies and start points
    for (int vm = 0; vm < 2; vm++)
      for (int vta = 0; vta < 2; vta++)
        for (int vma = 0; vma < 2; vma++) coverage.promise($sformatf("policy.vm%0d_vta%0d_vma%0d", vm, vta, vma));
    coverage.promise("status.ok");
    if (op_count >= 200) begin
      coverage.promise("start.vl_zero");
      coverage.promise("start.inside");
      coverage.promise("start.past_vl");
      coverage.promise("axi.r_reordered");
      if (env.cfg.beat_bytes() < 64) coverage.promise("axi.r_interleaved");
      coverage.promise("axi.r_held");
      coverage.promise("axi.b_held");
      coverage.promise("issue.flush");
      coverage.promise("issue.sfence");
    end

    if (mask_kinds) begin
      coverage.promise("mask.none_active");
      coverage.promise("mask.all_active");
      coverage.promise("mask.some_active");
    end

    // faults
    if (!faults) return;
    coverage.promise("status.trap");
    if (op_count >= 200) begin
      coverage.promise("cause.load.5");
      coverage.promise("cause.store.7");
      coverage.promise("cause.load.13");
      coverage.promise("cause.store.15");
      coverage.promise("issue.attr_write");
      if (!contiguous_only) coverage.promise("ni.access");
    end
    if (op_count >= 1000) begin
      coverage.promise("status.trim");
      coverage.promise("cause.load.4");
      coverage.promise("cause.store.6");
      coverage.promise("axi.error");
      if (!contiguous_only) coverage.promise("status.segment_trap");
    end
    if (error_kinds && op_count >= 1000) begin
      coverage.promise("axi.r_slverr");
      coverage.promise("axi.r_decerr");
      coverage.promise("axi.b_slverr");
      coverage.promise("axi.b_decerr");
    end
  endfunction

  virtual function void final_check(dvl_env env);
    dvl_random_cover coverage;
    coverage = new();
    coverage.collect(env);
    foreach (masks[kind]) coverage.add({"mask.", kind}, masks[kind]);
    promise(coverage, env);
    coverage.report(env, name);
  endfunction
endclass
