typedef enum int {
  CUT_NONE,
  CUT_PAGE,
  CUT_BLOCK
} dvl_burst_cut_e;

typedef enum int {
  BEAT_FIRST,
  BEAT_MIDDLE,
  BEAT_LAST
} dvl_beat_pick_e;

// clears the error of a trapped store's beat before the store resumes
class dvl_clear_error extends dvl_action;
  u64_t beat_pa;

  virtual function void apply(dvl_env env);
    env.errs.resp.delete(beat_pa);
  endfunction
endclass

// contiguous and element stores over fresh page windows, with store data and masks fixed per op
class dvl_test_store_base extends dvl_test_corner_base;
  function void store_data(dvl_env env, dvl_op_item item);
    item.vs3_data.delete();
    repeat (dvl_op_util::data_regs(item.op) * env.cfg.vlenb()) item.vs3_data.push_back(env.rng.byte8());
  endfunction

  // a mask with about pct percent of the elements active, and the listed elements forced on
  function void random_mask(dvl_env env, dvl_op_item item, int pct, int force_on[$]);
    bit [7:0] bits;
    item.op.vm = 0;
    item.v0_data.delete();
    for (int b = 0; b < env.cfg.vlenb(); b++) begin
      for (int i = 0; i < 8; i++) bits[i] = env.rng.chance(pct);
      item.v0_data.push_back(bits);
    end
    foreach (force_on[n]) item.v0_data[force_on[n]/8][force_on[n]%8] = 1;
  endfunction

  function bit active(dvl_op_item item, int element);
    if (element < item.op.vstart) return 0;
    if (item.op.vm) return 1;
    return item.v0_data[element/8][element%8];
  endfunction

  // the same op from vstart = k once the error is gone
  function void add_resume(dvl_env env, dvl_op_item item, int k, u64_t beat_pa);
    dvl_clear_error clear;
    dvl_op_item step;
    dvl_op_item again;
    clear = new();
    clear.beat_pa = beat_pa;
    step = new();
    step.kind = ITEM_ACTION;
    step.action = clear;
    env.add(step);
    again = item.clone();
    again.op = dvl_op_util::clone(item.op);
    again.op.vstart = k;
    env.add(again);
  endfunction

  function void set_error(dvl_env env, u64_t va, bit slverr, output u64_t beat_pa);
    beat_pa = pa_of(va) & ~u64_t'(env.cfg.beat_bytes() - 1);
    env.errs.resp[beat_pa] = slverr ? 2'b10 : 2'b11;
  endfunction

  function int error_responses(dvl_env env);
    return env.b_slverr + env.b_decerr;
  endfunction
endclass

// slverr and decerr on the first, a middle and the last beat of one burst, of each burst of a store cut
// at a page boundary, and of each burst of one cut at a 256-beat block inside a page (64-bit ports
// only), each store then resumed from its trap
class dvl_test_burst_error extends dvl_test_store_base;
  int rounds;

  // unit-stride at lmul 8, whole-register or mask, in turn
  function dvl_op_item contiguous_op(dvl_env env, int form, output int eb);
    dvl_uop op;
    int eew;
    case (form % 3)
      0: begin
        eew = 8 << env.rng.range(0, 3);
        op = unit_op(1, eew, eew, 3, 0, 0, 0);
        op.vl = env.rng.range(2, dvl_op_util::vlmax(op, env.cfg.vlen));
        eb = eew / 8;
      end
      1: begin
        op = unit_op(1, 8, 8, 0, 0, 0, 0);
        op.umop = 5'b01000;
        op.nf = 3'((1 << env.rng.range(0, 3)) - 1);
        op.vsew = 3'(env.rng.range(0, 3));
        op.vl = env.rng.range(0, 4);
        eb = 1;
      end
      default: begin
        op = unit_op(1, 8, 8, 3, 0, 0, 0);
        op.umop = 5'b01011;
        op.vl = env.rng.range(9, env.cfg.vlen);
        eb = 1;
      end
    endcase
    return item_of(op);
  endfunction

  function void add_round(dvl_env env, dvl_burst_cut_e cut, int target, dvl_beat_pick_e pick, bit slverr,
                          int form);
    dvl_op_item item;
    u64_t window;
    u64_t boundary;
    u64_t low[2];
    u64_t high[2];
    u64_t hit;
    u64_t beat_pa;
    int first[2];
    int eb;
    int evl;
    int below;
    int block;
    int pb;
    int beats;
    int last;
    int force_on[$];
    pb = env.cfg.beat_bytes();
    block = 256 * pb > 4096 ? 4096 : 256 * pb;
    window = new_window();
    map_range(env, window, window + 64'hffff);
    item = contiguous_op(env, form, eb);
    evl = dvl_op_util::evl(item.op, env.cfg.vlenb());

    // the store ends just past a page or block boundary, or lies inside one block
    if (cut == CUT_NONE) begin
      boundary = window + 64'h8000 + u64_t'(block * env.rng.range(0, 4096 / block - 1));
      item.op.rs1 = boundary + u64_t'(eb * env.rng.range(0, (block - evl * eb) / eb));
      below = evl;
    end else begin
      boundary = window + 64'h8000;
      if (cut == CUT_BLOCK) boundary += u64_t'(block * env.rng.range(1, 4096 / block - 1));
      below = env.rng.range(1, evl - 1);
      item.op.rs1 = boundary - u64_t'(below * eb);
    end

    // vstart and mask keep an active element on each side of the boundary
    if (env.rng.chance(30)) item.op.vstart = env.rng.range(1, below - 1 > 1 ? below - 1 : 1);
    if (item.op.vstart >= below) item.op.vstart = 0;
    if (form % 3 == 0 && env.rng.chance(50)) begin
      force_on.push_back(below - 1);
      if (below < evl) force_on.push_back(below);
      force_on.push_back(item.op.vstart);
      random_mask(env, item, 60, force_on);
    end
    store_data(env, item);

    // the bursts as the rules give them
    first[0] = -1;
    last = -1;
    for (int i = 0; i < evl; i++)
    if (active(item, i)) begin
      if (first[0] < 0) first[0] = i;
      last = i;
    end
    low[0] = item.op.rs1 + u64_t'(first[0] * eb);
    if (cut == CUT_NONE) high[0] = item.op.rs1 + u64_t'((last + 1) * eb - 1);
    else begin
      high[0] = boundary - 1;
      first[1] = below;
      low[1] = boundary;
      high[1] = item.op.rs1 + u64_t'((last + 1) * eb - 1);
    end

    // the beat that carries the error
    low[target] &= ~u64_t'(pb - 1);
    beats = int'(((high[target] & ~u64_t'(pb - 1)) - low[target]) / u64_t'(pb)) + 1;
    case (pick)
      BEAT_FIRST: hit = low[target];
      BEAT_MIDDLE: hit = low[target] + u64_t'(pb * (beats / 2));
      default: hit = high[target] & ~u64_t'(pb - 1);
    endcase
    set_error(env, hit, slverr, beat_pa);
    env.add(item);
    plan_fault(item.op, first[target]);
    add_resume(env, item, first[target], beat_pa);
    rounds++;
  endfunction

  virtual function void configure(dvl_env env);
    int form;
    start(env);
    form = env.rng.range(0, 2);
    for (int cut = CUT_NONE; cut <= CUT_BLOCK; cut++) begin
      if (cut == CUT_BLOCK && 256 * env.cfg.beat_bytes() >= 4096) continue;
      for (int target = 0; target < (cut == CUT_NONE ? 1 : 2); target++)
      for (int pick = BEAT_FIRST; pick <= BEAT_LAST; pick++)
      for (int kind = 0; kind < 2; kind++) begin
        add_round(env, dvl_burst_cut_e'(cut), target, dvl_beat_pick_e'(pick), kind == 0, form);
        form++;
      end
    end
  endfunction

  virtual function void final_check(dvl_env env);
    check_exact(env);
    if (error_responses(env) != rounds)
      env.fail($sformatf("burst_error: %0d error responses for %0d rounds, one each expected", error_responses(env),
                         rounds));
  endfunction
endclass

