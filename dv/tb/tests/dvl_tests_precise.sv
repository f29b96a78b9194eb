// a store held uncommitted behind an older device store while a younger store translates a page in
// every sector the tlb can hold, twice over; one of its later pages then changes without a fence, and
// its second pass must walk the page again and trap at its first active element there
class dvl_test_store_repage extends dvl_test_store_base;
  localparam int ARM = 0;
  localparam int CHANGE = 1;
  localparam int FIX = 2;
  // cycles the change waits for the eviction walks before it goes ahead and lets the walk check judge
  localparam longint EVICT_LIMIT = 15000;

  localparam u64_t NI_PA = 64'h7000_0000;

  dvl_walk_ctl ctl;
  int sectors;
  int ni_pages;

  // per round: the changed page, its pte, the frame, the eviction pages and the walks of the page
  u64_t page_va[$];
  u64_t pte_pa[$];
  u64_t new_pte[$];
  u64_t frame[$];
  int form[$];
  u64_t evict_va[$];
  int walks_at_change[$];
  int walks_at_fix[$];
  longint wait_since[$];
  int evicted_late;

  function int walks_of(u64_t va);
    return ctl.requests.exists(va >> 12) ? ctl.requests[va>>12] : 0;
  endfunction

  // the pte as the change leaves it: invalid, read-only, without D, without A, user, or a frame
  // beyond PA_W
  function u64_t changed_pte(dvl_env env, u64_t pte, int kind);
    case (kind % 6)
      0: pte[`DVL_PTE_V] = 0;
      1: pte[`DVL_PTE_D] = 0;
      2: pte[`DVL_PTE_W] = 0;
      3: pte[`DVL_PTE_A] = 0;
      4: pte[`DVL_PTE_U] = 1;
      default:
      if (env.cfg.pa_w < 56) pte = (pte & 64'h3ff) | ((u64_t'(1) << (env.cfg.pa_w - 12)) << 10);
      else pte[`DVL_PTE_V] = 0;
    endcase
    return pte;
  endfunction

  // one page per sector over twice the entries of the tlb, so every set takes at least twice its ways
  // of new sectors, superpage entries counted as well. A younger store translates them in its first
  // pass. A younger load is not used, because a load may wait for the held stores, as the interface
  // allows, and in the edge build one stopped translating after its first page
  function dvl_op_item eviction_store(dvl_env env, u64_t va);
    dvl_op_item item;
    item = item_of(strided_op(1, 8, 3, sectors, va, 64'h4000));
    for (int n = 0; n < sectors; n++) void'(map_page(env, va + (u64_t'(n) << 14)));
    item.hold_commit = 1;
    store_data(env, item);
    return item;
  endfunction

  // an older store of 16 device elements in one line, held with the store under test. Each element is a
  // transaction of its own, and the unit was seen to start the next store's second pass only once they
  // are written, after the commit. Without it the second pass runs before the commit, ahead of the
  // change, and the walk check fails the round
  function dvl_op_item blocking_store(dvl_env env);
    dvl_op_item item;
    u64_t va;
    va = new_window();
    pt.map(va, NI_PA + (u64_t'(ni_pages) << 12), 0, FLAGS_RW);
    ni_pages++;
    item = item_of(unit_op(1, 8, 8, 0, 16, 0, va + u64_t'(64 * env.rng.range(0, 63))));
    item.hold_commit = 1;
    store_data(env, item);
    return item;
  endfunction

  function dvl_op_item unit_store(dvl_env env, u64_t page, output int k);
    dvl_op_item item;
    dvl_uop op;
    int eb;
    int vl;
    int below;
    int force_on[$];
    eb = 1 << env.rng.range(0, 3);
    op = unit_op(1, 8 * eb, 8 * eb, 3, 0, 0, 0);
    vl = env.rng.range(2, dvl_op_util::vlmax(op, env.cfg.vlen) < 256 / eb ? dvl_op_util::vlmax(op, env.cfg.vlen) : 256 / eb);
    below = env.rng.range(1, vl - 1);
    op.vl = vl;
    op.rs1 = page + 64'h1000 - u64_t'(below * eb);
    item = item_of(op);
    if (below > 1 && env.rng.chance(30)) op.vstart = env.rng.range(1, below - 1);
    k = env.rng.range(below, vl - 1);
    if (env.rng.chance(50)) begin
      force_on.push_back(env.rng.range(op.vstart, below - 1));
      force_on.push_back(k);
      random_mask(env, item, 40, force_on);
      for (int n = below; n < k; n++) item.v0_data[n/8][n%8] = 0;
    end else k = below;
    store_data(env, item);
    return item;
  endfunction

  function bit on_next_page(dvl_uop op, u64_t page, int element);
    return ((op.rs1 + op.rs2 * u64_t'(element)) >> 12) == (page >> 12) + 1;
  endfunction

  function dvl_op_item stride_store(dvl_env env, u64_t page, output int k);
    dvl_op_item item;
    dvl_uop op;
    int eb;
    int force_on[$];
    int first;
    longint stride;
    eb = 1 << env.rng.range(0, 3);
    stride = longint'(1024 + eb * env.rng.range(0, 16));
    op = strided_op(1, 8 * eb, 3, 8, page + u64_t'(eb * env.rng.range(0, 1023 / eb)), stride);
    op = fit(env, op);
    item = item_of(op);

    // masked now and then, sometimes with the first element on the page masked off
    if (env.rng.chance(50)) begin
      force_on.push_back(0);
      random_mask(env, item, 50, force_on);
      first = -1;
      for (int n = 0; n < op.vl && first < 0; n++) if (on_next_page(op, page, n)) first = n;
      if (first + 1 < op.vl && on_next_page(op, page, first + 1) && env.rng.chance(50)) begin
        item.v0_data[first/8][first%8] = 0;
        first++;
      end
      item.v0_data[first/8][first%8] = 1;
    end
    k = -1;
    for (int n = 0; n < op.vl && k < 0; n++) if (active(item, n) && on_next_page(op, page, n)) k = n;
    store_data(env, item);
    return item;
  endfunction

  // indices over three pages in shuffled order, element 0 on the first page
  function dvl_op_item index_store(dvl_env env, u64_t page, output int k);
    dvl_op_item item;
    dvl_uop op;
    u64_t indices[$];
    int sew;
    int index_eew;
    int pages[$];
    sew = 16 << env.rng.range(0, 2);
    index_eew = 16 << env.rng.range(0, $clog2(sew / 16));
    op = indexed_op(1, env.rng.chance(50), sew, index_eew, 8, page);
    op.vlmul = 3'd3;
    op = fit(env, op);
    item = item_of(op);
    for (int n = 0; n < op.vl; n++) pages.push_back(n == 0 ? 0 : env.rng.range(0, 2));
    pages[env.rng.range(1, op.vl - 1)] = 1;
    foreach (pages[n])
      indices.push_back((u64_t'(pages[n]) << 12) + u64_t'(sew / 8 * env.rng.range(0, 4096 / (sew / 8) - 1)));
    index_data(env, item, index_eew, indices);
    k = -1;
    foreach (pages[n]) if (k < 0 && pages[n] == 1) k = n;
    store_data(env, item);
    return item;
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item store;
    dvl_op_item again;
    dvl_uop check;
    u64_t window;
    u64_t evict;
    int k;
    int rounds;
    start(env);
    env.knobs.redispatch = 0;
    dvl_attr_steps::region(env, 1, NI_PA, 16, 1, 0, 0, 1);
    ctl = new();
    dvl_walk_ctl::current = ctl;
    sectors = 2 * (env.cfg.tlb_sets * env.cfg.tlb_ways + env.cfg.tlb_sp);
    rounds = op_count < 60 ? 6 : 12;
    // the older device store, the store under test and the evicting store are held together
    if (env.cfg.sq_depth < 3) begin
      env.fail($sformatf("store_repage: needs three store entries, the build has %0d", env.cfg.sq_depth));
      return;
    end
    for (int round = 0; round < rounds; round++) begin
      window = new_window();
      map_range(env, window, window + 64'h2fff);
      form.push_back(round % 3);
      case (round % 3)
        0: store = unit_store(env, window, k);
        1: store = stride_store(env, window, k);
        default: store = index_store(env, window, k);
      endcase
      store.hold_commit = 1;
      page_va.push_back(window + 64'h1000);
      pte_pa.push_back(pt.pte_pa(window + 64'h1000, 0));
      new_pte.push_back(changed_pte(env, pt.mems[0].rd64(pte_pa[round]), round / 3 + round));
      frame.push_back(pa_of(window + 64'h1000) & ~64'hfff);
      plan_fault(store.op, k);
      planned_faults++;

      // eviction pages of their own, one per sector, never resident before
      evict = next_window;
      next_window += (u64_t'(sectors) << 14) + 64'h10000;
      evict_va.push_back(evict);

      add_action(env, 3 * round + ARM, 0, 1);
      env.add(blocking_store(env));
      env.add(store);
      env.add(eviction_store(env, evict));
      add_action(env, 3 * round + CHANGE, 0, 1);
      add_drain(env);
      add_action(env, 3 * round + FIX, 0);
      add_sfence(env, 1, window + 64'h1000, 0, 0);
      again = store.clone();
      again.op = dvl_op_util::clone(store.op);
      again.op.vstart = k;
      again.hold_commit = 0;
      env.add(again);
      check = dvl_op_util::clone(store.op);
      check.store = 0;
      check.vm = 1;
      check.vstart = 0;
      if (dvl_op_util::indexed(check)) env.add(item_of(line_load(env, window + 64'h1000, 256)));
      else env.add(item_of(check));
      walks_at_change.push_back(-1);
      walks_at_fix.push_back(-1);
      wait_since.push_back(-1);
    end
  endfunction

  // the change waits for a walk of every eviction page and a quiet walker, or gives up after a while
  virtual function bit act_ready(dvl_env env, int step, longint cycle);
    longint last;
    int round;
    round = step / 3;
    if (step % 3 != CHANGE) return 1;
    if (wait_since[round] < 0) wait_since[round] = cycle;
    if (cycle > wait_since[round] + EVICT_LIMIT) begin
      evicted_late++;
      return 1;
    end
    if (env.walks_outstanding > 0) return 0;
    last = 0;
    for (int n = 0; n < sectors; n++) begin
      if (walks_of(evict_va[round] + (u64_t'(n) << 14)) == 0) return 0;
      if (ctl.last_answer[(evict_va[round]>>12)+u64_t'(4*n)] > last) last = ctl.last_answer[(evict_va[round]>>12)+u64_t'(4*n)];
    end
    return cycle > last + 16;
  endfunction

  virtual function void act(dvl_env env, int step);
    int round;
    round = step / 3;
    if (pt.mems.size() == 1) pt.mirror(env.model_mem);
    case (step % 3)
      ARM: begin
        env.commit_hold = 1;
        env.model.pass2_mem = env.model_mem.copy();
        env.model.pass2_mem.wr64(pte_pa[round], new_pte[round]);
        env.model.pass2_pages.delete();
        env.model.pass2_pages[page_va[round]>>12] = 1;
      end
      CHANGE: begin
        walks_at_change[round] = walks_of(page_va[round]);
        env.dut_mem.wr64(pte_pa[round], new_pte[round]);
        env.model_mem.wr64(pte_pa[round], new_pte[round]);
        env.model.pass2_mem = null;
        env.model.pass2_pages.delete();
        env.commit_hold = 0;
      end
      default: begin
        walks_at_fix[round] = walks_of(page_va[round]);
        pt.map(page_va[round], frame[round], 0, FLAGS_RW);
      end
    endcase
  endfunction

  virtual function void final_check(dvl_env env);
    dvl_random_cover coverage;
    int walked[3];
    check_planned(env);
    check_exact(env);
    foreach (page_va[n]) begin
      if (walks_at_change[n] < 0 || walks_at_fix[n] < 0) begin
        env.fail($sformatf("store_repage: round %0d never reached its page change", n));
        continue;
      end
      if (walks_at_fix[n] > walks_at_change[n]) walked[form[n]]++;
      else
        env.fail($sformatf("store_repage: round %0d page %h was not walked again after its change, so the eviction did not take its translation out",
                           n, page_va[n]));
    end
    if (evicted_late > 0)
      env.fail($sformatf("store_repage: %0d rounds changed the page before every eviction page was walked", evicted_late));
    $display("store_repage: %0d sectors per eviction, pages walked again in pass 2: %0d unit-stride, %0d strided, %0d indexed",
             sectors, walked[0], walked[1], walked[2]);
    coverage = new();
    coverage.add("precise.pass2_contiguous", walked[0]);
    coverage.add("precise.pass2_element", walked[1] + walked[2]);
    coverage.promise("precise.pass2_contiguous");
    coverage.promise("precise.pass2_element");
    coverage.report(env, name);
  endfunction
endclass

// loads of a non-idempotent region in bare mode, each held uncommitted for a while after its dispatch;
// no device read of the op may come before the commit, and the device sees its elements in order
class dvl_test_ni_bare extends dvl_test_corner_base;
  localparam u64_t NI_BASE = 64'h7000_0000;
  localparam u64_t RAM_BASE = 64'h0800_0000;

  u64_t held_base[$];
  int held_delay[$];

  function void masked(dvl_env env, dvl_op_item item, int first_on);
    item.op.vm = 0;
    item.op.vma = env.rng.chance(50);
    item.v0_data.delete();
    repeat (env.cfg.vlenb()) item.v0_data.push_back(env.rng.byte8());
    item.v0_data[first_on/8][first_on%8] = 1;
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_uop op;
    u64_t base;
    int eb;
    int vl;
    int below;
    int rounds;
    apply_plusargs();
    use_bare(env, RAM_BASE, 64'h10000, 0);
    dvl_walk_ctl::current = null;
    mild_backpressure(env);
    env.knobs.commit_pct = 100;
    dvl_attr_steps::region(env, 1, NI_BASE, 16, 1, 0, 0, 1);
    rounds = op_count / 6;
    for (int round = 0; round < rounds; round++) begin
      eb = 1 << env.rng.range(0, 3);
      for (int n = 0; n < env.rng.range(0, 2); n++)
        env.add(item_of(line_load(env, RAM_BASE + u64_t'(64 * env.rng.range(0, 1000)), 128)));
      base = NI_BASE + 64'h1000 * u64_t'(round % 12) + u64_t'(eb * env.rng.range(0, 200));
      case (round % 5)
        0: begin
          op = unit_op(0, 8 * eb, 8 * eb, 3, env.rng.range(2, 12), 0, base);
          item = item_of(op);
          if (env.rng.chance(40)) masked(env, item, env.rng.range(0, op.vl - 1));
        end
        1: begin
          op = strided_op(0, 8 * eb, 3, env.rng.range(2, 10), base + 64'h800,
                          (env.rng.chance(50) ? 1 : -1) * longint'(eb * env.rng.range(1, 40)));
          item = item_of(op);
        end
        2: begin
          op = indexed_op(0, env.rng.chance(50), 8 * eb, 16, env.rng.range(4, 12), base);
          op.vlmul = 3'd3;
          if (8 * eb < 16) op.vlmul = 3'd2;
          item = item_of(op);
          begin
            u64_t indices[$];
            for (int n = 0; n < 64; n++) indices.push_back(u64_t'(eb * env.rng.range(0, 3)));
            index_data(env, item, 16, indices);
          end
        end
        // idempotent elements below the region, then device elements
        3: begin
          below = env.rng.range(1, 8);
          op = unit_op(0, 8 * eb, 8 * eb, 3, below + env.rng.range(1, 6), 0, NI_BASE - u64_t'(below * eb));
          item = item_of(op);
        end
        default: begin
          op = unit_op(0, 8 * eb, 8 * eb, 0, 0, 0, base);
          op.nf = 3'(env.rng.range(1, 2));
          vl = dvl_op_util::vlmax(op, env.cfg.vlen);
          op.vl = env.rng.range(1, vl < 4 ? vl : 4);
          item = item_of(op);
        end
      endcase
      item.op = fit(env, item.op);
      item.commit_delay = env.rng.range(150, 400);
      held_base.push_back(item.op.rs1);
      held_delay.push_back(item.commit_delay);
      env.add(item);
      env.add(item_of(line_load(env, RAM_BASE + u64_t'(64 * env.rng.range(0, 1000)), 64)));
    end
  endfunction

  virtual function void final_check(dvl_env env);
    dvl_random_cover coverage;
    dvl_uop op;
    int index;
    int held;
    bit found;
    longint commit;
    held = 0;
    // nothing is flushed, so the held loads are accepted in program order
    index = -1;
    foreach (held_base[n]) begin
      found = 0;
      for (int d = index + 1; d < env.dispatch_ops.size() && !found; d++)
        if (!env.dispatch_ops[d].store && env.dispatch_ops[d].rs1 == held_base[n]) begin
          index = d;
          found = 1;
        end
      if (!found) begin
        env.fail($sformatf("ni_bare: load %0d at %h was never accepted", n, held_base[n]));
        continue;
      end
      op = env.dispatch_ops[index];
      if (!env.commit_cycles.exists(op.seq)) begin
        env.fail($sformatf("ni_bare: load %0d was never committed: %s", n, op.sprint()));
        continue;
      end
      commit = env.commit_cycles[op.seq];
      if (commit < env.dispatch_cycles[index] + longint'(held_delay[n]))
        env.fail($sformatf("ni_bare: load %0d committed at %0d, inside its hold from %0d for %0d cycles", n, commit,
                           env.dispatch_cycles[index], held_delay[n]));
      if (!env.ni.access_cycles.exists(op.seq) || env.ni.access_cycles[op.seq].size() == 0) begin
        env.fail($sformatf("ni_bare: load %0d made no device read: %s", n, op.sprint()));
        continue;
      end
      if (env.ni.access_cycles[op.seq][0] <= commit)
        env.fail($sformatf("ni_bare: load %0d read the device at cycle %0d, its commit was seen at %0d: %s", n,
                           env.ni.access_cycles[op.seq][0], commit, op.sprint()));
      else held++;
    end
    $display("ni_bare: %0d of %0d held loads read the device only after their commit, %0d device reads in all", held,
             held_base.size(), env.ni.accesses);
    coverage = new();
    coverage.add("precise.ni_bare_held", held);
    coverage.promise("precise.ni_bare_held");
    coverage.report(env, name);
  endfunction
endclass

// byte loads of 18 elements at offset 0x0d5 + 0x200 n of one non-idempotent 4 KB page in bare mode,
// spread over the beats of one line, each with slverr or decerr on its first beat, or on its second
// in odd rounds where it spans three beats, and followed by a load of 9 elements at 0x1d5 + 0x200 n
class dvl_test_ni_error_line extends dvl_test_corner_base;
  localparam u64_t NI_PAGE = 64'h7000_0000;
  localparam int FIRST_VL = 18;

  int rounds = 8;
  u64_t fail_base[$];
  int fail_k[$];

  virtual function void configure(dvl_env env);
    dvl_uop op;
    u64_t base;
    u64_t beat;
    u64_t last_beat;
    int beat_bytes;
    int beats;
    int k;
    apply_plusargs();
    use_bare(env, NI_PAGE, 4096, 0);
    dvl_walk_ctl::current = null;
    no_backpressure(env);
    dvl_attr_steps::region(env, 1, NI_PAGE, 12, 1, 0, 0, 1);
    beat_bytes = env.cfg.beat_bytes();
    for (int round = 0; round < rounds; round++) begin
      base = NI_PAGE + 64'h0d5 + 64'h200 * u64_t'(round);
      beat = base & ~u64_t'(beat_bytes - 1);
      last_beat = (base + u64_t'(FIRST_VL - 1)) & ~u64_t'(beat_bytes - 1);
      beats = int'((last_beat - beat) / u64_t'(beat_bytes)) + 1;
      if (beats > 2) beat += u64_t'(beat_bytes * (round % (beats - 1)));
      env.errs.resp[beat] = round / 2 % 2 ? 2'b11 : 2'b10;
      k = beat > base ? int'(beat - base) : 0;
      op = unit_op(0, 8, 8, 1, FIRST_VL, 0, base);
      op.vta = env.rng.chance(50);
      env.add(item_of(op));
      plan_fault(op, k);
      fail_base.push_back(base);
      fail_k.push_back(k);
      env.add(item_of(unit_op(0, 8, 8, 0, 9, 0, NI_PAGE + 64'h1d5 + 64'h200 * u64_t'(round))));
    end
  endfunction

  // the device saw every element up to the failing one once and no element after it
  virtual function void final_check(dvl_env env);
    u64_t pa;
    int count;
    int want;
    check_exact(env);
    foreach (env.sb.faulted[f])
      if (env.sb.faulted[f].expected.cause != 5'd5)
        env.fail($sformatf("%s: the model traps with cause %0d, 5 planned: %s", name, env.sb.faulted[f].expected.cause,
                           env.sb.faulted[f].op.sprint()));
    foreach (fail_base[n])
      for (int element = 0; element < FIRST_VL; element++) begin
        pa = fail_base[n] + u64_t'(element);
        count = env.ni.count_at.exists(pa) ? env.ni.count_at[pa] : 0;
        want = element <= fail_k[n] ? 1 : 0;
        if (count != want)
          env.fail($sformatf("%s: round %0d, failing at element %0d, read element %0d at %h %0d times, %0d expected",
                             name, n, fail_k[n], element, pa, count, want));
      end
    if (env.r_slverr + env.r_decerr != rounds)
      env.fail($sformatf("%s: %0d error beats taken for %0d rounds, one each expected", name,
                         env.r_slverr + env.r_decerr, rounds));
  endfunction
endclass

// loads whose own line request, with no next-page walk ahead of it, meets a non-canonical address:
// strided and indexed elements that jump out of the canonical range and unit-stride loads whose first
// active element lies outside it, in sv39 and then sv48
class dvl_test_noncanonical extends dvl_test_corner_base;
  dvl_pt_builder tables[2];
  int top[2];
  int traps[2];
  u64_t mode_base[2][$];

  function void add_csr(dvl_env env, bit [3:0] mode, u64_t root_ppn);
    dvl_op_item item;
    item = new();
    item.kind = ITEM_CSR;
    item.satp_mode = mode;
    item.root_ppn = root_ppn;
    item.asid = env.xcfg.asid;
    item.priv = 2'd1;
    env.add(item);
  endfunction

  function void map_in(int mode, u64_t va);
    tables[mode].map(va & ~64'hfff, next_pa, 0, FLAGS_RW);
    next_pa += 64'h1000;
  endfunction

  // k elements below the boundary of the low half, or above that of the high half going down
  function dvl_op_item stride_load(dvl_env env, int mode, bit down, output int k);
    dvl_uop op;
    u64_t span;
    u64_t boundary;
    int eb;
    eb = 1 << env.rng.range(0, 3);
    span = u64_t'(1) << env.rng.range(20, top[mode] - 4);
    op = strided_op(0, 8 * eb, 3, 0, 0, 0);
    op.vl = env.rng.range(2, 8);
    k = env.rng.range(1, op.vl - 1);
    boundary = u64_t'(1) << top[mode];
    if (down) begin
      op.rs1 = ~(boundary - 1) + u64_t'(k - 1) * span + u64_t'(eb * env.rng.range(0, 4095 / eb));
      op.rs2 = -span;
    end else begin
      op.rs1 = boundary - u64_t'(k) * span + u64_t'(eb * env.rng.range(0, 4095 / eb));
      op.rs2 = span;
    end
    for (int n = 0; n < k; n++) map_in(mode, op.rs1 + op.rs2 * u64_t'(n));
    return item_of(op);
  endfunction

  function dvl_op_item index_load(dvl_env env, int mode, output int k);
    dvl_op_item item;
    dvl_uop op;
    u64_t indices[$];
    u64_t page;
    int sew;
    sew = 8 << env.rng.range(0, env.cfg.vlen >= 256 ? 3 : 2);
    page = next_window + 64'h3000;
    next_window += 64'h10000;
    map_in(mode, page);
    op = indexed_op(0, env.rng.chance(50), sew, 64, 0, page);
    op.vl = env.rng.range(2, dvl_op_util::vlmax(op, env.cfg.vlen) < 8 ? dvl_op_util::vlmax(op, env.cfg.vlen) : 8);
    k = env.rng.range(1, op.vl - 1);
    item = item_of(op);
    for (int n = 0; n < op.vl; n++) begin
      if (n < k) indices.push_back(u64_t'(sew / 8 * env.rng.range(0, 4096 / (sew / 8) - 1)));
      else if (n == k || env.rng.chance(50))
        indices.push_back((u64_t'(1) << top[mode]) + u64_t'(sew / 8 * env.rng.range(0, 4096 / (sew / 8) - 1)));
      else indices.push_back(u64_t'(sew / 8 * env.rng.range(0, 4096 / (sew / 8) - 1)));
    end
    index_data(env, item, 64, indices);
    return item;
  endfunction

  // a first active element outside the range, at element 0 or reached by vstart or a mask
  function dvl_op_item unit_load(dvl_env env, int mode, bit inside_op, bit ff, output int k);
    dvl_op_item item;
    dvl_uop op;
    u64_t boundary;
    int eb;
    eb = 1 << env.rng.range(0, 3);
    op = unit_op(0, 8 * eb, 8 * eb, 3, 0, 0, 0);
    op.vl = env.rng.range(2, dvl_op_util::vlmax(op, env.cfg.vlen) < 24 ? dvl_op_util::vlmax(op, env.cfg.vlen) : 24);
    if (ff) op.umop = 5'b10000;
    boundary = u64_t'(1) << top[mode];
    if (inside_op) begin
      // a base no earlier op has, because planned ops are told apart by their base
      for (int tries = 0; tries < 50; tries++) begin
        k = env.rng.range(1, op.vl - 1);
        op.rs1 = boundary - u64_t'(k * eb);
        if (!(op.rs1 inside {exact_base})) break;
      end
    end else begin
      k = 0;
      op.rs1 = (env.rng.chance(50) ? boundary : 64'h8000_0000_0000_0000) + u64_t'(eb * env.rng.range(0, 100000));
    end
    item = item_of(op);
    start_at(env, item, k);
    return item;
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    int k;
    int rounds;
    start(env);
    tables[0] = pt;
    tables[1] = new(env.dut_mem, 4'd9, 64'h0100_0000);
    top[0] = 38;
    top[1] = 47;
    rounds = op_count < 60 ? 12 : 24;
    for (int mode = 0; mode < 2; mode++) begin
      if (mode == 1) begin
        add_csr(env, 4'd9, tables[1].root_ppn());
        add_sfence(env, 0, 0, 0, 0);

        // sv39 would fault here, sv48 maps it
        map_in(1, 64'h0000_4000_0000_0000);
        env.add(item_of(line_load(env, 64'h0000_4000_0000_0000 + u64_t'(64 * env.rng.range(0, 60)), 128)));
      end
      for (int round = 0; round < rounds; round++) begin
        case (round % 6)
          0: item = stride_load(env, mode, 0, k);
          1: item = stride_load(env, mode, 1, k);
          2: item = index_load(env, mode, k);
          3: item = unit_load(env, mode, 0, round % 12 == 9, k);
          4: item = unit_load(env, mode, 1, 0, k);
          default: item = unit_load(env, mode, 1, 1, k);
        endcase
        plan_fault(item.op, k);
        planned_faults++;
        mode_base[mode].push_back(item.op.rs1);
        env.add(item);
        env.add(item_of(line_load(env, 64'h0000_0030_0000_0000 + u64_t'(64 * env.rng.range(0, 60)), 64)));
      end
    end
    map_in(0, 64'h0000_0030_0000_0000);
    map_in(1, 64'h0000_0030_0000_0000);
  endfunction

  virtual function void final_check(dvl_env env);
    dvl_random_cover coverage;
    check_planned(env);
    check_exact(env);
    foreach (env.cpl_ops[n])
      for (int mode = 0; mode < 2; mode++)
        foreach (mode_base[mode][b])
          if (env.cpl_ops[n].rs1 == mode_base[mode][b] &&
              ((env.cpl_log[n].status == `DVL_CPL_TRAP && env.cpl_log[n].cause == `DVL_CAUSE_LD_PAGE) ||
               env.cpl_log[n].status == `DVL_CPL_TRIM))
            traps[mode]++;
    $display("noncanonical: %0d sv39 and %0d sv48 loads stopped at their non-canonical element", traps[0], traps[1]);
    coverage = new();
    coverage.add("precise.noncanonical_sv39", traps[0]);
    coverage.add("precise.noncanonical_sv48", traps[1]);
    coverage.promise("precise.noncanonical_sv39");
    coverage.promise("precise.noncanonical_sv48");
    coverage.report(env, name);
  endfunction
endclass
