typedef enum int {
  CHECK_SEGMENT,
  CHECK_WHOLE_MASK,
  CHECK_STRADDLE
} dvl_check_set_e;

// a page fault, walker access fault, slverr or decerr on segment k of every segment form with 2 to
// 8 fields, or on element k of whole-register and mask ops, at the first, the last and every lane,
// row and register boundary; the model must put each fault at k
class dvl_test_check_fault extends dvl_test_window_base;
  dvl_check_set_e set;
  int turn;

  function dvl_fault_kind_e next_kind();
    dvl_fault_kind_e kinds[4] = '{FAULT_KIND_PAGE, FAULT_KIND_WALK, FAULT_KIND_SLVERR, FAULT_KIND_DECERR};
    turn++;
    return kinds[turn%4];
  endfunction

  // data eew, lmul and index eew of a legal segment op with nf fields; two registers a field when
  // nf allows, so the register boundary is a target
  function dvl_uop segment_op(dvl_env env, int form, bit store, int nf, int serial);
    dvl_uop op;
    int eew;
    int vlmul;
    int index_eew;
    eew = 8 << (serial % 4);
    vlmul = nf <= 4 ? 1 : 0;
    op = unit_op(store, eew, eew, vlmul, 0, 0, 0);
    op.nf = 3'(nf - 1);
    if (form == 1) op.mop = 2'b10;
    if (form == 2) begin
      index_eew = 16 << ((serial / 4) % 3);
      if (!dvl_op_util::legal_vtype(index_eew, eew, dvl_op_util::lmul8(3'(vlmul)), nf - 1, 1)) index_eew = 16;
      if (!dvl_op_util::legal_vtype(index_eew, eew, dvl_op_util::lmul8(3'(vlmul)), nf - 1, 1)) begin
        vlmul = 0;
        op.vlmul = 3'd0;
      end
      op.mop = serial % 2 ? 2'b11 : 2'b01;
      op.width = dvl_op_util::eew_width(index_eew);
    end
    return op;
  endfunction

  function dvl_uop whole_op(dvl_env env, bit store, int regs, int serial);
    dvl_uop op;
    op = unit_op(store, store ? 8 : 8 << (serial % 4), 8, 0, 0, 0, 0);
    op.umop = 5'b01000;
    op.nf = 3'(regs - 1);
    op.vl = env.rng.range(0, env.cfg.vlen / 8);
    return op;
  endfunction

  function dvl_uop mask_op(dvl_env env, bit store);
    dvl_uop op;
    op = unit_op(store, 8, 8, 3, env.cfg.vlen, 0, 0);
    op.umop = 5'b01011;
    return op;
  endfunction

  // elements below k are active at random, or cut off by vstart
  function void reach(dvl_env env, dvl_op_item item, int k, int serial);
    bit [7:0] bits;
    if (k == 0) return;
    case (serial % 3)
      1: item.op.vstart = env.rng.range(0, k);
      2: begin
        if (dvl_op_util::whole(item.op) || dvl_op_util::mask_op(item.op)) begin
          item.op.vstart = env.rng.range(0, k);
          return;
        end
        item.op.vm = 0;
        item.v0_data.delete();
        for (int b = 0; b < env.cfg.vlenb(); b++) begin
          bits = env.rng.byte8();
          for (int i = 0; i < 8; i++) if (8 * b + i == k) bits[i] = 1;
          item.v0_data.push_back(bits);
        end
      end
      default: ;
    endcase
  endfunction

  // one op whose segment k, field f meets the fault on page F of a fresh window; the lower segments
  // lie below F, and the page above F is good
  function void place(dvl_env env, dvl_uop op, int k, int field, dvl_fault_kind_e kind);
    dvl_op_item item;
    u64_t window;
    u64_t fault_va;
    u64_t target;
    u64_t offset;
    u64_t indices[$];
    u64_t value;
    longint stride;
    int nf;
    int eb;
    int evl;
    int index_eb;
    int serial;
    bit axi;
    nf = (dvl_op_util::whole(op) || dvl_op_util::mask_op(op)) ? 1 : int'(op.nf) + 1;
    eb = dvl_op_util::data_eew(op) / 8;
    axi = kind == FAULT_KIND_SLVERR || kind == FAULT_KIND_DECERR;
    serial = exact_base.size();
    window = new_window();
    fault_va = window + (8 << 12);

    // a load error beat starts at the faulting field; an element store's failing transaction is a line,
    // so segment k starts one to keep lower segments out of it, and a contiguous store's burst runs to
    // the page start, so element k starts the page
    offset = 0;
    if (axi && set != CHECK_STRADDLE && !(op.store && set == CHECK_WHOLE_MASK)) offset = u64_t'(64 * env.rng.range(0, 62));
    if (axi && !op.store && set != CHECK_STRADDLE)
      offset += u64_t'(((field * eb) / env.cfg.beat_bytes()) * env.cfg.beat_bytes());
    if (!axi || op.store || set == CHECK_STRADDLE) target = fault_va + offset;
    else target = fault_va + offset - u64_t'(field * eb);
    if (set == CHECK_STRADDLE) target = fault_va - u64_t'(field * eb);

    // target is the address of field 0 of segment k
    stride = 0;
    if (op.mop == 2'b10) begin
      stride = longint'(nf * eb + eb * env.rng.range(0, 2));
      if (serial % 3 == 2) stride = 64 * ((nf * eb + 63) / 64);
    end
    if (dvl_op_util::indexed(op)) op.rs1 = window;
    else if (op.mop == 2'b10) op.rs1 = target - u64_t'(longint'(k) * stride);
    else op.rs1 = target - u64_t'(k * nf * eb);
    op.rs2 = u64_t'(stride);

    for (int page = 0; page < WINDOW_PAGES; page++) begin
      u64_t va;
      va = window + (u64_t'(page) << 12);
      if (va == fault_va && !axi) fault_page(env, va, kind);
      else void'(map_page(env, va));
    end
    if (axi) beat_error(env, target + u64_t'(field * eb), kind);

    if (!dvl_op_util::whole(op) && !dvl_op_util::mask_op(op)) begin
      evl = dvl_op_util::vlmax(op, env.cfg.vlen);
      op.vl = env.rng.chance(50) ? evl : env.rng.range(k + 1, evl);
      op.vta = env.rng.chance(50);
      op.vma = env.rng.chance(50);
    end
    item = item_of(op);

    // indices put the lower and the higher segments on the page below F
    if (dvl_op_util::indexed(op)) begin
      index_eb = dvl_op_util::width_eew(op.width) / 8;
      for (int s = 0; s < dvl_op_util::index_regs(op) * env.cfg.vlenb() / index_eb; s++) begin
        if (s == k) value = target - window;
        else value = (fault_va - window) - 4096 + u64_t'(eb * env.rng.range(0, (4096 - nf * eb) / eb));
        indices.push_back(value);
      end
      index_data(env, item, index_eb * 8, indices);
    end
    reach(env, item, k, serial);
    env.add(item);
    plan_fault(op, k);
  endfunction

  virtual function void configure(dvl_env env);
    int targets[$];
    int serial;
    int field;
    int vlmax;
    dvl_uop op;
    start(env);
    turn = env.rng.range(0, 3);
    serial = 0;
    case (set)
      CHECK_SEGMENT:
      for (int form = 0; form < 3; form++)
      for (int nf = 2; nf <= 8; nf++)
      for (int store = 0; store < 2; store++) begin
        serial++;
        op = segment_op(env, form, store, nf, serial + form);
        vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
        target_elements(env, dvl_op_util::data_eew(op) / 8, vlmax, targets);
        foreach (targets[t]) begin
          field = env.rng.chance(50) ? 0 : env.rng.range(0, nf - 1);
          place(env, dvl_op_util::clone(segment_op(env, form, store, nf, serial + form)), targets[t], field,
                next_kind());
        end
      end
      CHECK_STRADDLE:
      for (int form = 0; form < 3; form++)
      for (int nf = 2; nf <= 8; nf++)
      for (int store = 0; store < 2; store++) begin
        serial++;
        op = segment_op(env, form, store, nf, serial);
        vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
        target_elements(env, dvl_op_util::data_eew(op) / 8, vlmax, targets);
        for (int n = 0; n < 3; n++) begin
          field = env.rng.range(1, nf - 1);
          place(env, dvl_op_util::clone(segment_op(env, form, store, nf, serial)),
                targets[env.rng.range(0, targets.size() - 1)], field,
                n == 2 ? (env.rng.chance(50) ? FAULT_KIND_SLVERR : FAULT_KIND_DECERR) : (n == 0 ? FAULT_KIND_PAGE : FAULT_KIND_WALK));
        end
      end
      default: begin
        for (int regs = 1; regs <= 8; regs *= 2)
        for (int store = 0; store < 2; store++) begin
          serial++;
          op = whole_op(env, store, regs, serial);
          target_elements(env, dvl_op_util::data_eew(op) / 8, dvl_op_util::evl(op, env.cfg.vlenb()), targets);
          foreach (targets[t]) begin
            op = whole_op(env, store, regs, serial);
            place(env, op, targets[t], 0, next_kind());
          end
        end
        for (int store = 0; store < 2; store++) begin
          op = mask_op(env, store);
          target_elements(env, 1, dvl_op_util::evl(op, env.cfg.vlenb()), targets);
          foreach (targets[t]) place(env, mask_op(env, store), targets[t], 0, next_kind());
        end
      end
    endcase
  endfunction

  virtual function void final_check(dvl_env env);
    check_exact(env);
  endfunction
endclass

// walk requests per page, taken when the issue logic reaches this step
class dvl_walk_snapshot extends dvl_action;
  dvl_walk_ctl ctl;
  u64_t pages[$];
  int counts[$];

  virtual function void apply(dvl_env env);
    foreach (pages[n]) counts.push_back(ctl.requests.exists(pages[n]) ? ctl.requests[pages[n]] : 0);
  endfunction
endclass

// non-idempotent strided loads whose element 0 misses the tlb while element 1 hits, so a read of
// element 1 ahead of element 0 would break device order; the walker shows the miss and the hit
class dvl_test_ni_first_miss extends dvl_test_fault_base;
  dvl_walk_ctl ctl;
  dvl_walk_snapshot marks[$];

  virtual function void configure(dvl_env env);
    dvl_walk_snapshot mark;
    dvl_op_item item;
    dvl_uop op;
    u64_t va;
    int pages;
    int eb;
    apply_plusargs();
    setup(env);
    dvl_attr_steps::region(env, 1, ni_pa, 22, 1, 0, 0, 1);
    mild_backpressure(env);
    env.knobs.commit_pct = 40;
    env.knobs.ptw_lat_min = 30;
    env.knobs.ptw_lat_max = 90;
    ctl = new();
    dvl_walk_ctl::current = ctl;

    for (int round = 0; round < 16; round++) begin
      eb = 1 << (round % 4);
      pages = 2 + round % 5;
      va = next_va;
      for (int p = 0; p < pages; p++) pt.map(va + (u64_t'(p) << 12), ni_page(), 0, FLAGS_RW);
      next_va = va + (u64_t'(pages + 1) << 12);

      // elements 1 and up are made resident by loads of their pages
      for (int p = 1; p < pages; p++) env.add(item_of(unit_op(0, 8 * eb, 8 * eb, 0, 1, 0, va + (u64_t'(p) << 12))));
      mark = new();
      mark.busy_ok = 1;
      mark.ctl = ctl;
      mark.pages.push_back(va >> 12);
      mark.pages.push_back((va >> 12) + 1);
      marks.push_back(mark);
      item = new();
      item.kind = ITEM_ACTION;
      item.action = mark;
      env.add(item);

      op = unit_op(0, 8 * eb, 8 * eb, 3, pages, 0, va + u64_t'(eb * env.rng.range(0, 63)));
      op.mop = 2'b10;
      op.rs2 = 4096;
      if (round % 3 == 2) op.rs2 = 4096 + u64_t'(eb * env.rng.range(1, 8));
      env.add(item_of(op));
    end
  endfunction

  virtual function void final_check(dvl_env env);
    int missed;
    int hit;
    missed = 0;
    hit = 0;
    foreach (marks[n]) begin
      if (marks[n].counts.size() != 2) begin
        env.fail($sformatf("ni_first_miss: round %0d was never reached", n));
        continue;
      end
      if (marks[n].counts[0] == 0 && ctl.requests.exists(marks[n].pages[0]) && ctl.requests[marks[n].pages[0]] > 0)
        missed++;
      else env.fail($sformatf("ni_first_miss: round %0d element 0 page %h did not miss the tlb", n,
                              marks[n].pages[0] << 12));
      if (marks[n].counts[1] > 0 && ctl.requests[marks[n].pages[1]] == marks[n].counts[1]) hit++;
    end
    $display("ni_first_miss: %0d of %0d rounds had element 0 miss, %0d with element 1 resident", missed,
             marks.size(), hit);
    if (hit == 0) env.fail("ni_first_miss: element 1 was never resident when its load ran");
    if (env.ni.accesses == 0) env.fail("ni_first_miss: no access reached a non-idempotent region");
  endfunction
endclass