// masked unit-stride stores with sparse masks, every eew, bases off the port width and vstart above 0;
// some straddle an unmapped page whose elements are all masked off or prestart
class dvl_test_masked_sparse extends dvl_test_store_base;
  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_uop check;
    u64_t window;
    u64_t boundary;
    int eew;
    int eb;
    int vlmax;
    int vlmul;
    int density;
    int below;
    int force_on[$];
    bit hole;
    start(env);
    for (int round = 0; round < op_count / 2; round++) begin
      eew = 8 << (round % 4);
      eb = eew / 8;
      vlmul = env.rng.range(0, 3);
      window = new_window();
      hole = round % 5 == 4;

      // page 8 is mapped; page 7 or 9 stays unmapped when the store reaches it with no active element
      item = item_of(unit_op(1, eew, eew, vlmul, 0, 0, 0));
      vlmax = dvl_op_util::vlmax(item.op, env.cfg.vlen);
      item.op.vl = env.rng.range(vlmax / 2 > 1 ? vlmax / 2 : 1, vlmax);
      boundary = window + 64'h8000;
      below = env.rng.range(0, item.op.vl - 1);
      if (!hole && env.rng.chance(50)) boundary += u64_t'(64 * env.rng.range(1, 56));
      item.op.rs1 = boundary - u64_t'(below * eb);
      if (env.rng.chance(80) && item.op.rs1 % u64_t'(env.cfg.beat_bytes()) == 0 && below > 0) begin
        item.op.rs1 += u64_t'(eb);
        below--;
      end
      if (env.rng.chance(50)) item.op.vstart = env.rng.range(1, item.op.vl - 1 > 1 ? item.op.vl - 1 : 1);
      if (item.op.vstart >= item.op.vl) item.op.vstart = 0;
      for (int page = 0; page < WINDOW_PAGES; page++)
      if (!(hole && page == 7)) void'(map_page(env, window + (u64_t'(page) << 12)));

      // sparse masks: a few percent, one element, the two ends, or active elements a few beats apart
      density = (round % 3 == 0) ? 3 : (round % 3 == 1) ? 10 : 25;
      force_on.delete();
      case (round % 4)
        0: force_on.push_back(item.op.vl - 1);
        1: begin
          force_on.push_back(item.op.vstart);
          force_on.push_back(item.op.vl - 1);
        end
        2: force_on.push_back(env.rng.range(item.op.vstart, item.op.vl - 1));
        default: for (int i = 0; i < item.op.vl; i += 3 * env.cfg.beat_bytes() / eb + 1) force_on.push_back(i);
      endcase
      random_mask(env, item, round % 4 == 3 ? 0 : density, force_on);
      if (round % 4 == 2 || round % 4 == 3) begin
        for (int b = 0; b < env.cfg.vlenb(); b++) item.v0_data[b] = 8'h00;
        foreach (force_on[n]) item.v0_data[force_on[n]/8][force_on[n]%8] = 1;
      end

      // below the boundary the hole holds no active element
      if (hole)
        for (int i = 0; i < below && i < 8 * env.cfg.vlenb(); i++) item.v0_data[i/8][i%8] = 0;
      if (hole && below > 0 && !active(item, below) && below < item.op.vl) item.v0_data[below/8][below%8] = 1;
      store_data(env, item);
      env.add(item);

      // read back what the store may have changed on the mapped page
      check = line_load(env, boundary, 256);
      env.add(item_of(check));
    end
  endfunction

  virtual function void final_check(dvl_env env);
    $display("masked_sparse: %0d beats with no strobe inside a transaction", env.addr.empty_beats);
    if (env.addr.empty_beats == 0) env.fail("masked_sparse: no transaction carried a beat with every strobe low");
  endfunction
endclass

// W beats and port d rows stall in mid-burst
class dvl_test_burst_stall extends dvl_test_store_base;
  virtual function void configure(dvl_env env);
    dvl_op_item item;
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 16);
    mild_backpressure(env);
    env.knobs.w_ready_pct = 35;
    env.knobs.lrdd_ready_pct = 30;
    env.knobs.lrdd_lat_max = 16;
    for (int n = 0; n < op_count; n++) begin
      item = random_unit(env, n % 3 != 2, 0);
      if (item.op.store && n % 6 == 0) begin
        item.op.umop = 5'b01000;
        item.op.nf = 3'((4 << env.rng.range(0, 1)) - 1);
        item.op.width = 3'b000;
        item.op.vm = 1;
        item.op.vstart = 0;
        item.op.rs1 = random_base(env, 8, 8 * env.cfg.vlenb());
      end else if (item.op.store && env.rng.chance(60)) begin
        item.op.vlmul = 3'd3;
        item.op.vsew = item.op.width == 3'b000 ? 3'd0 : item.op.width == 3'b101 ? 3'd1 :
            item.op.width == 3'b110 ? 3'd2 : 3'd3;
        item.op.vl = dvl_op_util::vlmax(item.op, env.cfg.vlen);
        item.op.vstart = 0;
        item.op.rs1 = random_base(env, dvl_op_util::width_eew(item.op.width), 8 * env.cfg.vlenb());
      end
      env.add(item);
    end
  endfunction

  virtual function void final_check(dvl_env env);
    $display("burst_stall: inside bursts, %0d cycles of a beat held by WREADY, %0d of a port d request held by its ready and %0d without a beat, longest burst %0d beats",
             env.w_stall_cycles, env.d_stall_cycles, env.w_gap_cycles, env.addr.longest_burst);
    if (env.w_stall_cycles == 0) env.fail("burst_stall: WREADY never held a beat inside a burst");
    if (env.d_stall_cycles == 0) env.fail("burst_stall: port d never held a request inside a burst");
    if (env.addr.longest_burst < 4) env.fail("burst_stall: no burst of four beats or more");
  endfunction
endclass

