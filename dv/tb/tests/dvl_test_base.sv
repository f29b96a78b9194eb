class dvl_test_base;
  string name;
  dvl_pt_builder pt;
  int op_count = 150;

  // translated window the random ops use
  u64_t region_va;
  int region_bytes;

  // pte flags
  localparam bit [7:0] FLAGS_RW = 8'hc7;

  virtual function void configure(dvl_env env);
  endfunction

  virtual function void after_reset(dvl_env env);
  endfunction

  virtual function void final_check(dvl_env env);
  endfunction

  function void apply_plusargs();
    int value;
    if ($value$plusargs("OPS=%d", value)) op_count = value;
  endfunction

  // neighbour behaviour
  function void mild_backpressure(dvl_env env);
    env.knobs.ar_ready_pct = 85;
    env.knobs.r_valid_pct = 85;
    env.knobs.aw_ready_pct = 80;
    env.knobs.w_ready_pct = 85;
    env.knobs.b_valid_pct = 85;
    env.knobs.lane_rd_ready_pct = 85;
    env.knobs.lwr_ready_pct = 90;
    env.knobs.ptw_ready_pct = 85;
    env.knobs.cpl_ready_pct = 85;
    env.knobs.commit_pct = 80;
    env.knobs.dispatch_pct = 90;
  endfunction

  function void heavy_backpressure(dvl_env env);
    env.knobs.ar_ready_pct = 35;
    env.knobs.r_valid_pct = 40;
    env.knobs.aw_ready_pct = 30;
    env.knobs.w_ready_pct = 40;
    env.knobs.b_valid_pct = 35;
    env.knobs.rd_lat_min = 10;
    env.knobs.rd_lat_max = 120;
    env.knobs.b_lat_min = 5;
    env.knobs.b_lat_max = 60;
    env.knobs.lane_rd_ready_pct = 40;
    env.knobs.lane_lat_min = 1;
    env.knobs.lane_lat_max = 12;
    env.knobs.lwr_ready_pct = 40;
    env.knobs.ptw_ready_pct = 40;
    env.knobs.ptw_lat_min = 10;
    env.knobs.ptw_lat_max = 90;
    env.knobs.cpl_ready_pct = 40;
    env.knobs.commit_pct = 50;
    env.knobs.dispatch_pct = 70;
  endfunction

  function void no_backpressure(dvl_env env);
    env.knobs.ar_ready_pct = 100;
    env.knobs.r_valid_pct = 100;
    env.knobs.aw_ready_pct = 100;
    env.knobs.w_ready_pct = 100;
    env.knobs.b_valid_pct = 100;
    env.knobs.lane_rd_ready_pct = 100;
    env.knobs.lane_lat_min = 1;
    env.knobs.lane_lat_max = 1;
    env.knobs.lwr_ready_pct = 100;
    env.knobs.ptw_ready_pct = 100;
    env.knobs.cpl_ready_pct = 100;
    env.knobs.commit_pct = 100;
    env.knobs.dispatch_pct = 100;
  endfunction

  // translation
  function void use_bare(dvl_env env, u64_t pa, int bytes, bit fill);
    env.xcfg.satp_mode = 4'd0;
    env.xcfg.priv = 2'd1;
    region_va = pa;
    region_bytes = bytes;
    if (fill) env.fill_random(pa, bytes);
  endfunction

  function void start_paging(dvl_env env, bit [3:0] mode, u64_t table_pa);
    pt = new(env.dut_mem, mode, table_pa);
    env.xcfg.satp_mode = mode;
    env.xcfg.root_ppn = pt.root_ppn();
    env.xcfg.asid = 16'(env.rng.range(0, 65535));
    env.xcfg.priv = 2'd1;
    env.xcfg.sum = 0;
    env.xcfg.mxr = 0;
  endfunction

  // 4 KB pages at scattered physical pages inside [pa_base, pa_base + pa_span)
  function void map_pages(dvl_env env, u64_t va, int pages, u64_t pa_base, u64_t pa_span, bit fill);
    u64_t pa;
    int slots;
    bit used[int];
    int slot;
    slots = int'(pa_span >> 12);
    for (int i = 0; i < pages; i++) begin
      do slot = env.rng.range(0, slots - 1); while (used.exists(slot));
      used[slot] = 1;
      pa = pa_base + (u64_t'(slot) << 12);
      pt.map(va + (u64_t'(i) << 12), pa, 0, FLAGS_RW);
      if (fill) env.fill_random(pa, 4096);
    end
  endfunction

  function void use_paged(dvl_env env, bit [3:0] mode, u64_t va, int pages);
    start_paging(env, mode, 64'h0010_0000);
    map_pages(env, va, pages, 64'h0400_0000, 64'h0200_0000, 1);
    region_va = va;
    region_bytes = pages * 4096;
    env.fence_va = va;
    env.fence_bytes = region_bytes;
  endfunction

  // unit-stride family ops
  function bit pick_vtype(dvl_env env, int eew, output int sew, output int vlmul);
    int tries;
    for (tries = 0; tries < 200; tries++) begin
      sew = (8 << env.rng.range(0, 3));
      vlmul = env.rng.range(0, 6);
      if (vlmul > 3) vlmul++;
      if (dvl_op_util::legal_vtype(eew, sew, dvl_op_util::lmul8(3'(vlmul)), 0, 0)) return 1;
    end
    return 0;
  endfunction

  function dvl_uop unit_op(bit store, int eew, int sew, int vlmul, int vl, int vstart, u64_t base);
    dvl_uop op;
    op = new();
    op.store = store;
    op.mop = 2'b00;
    op.umop = 5'b00000;
    op.nf = 0;
    op.width = dvl_op_util::eew_width(eew);
    op.vm = 1;
    op.vsew = 3'($clog2(sew / 8));
    op.vlmul = 3'(vlmul);
    op.vta = 0;
    op.vma = 0;
    op.vl = vl;
    op.vstart = vstart;
    op.rs1 = base;
    op.rs2 = 0;
    op.vd = -1;
    op.vs2 = -1;
    op.v0 = -1;
    return op;
  endfunction

  function dvl_op_item item_of(dvl_uop op);
    dvl_op_item item;
    item = new();
    item.kind = ITEM_OP;
    item.op = op;
    return item;
  endfunction

  function int random_vl(dvl_env env, int vlmax);
    case (env.rng.range(0, 9))
      0, 1, 2, 3: return vlmax;
      4: return env.rng.range(1, vlmax < 4 ? vlmax : 4);
      default: return env.rng.range(1, vlmax);
    endcase
  endfunction

  // base inside the region, aligned to eew, line aligned now and then
  function u64_t random_base(dvl_env env, int eew, int span);
    u64_t offset;
    int room;
    room = region_bytes - span;
    if (room < 0) room = 0;
    offset = u64_t'(env.rng.range(0, room));
    if (env.rng.chance(30)) offset = offset & ~u64_t'(63);
    else offset = offset & ~u64_t'(eew / 8 - 1);
    return region_va + offset;
  endfunction

  // one op for every legal eew, sew and lmul, in random order of policy, mask and base;
  // stores are each followed by a load of the same bytes
  function int sweep(dvl_env env, bit store);
    dvl_op_item item;
    dvl_uop op;
    dvl_uop check;
    int count;
    int vlmax;
    int vlmul;
    count = 0;
    if (op_count < 100) return 0;
    for (int eew = 8; eew <= 64; eew *= 2)
      for (int sew = 8; sew <= 64; sew *= 2)
        for (int code = 0; code < 7; code++) begin
          vlmul = code < 4 ? code : code + 1;
          if (!dvl_op_util::legal_vtype(eew, sew, dvl_op_util::lmul8(3'(vlmul)), 0, 0)) continue;
          op = unit_op(store, eew, sew, vlmul, 0, 0, 0);
          vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
          op.vl = random_vl(env, vlmax);
          op.rs1 = random_base(env, eew, op.vl * eew / 8);
          op.vm = !env.rng.chance(40);
          op.vta = env.rng.chance(50);
          op.vma = env.rng.chance(50);
          item = item_of(op);
          env.add(item);
          count++;
          if (store) begin
            check = dvl_op_util::clone(op);
            check.store = 0;
            check.vm = 1;
            env.add(item_of(check));
            count++;
          end
        end
    return count;
  endfunction

  function dvl_op_item random_unit(dvl_env env, bit store, bit allow_ff);
    dvl_uop op;
    dvl_op_item item;
    int eew;
    int sew;
    int vlmul;
    int vlmax;
    int vl;
    eew = (8 << env.rng.range(0, 3));
    void'(pick_vtype(env, eew, sew, vlmul));
    op = unit_op(store, eew, sew, vlmul, 0, 0, 0);
    vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
    vl = random_vl(env, vlmax);
    op.vl = vl;
    if (env.rng.chance(10)) op.vstart = env.rng.range(1, vl);
    op.rs1 = random_base(env, eew, vl * eew / 8);
    op.vm = !env.rng.chance(30);
    op.vta = env.rng.chance(50);
    op.vma = env.rng.chance(50);
    if (!store && allow_ff && env.rng.chance(15)) op.umop = 5'b10000;
    item = item_of(op);
    return item;
  endfunction
endclass
