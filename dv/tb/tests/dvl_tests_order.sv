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