// the memory takes no AW until it has seen WVALID for that transaction, under generated store traffic
class dvl_test_aw_after_w extends dvl_test_random_mix;
  virtual function void configure(dvl_env env);
    dvl_uop op;
    dvl_op_item item;
    op_count = 200;
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 32);
    mild_backpressure(env);
    budget(env);
    env.knobs.aw_wait_w = 1;
    gen = new(env.cfg);
    gen.add_window(region_va, region_va + u64_t'(region_bytes));
    gen.segment_pct = 15;
    gen.index_max = 16 * 1024;
    for (int i = 0; i < op_count; i++) begin
      op = null;
      for (int attempt = 0; attempt < 20 && op == null; attempt++)
        op = gen.gen(dvl_op_kind_e'(env.rng.range(0, 7)), env.rng.chance(65));
      if (op == null) continue;
      item = item_of(op);
      take_sources(env, op, item);
      op.vd = -1;
      op.vs2 = -1;
      op.v0 = -1;
      env.add(item);
    end
  endfunction

  virtual function void final_check(dvl_env env);
    $display("aw_after_w: %0d of %0d write transactions had a W beat taken ahead of their AW", env.w_ahead_of_aw,
             env.writes_served);
    if (env.writes_served == 0) env.fail("aw_after_w: no write transaction");
    else if (env.w_ahead_of_aw * 4 < env.writes_served)
      env.fail("aw_after_w: fewer than a quarter of the write transactions sent a beat ahead of their AW");
  endfunction
endclass

// a store held uncommitted is flushed at a random time after its dispatch, while an older store drains,
// or a few cycles after it became the oldest store; the copy sent again must write exactly once
class dvl_test_store_flush extends dvl_test_store_base;
  int rounds;
  int oldest_rounds;

  function dvl_op_item element_store(dvl_env env, u64_t base, int serial);
    dvl_uop op;
    int eew;
    eew = 8 << env.rng.range(0, 3);
    if (serial % 2 == 0) begin
      op = strided_op(1, eew, 1, 0, base, longint'(64 + eew / 8 * env.rng.range(0, 4)));
    end else begin
      op = unit_op(1, eew, eew, 0, 0, 0, base);
      op.nf = 3'(env.rng.range(1, 3));
    end
    op.vl = env.rng.range(1, dvl_op_util::vlmax(op, env.cfg.vlen) < 32 ? dvl_op_util::vlmax(op, env.cfg.vlen) : 32);
    return item_of(op);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item older;
    dvl_op_item victim;
    u64_t window;
    u64_t base;
    int force_on[$];
    start(env);
    no_backpressure(env);
    env.knobs.b_lat_min = 40;
    env.knobs.b_lat_max = 120;
    for (int round = 0; round < op_count / 4; round++) begin
      window = new_window();
      map_range(env, window, window + 64'h7fff);
      older = item_of(fit(env, unit_op(1, 64, 64, 3, 8 * env.cfg.vlenb() / 8, 0,
                                       window + u64_t'(8 * env.rng.range(0, 480)))));
      store_data(env, older);
      env.add(older);

      base = window + 64'h4000 + u64_t'(8 * env.rng.range(0, 200));
      if (round % 3 == 2) victim = element_store(env, base, round);
      else begin
        victim = item_of(fit(env, unit_op(1, 32, 32, 3, env.rng.range(1, 8 * env.cfg.vlenb() / 4), 0, base)));
        force_on.delete();
        force_on.push_back(0);
        if (env.rng.chance(40)) random_mask(env, victim, 50, force_on);
      end
      store_data(env, victim);
      victim.flush_when_oldest = round % 2;
      victim.flush_after = victim.flush_when_oldest ? env.rng.range(1, 80) : env.rng.range(3, 300);
      oldest_rounds += round % 2;
      env.add(victim);
      env.add(item_of(line_load(env, base, 256)));
      rounds++;
    end
  endfunction

  virtual function void final_check(dvl_env env);
    $display("store_flush: %0d timed flushes, %0d of them with the store the oldest store in flight",
             env.timed_flushes, env.timed_flushes_oldest);
    if (env.timed_flushes != rounds)
      env.fail($sformatf("store_flush: %0d timed flushes for %0d rounds", env.timed_flushes, rounds));
    if (env.timed_flushes_oldest < oldest_rounds)
      env.fail($sformatf("store_flush: %0d flushes met the store as the oldest store, %0d planned so",
                         env.timed_flushes_oldest, oldest_rounds));
  endfunction
endclass

// lmul = 8 stores flushed four times each while they are the oldest store, with every lane read
// answered 200 to 220 cycles late, so the rows of several squashed copies are still due when the
// next copy asks for its own
class dvl_test_rows_flush extends dvl_test_store_base;
  int planned;

  virtual function void configure(dvl_env env);
    dvl_op_item victim;
    u64_t window;
    u64_t base;
    start(env);
    no_backpressure(env);
    env.knobs.lane_lat_min = 200;
    env.knobs.lane_lat_max = 220;
    for (int round = 0; round < op_count; round++) begin
      window = new_window();
      map_range(env, window, window + 64'h7fff);
      base = window + u64_t'(4 * env.rng.range(0, 200));
      victim = item_of(fit(env, unit_op(1, 32, 32, 3, env.rng.range(8, 8 * env.cfg.vlenb() / 4), 0, base)));
      store_data(env, victim);
      victim.flush_when_oldest = 1;
      victim.flush_after = env.rng.range(20, 60);
      victim.flush_repeat = 3;
      planned += 4;
      env.add(victim);
      env.add(item_of(line_load(env, base, 256)));
    end
  endfunction

  virtual function void final_check(dvl_env env);
    $display("rows_flush: %0d timed flushes, %0d with the store the oldest store in flight", env.timed_flushes,
             env.timed_flushes_oldest);
    if (env.timed_flushes_oldest < planned)
      env.fail($sformatf("rows_flush: %0d flushes met the store as the oldest store, %0d planned",
                         env.timed_flushes_oldest, planned));
  endfunction
endclass

// reset while a write burst is part-way through its beats, then an op offered in the first cycle after it
class dvl_test_reset_burst extends dvl_test_store_base;
  function dvl_op_item big_store(dvl_env env);
    dvl_op_item item;
    item = random_unit(env, 1, 0);
    item.op.vlmul = 3'd3;
    item.op.vsew = item.op.width == 3'b000 ? 3'd0 : item.op.width == 3'b101 ? 3'd1 :
        item.op.width == 3'b110 ? 3'd2 : 3'd3;
    item.op.vl = dvl_op_util::vlmax(item.op, env.cfg.vlen);
    item.op.vstart = 0;
    item.op.rs1 = random_base(env, dvl_op_util::width_eew(item.op.width), 8 * env.cfg.vlenb());
    return item;
  endfunction

  virtual function void configure(dvl_env env);
    apply_plusargs();
    use_paged(env, 4'd8, 64'h0000_0012_3400_0000, 64);
    mild_backpressure(env);
    env.knobs.w_ready_pct = 50;
    env.knobs.reset_mid = 1;
    env.knobs.reset_mid_burst = 1;
    env.knobs.reset_min_cycle = 300;
    for (int n = 0; n < op_count; n++) env.add(n % 2 ? random_unit(env, 0, 1) : big_store(env));
  endfunction

  virtual function void after_reset(dvl_env env);
    for (int n = 0; n < op_count / 2; n++) env.add(n % 2 ? random_unit(env, 0, 1) : big_store(env));
  endfunction

  virtual function void final_check(dvl_env env);
    if (env.resets != 1) env.fail("reset_burst: the reset inside a write burst never happened");
    if (!env.first_cycle_offer) env.fail("reset_burst: no op was offered in the first cycle after reset");
  endfunction
endclass

// an error response on a store transaction while the next one of the same store is prepared; the next
// one sends no beat, and a younger store follows
class dvl_test_error_next extends dvl_test_store_base;
  int rounds;

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    u64_t window;
    u64_t beat_pa;
    u64_t hit;
    int eb;
    int eew;
    int k;
    int skip;
    start(env);
    no_backpressure(env);
    env.knobs.b_lat_min = 80;
    env.knobs.b_lat_max = 140;
    for (int round = 0; round < op_count / 3; round++) begin
      window = new_window();
      map_range(env, window, window + 64'hffff);
      eew = 8 << env.rng.range(0, 3);
      eb = eew / 8;
      case (round % 3)
        // a contiguous store across a page boundary, the error in the burst below it
        0: begin
          item = item_of(unit_op(1, eew, eew, 3, 0, 0, 0));
          item.op.vl = dvl_op_util::vlmax(item.op, env.cfg.vlen);
          item.op.rs1 = window + 64'h8000 - u64_t'(eb * env.rng.range(1, item.op.vl - 1));
          k = 0;
          hit = item.op.rs1 + u64_t'(eb * env.rng.range(0, int'((window + 64'h8000 - item.op.rs1) / u64_t'(eb)) - 1));
        end
        // a strided store of one element a line, the error on element k's line
        1: begin
          item = item_of(strided_op(1, eew, 1, 0, window + 64'h4000 + u64_t'(eb * env.rng.range(0, 7)), 64));
          item.op.vl = env.rng.range(3, dvl_op_util::vlmax(item.op, env.cfg.vlen) < 12 ? dvl_op_util::vlmax(item.op, env.cfg.vlen) : 12);
          k = env.rng.range(0, item.op.vl - 2);
          hit = item.op.rs1 + u64_t'(64 * k);
        end
        // a unit-stride segment store, the error on the line of a segment that starts a line
        default: begin
          item = item_of(unit_op(1, eew, eew, 0, 0, 0, 0));
          item.op.nf = 3'(env.rng.range(1, 3));
          item.op.vl = dvl_op_util::vlmax(item.op, env.cfg.vlen);
          skip = 64 / ((int'(item.op.nf) + 1) * eb);
          if (skip < 1 || 64 % ((int'(item.op.nf) + 1) * eb) != 0 || item.op.vl <= 2 * skip) begin
            item.op.nf = 3'd1;
            skip = 64 / (2 * eb);
          end
          if (item.op.vl <= 2 * skip) item.op.vl = dvl_op_util::vlmax(item.op, env.cfg.vlen);
          k = item.op.vl > 2 * skip ? skip : 0;
          item.op.rs1 = window + 64'h4000;
          hit = item.op.rs1 + u64_t'(k * (int'(item.op.nf) + 1) * eb);
        end
      endcase
      store_data(env, item);
      set_error(env, hit, round % 2 == 0, beat_pa);
      env.add(item);
      plan_fault(item.op, k);

      // a younger store and load, squashed by the trap and sent again
      env.add(item_of(fit(env, unit_op(1, 64, 64, 1, 24, 0, window + 64'hc000 + u64_t'(8 * env.rng.range(0, 40))))));
      env.add(item_of(line_load(env, window + 64'hc000, 256)));
      add_resume(env, item, k, beat_pa);
      rounds++;
    end
  endfunction

  virtual function void final_check(dvl_env env);
    check_exact(env);
    if (error_responses(env) != rounds)
      env.fail($sformatf("error_next: %0d error responses for %0d rounds, one each expected", error_responses(env),
                         rounds));
  endfunction
endclass

// whole-register stores and loads at vl = 0 and with vstart above vl, and whole-register stores that
// trap at an element above vl and resume from there
class dvl_test_whole_vl0 extends dvl_test_store_base;
  function dvl_op_item whole(dvl_env env, bit store, int regs, u64_t base);
    dvl_uop op;
    op = unit_op(store, 8, 8, 0, 0, 0, base);
    op.umop = 5'b01000;
    op.nf = 3'(regs - 1);
    if (!store) op.width = dvl_op_util::eew_width(8 << env.rng.range(0, 3));
    op.vsew = 3'(env.rng.range(0, 3));
    op.vlmul = 3'(env.rng.range(0, 3));
    return item_of(op);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_op_item load;
    dvl_fix_fault fix;
    dvl_op_item step;
    u64_t window;
    u64_t fault_va;
    u64_t beat_pa;
    int regs;
    int evl;
    int k;
    start(env);
    for (int round = 0; round < 24; round++) begin
      regs = 1 << (round % 4);
      window = new_window();
      fault_va = window + 64'h8000;
      case ((round / 4) % 3)
        // vl = 0 stores and loads the whole group
        0: begin
          map_range(env, window, window + 64'hffff);
          item = whole(env, 1, regs, window + 64'h7000 + u64_t'(env.rng.range(0, 2047)));
          item.op.vl = 0;
          store_data(env, item);
          env.add(item);
          load = whole(env, 0, regs, item.op.rs1 & ~u64_t'(63));
          load.op.vl = 0;
          env.add(load);
        end
        // vstart above vl starts at vstart and runs to evl
        1: begin
          map_range(env, window, window + 64'hffff);
          item = whole(env, 1, regs, window + 64'h7000 + u64_t'(env.rng.range(0, 2047)));
          evl = regs * env.cfg.vlenb();
          item.op.vl = env.rng.range(0, 3);
          item.op.vstart = env.rng.range(item.op.vl + 1, evl - 1);
          store_data(env, item);
          env.add(item);
          env.add(item_of(line_load(env, item.op.rs1 & ~u64_t'(63), 256)));
        end
        // a trap at k above vl, at the start of a page that faults or returns an error, then vstart = k
        default: begin
          item = whole(env, 1, regs, 0);
          evl = regs * env.cfg.vlenb();
          item.op.vl = env.rng.range(0, 3);
          k = env.rng.range(4, evl - 1);
          item.op.rs1 = fault_va - u64_t'(k);
          if (env.rng.chance(40)) item.op.vstart = env.rng.range(item.op.vl + 1, k);
          store_data(env, item);
          map_range(env, window, fault_va - 1);
          fix = new();
          fix.pt = pt;
          fix.va = fault_va;
          if (round % 2 == 0) begin
            pt.map(fault_va, next_pa, 0, FLAGS_NO_A);
            fix.pa = next_pa;
            next_pa += 64'h1000;
            fix.remap = 1;
          end else begin
            void'(map_page(env, fault_va));
            set_error(env, fault_va + u64_t'(env.rng.range(0, evl - k - 1)), round % 4 == 1, beat_pa);
            fix.clear_error = 1;
            fix.error_pa = beat_pa;
          end
          map_range(env, fault_va + 64'h1000, fault_va + 64'h1fff);
          env.add(item);
          plan_fault(item.op, k);
          step = new();
          step.kind = ITEM_ACTION;
          step.action = fix;
          env.add(step);
          add_sfence(env, 1, fault_va, 0, 0);
          step = item.clone();
          step.op = dvl_op_util::clone(item.op);
          step.op.vstart = k;
          env.add(step);
          env.add(item_of(line_load(env, fault_va, 256)));
        end
      endcase
    end
  endfunction

  virtual function void final_check(dvl_env env);
    check_exact(env);
  endfunction
endclass

// a store and younger loads of the same physical line through a 4 KB page, a 2 MB and a 1 GB alias, in
// every direction; every other round the line is first read by an older load whose read is held in
// memory and which is then flushed, so the younger load must not join that read
class dvl_alias_round extends dvl_action;
  u64_t lines[$];
  int round;
  int held;
  int released;

  virtual function void apply(dvl_env env);
    if (round > 0 && env.knobs.stall_line_en) begin
      if (env.stall_hit) held++;
      if (env.stall_released_by_write) released++;
    end
    env.knobs.stall_line_en = 0;
    if (lines.size() > 0 && lines[0] != 0) begin
      env.knobs.stall_line_en = 1;
      env.knobs.stall_line = lines[0];
      env.knobs.stall_from_beat = 0;
    end
    if (lines.size() > 0) void'(lines.pop_front());
    env.stall_hit = 0;
    env.stall_release = 0;
    env.stall_released_by_write = 0;
    env.stall_timed_out = 0;
    env.stall_release_cycle = -1;
    round++;
  endfunction
endclass

class dvl_test_alias_super extends dvl_test_store_base;
  localparam u64_t GIGA_VA = 64'h0000_0010_0000_0000;
  localparam u64_t MEGA_VA = 64'h0000_0012_0000_0000;
  localparam u64_t PAGE_VA = 64'h0000_0014_0000_0000;
  localparam u64_t GIGA_PA = 64'h4000_0000;

  u64_t alias_va[3];
  u64_t alias_pa[3];
  int stall_rounds;
  dvl_alias_round between;

  function u64_t va_of(int alias_index, u64_t pa);
    return alias_va[alias_index] + (pa - alias_pa[alias_index]);
  endfunction

  function void add_between(dvl_env env);
    dvl_op_item item;
    item = new();
    item.kind = ITEM_ACTION;
    item.action = between;
    env.add(item);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_uop store;
    u64_t line;
    int through;
    int eew;
    int lead;
    start(env);
    env.knobs.commit_pct = 30;
    env.knobs.b_lat_min = 20;
    env.knobs.b_lat_max = 60;
    env.knobs.rd_lat_min = 8;
    env.knobs.rd_lat_max = 20;
    env.knobs.stall_max_cycles = 1500;
    between = new();

    // one 1 GB leaf, one 2 MB leaf inside it and four 4 KB leaves inside that
    alias_pa[2] = GIGA_PA;
    alias_pa[1] = GIGA_PA + (u64_t'(env.rng.range(1, 500)) << 21);
    alias_pa[0] = alias_pa[1] + (u64_t'(env.rng.range(0, 500)) << 12);
    alias_va[2] = GIGA_VA;
    alias_va[1] = MEGA_VA + (u64_t'(env.rng.range(0, 500)) << 21);
    alias_va[0] = PAGE_VA + (u64_t'(env.rng.range(0, 500)) << 12);
    pt.map(alias_va[2], alias_pa[2], 2, FLAGS_RW);
    pt.map(alias_va[1], alias_pa[1], 1, FLAGS_RW);
    for (int page = 0; page < 4; page++)
      pt.map(alias_va[0] + (u64_t'(page) << 12), alias_pa[0] + (u64_t'(page) << 12), 0, FLAGS_RW);
    env.fill_random(alias_pa[0], 4 * 4096);

    for (int round = 0; round < 12; round++) begin
      through = round % 3;
      line = alias_pa[0] + 64'h1000 + u64_t'(64 * env.rng.range(0, 127));
      between.lines.push_back(round % 2 ? line : 0);
      add_between(env);

      // the held read of an older load, flushed once the memory holds it
      if (round % 2) begin
        item = item_of(line_load(env, va_of((through + 1) % 3, line), 64));
        item.flush_on_stall = 1;
        env.add(item);
        stall_rounds++;
      end

      // the store covers the line in the middle of its burst
      eew = 8 << env.rng.range(0, 3);
      store = fit(env, unit_op(1, eew, eew, 3, 8 * env.cfg.vlenb() / (eew / 8), 0, 0));
      lead = env.rng.range(1, store.vl * (eew / 8) / 2 / 64 + 1) * 64 - (eew / 8) * env.rng.range(0, 3);
      if (lead < 0) lead = 0;
      store.rs1 = va_of(through, line) - u64_t'(lead);
      item = item_of(store);
      store_data(env, item);
      env.add(item);
      env.add(item_of(line_load(env, va_of((through + 1) % 3, line), 64)));
      env.add(item_of(line_load(env, va_of((through + 2) % 3, line), 64)));
    end
    add_between(env);
  endfunction

  virtual function void final_check(dvl_env env);
    $display("alias_super: %0d of %0d held reads, %0d released by the store's write", between.held, stall_rounds,
             between.released);
    if (between.held != stall_rounds) env.fail("alias_super: a read of the aliased line was not held");
    if (between.released * 2 < stall_rounds)
      env.fail("alias_super: fewer than half of the held reads were released by the store's write");
  endfunction
endclass

// non-idempotent segment loads and stores with an error on a middle field of a middle segment, then
// resumed at that segment: the fields below the error are accessed again
class dvl_test_ni_seg_error extends dvl_test_fault_base;
  u64_t base_of[$];
  int segment_of[$];
  u64_t field_pa[$];
  int field_bytes[$];
  int error_field[$];
  int field_count[$];
  int rounds;

  function u64_t map_device(u64_t va, int pages);
    u64_t pa;
    pa = ni_pa + (u64_t'(ni_pages) << 12);
    for (int n = 0; n < pages; n++) pt.map(va + (u64_t'(n) << 12), ni_page(), 0, FLAGS_RW);
    return pa;
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_op_item again;
    dvl_clear_error clear;
    dvl_op_item step;
    dvl_uop op;
    u64_t window;
    u64_t device_pa;
    u64_t target;
    u64_t indices[$];
    u64_t value;
    longint stride;
    int pb;
    int eb;
    int nf;
    int segment;
    int field;
    int index_eb;
    int form;
    apply_plusargs();
    setup(env);
    dvl_attr_steps::region(env, 1, ni_pa, 22, 1, 0, 0, 1);
    mild_backpressure(env);
    env.knobs.commit_pct = 50;
    pb = env.cfg.beat_bytes();
    for (int round = 0; round < 18; round++) begin
      form = round % 3;
      nf = 3 + (round / 3) % 6;
      eb = 1 << env.rng.range(0, nf > 4 ? 2 : 3);
      op = unit_op(round % 2 == 0, 8 * eb, 8 * eb, 0, 0, 0, 0);
      op.nf = 3'(nf - 1);
      op.vl = env.rng.range(3, 6);
      if (op.vl > dvl_op_util::vlmax(op, env.cfg.vlen)) op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
      segment = env.rng.range(1, op.vl - 2);
      field = env.rng.range(1, nf - 2);
      window = next_va;
      next_va += 64'h4000;
      device_pa = map_device(window, 2);

      // field f of the chosen segment starts a beat, and no earlier field shares that beat
      target = window + 64'h800;
      stride = longint'((nf * eb + pb - 1) / pb * pb + pb);
      case (form)
        0: op.rs1 = target - u64_t'((segment * nf + field) * eb);
        1: begin
          op.mop = 2'b10;
          op.rs2 = u64_t'(stride);
          op.rs1 = target - u64_t'(longint'(segment) * stride + longint'(field * eb));
        end
        default: begin
          op.mop = env.rng.chance(50) ? 2'b01 : 2'b11;
          op.width = 3'b101;
          op.rs1 = window;
        end
      endcase
      item = item_of(op);
      if (form == 2) begin
        index_eb = 2;
        indices.delete();
        for (int s = 0; s < dvl_op_util::index_regs(op) * env.cfg.vlenb() / index_eb; s++) begin
          if (s == segment) value = target - window - u64_t'(field * eb);
          else value = u64_t'(s < segment ? 128 * s : 128 * s + 64'h1000);
          indices.push_back(value & 64'hffff);
        end
        item.vs2_data.delete();
        foreach (indices[n]) begin
          item.vs2_data.push_back(indices[n][7:0]);
          item.vs2_data.push_back(indices[n][15:8]);
        end
      end
      if (op.store) begin
        item.vs3_data.delete();
        repeat (dvl_op_util::data_regs(op) * env.cfg.vlenb()) item.vs3_data.push_back(env.rng.byte8());
      end
      env.errs.resp[device_pa + (target - window)] = round % 4 < 2 ? 2'b10 : 2'b11;
      env.add(item);
      plan_round(op, segment, device_pa + (target - window) - u64_t'(field * eb), field, nf, eb);

      clear = new();
      clear.beat_pa = device_pa + (target - window);
      step = new();
      step.kind = ITEM_ACTION;
      step.action = clear;
      env.add(step);
      again = item.clone();
      again.op = dvl_op_util::clone(op);
      again.op.vstart = segment;
      env.add(again);
      rounds++;
    end
  endfunction

  function void plan_round(dvl_uop op, int segment, u64_t first_pa, int field, int nf, int eb);
    base_of.push_back(op.rs1);
    segment_of.push_back(segment);
    field_pa.push_back(first_pa);
    error_field.push_back(field);
    field_count.push_back(nf);
    field_bytes.push_back(eb);
  endfunction

  // the model traps at the segment, and the device saw fields up to the error twice and the rest once
  virtual function void final_check(dvl_env env);
    int seen[$];
    int index;
    int count;
    int want;
    foreach (base_of[n]) seen.push_back(0);
    foreach (env.sb.faulted[f]) begin
      index = -1;
      foreach (base_of[n]) if (index < 0 && env.sb.faulted[f].op.rs1 == base_of[n]) index = n;
      if (index < 0) begin
        env.fail($sformatf("ni_seg_error: an op not planned to fault retired with a fault: %s",
                           env.sb.faulted[f].op.sprint()));
        continue;
      end
      seen[index]++;
      if (env.sb.faulted[f].expected.vstart != segment_of[index])
        env.fail($sformatf("ni_seg_error: the model traps round %0d at segment %0d, planned at %0d", index,
                           env.sb.faulted[f].expected.vstart, segment_of[index]));
    end
    foreach (base_of[n]) begin
      if (seen[n] != 1) env.fail($sformatf("ni_seg_error: round %0d retired %0d times with a fault", n, seen[n]));
      for (int f = 0; f < field_count[n]; f++) begin
        want = f <= error_field[n] ? 2 : 1;
        count = env.ni.count_at.exists(field_pa[n] + u64_t'(f * field_bytes[n])) ?
            env.ni.count_at[field_pa[n]+u64_t'(f*field_bytes[n])] : 0;
        if (count != want)
          env.fail($sformatf("ni_seg_error: round %0d field %0d of segment %0d accessed %0d times, %0d expected",
                             n, f, segment_of[n], count, want));
      end
    end
    $display("ni_seg_error: %0d rounds, %0d device accesses", rounds, env.ni.accesses);
  endfunction
endclass

// a younger load of a line inside a store burst that is still in flight
class dvl_test_burst_load extends dvl_test_store_base;
  u64_t store_base[$];
  u64_t load_base[$];

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_uop store;
    u64_t window;
    u64_t line;
    int eew;
    int bytes;
    start(env);
    no_backpressure(env);
    env.knobs.w_ready_pct = 60;
    env.knobs.b_lat_min = 60;
    env.knobs.b_lat_max = 100;
    for (int round = 0; round < op_count / 2; round++) begin
      window = new_window();
      map_range(env, window, window + 64'h3fff);
      eew = 8 << env.rng.range(0, 3);
      store = unit_op(1, eew, eew, 3, 0, 0, 0);
      store.vl = dvl_op_util::vlmax(store, env.cfg.vlen);
      bytes = store.vl * eew / 8;
      store.rs1 = window + 64'h1000 + u64_t'(eew / 8 * env.rng.range(0, 4096 / (eew / 8) - 1));
      if (store.rs1 + u64_t'(bytes) > window + 64'h3000) store.rs1 = window + 64'h1000 + u64_t'(eew / 8);
      item = item_of(store);
      store_data(env, item);
      env.add(item);
      line = (store.rs1 + u64_t'(bytes / 2)) & ~u64_t'(63);
      env.add(item_of(line_load(env, line, 64)));
      store_base.push_back(store.rs1);
      load_base.push_back(line);
    end
  endfunction

  // a load accepted before its store completed met the burst in flight
  virtual function void final_check(dvl_env env);
    longint store_done;
    longint load_taken;
    int met;
    met = 0;
    foreach (store_base[n]) begin
      store_done = -1;
      load_taken = -1;
      foreach (env.cpl_ops[c]) if (env.cpl_ops[c].store && env.cpl_ops[c].rs1 == store_base[n]) store_done = env.cpl_cycles[c];
      foreach (env.dispatch_ops[d])
      if (!env.dispatch_ops[d].store && env.dispatch_ops[d].rs1 == load_base[n] && load_taken < 0)
        load_taken = env.dispatch_cycles[d];
      if (store_done >= 0 && load_taken >= 0 && load_taken < store_done) met++;
    end
    $display("burst_load: %0d of %0d loads were accepted while their store was in flight", met, store_base.size());
    if (met * 2 < store_base.size()) env.fail("burst_load: fewer than half of the loads met their store in flight");
  endfunction
endclass

// ordered scatters of lmul 8 whose write meets slverr between a quarter and half of the way in, each
// followed by two short loads and a scatter that runs clean, at a fixed memory latency
class dvl_test_scatter_error extends dvl_test_store_base;
  int rounds = 2;

  // vl 512 cut to vlmax, and with fail set an element k from a quarter to half of vl alone on its line
  // among the elements up to k
  function dvl_op_item scatter(dvl_env env, u64_t window, bit fail, output int k, output u64_t hit);
    dvl_op_item item;
    dvl_uop op;
    u64_t indices[$];
    u64_t line;
    op = indexed_op(1, 1, 16, 16, 512, window);
    op.vlmul = 3'd3;
    op = fit(env, op);
    for (int n = 0; n < op.vl; n++) indices.push_back(u64_t'(2 * env.rng.range(0, 32767)));
    k = -1;
    hit = 0;
    if (fail) begin
      k = env.rng.range(op.vl / 4, op.vl / 2);
      line = indices[k] >> 6;
      for (int n = 0; n < k; n++)
        while ((indices[n] >> 6) == line) indices[n] = u64_t'(2 * env.rng.range(0, 32767));
      hit = window + indices[k];
    end
    item = item_of(op);
    index_data(env, item, 16, indices);
    store_data(env, item);
    return item;
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    u64_t window;
    u64_t clean;
    u64_t hit;
    u64_t beat_pa;
    int k;
    start(env);
    no_backpressure(env);
    env.knobs.fixed_latency = 20;
    for (int round = 0; round < rounds; round++) begin
      window = new_window();
      clean = new_window();
      map_range(env, window, window + 64'hffff);
      map_range(env, clean, clean + 64'hffff);
      item = scatter(env, window, 1, k, hit);
      set_error(env, hit, 1, beat_pa);
      env.add(item);
      plan_fault(item.op, k);
      env.add(item_of(unit_op(0, 8, 8, 0, env.rng.range(8, 16), 0, clean + u64_t'(env.rng.range(0, 255)))));
      env.add(item_of(unit_op(0, 32, 32, 0, env.rng.range(2, 4), 0, clean + u64_t'(4 * env.rng.range(64, 127)))));
      env.add(scatter(env, clean, 0, k, hit));
    end
  endfunction

  virtual function void final_check(dvl_env env);
    check_exact(env);
    foreach (env.sb.faulted[f])
      if (env.sb.faulted[f].expected.cause != 5'd7)
        env.fail($sformatf("scatter_error: the model traps with cause %0d, 7 planned: %s",
                           env.sb.faulted[f].expected.cause, env.sb.faulted[f].op.sprint()));
    if (env.b_slverr != rounds)
      env.fail($sformatf("scatter_error: %0d slverr responses for %0d rounds, one each expected", env.b_slverr,
                         rounds));
  endfunction
endclass

// an ordered indexed store of sew 16 and lmul 8 whose write of element k, a quarter to half of the way
// in, answers SLVERR, followed by two small loads and another indexed store, with 20-cycle memory. No
// lane port may request a row of the trapped store's registers from its completion on. With the lanes
// always ready, the next indexed store must also read its first index row within STOP_SLACK cycles of
// the time the same store takes on an idle unit. With +LANE_READY below 100 the lanes stall both ports
// instead, and some request of a trapped store must still wait for ready after its error response
class dvl_test_error_rows extends dvl_test_store_base;
  // dead index rows of the trapped store still buffered or due, which the next store waits behind
  localparam int STOP_SLACK = 12;

  int rounds = 2;
  int lane_ready = 100;
  int latency = 20;
  u64_t control_base[$];
  u64_t trap_base[$];
  u64_t next_base[$];
  int trap_k[$];

  // indices even and below 12 KB; with k >= 0 element k alone touches its line and the two beside it
  function dvl_op_item index_store(dvl_env env, u64_t window, int vl, int k, output u64_t hit);
    dvl_op_item item;
    u64_t indices[$];
    int error_line;
    int offset;
    item = item_of(indexed_op(1, 1, 16, 16, vl, window));
    item.op.vlmul = 3'd3;
    error_line = env.rng.range(1, 12 * 1024 / 64 - 2);
    hit = 0;
    for (int n = 0; n < vl; n++) begin
      if (n == k) begin
        offset = 64 * error_line + 2 * env.rng.range(0, 31);
        hit = window + u64_t'(offset);
      end else begin
        do offset = 2 * env.rng.range(0, 6 * 1024 - 1);
        while (k >= 0 && offset / 64 >= error_line - 1 && offset / 64 <= error_line + 1);
      end
      indices.push_back(u64_t'(offset));
    end
    index_data(env, item, 16, indices);
    store_data(env, item);
    return item;
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_uop probe;
    u64_t window;
    u64_t hit;
    u64_t beat_pa;
    int vlmax;
    int k;
    int value;
    start(env);
    if ($value$plusargs("LANE_READY=%d", value)) lane_ready = value;
    if ($value$plusargs("LATENCY=%d", value)) latency = value;
    if ($value$plusargs("ROUNDS=%d", value)) rounds = value;
    no_backpressure(env);
    env.knobs.fixed_latency = latency;
    env.knobs.lane_rd_ready_pct = lane_ready;
    env.knobs.lane_lat_max = lane_ready == 100 ? 1 : 8;
    env.log_lane_reads = 1;
    probe = indexed_op(1, 1, 16, 16, 0, 0);
    probe.vlmul = 3'd3;
    vlmax = dvl_op_util::vlmax(probe, env.cfg.vlen);
    for (int round = 0; round < rounds; round++) begin
      // the same shape as the next store, sent to an idle unit
      add_drain(env);
      window = new_window();
      map_range(env, window, window + 64'h3fff);
      env.add(index_store(env, window, vlmax / 4, -1, hit));
      control_base.push_back(window);

      window = new_window();
      map_range(env, window, window + 64'h3fff);
      k = env.rng.range(vlmax / 4, vlmax / 2 - 1);
      item = index_store(env, window, vlmax, k, hit);
      set_error(env, hit, 1, beat_pa);
      env.add(item);
      plan_fault(item.op, k);
      trap_base.push_back(window);
      trap_k.push_back(k);

      window = new_window();
      map_range(env, window, window + 64'h3fff);
      env.add(item_of(unit_op(0, 8, 8, 0, 16, 0, window + 64'h100)));
      env.add(item_of(unit_op(0, 8, 8, 0, 16, 0, window + 64'h240)));
      env.add(index_store(env, window, vlmax / 4, -1, hit));
      next_base.push_back(window);
    end
  endfunction

  function bit source_of(dvl_uop op, int preg);
    if (op.store && preg >= op.vd && preg < op.vd + dvl_op_util::data_regs(op)) return 1;
    if (dvl_op_util::indexed(op) && preg >= op.vs2 && preg < op.vs2 + dvl_op_util::index_regs(op)) return 1;
    return !op.vm && preg == op.v0;
  endfunction

  // the last completion of the store at base, whose op carries the registers it was given
  function int completion_of(dvl_env env, u64_t base);
    int found;
    found = -1;
    foreach (env.cpl_ops[c]) if (env.cpl_ops[c].store && env.cpl_ops[c].rs1 == base) found = c;
    return found;
  endfunction

  function longint dispatch_of(dvl_env env, dvl_uop op);
    foreach (env.dispatch_ops[d]) if (env.dispatch_ops[d] == op) return env.dispatch_cycles[d];
    return -1;
  endfunction

  // the first request of index row 0 of an indexed store from its acceptance on, which no read of its
  // other rows comes ahead of when it starts at element 0
  function longint first_index_cycle(dvl_env env, dvl_uop op, longint accepted);
    foreach (env.lane_read_cycle[n])
    if (!env.lane_read_port[n] && env.lane_read_preg[n] == op.vs2 && env.lane_read_row[n] == 0 &&
        env.lane_read_cycle[n] >= accepted)
      return env.lane_read_cycle[n];
    return -1;
  endfunction

  // the issue logic may give the registers to an op accepted after the completion, and a request
  // belongs to that op once the op has started reading. Every later op with sources is an indexed
  // store, and started_at holds the cycle of each accepted op's first index request
  longint started_at[$];

  function bit owned_later(dvl_env env, int preg, longint after, longint upto);
    foreach (env.dispatch_ops[d])
    if (env.dispatch_cycles[d] > after && source_of(env.dispatch_ops[d], preg)) begin
      if (!dvl_op_util::indexed(env.dispatch_ops[d])) return 1;
      if (started_at[d] >= 0 && started_at[d] <= upto) return 1;
    end
    return 0;
  endfunction

  // cycles from the store's acceptance to its first port a request of index row 0
  function longint first_index_read(dvl_env env, u64_t base, output longint accepted);
    int c;
    dvl_uop op;
    longint first;
    accepted = -1;
    c = completion_of(env, base);
    if (c < 0) return -1;
    op = env.cpl_ops[c];
    accepted = dispatch_of(env, op);
    first = first_index_cycle(env, op, accepted);
    return first < 0 ? -1 : first - accepted;
  endfunction

  virtual function void final_check(dvl_env env);
    dvl_uop op;
    longint done;
    longint accepted;
    longint next_accepted;
    longint alone;
    longint after_trap;
    bit index_seen[int];
    int index;
    int rows_per_reg;
    int late;
    longint error_at;
    int waiting[2];
    int held[2];
    int c;
    check_exact(env);
    held = '{0, 0};
    started_at.delete();
    foreach (env.dispatch_ops[d])
      started_at.push_back(dvl_op_util::indexed(env.dispatch_ops[d]) ?
                           first_index_cycle(env, env.dispatch_ops[d], env.dispatch_cycles[d]) : -1);
    rows_per_reg = env.cfg.vlenb() / env.cfg.row_bytes();
    foreach (trap_base[r]) begin
      c = completion_of(env, trap_base[r]);
      if (c < 0) begin
        env.fail($sformatf("error_rows: round %0d, the trapped store never completed", r));
        continue;
      end
      op = env.cpl_ops[c];
      done = env.cpl_cycles[c];
      if (env.cpl_log[c].status != `DVL_CPL_TRAP || env.cpl_log[c].cause != `DVL_CAUSE_ST_ACCESS)
        env.fail($sformatf("error_rows: round %0d, the store completed with %s, a store access trap expected", r,
                           env.cpl_log[c].sprint()));

      // index rows of pass 2, which starts again from row 0, requested before the completion, requests
      // waiting for ready between the error response and the completion, and any request of the store's
      // rows from the completion on
      error_at = -1;
      foreach (env.b_error_cycles[e]) if (env.b_error_cycles[e] <= done) error_at = env.b_error_cycles[e];
      if (error_at < 0) env.fail($sformatf("error_rows: round %0d, no error response came before the trap", r));
      index_seen.delete();
      late = 0;
      waiting = '{0, 0};
      foreach (env.lane_read_cycle[n]) begin
        if (!source_of(op, env.lane_read_preg[n])) continue;
        if (env.lane_read_cycle[n] >= error_at && env.lane_read_cycle[n] < done && !env.lane_read_taken[n])
          waiting[env.lane_read_port[n]]++;
        if (env.lane_read_cycle[n] < done) begin
          index = env.lane_read_preg[n] - op.vs2;
          if (env.lane_read_port[n] || index < 0 || index >= dvl_op_util::index_regs(op)) continue;
          if (index == 0 && env.lane_read_row[n] == 0) index_seen.delete();
          index_seen[index*rows_per_reg+env.lane_read_row[n]] = 1;
          continue;
        end
        if (owned_later(env, env.lane_read_preg[n], done, env.lane_read_cycle[n])) continue;
        late++;
        if (late <= 5)
          env.fail($sformatf("error_rows: round %0d, port %s requests p%0d row %0d in cycle %0d, %0d cycles after the trapped store completed: %s",
                             r, env.lane_read_port[n] ? "d" : "a", env.lane_read_preg[n], env.lane_read_row[n],
                             env.lane_read_cycle[n], env.lane_read_cycle[n] - done, op.sprint()));
      end
      if (late > 5) env.fail($sformatf("error_rows: round %0d, %0d cycles with such a request in all", r, late));

      // the trap must come while index rows of pass 2 are still unread, or the round shows nothing
      if (index_seen.size() >= dvl_op_util::index_regs(op) * rows_per_reg)
        env.fail($sformatf("error_rows: round %0d, pass 2 read every index row before the trap at element %0d", r,
                           trap_k[r]));

      alone = first_index_read(env, control_base[r], accepted);
      after_trap = first_index_read(env, next_base[r], next_accepted);
      if (waiting[0] > 0) held[0]++;
      if (waiting[1] > 0) held[1]++;
      $display("error_rows: round %0d, trap at element %0d in cycle %0d with %0d of %0d index rows read, %0d and %0d cycles of a port a and d request waiting for ready since the error response, %0d with a request from it on; first index row read %0d cycles after acceptance on an idle unit, %0d cycles after acceptance %0d cycles past the trap",
               r, trap_k[r], done, index_seen.size(), dvl_op_util::index_regs(op) * rows_per_reg, waiting[0], waiting[1], late,
               alone, after_trap, next_accepted - done);
      if (alone < 0 || after_trap < 0) begin
        env.fail($sformatf("error_rows: round %0d, no first index row read of the %s store", r,
                           alone < 0 ? "idle-unit" : "next"));
        continue;
      end
      if (next_accepted < done)
        env.fail($sformatf("error_rows: round %0d, the next store ran without being sent again after the trap", r));
      if (lane_ready == 100 && after_trap > alone + STOP_SLACK)
        env.fail($sformatf("error_rows: round %0d, the next store read its first index row %0d cycles after acceptance, %0d on an idle unit",
                           r, after_trap, alone));
    end
    $display("error_rows: %0d trapped stores had a port a and %0d a port d request waiting for ready after the error response",
             held[0], held[1]);
    if (lane_ready < 100 && held[0] + held[1] == 0)
      env.fail("error_rows: no trapped store had a row request waiting for ready after its error response");
  endfunction
endclass

// lane port d, write channel and write response timing of one round
class dvl_intake_profile extends dvl_action;
  int lane_ready;
  int lane_latency;
  int aw_ready;
  int w_ready;
  int b_valid;
  int b_lat_min;
  int b_lat_max;

  virtual function void apply(dvl_env env);
    env.knobs.lrdd_ready_pct = lane_ready;
    env.knobs.lrdd_lat_max = lane_latency;
    env.knobs.aw_ready_pct = aw_ready;
    env.knobs.w_ready_pct = w_ready;
    env.knobs.b_valid_pct = b_valid;
    env.knobs.b_lat_min = b_lat_min;
    env.knobs.b_lat_max = b_lat_max;
  endfunction
endclass

typedef enum int {
  INTAKE_STREAM,
  INTAKE_FLUSH_BEHIND,
  INTAKE_FLUSH_OLDEST,
  INTAKE_ERROR
} dvl_intake_round_e;

// streams of contiguous and element stores whose pass-2 lines wait for the store buffer, which holds
// them behind slow port d rows, W beats and write responses, or because they belong to the store
// behind the oldest. Rounds take turns: stores back to back, a store flushed at a random time while
// the committed store ahead of it drains, a store flushed while it is the oldest store with its own
// lines waiting, and a store whose write answers SLVERR or DECERR with later lines still to come
// while a younger store waits behind it. Loads of the stored lines come between the stores
class dvl_test_store_intake extends dvl_test_store_base;
  localparam dvl_intake_round_e ROUND_ORDER[5] = '{
      INTAKE_STREAM, INTAKE_FLUSH_BEHIND, INTAKE_FLUSH_OLDEST, INTAKE_FLUSH_BEHIND, INTAKE_ERROR
  };

  int rounds = 40;
  int lane_ready = -1;
  int kind_rounds[4];
  dvl_op_gen gen;

  function dvl_intake_profile add_profile(dvl_env env, bit slow_response);
    dvl_intake_profile profile;
    dvl_op_item item;
    profile = new();
    profile.anytime = 1;
    profile.lane_ready = lane_ready >= 0 ? lane_ready : env.rng.range(15, 70);
    profile.lane_latency = env.rng.range(2, 60);
    profile.aw_ready = env.rng.range(50, 100);
    profile.w_ready = env.rng.range(30, 90);
    profile.b_valid = env.rng.range(70, 100);
    profile.b_lat_min = slow_response ? env.rng.range(60, 120) : env.rng.range(10, 60);
    profile.b_lat_max = profile.b_lat_min + env.rng.range(10, 100);
    item = new();
    item.kind = ITEM_ACTION;
    item.action = profile;
    env.add(item);
    return profile;
  endfunction

  function u64_t fresh_window(dvl_env env);
    u64_t window;
    window = new_window();
    map_range(env, window, window + 64'hffff);
    return window;
  endfunction

  function void sized_indices(dvl_env env, dvl_op_item item, int eb, bit clustered);
    u64_t indices[$];
    u64_t lines[4];
    foreach (lines[n]) lines[n] = u64_t'(64 * env.rng.range(0, 127));
    for (int n = 0; n < item.op.vl; n++)
      if (clustered) indices.push_back(lines[env.rng.range(0, 3)] + u64_t'(eb * env.rng.range(0, 64 / eb - 1)));
      else indices.push_back(u64_t'(eb * env.rng.range(0, 8192 / eb - 1)));
    index_data(env, item, 16, indices);
  endfunction

  // a strided store with a line or more between elements, an indexed store over 8 KB or a segment
  // store, each of up to most elements (segments), or an lmul = 8 contiguous store across a page
  // boundary; lines gives its write transactions roughly
  function dvl_op_item line_store(dvl_env env, u64_t window, int most, output int lines);
    dvl_op_item item;
    dvl_uop op;
    longint stride;
    int eew;
    int eb;
    int sew;
    int nf;
    int force_on[$];
    bit clustered;
    eew = 8 << env.rng.range(0, 3);
    eb = eew / 8;
    case (env.rng.range(0, 3))
      0: begin
        stride = longint'(64 * env.rng.range(1, 3));
        if (env.rng.chance(30)) stride = -stride;
        op = fit(env, strided_op(1, eew, 3, env.rng.range(most / 3 + 1, most), 0, stride));
        op.rs1 = window + 64'h1000 + u64_t'(eb * env.rng.range(0, 64 / eb - 1));
        if (stride < 0) op.rs1 += u64_t'(-stride * longint'(op.vl - 1));
        item = item_of(op);
        lines = op.vl;
      end
      1: begin
        sew = 8 << env.rng.range(0, 2);
        op = indexed_op(1, env.rng.chance(50), sew, 16, 0, window + 64'h1000);
        op.vlmul = 3'(env.rng.range(0, 1));
        op.vl = env.rng.range(most / 3 + 1, most);
        op = fit(env, op);
        item = item_of(op);
        clustered = env.rng.chance(25);
        sized_indices(env, item, sew / 8, clustered);
        lines = clustered ? (3 * op.vl + 3) / 4 : op.vl;
      end
      2: begin
        nf = env.rng.range(1, 3);
        if (eb == 8) eb = 4;
        op = unit_op(1, 8 * eb, 8 * eb, env.rng.range(0, 1), 0, 0, 0);
        op.nf = 3'(nf);
        if (env.rng.chance(50)) begin
          op.mop = 2'b10;
          op.rs2 = u64_t'(64 * env.rng.range(0, 2) + (nf + 1) * eb * env.rng.range(1, 3));
        end
        op.vl = env.rng.range(most / 3 + 1, most);
        op = fit(env, op);
        op.rs1 = window + 64'h1000 + u64_t'(eb * env.rng.range(0, 100));
        item = item_of(op);
        if (op.mop == 2'b10 && op.rs2 >= 64) lines = op.vl;
        else lines = int'((op.mop == 2'b10 ? longint'(op.rs2) : longint'((nf + 1) * eb)) * op.vl / 64) + 1;
      end
      default: begin
        if (env.rng.chance(25)) begin
          op = unit_op(1, 8, 8, 0, env.rng.range(1, 4), 0, 0);
          op.umop = 5'b01000;
          op.nf = 3'(env.rng.chance(50) ? 7 : 3);
          op.vsew = 3'(env.rng.range(0, 3));
          eb = 1;
        end else op = unit_op(1, eew, eew, 3, 0, 0, 0);
        if (op.umop != 5'b01000) op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
        op.rs1 = window + 64'h8000 -
            u64_t'(eb * env.rng.range(1, dvl_op_util::evl(op, env.cfg.vlenb()) - 1));
        item = item_of(op);
        if (op.umop != 5'b01000 && env.rng.chance(30)) random_mask(env, item, 70, force_on);
        lines = 2;
      end
    endcase
    store_data(env, item);
    return item;
  endfunction

  // a store of any class from the shared generator, inside the first half of the window
  function dvl_op_item any_store(dvl_env env, u64_t window);
    dvl_op_item item;
    dvl_uop op;
    int vlenb;
    int index_regs;
    int position;
    dvl_op_kind_e kind;
    gen.window_low.delete();
    gen.window_high.delete();
    gen.add_window(window, window + 64'h7fff);
    op = null;
    for (int attempt = 0; attempt < 20 && op == null; attempt++) begin
      kind = dvl_op_kind_e'(env.rng.range(0, 6));
      op = gen.gen(kind, 1);
    end
    if (op == null) return line_store(env, window, 40, position);

    // element stores drain one line per write round trip, so they are kept short
    if ((op.mop != 2'b00 || op.nf != 0) && op.vl > 48) op.vl = env.rng.range(1, 48);
    item = item_of(op);
    vlenb = env.cfg.vlenb();
    index_regs = dvl_op_util::index_regs(op);
    if (!op.vm) repeat (vlenb) item.v0_data.push_back(8'h00);
    if (index_regs > 0) repeat (index_regs * vlenb) item.vs2_data.push_back(8'h00);
    dvl_op_util::place_sources(gen, op, item, vlenb);
    op.vd = -1;
    op.vs2 = -1;
    op.v0 = -1;
    store_data(env, item);
    return item;
  endfunction

  function dvl_op_item either_store(dvl_env env);
    int lines;
    if (env.rng.chance(50)) return line_store(env, fresh_window(env), 40, lines);
    return any_store(env, fresh_window(env));
  endfunction

  function void add_load(dvl_env env, dvl_op_item store);
    env.add(item_of(line_load(env, store.op.rs1 & ~u64_t'(63), 64 * env.rng.range(1, 4))));
  endfunction

  // mostly one to three elements before the last, so that the store behind has started its pass 2
  // when the error response comes
  function int late_element(dvl_env env, int vl);
    if (env.rng.chance(25)) return env.rng.range(1, vl - 2);
    return env.rng.range(vl - 4 > 1 ? vl - 4 : 1, vl - 2);
  endfunction

  // a store with an error beat on the first line of the transaction that starts at element
  // (segment) k, with active elements past that transaction
  function dvl_op_item error_store(dvl_env env, u64_t window, output int k, output u64_t hit);
    dvl_op_item item;
    dvl_uop op;
    u64_t indices[$];
    u64_t boundary;
    int eew;
    int eb;
    int nf;
    int segment_bytes;
    int error_line;
    int offset;
    int force_on[$];
    eew = 8 << env.rng.range(0, 3);
    eb = eew / 8;
    case (env.rng.range(0, 3))
      // one element a line
      0: begin
        op = fit(env, strided_op(1, eew, 3, env.rng.range(6, 32), 0, longint'(64 * env.rng.range(1, 2))));
        op.rs1 = window + 64'h1000 + u64_t'(eb * env.rng.range(0, 64 / eb - 1));
        k = late_element(env, op.vl);
        hit = op.rs1 + op.rs2 * u64_t'(k);
        item = item_of(op);
        if (env.rng.chance(40)) begin
          force_on.push_back(k);
          force_on.push_back(op.vl - 1);
          random_mask(env, item, 60, force_on);
        end
      end
      // element k alone in its line and the lines beside it
      1: begin
        op = indexed_op(1, env.rng.chance(50), 16, 16, 0, window);
        op.vlmul = 3'd1;
        op.vl = env.rng.range(8, 32);
        op = fit(env, op);
        k = late_element(env, op.vl);
        error_line = env.rng.range(1, 12 * 1024 / 64 - 2);
        for (int n = 0; n < op.vl; n++) begin
          if (n == k) offset = 64 * error_line + 2 * env.rng.range(0, 31);
          else
            do offset = 2 * env.rng.range(0, 6 * 1024 - 1);
            while (offset / 64 >= error_line - 1 && offset / 64 <= error_line + 1);
          indices.push_back(u64_t'(offset));
        end
        hit = window + indices[k];
        item = item_of(op);
        index_data(env, item, 16, indices);
      end
      // segment k starts a line, and no segment below it reaches that line
      2: begin
        nf = env.rng.range(1, 3);
        if (eb == 8) eb = 4;
        op = unit_op(1, 8 * eb, 8 * eb, 1, 0, 0, 0);
        op.nf = 3'(nf);
        op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
        segment_bytes = (nf + 1) * eb;
        k = env.rng.range(1, op.vl / 2 > 1 ? op.vl / 2 : 1);
        boundary = window + 64'h4000 + u64_t'(64 * env.rng.range(2, 20));
        op.rs1 = boundary - u64_t'(k * segment_bytes);
        hit = boundary;
        item = item_of(op);
      end
      // a contiguous store across a page boundary, the error in the burst below it
      default: begin
        op = unit_op(1, eew, eew, 3, 0, 0, 0);
        op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
        offset = env.rng.range(1, op.vl - 1);
        op.rs1 = window + 64'h8000 - u64_t'(eb * offset);
        k = 0;
        hit = op.rs1 + u64_t'(eb * env.rng.range(0, offset - 1));
        item = item_of(op);
      end
    endcase
    store_data(env, item);
    return item;
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item older;
    dvl_op_item victim;
    dvl_op_item follower;
    dvl_op_item item;
    u64_t hit;
    u64_t beat_pa;
    int value;
    int lines;
    int k;
    int kind;
    int response;
    bit short_older;
    dvl_intake_profile profile;
    start(env);
    if ($value$plusargs("ROUNDS=%d", value)) rounds = value;
    if ($value$plusargs("LANE_READY=%d", value)) lane_ready = value;
    env.knobs.lane_lat_min = 1;
    env.knobs.commit_pct = 100;
    env.knobs.flush_permille = 2;
    env.knobs.age_reuse_pct = 100;
    if (env.knobs.max_cycles < 40000 * longint'(rounds)) env.knobs.max_cycles = 40000 * longint'(rounds);
    gen = new(env.cfg);
    gen.segment_pct = 20;
    gen.index_max = 8 * 1024;
    gen.stride_min = -1024;
    gen.stride_max = 1024;

    for (int round = 0; round < rounds; round++) begin
      kind = ROUND_ORDER[round%5];
      kind_rounds[kind]++;
      short_older = kind == INTAKE_FLUSH_BEHIND && kind_rounds[kind] % 2 == 1;

      // a round other than a stream starts on an idle unit, which its timed flushes rely on, and
      // its profile then applies to its own stores alone
      if (kind != INTAKE_STREAM) add_drain(env);
      profile = add_profile(env, short_older);
      case (dvl_intake_round_e'(kind))
        INTAKE_STREAM: begin
          for (int n = env.rng.range(3, 5); n > 0; n--) begin
            item = either_store(env);
            env.add(item);
            if (env.rng.chance(50)) add_load(env, item);
          end
        end

        // the victim's pass 2 runs once the committed store ahead of it has sent its own lines and
        // every store in the queue has run its pass 1, so no store follows the victim. A short store
        // ahead with slow responses keeps the victim's lines waiting longest
        INTAKE_FLUSH_BEHIND: begin
          older = line_store(env, fresh_window(env), short_older ? 4 : 16, lines);
          victim = either_store(env);

          // a load ahead of both puts the victim's first page in the tlb, so its pass 1 is short
          env.add(item_of(line_load(env, victim.op.rs1 & ~u64_t'(63), 64)));
          env.add(older);
          if (env.rng.chance(50)) add_load(env, older);

          // a write of the store ahead takes about the mean response time and a little more, so
          // the count from its first write mostly ends before its last response
          response = (profile.b_lat_min + profile.b_lat_max) / 2 + 20;
          victim.flush_after_write = env.rng.chance(75);
          if (!victim.flush_after_write) victim.flush_after = env.rng.range(10, 60 + 150 * lines);
          else if (short_older) victim.flush_after = env.rng.range(response / 2, response * lines - response / 4);
          else
            victim.flush_after = env.rng.range(response * (lines > 3 ? lines - 3 : 0) + 1,
                                               response * lines - response / 4);
          env.add(victim);
          add_load(env, victim);
        end

        // the victim's own lines wait while it is the oldest store and not committed
        INTAKE_FLUSH_OLDEST: begin
          env.add(any_store(env, fresh_window(env)));
          victim = line_store(env, fresh_window(env), 40, lines);
          victim.flush_when_oldest = 1;
          victim.flush_after = env.rng.range(1, 150);
          env.add(victim);
          add_load(env, victim);
          env.add(any_store(env, fresh_window(env)));
        end

        // the trap squashes the store behind, which is sent again ahead of the resume
        default: begin
          item = error_store(env, fresh_window(env), k, hit);
          set_error(env, hit, env.rng.chance(50), beat_pa);
          env.add(item);
          plan_fault(item.op, k);
          follower = either_store(env);
          env.add(follower);
          add_load(env, follower);
          add_resume(env, item, k, beat_pa);
        end
      endcase
    end
  endfunction

  // loads accepted while a committed store ahead of them had not completed
  function int loads_behind_writes(dvl_env env);
    longint done_at[int];
    int count;
    bit behind;
    foreach (env.cpl_ops[c]) done_at[env.cpl_ops[c].seq] = env.cpl_cycles[c];
    count = 0;
    foreach (env.dispatch_ops[d]) begin
      if (env.dispatch_ops[d].store) continue;
      behind = 0;
      for (int s = 0; s < d; s++)
      if (env.dispatch_ops[s].store && env.commit_cycles.exists(env.dispatch_ops[s].seq) &&
          env.commit_cycles[env.dispatch_ops[s].seq] <= env.dispatch_cycles[d] &&
          done_at.exists(env.dispatch_ops[s].seq) && done_at[env.dispatch_ops[s].seq] > env.dispatch_cycles[d])
        behind = 1;
      count += behind;
    end
    return count;
  endfunction

  virtual function void final_check(dvl_env env);
    int timed;
    int loads_behind;
    check_exact(env);
    timed = kind_rounds[INTAKE_FLUSH_BEHIND] + kind_rounds[INTAKE_FLUSH_OLDEST];
    loads_behind = loads_behind_writes(env);
    $display("store_intake: %0d rounds, %0d timed flushes, %0d with the victim behind a committed store still writing and %0d with it the oldest store, %0d random flushes, %0d error responses, %0d loads accepted behind a committed store still writing",
             rounds, env.timed_flushes, env.timed_flushes_behind, env.timed_flushes_oldest, env.random_flushes,
             error_responses(env), loads_behind);
    $display("store_intake: inside bursts, %0d cycles of a port d request held by its ready, %0d of a beat held by WREADY",
             env.d_stall_cycles, env.w_stall_cycles);
    if (error_responses(env) != kind_rounds[INTAKE_ERROR])
      env.fail($sformatf("store_intake: %0d error responses for %0d error rounds, one each expected",
                         error_responses(env), kind_rounds[INTAKE_ERROR]));
    if (env.timed_flushes != timed)
      env.fail($sformatf("store_intake: %0d timed flushes for %0d flush rounds", env.timed_flushes, timed));
    if (env.timed_flushes_oldest < kind_rounds[INTAKE_FLUSH_OLDEST])
      env.fail($sformatf("store_intake: %0d flushes met the victim as the oldest store, %0d planned so",
                         env.timed_flushes_oldest, kind_rounds[INTAKE_FLUSH_OLDEST]));
    if (3 * env.timed_flushes_behind < kind_rounds[INTAKE_FLUSH_BEHIND])
      env.fail($sformatf("store_intake: %0d of %0d flushes met the victim behind a committed store still writing, a third planned",
                         env.timed_flushes_behind, kind_rounds[INTAKE_FLUSH_BEHIND]));
    if (rounds >= 4 && loads_behind == 0)
      env.fail("store_intake: no load was accepted behind a committed store still writing");
    if (rounds >= 4 && (env.d_stall_cycles == 0 || env.w_stall_cycles == 0))
      env.fail("store_intake: port d or WREADY never held a burst");
  endfunction
endclass
