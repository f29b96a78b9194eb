typedef enum int {
  PLACE_NONE,
  PLACE_PAGE,
  PLACE_PERM,
  PLACE_ACCESS,
  PLACE_AXI,
  PLACE_KINDS
} dvl_place_e;

typedef enum int {
  FORM_UNIT,
  FORM_STRIDE,
  FORM_INDEX,
  FORM_WHOLE,
  FORM_MASK
} dvl_form_e;

// attribute table region written as three apb steps, base first
class dvl_attr_steps;
  static function void write(dvl_env env, int addr, bit [31:0] data);
    dvl_op_item item;
    item = new();
    item.kind = ITEM_APB;
    item.apb_addr = 12'(addr);
    item.apb_data = data;
    env.add(item);
  endfunction

  static function void region(dvl_env env, int index, u64_t base, int size, bit ni, bit noload,
                              bit nostore, bit enable);
    write(env, index * 16 + 4, {base[31:12], 12'd0});
    write(env, index * 16 + 8, {16'd0, base[47:32]});
    write(env, index * 16, {18'd0, 6'(size), 4'd0, nostore, noload, ni, enable});
  endfunction
endclass

// remaps a faulting page and clears an injected error, ahead of a resumed op
class dvl_fix_fault extends dvl_action;
  dvl_pt_builder pt;
  u64_t va;
  u64_t pa;
  bit remap;
  bit clear_error;
  u64_t error_pa;

  virtual function void apply(dvl_env env);
    bit mirrored;
    mirrored = 0;
    foreach (pt.mems[n]) if (pt.mems[n] == env.model_mem) mirrored = 1;
    if (!mirrored) pt.mirror(env.model_mem);
    if (remap) pt.map(va, pa, 0, 8'hc7);
    if (clear_error) env.errs.resp.delete(error_pa);
  endfunction
endclass

// ops placed so that one chosen element (segment) and field meets a chosen fault
class dvl_test_fault_base extends dvl_test_base;
  localparam bit [7:0] FLAGS_NO_A = 8'h87;

  u64_t next_va = 64'h0000_0030_0000_0000;
  u64_t next_pa = 64'h0800_0000;
  u64_t access_pa = 64'h6000_0000;
  u64_t ni_pa = 64'h7000_0000;
  int access_pages;
  int ni_pages;

  // where the last placed op meets its fault
  u64_t fault_va;
  u64_t fault_pa;
  u64_t error_pa;
  bit error_set;

  // sv39 paging, and region 0 as a no-load and no-store window for access faults
  function void setup(dvl_env env);
    start_paging(env, 4'd8, 64'h0010_0000);
    env.fence_va = next_va;
    env.fence_bytes = 4096;
    dvl_attr_steps::region(env, 0, access_pa, 24, 0, 1, 1, 1);
  endfunction

  function u64_t good_page();
    u64_t pa;
    pa = next_pa;
    next_pa += 64'h1000;
    return pa;
  endfunction

  function u64_t ni_page();
    u64_t pa;
    pa = ni_pa + (u64_t'(ni_pages) << 12);
    ni_pages++;
    return pa;
  endfunction

  function void map_fault_page(dvl_env env, u64_t va, dvl_place_e kind);
    u64_t pa;
    fault_pa = good_page();
    case (kind)
      PLACE_PAGE: ;
      PLACE_PERM: pt.map(va, fault_pa, 0, FLAGS_NO_A);
      PLACE_ACCESS: begin
        if (env.cfg.pa_w < 56 && env.rng.chance(50))
          pa = (u64_t'(1) << env.cfg.pa_w) + (u64_t'(env.rng.range(0, 255)) << 12);
        else begin
          pa = access_pa + (u64_t'(access_pages) << 12);
          access_pages++;
        end
        pt.map(va, pa, 0, FLAGS_RW);
      end
      default: pt.map(va, fault_pa, 0, FLAGS_RW);
    endcase
  endfunction

  // one op of a form with legal widths for nf fields; the caller places it
  function dvl_op_item make_op(dvl_env env, dvl_form_e form, bit store, int nf, bit masked, bit ff);
    dvl_uop op;
    dvl_op_item item;
    int eew;
    int sew;
    int vlmul;
    bit found;
    op = unit_op(store, 8, 8, 0, 0, 0, 0);
    case (form)
      FORM_WHOLE: begin
        op.umop = 5'b01000;
        op.nf = 3'(nf - 1);
        op.width = store ? 3'b000 : dvl_op_util::eew_width(8 << env.rng.range(0, 3));
        op.vsew = 3'(env.rng.range(0, 3));
        op.vlmul = 3'(env.rng.range(0, 3));
        op.vl = env.rng.range(0, dvl_op_util::vlmax(op, env.cfg.vlen));
      end
      FORM_MASK: begin
        op.umop = 5'b01011;
        op.vlmul = 3'd3;
        op.vl = env.rng.range(1, env.cfg.vlen);
      end
      default: begin
        found = 0;
        for (int tries = 0; tries < 400 && !found; tries++) begin
          eew = 8 << env.rng.range(0, 3);
          sew = 8 << env.rng.range(0, 3);
          vlmul = env.rng.range(0, 6);
          if (vlmul > 3) vlmul++;
          found = dvl_op_util::legal_vtype(eew, sew, dvl_op_util::lmul8(3'(vlmul)), nf - 1, form == FORM_INDEX);
        end
        if (!found) $fatal(1, "no legal vtype for %0d fields", nf);
        op = unit_op(store, eew, sew, vlmul, 0, 0, 0);
        op.nf = 3'(nf - 1);
        if (form == FORM_STRIDE) op.mop = 2'b10;
        if (form == FORM_INDEX) op.mop = env.rng.chance(50) ? 2'b01 : 2'b11;
        if (ff && !store) op.umop = 5'b10000;
        op.vl = random_vl(env, dvl_op_util::vlmax(op, env.cfg.vlen));
        op.vm = !masked;
        op.vta = env.rng.chance(50);
        op.vma = env.rng.chance(50);
      end
    endcase
    item = item_of(op);
    return item;
  endfunction

  // 0 the first active element, 1 the last, 2 an element that starts a lane word, row or register
  function int position(dvl_env env, dvl_uop op, int which);
    int evl;
    int eb;
    int candidates[$];
    int step;
    evl = dvl_op_util::evl(op, env.cfg.vlenb());
    eb = dvl_op_util::data_eew(op) / 8;
    op.vstart = 0;
    if (evl < 1) return -1;
    case (which)
      0: begin
        if (evl > 1 && env.rng.chance(40)) op.vstart = env.rng.range(1, evl - 1);
        return op.vstart;
      end
      1: begin
        if (evl > 2 && env.rng.chance(20)) op.vstart = env.rng.range(1, evl - 2);
        return evl - 1;
      end
      default: begin
        step = 8 / eb;
        if (step >= 1 && step < evl) candidates.push_back(step);
        step = 8 * env.cfg.nlanes / eb;
        if (step < evl) candidates.push_back(step);
        if (2 * step < evl) candidates.push_back(2 * step);
        step = env.cfg.vlenb() / eb;
        if (step < evl) candidates.push_back(step);
        if (candidates.size() == 0) return evl - 1;
        return candidates[env.rng.range(0, candidates.size() - 1)];
      end
    endcase
  endfunction

  // element k, field f at a page F (or a beat of it for axi errors) that carries the fault;
  // every lower element sits below it on good pages, and the page above F is good as well
  function void place(dvl_env env, dvl_op_item item, int k, int field, dvl_place_e kind, bit first_active);
    dvl_uop op;
    int eb;
    int nf;
    int index_eb;
    int capacity;
    u64_t below;
    u64_t offset;
    u64_t window;
    u64_t page;
    u64_t target_va;
    u64_t value;
    longint stride;
    int pages_below;
    int beat;
    op = item.op;
    eb = dvl_op_util::data_eew(op) / 8;
    nf = (dvl_op_util::whole(op) || dvl_op_util::mask_op(op)) ? 1 : int'(op.nf) + 1;
    beat = env.cfg.beat_bytes();

    // target offset inside F, off the page start only for axi errors outside a straddle
    offset = 0;
    if (kind == PLACE_AXI && field == 0 && env.rng.chance(50)) offset = u64_t'(env.rng.range(0, 4096 / beat - 1) * beat);

    // distance from the base to the target
    stride = 0;
    window = 0;
    if (op.mop == 2'b10) begin
      stride = longint'(nf * eb + env.rng.range(0, 8) * eb);
      if (env.rng.chance(20) && k <= 64) stride = 64 * env.rng.range(1, 4);
      if (env.rng.chance(10) && k <= 8) stride = 4096 + eb * env.rng.range(0, 3);
      if (stride < nf * eb) stride = nf * eb;
      below = u64_t'(stride * k + field * eb);
    end else if (dvl_op_util::indexed(op)) begin
      index_eb = dvl_op_util::width_eew(op.width) / 8;
      window = index_eb == 1 ? 128 : 4096;
      below = window;
    end else below = u64_t'((k * nf + field) * eb);

    // pages: good ones below F, F, a good page above it, then a gap
    pages_below = below > offset ? int'((below - offset + 4095) / 4096) : 0;
    page = next_va;
    for (int n = 0; n < pages_below; n++) pt.map(page + (u64_t'(n) << 12), good_page(), 0, FLAGS_RW);
    fault_va = page + (u64_t'(pages_below) << 12);
    map_fault_page(env, fault_va, kind);
    pt.map(fault_va + 4096, good_page(), 0, FLAGS_RW);
    next_va = fault_va + 3 * 4096;
    target_va = fault_va + offset;
    op.rs1 = target_va - below;
    op.rs2 = u64_t'(stride);

    error_set = 0;
    if (kind == PLACE_AXI) begin
      error_pa = fault_pa + offset;
      env.errs.resp[error_pa] = env.rng.chance(50) ? 2'b10 : 2'b11;
      error_set = 1;
    end

    // indices below the target, element k on it, some runs with repeated values
    if (dvl_op_util::indexed(op)) begin
      u64_t pool[3];
      bit repeats;
      capacity = dvl_op_util::index_regs(op) * env.cfg.vlenb() / index_eb;
      repeats = env.rng.chance(20);
      foreach (pool[n]) pool[n] = u64_t'(env.rng.range(0, int'((window - nf * eb) / eb))) * eb;
      item.vs2_data.delete();
      for (int i = 0; i < capacity; i++) begin
        if (i == k) value = window - u64_t'(field * eb);
        else if (repeats) value = pool[env.rng.range(0, 2)];
        else value = u64_t'(env.rng.range(0, int'((window - nf * eb) / eb))) * eb;
        for (int b = 0; b < index_eb; b++) item.vs2_data.push_back(value[8*b+:8]);
      end
    end

    // mask with element k active, and nothing active below it when it is the first
    if (!op.vm) begin
      bit [7:0] bits;
      item.v0_data.delete();
      for (int b = 0; b < env.cfg.vlenb(); b++) begin
        bits = env.rng.byte8();
        for (int i = 0; i < 8; i++) begin
          if (8 * b + i == k) bits[i] = 1;
          if (first_active && 8 * b + i < k) bits[i] = 0;
        end
        item.v0_data.push_back(bits);
      end
    end
  endfunction

  // a later op resumes at vstart = k once the page is remapped and the error cleared
  function void add_resume(dvl_env env, dvl_op_item item, int k, dvl_place_e kind);
    dvl_fix_fault fix;
    dvl_op_item step;
    dvl_op_item again;
    fix = new();
    fix.pt = pt;
    fix.va = fault_va;
    fix.pa = good_page();
    fix.remap = kind != PLACE_AXI;
    fix.clear_error = error_set;
    fix.error_pa = error_pa;
    step = new();
    step.kind = ITEM_ACTION;
    step.action = fix;
    env.add(step);
    step = new();
    step.kind = ITEM_SFENCE;
    step.rs1_valid = 1;
    step.vaddr = fault_va;
    step.rs2_valid = 0;
    env.add(step);
    again = item.clone();
    again.op = dvl_op_util::clone(item.op);
    again.op.vstart = k;
    env.add(again);
  endfunction

  function dvl_place_e next_kind(dvl_env env, ref int turn);
    dvl_place_e kind;
    kind = dvl_place_e'(turn % PLACE_KINDS);
    turn++;
    return kind;
  endfunction
endclass

// faults on the first, the last and lane-boundary elements (segments) of the given forms and
// field counts, masked and unmasked, loads and stores; straddle puts the faulting field past a
// page start, so the segment straddles the faulting page
class dvl_test_seg_fault extends dvl_test_fault_base;
  bit straddle;
  dvl_form_e forms[$];
  int nf_min = 2;
  int nf_max = 8;
  int rounds = 1;

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    int k;
    int field;
    int turn;
    bit store;
    dvl_place_e kind;
    apply_plusargs();
    setup(env);
    mild_backpressure(env);
    if (forms.size() == 0) forms = '{FORM_UNIT, FORM_STRIDE, FORM_INDEX};
    turn = env.rng.range(0, PLACE_KINDS - 1);
    for (int round = 0; round < rounds; round++)
      foreach (forms[f])
        for (int nf = nf_min; nf <= nf_max; nf++)
          for (int s = 0; s < 2; s++)
            for (int which = 0; which < 3; which++) begin
              store = s == 1;
              item = make_op(env, forms[f], store, nf, env.rng.chance(50),
                             forms[f] == FORM_UNIT && env.rng.chance(30));
              k = position(env, item.op, which);
              if (k < 0) continue;
              kind = next_kind(env, turn);
              if (straddle && kind == PLACE_NONE) kind = PLACE_PAGE;
              if (nf == 1) field = 0;
              else if (straddle) field = env.rng.range(1, nf - 1);
              else field = env.rng.chance(50) ? 0 : env.rng.range(0, nf - 1);
              place(env, item, k, field, kind, which == 0);
              env.add(item);
            end
  endfunction
endclass

// whole-register and mask loads and stores with faults on the first, last and lane-boundary elements
class dvl_test_whole_mask_fault extends dvl_test_fault_base;
  virtual function void configure(dvl_env env);
    dvl_op_item item;
    int k;
    int turn;
    dvl_place_e kind;
    apply_plusargs();
    setup(env);
    mild_backpressure(env);
    turn = env.rng.range(0, PLACE_KINDS - 1);
    for (int round = 0; round < 3; round++)
      for (int regs = 1; regs <= 8; regs *= 2)
        for (int s = 0; s < 2; s++)
          for (int which = 0; which < 3; which++) begin
            item = make_op(env, (regs == 8 && round == 2) ? FORM_MASK : FORM_WHOLE, s == 1, regs, 0, 0);
            k = position(env, item.op, which);
            if (k < 0) continue;
            kind = next_kind(env, turn);
            place(env, item, k, 0, kind, which == 0);
            env.add(item);
          end
    for (int n = 0; n < 24; n++) begin
      item = make_op(env, FORM_MASK, env.rng.chance(50), 1, 0, 0);
      k = position(env, item.op, n % 3);
      kind = next_kind(env, turn);
      place(env, item, k, 0, kind, n % 3 == 0);
      env.add(item);
    end
  endfunction
endclass

// fault-only-first trimming and resumption at vstart = k after a trap; the contiguous classes
// alone, or segment ff loads with strided and indexed resumption
class dvl_test_ff_resume extends dvl_test_fault_base;
  bit segments;

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_place_e kind;
    dvl_form_e form;
    int k;
    int nf;
    int turn;
    apply_plusargs();
    setup(env);
    mild_backpressure(env);
    turn = 1;

    // trims above element 0, traps on it, and a resumed ff load trimmed at its first element
    for (int n = 0; n < 48; n++) begin
      kind = dvl_place_e'(1 + n % 4);
      nf = segments ? env.rng.range(2, 8) : 1;
      item = make_op(env, FORM_UNIT, 0, nf, env.rng.chance(40), 1);
      case (n % 4)
        0: k = 0;
        1: k = position(env, item.op, 0);
        2: k = position(env, item.op, 2);
        default: k = position(env, item.op, 1);
      endcase
      if (k < 0) continue;
      place(env, item, k, nf > 1 ? env.rng.range(0, nf - 1) : 0, kind, 1);
      env.add(item);
      if (n % 4 == 3) add_resume(env, item, k, kind);
    end

    // every class traps at k, then runs again from vstart = k with the fault removed
    for (int n = 0; n < 30; n++) begin
      kind = dvl_place_e'(1 + n % 4);
      if (segments) form = dvl_form_e'(n % 3);
      else form = (n % 3 == 0) ? FORM_UNIT : (n % 3 == 1) ? FORM_WHOLE : FORM_MASK;
      nf = (form == FORM_WHOLE) ? (1 << env.rng.range(0, 3)) : (form == FORM_MASK || !segments) ? 1 :
          (form == FORM_UNIT ? env.rng.range(2, 8) : env.rng.range(1, 8));
      item = make_op(env, form, env.rng.chance(40), nf, form <= FORM_INDEX && env.rng.chance(40), 0);
      k = position(env, item.op, (n / 3) % 3);
      if (k < 0) continue;
      place(env, item, k, 0, kind, (n / 3) % 3 == 0);
      env.add(item);
      add_resume(env, item, k, kind);
    end
  endfunction
endclass

// device order of non-idempotent regions, checked by the environment against the model; the store
// variant writes device memory with unit-stride, whole-register and mask stores alone
class dvl_test_ni_order extends dvl_test_fault_base;
  bit stores_only;

  function u64_t map_ni(int pages, int skip);
    u64_t va;
    va = next_va;
    for (int n = 0; n < pages; n++) if (n != skip) pt.map(va + (u64_t'(n) << 12), ni_page(), 0, FLAGS_RW);
    next_va = va + (u64_t'(pages + 1) << 12);
    return va;
  endfunction

  function dvl_uop element_op(bit store, int eew, int vl, u64_t base);
    dvl_uop op;
    op = unit_op(store, eew, eew, 3, vl, 0, base);
    return op;
  endfunction

  function void masked(dvl_env env, dvl_op_item item);
    item.op.vm = 0;
    item.v0_data.delete();
    repeat (env.cfg.vlenb()) item.v0_data.push_back(env.rng.byte8() | 8'h01);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_uop op;
    u64_t va;
    u64_t pa;
    int eb;
    int vl;
    int pages;
    int middle;
    bit [1:0] resp;
    apply_plusargs();
    setup(env);
    dvl_attr_steps::region(env, 1, ni_pa, 22, 1, 0, 0, 1);
    mild_backpressure(env);
    env.knobs.commit_pct = 40;
    env.knobs.ptw_lat_min = 30;
    env.knobs.ptw_lat_max = 90;

    for (int n = 0; n < op_count / 4 && stores_only; n++) begin
      eb = 1 << env.rng.range(0, 3);
      va = map_ni(1, -1);
      vl = env.rng.range(2, 12);
      op = element_op(1, 8 * eb, vl, va + u64_t'(env.rng.range(0, 200) * eb));
      case (n % 4)
        1: begin
          middle = env.rng.range(1, vl - 1);
          pa = ni_pa + (u64_t'(ni_pages - 1) << 12) + (op.rs1 & 64'hfff) + u64_t'(middle * eb);
          env.errs.resp[pa & ~u64_t'(env.cfg.beat_bytes() - 1)] = env.rng.chance(70) ? 2'b10 : 2'b11;
        end
        2: begin
          op.umop = 5'b01000;
          op.width = 3'b000;
          op.nf = 3'd0;
          op.rs1 = va;
        end
        3: begin
          op.umop = 5'b01011;
          op.width = 3'b000;
          op.vsew = 3'd0;
          op.vl = env.rng.range(1, 80);
          op.rs1 = va + u64_t'(env.rng.range(0, 100));
        end
        default: ;
      endcase
      item = item_of(op);
      if (n % 4 == 0 && env.rng.chance(50)) masked(env, item);
      env.add(item);

      // an ordinary load between them
      pa = good_page();
      pt.map(next_va, pa, 0, FLAGS_RW);
      env.add(item_of(element_op(0, 64, env.rng.range(1, 8), next_va)));
      next_va += 64'h2000;
    end

    for (int n = 0; n < op_count / 4 && !stores_only; n++) begin
      eb = 1 << env.rng.range(0, 3);
      case (n % 6)
        // strided, one element a page; elements 1 and up are in the tlb and element 0 misses it,
        // or has no mapping at all
        0: begin
          pages = env.rng.range(3, 6);
          va = map_ni(pages, env.rng.chance(25) ? 0 : -1);
          for (int p = 1; p < pages; p++) env.add(item_of(element_op(0, 8 * eb, 1, va + (u64_t'(p) << 12))));
          op = element_op(0, 8 * eb, pages, va + u64_t'(env.rng.range(0, 63) * eb));
          op.mop = 2'b10;
          op.rs2 = 4096;
          item = item_of(op);
          if (env.rng.chance(25)) masked(env, item);
          env.add(item);
        end

        // indexed with repeated indices, every element its own read
        1: begin
          va = map_ni(1, -1);
          op = element_op(env.rng.chance(30), 8 * eb, env.rng.range(4, 16), va);
          op.mop = env.rng.chance(50) ? 2'b01 : 2'b11;
          op.width = 3'b101;
          op.vlmul = 3'd0;
          item = item_of(op);
          vl = dvl_op_util::index_regs(op) * env.cfg.vlenb() / 2;
          for (int i = 0; i < vl; i++) begin
            bit [15:0] index;
            index = 16'(env.rng.range(0, 3) * 2 * eb);
            item.vs2_data.push_back(index[7:0]);
            item.vs2_data.push_back(index[15:8]);
          end
          if (op.vl > dvl_op_util::vlmax(op, env.cfg.vlen)) op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
          env.add(item);
        end

        // an error on a middle element stops the op there, loads and stores
        2: begin
          va = map_ni(2, -1);
          vl = env.rng.range(4, 12);
          op = element_op(env.rng.chance(40), 8 * eb, vl, va + u64_t'(env.rng.range(0, 3) * 8));
          op.mop = 2'b10;
          op.rs2 = 64;
          middle = env.rng.range(1, vl - 2);
          pa = ni_pa + (u64_t'(ni_pages - 2) << 12) + (op.rs1 & 64'hfff) + u64_t'(64 * middle);
          resp = env.rng.chance(70) ? 2'b10 : 2'b11;
          env.errs.resp[pa & ~u64_t'(env.cfg.beat_bytes() - 1)] = resp;
          env.add(item_of(op));
        end

        // unit-stride stores and loads, one element per access, masked now and then
        3: begin
          va = map_ni(1, -1);
          vl = env.rng.range(2, 10);
          op = element_op(1, 8 * eb, vl, va + u64_t'(env.rng.range(0, 100) * eb));
          item = item_of(op);
          if (env.rng.chance(30)) masked(env, item);
          env.add(item);
          op = dvl_op_util::clone(op);
          op.store = 0;
          item = item_of(op);
          if (env.rng.chance(30)) masked(env, item);
          env.add(item);
        end

        // segments: every field its own access
        4: begin
          va = map_ni(1, -1);
          op = unit_op(env.rng.chance(40), 8 * eb, 8 * eb, 0, 0, 0, va + u64_t'(env.rng.range(0, 60) * eb));
          op.nf = 3'(env.rng.range(1, 3));
          op.vl = env.rng.range(1, dvl_op_util::vlmax(op, env.cfg.vlen) < 4 ? dvl_op_util::vlmax(op, env.cfg.vlen) : 4);
          env.add(item_of(op));
        end

        // ordinary traffic around a non-idempotent load, so commit lags behind issue
        default: begin
          pa = good_page();
          va = next_va;
          pt.map(va, pa, 0, FLAGS_RW);
          next_va += 64'h2000;
          env.add(item_of(element_op(1, 64, env.rng.range(1, 16), va)));
          env.add(item_of(element_op(0, 64, env.rng.range(1, 16), va)));
          env.add(item_of(element_op(0, 8 * eb, env.rng.range(1, 6), map_ni(1, -1) + u64_t'(eb * env.rng.range(0, 8)))));
          env.add(item_of(element_op(0, 64, env.rng.range(1, 16), va + 512)));
        end
      endcase
    end
  endfunction

  virtual function void final_check(dvl_env env);
    if (env.ni.accesses == 0) env.fail("ni_order: no access reached a non-idempotent region");
  endfunction
endclass

// random ops of every class over a window with unmapped, no-access, non-idempotent and erroring
// pages, with flushes, fences and attribute table writes between ops; the contiguous variant keeps
// to unit-stride, whole-register, mask and fault-only-first ops and leaves out device memory
class dvl_test_random_faults extends dvl_test_random_mix;
  localparam u64_t ACCESS_PA = 64'h6000_0000;
  localparam u64_t NI_PA = 64'h7000_0000;

  // generator and error map changes of a variant, made before the first op is generated
  virtual function void tune(dvl_env env, u64_t good[$]);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_uop op;
    dvl_op_item item;
    dvl_op_kind_e kind;
    u64_t pa;
    u64_t good[$];
    int pages;
    int role;
    op_count = 2000;
    faults = 1;
    apply_plusargs();
    pages = 32;
    region_va = 64'h0000_0012_3400_0000;
    region_bytes = pages * 4096;
    start_paging(env, 4'd8, 64'h0010_0000);
    env.fence_va = region_va;
    env.fence_bytes = region_bytes;

    // most pages are ordinary; a few fault, deny access or are device memory
    for (int p = 0; p < pages; p++) begin
      role = (p % 16 == 5) ? 1 : (p == 11) ? 2 : (p == 19) ? 3 : (p % 16 == 13) ? 4 : 0;
      case (role)
        1: ;
        2: pt.map(region_va + (u64_t'(p) << 12), 64'h0500_0000 + (u64_t'(p) << 12), 0, 8'h87);
        3: pt.map(region_va + (u64_t'(p) << 12), ACCESS_PA + (u64_t'(p) << 12), 0, FLAGS_RW);
        4: pt.map(region_va + (u64_t'(p) << 12), NI_PA + (u64_t'(p) << 12), 0, FLAGS_RW);
        default: begin
          pa = 64'h0400_0000 + (u64_t'(env.rng.range(0, 8191)) << 12);
          pt.map(region_va + (u64_t'(p) << 12), pa, 0, FLAGS_RW);
          env.fill_random(pa, 4096);
          good.push_back(pa);
        end
      endcase
    end
    for (int n = 0; n < 8; n++) begin
      pa = good[env.rng.range(0, good.size() - 1)] + u64_t'(env.rng.range(0, 63) * 64);
      env.errs.resp[pa & ~u64_t'(env.cfg.beat_bytes() - 1)] = env.rng.chance(50) ? 2'b10 : 2'b11;
    end

    mild_backpressure(env);
    budget(env);
    env.knobs.flush_permille = 4;
    env.knobs.sfence_after_flush_pct = 25;
    dvl_attr_steps::region(env, 0, ACCESS_PA, 24, 0, 1, 1, 1);

    // a whole-register load of eight registers from device memory reads every byte on its own, at
    // about 25 cycles a read with this memory, and completes only after the last one
    if (!contiguous_only && 8 * env.cfg.vlenb() * 40 > env.knobs.stall_limit)
      env.knobs.stall_limit = 8 * env.cfg.vlenb() * 40;
    dvl_attr_steps::region(env, 1, NI_PA, 24, !contiguous_only, 0, 0, 1);

    gen = new(env.cfg);
    gen.add_window(region_va, region_va + u64_t'(region_bytes));
    gen.segment_pct = contiguous_only ? 0 : 15;
    gen.misalign_pct = 2;
    gen.index_max = 16 * 1024;
    tune(env, good);
    for (int i = 0; i < op_count; i++) begin
      // a table write now and then over one ordinary page: it turns device memory or no-load
      if (i % 200 == 199) begin
        pa = good[env.rng.range(0, good.size() - 1)];
        dvl_attr_steps::region(env, 2, pa, 12, !contiguous_only && env.rng.chance(50), env.rng.chance(30),
                       env.rng.chance(30), env.rng.chance(70));
      end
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
endclass

// attribute table writes between ops: no-load and no-store regions of every size, unaligned bases,
// disabled regions, and bare mode; each write flushes the tlb, so the next op sees the new bits
class dvl_test_attr_table extends dvl_test_fault_base;
  virtual function void configure(dvl_env env);
    u64_t va[8];
    u64_t pa[8];
    u64_t base;
    dvl_uop op;
    dvl_op_item step;
    int page;
    int region;
    int size;
    int eew;
    int vl;
    int chosen;
    bit bare;
    apply_plusargs();
    setup(env);
    mild_backpressure(env);
    foreach (va[n]) begin
      va[n] = next_va + (u64_t'(n) << 12);
      pa[n] = good_page();
      pt.map(va[n], pa[n], 0, FLAGS_RW);
    end
    next_va += 64'h9000;

    for (int round = 0; round < op_count / 6; round++) begin
      page = env.rng.range(0, 7);
      region = env.rng.range(1, 7);
      case (env.rng.range(0, 5))
        0: size = env.rng.range(0, 12);
        1: size = 13;
        2: size = env.rng.range(14, 30);
        3: size = env.rng.range(48, 63);
        default: size = 12;
      endcase
      // a base inside the page, or for larger regions one whose block may or may not hold it
      base = pa[page] + u64_t'(env.rng.range(0, 4095));
      if (size > 12 && size < 48 && env.rng.chance(50)) base = base + (u64_t'(env.rng.range(1, 255)) << size);
      dvl_attr_steps::region(env, region, base, size, 0, env.rng.chance(60), env.rng.chance(60), env.rng.chance(85));

      // bare mode now and then, where the table is checked on the physical address itself
      bare = env.rng.chance(15);
      if (bare) begin
        step = new();
        step.kind = ITEM_CSR;
        step.satp_mode = 4'd0;
        step.priv = 2'd1;
        env.add(step);
      end

      for (int n = 0; n < 6; n++) begin
        eew = 8 << env.rng.range(0, 3);
        op = unit_op(n % 2 == 1, eew, eew, 3, 0, 0, 0);
        vl = env.rng.range(1, dvl_op_util::vlmax(op, env.cfg.vlen) < 64 ? dvl_op_util::vlmax(op, env.cfg.vlen) : 64);
        op.vl = vl;
        chosen = env.rng.chance(75) ? page : env.rng.range(0, 7);
        op.rs1 = (bare ? pa[chosen] : va[chosen]) + (u64_t'(env.rng.range(0, 4096 - vl * eew / 8)) & ~u64_t'(eew / 8 - 1));
        env.add(item_of(op));
      end

      if (bare) begin
        step = new();
        step.kind = ITEM_CSR;
        step.satp_mode = 4'd8;
        step.root_ppn = pt.root_ppn();
        step.asid = env.xcfg.asid;
        step.priv = 2'd1;
        env.add(step);
      end
    end
  endfunction
endclass

// a load whose read of line x stalls on a DECERR beat is flushed; a younger load of x must not take
// that read's error and reads the line again once it has ended
class dvl_test_decerr_reload extends dvl_test_base;
  virtual function void configure(dvl_env env);
    u64_t line;
    dvl_op_item item;
    dvl_uop op;
    apply_plusargs();
    use_bare(env, 64'h0600_0000 + (u64_t'(env.rng.range(0, 255)) << 12), 4096, 1);
    no_backpressure(env);
    env.knobs.rd_lat_min = 8;
    env.knobs.rd_lat_max = 8;
    env.knobs.stall_line_en = 1;
    env.knobs.stall_from_beat = 0;
    env.knobs.stall_max_cycles = 400;
    env.knobs.stall_error_once = 1;
    line = region_va + (u64_t'(env.rng.range(4, 60)) << 6);
    env.knobs.stall_line = line;
    env.errs.resp[line + u64_t'(env.rng.range(0, env.cfg.beat_bytes() < 64 ? 64 / env.cfg.beat_bytes() - 1 : 0) *
                                 env.cfg.beat_bytes())] = env.rng.chance(50) ? 2'b11 : 2'b10;

    op = unit_op(0, 8, 8, 3, 64, 0, line);
    item = item_of(op);
    item.flush_on_stall = 1;
    env.add(item);
    for (int n = 0; n < 4; n++) begin
      op = unit_op(0, 8 << (n % 4), 8 << (n % 4), 3, 0, 0, line);
      op.vl = env.rng.range(1, 64 / (dvl_op_util::width_eew(op.width) / 8));
      if (op.vl > dvl_op_util::vlmax(op, env.cfg.vlen)) op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
      env.add(item_of(op));
    end
  endfunction

  virtual function void final_check(dvl_env env);
    if (!env.stall_hit) env.fail("decerr_reload: the read of the flushed load was never stalled");
  endfunction
endclass
