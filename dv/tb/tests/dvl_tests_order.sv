// strided ops whose elements fall through one line, with an error response on one beat of it:
// ordinary and device memory, loads and stores, every eew, strides inside a beat and across beats
class dvl_test_falling_beat extends dvl_test_window_base;
  localparam u64_t NI_PA = 64'h7400_0000;
  int ni_pages;

  function u64_t map_device(u64_t va);
    u64_t pa;
    pa = NI_PA + (u64_t'(ni_pages) << 12);
    ni_pages++;
    pt.map(va & ~64'hfff, pa, 0, FLAGS_RW);
    return pa;
  endfunction

  virtual function void configure(dvl_env env);
    longint strides[$];
    u64_t window;
    u64_t line_va;
    u64_t base;
    u64_t error_va;
    dvl_op_item item;
    dvl_uop op;
    int beat;
    int eb;
    int eew;
    int vlmax;
    int in_line;
    int victim;
    bit device;
    bit store;
    start(env);
    beat = env.cfg.beat_bytes();
    dvl_attr_steps::region(env, 1, NI_PA, 20, 1, 0, 0, 1);
    env.knobs.commit_pct = 50;
    for (int round = 0; round < op_count; round++) begin
      eew = 8 << (round % 4);
      eb = eew / 8;
      store = (round / 4) % 2;
      device = (round / 8) % 3 == 2;
      strides.delete();
      strides.push_back(-eb);
      strides.push_back(-2 * eb);
      if (beat < 64) strides.push_back(-beat);
      if (beat + eb < 64) strides.push_back(-(beat + eb));
      if (beat / 2 >= eb) strides.push_back(-(beat / 2 + eb));

      // element 0 in the top bytes of a line in the middle of a mapped window
      window = new_window();
      for (int page = 0; page < 3; page++) begin
        if (device && page == 1) void'(map_device(window + (u64_t'(page) << 12)));
        else void'(map_page(env, window + (u64_t'(page) << 12)));
      end
      line_va = window + 64'h1000 + u64_t'(64 * env.rng.range(1, 60));
      op = strided_op(store, eew, 1, 0, 0, strides[env.rng.range(0, strides.size() - 1)]);
      base = line_va + 64 - u64_t'(eb) - u64_t'(eb * env.rng.range(0, 1));
      op.rs1 = base;
      vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
      in_line = 0;
      while (in_line < vlmax && base - u64_t'(longint'(in_line) * -longint'(op.rs2)) >= line_va) in_line++;
      op.vl = in_line + env.rng.range(0, 3);
      if (op.vl > vlmax) op.vl = vlmax;

      // the error falls on the beat of an element past the first, so earlier beats are read first
      victim = env.rng.range(1, in_line - 1);
      for (int n = 1; n < in_line; n++)
      if ((base - u64_t'(longint'(victim) * -longint'(op.rs2))) / u64_t'(beat) == base / u64_t'(beat) && victim < in_line - 1)
        victim++;
      error_va = base - u64_t'(longint'(victim) * -longint'(op.rs2));
      beat_error(env, error_va, env.rng.chance(50) ? FAULT_KIND_SLVERR : FAULT_KIND_DECERR);

      item = item_of(op);
      item.op.vta = env.rng.chance(50);
      item.op.vma = env.rng.chance(50);
      env.add(item);
      planned_faults++;
    end
  endfunction
endclass

// segment stores whose segments overlap: strided with strides shorter than a segment, zero and
// negative, and indexed with repeated and overlapping offsets, some with an error on one beat
class dvl_test_seg_overlap extends dvl_test_window_base;
  virtual function void configure(dvl_env env);
    longint strides[$];
    u64_t indices[$];
    u64_t window;
    u64_t base;
    dvl_op_item item;
    dvl_uop op;
    int eb;
    int eew;
    int fields;
    int seg_bytes;
    int vlmax;
    int victim;
    int index_eew;
    start(env);
    for (int round = 0; round < op_count; round++) begin
      eew = 8 << (round % 4);
      eb = eew / 8;
      fields = 2 + (round / 4) % 7;
      seg_bytes = fields * eb;
      window = new_window();
      map_range(env, window, window + 64'hffff);
      base = window + 64'h8000 + u64_t'(eb * env.rng.range(0, 63));

      if (round % 3 == 2) begin
        // indexed, offsets drawn from a few values so segments repeat and overlap
        index_eew = 8 << env.rng.range(0, 3);
        op = indexed_op(1, env.rng.chance(50), eew, index_eew, 0, base);
        op.nf = 3'(fields - 1);
        vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
        op.vl = env.rng.range(1, vlmax);
        indices.delete();
        for (int n = 0; n < op.vl; n++) indices.push_back(u64_t'(eb * env.rng.range(0, 2 * fields)));
        item = item_of(op);
        index_data(env, item, index_eew, indices);
      end else begin
        strides.delete();
        strides.push_back(0);
        strides.push_back(eb);
        strides.push_back(seg_bytes - eb);
        strides.push_back(-eb);
        strides.push_back(-(seg_bytes - eb));
        strides.push_back(-longint'(seg_bytes / 2 / eb * eb + eb));
        op = strided_op(1, eew, 0, 0, base, strides[env.rng.range(0, strides.size() - 1)]);
        op.nf = 3'(fields - 1);
        vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
        op.vl = env.rng.range(1, vlmax);
        item = item_of(op);
      end
      item.op.vta = env.rng.chance(50);
      item.op.vma = env.rng.chance(50);

      // one op in four gets an error on the beat of a segment's first field
      if (round % 4 == 1) begin
        victim = env.rng.range(0, op.vl - 1);
        if (dvl_op_util::indexed(op)) beat_error(env, base + indices[victim], FAULT_KIND_SLVERR);
        else beat_error(env, base + u64_t'(longint'(victim) * longint'(op.rs2)), FAULT_KIND_DECERR);
        planned_faults++;
      end
      env.add(item);
    end
  endfunction
endclass

// rounds of a store held uncommitted and a younger load, each round in its own slot of one 1 GB page
// or on 4 KB frames handed out once each
class dvl_test_held_base extends dvl_test_corner_base;
  localparam u64_t GIGA_VA = 64'h0000_0010_4000_0000;
  localparam u64_t GIGA_PA = 64'h0000_0000_4000_0000;
  localparam u64_t FRAME_PA = 64'h0000_0000_0400_0000;
  localparam int FRAMES = 8192;

  bit frame_used[int];

  function u64_t new_frame(dvl_env env);
    int slot;
    do slot = env.rng.range(0, FRAMES - 1); while (frame_used.exists(slot));
    frame_used[slot] = 1;
    return FRAME_PA + (u64_t'(slot) << 12);
  endfunction

  function longint completion_cycle(dvl_env env, dvl_uop op);
    foreach (env.cpl_ops[n]) if (env.cpl_ops[n] == op) return env.cpl_cycles[n];
    return -1;
  endfunction

  // paging with the 1 GB page mapped and no backpressure, and the bytes of the page for each round
  function int start_held(dvl_env env, int rounds);
    start_paging(env, 4'd8, 64'h0010_0000);
    no_backpressure(env);
    dvl_walk_ctl::current = null;
    pt.map(GIGA_VA, GIGA_PA, 2, FLAGS_RW);
    return ((1 << 30) / rounds) & ~((1 << 16) - 1);
  endfunction
endclass

// a store held uncommitted for 700 cycles and a load accepted in the next cycle, drained round by round.
// A load at least a page clear of the store must complete before the store's commit. In the overlap
// form the load shares one line with the store and must complete only after the commit and the
// store's last W beat
class dvl_test_load_ahead extends dvl_test_held_base;
  localparam int HOLD = 700;
  localparam int GAP = 4096;

  bit small_pages;
  bit mixed;
  bit overlap;
  int rounds;

  bit round_on_pages[$];

  // state of the round in flight, and the tally
  int first_dispatch;
  longint w_beats_before;
  int passed;
  int checked;
  longint widest_gap;

  // 1, 2 and 16 lines in turn when mixed, cut to an lmul = 8 group
  function int op_lines(dvl_env env, int pick);
    int most;
    int lines;
    most = 8 * env.cfg.vlenb() / 64;
    if (!mixed) return most;
    case (pick % 3)
      0: lines = 1;
      1: lines = 2;
      default: lines = 16;
    endcase
    return lines < most ? lines : most;
  endfunction

  function bit apart(u64_t store_base, int store_bytes, u64_t load_base, int load_bytes);
    return load_base >= store_base + u64_t'(store_bytes + GAP) || load_base + u64_t'(load_bytes + GAP) <= store_base;
  endfunction

  // offsets inside one slot of the 1 GB page, or inside a fresh window of 4 KB pages
  function void place(dvl_env env, bit on_pages, int slot_bytes, int store_bytes, int load_bytes,
                      output u64_t store_offset, output u64_t load_offset);
    int span;
    span = on_pages ? WINDOW_PAGES * 4096 : slot_bytes;
    if (overlap) begin
      store_offset = u64_t'(store_bytes * env.rng.range((load_bytes + store_bytes - 1) / store_bytes,
                                                         (span - store_bytes - load_bytes) / store_bytes));
      if (env.rng.chance(50)) load_offset = store_offset + u64_t'(store_bytes - 64);
      else load_offset = store_offset - u64_t'(load_bytes - 64);
      return;
    end
    store_offset = u64_t'(store_bytes * env.rng.range(0, span / store_bytes - 1));
    do load_offset = u64_t'(load_bytes * env.rng.range(0, span / load_bytes - 1));
    while (!apart(store_offset, store_bytes, load_offset, load_bytes));
  endfunction

  function void masked_store(dvl_env env, dvl_op_item item);
    bit [7:0] bits;
    int on;
    item.op.vm = 0;
    item.v0_data.delete();
    for (int b = 0; b < env.cfg.vlenb(); b++) begin
      for (int i = 0; i < 8; i++) bits[i] = env.rng.chance(50);
      item.v0_data.push_back(bits);
    end
    on = env.rng.range(0, item.op.vl - 1);
    item.v0_data[on/8][on%8] = 1;
  endfunction

  // every store byte differs from the memory it replaces, so a load that reads the line before the
  // write returns data the model does not expect
  function void fresh_data(dvl_env env, dvl_op_item item, u64_t pa, int bytes);
    item.vs3_data.delete();
    for (int n = 0; n < dvl_op_util::data_regs(item.op) * env.cfg.vlenb(); n++)
      item.vs3_data.push_back(n < bytes ? ~env.dut_mem.rd8(pa + u64_t'(n)) : env.rng.byte8());
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item store;
    dvl_op_item load;
    u64_t window;
    u64_t store_offset;
    u64_t load_offset;
    u64_t store_va;
    u64_t load_va;
    int slot_bytes;
    int store_lines;
    int load_lines;
    bit on_pages;
    op_count = 30;
    apply_plusargs();
    rounds = op_count < 1024 ? op_count : 1024;
    slot_bytes = start_held(env, rounds);

    for (int round = 0; round < rounds; round++) begin
      on_pages = !overlap && (small_pages || (mixed && round % 2 == 1));
      store_lines = op_lines(env, round);
      load_lines = op_lines(env, round / 3);
      place(env, on_pages, slot_bytes, 64 * store_lines, 64 * load_lines, store_offset, load_offset);
      if (on_pages) begin
        window = new_window();
        store_va = window + store_offset;
        load_va = window + load_offset;
        pt.map(store_va & ~64'hfff, new_frame(env), 0, FLAGS_RW);
        pt.map(load_va & ~64'hfff, new_frame(env), 0, FLAGS_RW);
      end else begin
        store_va = GIGA_VA + u64_t'(round) * u64_t'(slot_bytes) + store_offset;
        load_va = GIGA_VA + u64_t'(round) * u64_t'(slot_bytes) + load_offset;
      end

      store = item_of(unit_op(1, 64, 64, 3, 8 * store_lines, 0, store_va));
      store.commit_delay = HOLD;
      if (mixed && !overlap && (round / 2) % 2 == 1) masked_store(env, store);
      if (overlap) fresh_data(env, store, store_va - GIGA_VA + GIGA_PA, 64 * store_lines);
      load = item_of(unit_op(0, 64, 64, 3, 8 * load_lines, 0, load_va));
      round_on_pages.push_back(on_pages);

      add_action(env, round, 0);
      env.add(store);
      env.add(load);
    end
    add_action(env, rounds, 0);
  endfunction

  function void check_round(dvl_env env, int round);
    dvl_uop store;
    dvl_uop load;
    longint store_accept;
    longint load_accept;
    longint store_commit;
    longint store_done;
    longint load_done;
    string what;
    string pages;
    string kind;
    store = null;
    load = null;
    for (int n = first_dispatch; n < env.dispatch_ops.size(); n++)
    if (env.dispatch_ops[n].store && store == null) begin
      store = env.dispatch_ops[n];
      store_accept = env.dispatch_cycles[n];
    end else if (!env.dispatch_ops[n].store && load == null) begin
      load = env.dispatch_ops[n];
      load_accept = env.dispatch_cycles[n];
    end
    if (store == null || load == null) begin
      env.fail($sformatf("%s: round %0d, the store or the load was never accepted", name, round));
      return;
    end
    store_done = completion_cycle(env, store);
    load_done = completion_cycle(env, load);
    if (store_done < 0 || load_done < 0 || !env.commit_cycles.exists(store.seq)) begin
      env.fail($sformatf("%s: round %0d, the store or the load has no completion or the store no commit", name,
                         round));
      return;
    end
    store_commit = env.commit_cycles[store.seq];
    if (load_accept - store_accept > widest_gap) widest_gap = load_accept - store_accept;
    checked++;
    pages = round_on_pages[round] ? "4 KB pages" : "1 GB page";
    kind = store.vm ? "store" : "masked store";
    what = $sformatf("round %0d (%s, %0d-line %s at %h, %0d-line load at %h): store accepted at %0d, load at %0d, load completed at %0d, store committed at %0d, completed at %0d",
                     round, pages, store.vl / 8, kind, store.rs1, load.vl / 8, load.rs1, store_accept, load_accept,
                     load_done, store_commit, store_done);

    if (overlap) begin
      if (env.w_beats == w_beats_before) begin
        env.fail($sformatf("%s: %s, the store wrote nothing", name, what));
        return;
      end
      what = $sformatf("%s, last W beat at %0d", what, env.w_last_cycle);
      if (load_done <= store_commit || load_done <= env.w_last_cycle)
        env.fail($sformatf("%s: %s, the load completed before the store it overlaps was committed and written",
                           name, what));
      else begin
        passed++;
        $display("%s: %s", name, what);
      end
    end else begin
      if (load_done >= store_commit)
        env.fail($sformatf("%s: %s, the load did not complete ahead of the store's commit", name, what));
      else begin
        passed++;
        $display("%s: %s", name, what);
      end
    end
  endfunction

  // each round starts on a drained unit and checks the one before
  virtual function void act(dvl_env env, int step);
    if (step > 0) check_round(env, step - 1);
    first_dispatch = env.dispatch_ops.size();
    w_beats_before = env.w_beats;
  endfunction

  virtual function void final_check(dvl_env env);
    if (checked != rounds) env.fail($sformatf("%s: %0d of %0d rounds checked", name, checked, rounds));
    if (overlap)
      $display("%s: %0d of %0d loads completed after the commit and write of the store they overlap", name, passed,
               rounds);
    else
      $display("%s: %0d of %0d loads completed ahead of the older store's commit, loads accepted up to %0d cycles after their store",
               name, passed, rounds, widest_gap);
  endfunction
endclass
