// physical bytes, lines and pages of the active elements of one op, pages in the order the op
// first touches them
class dvl_crowd_print;
  bit bytes[u64_t];
  bit lines[u64_t];
  u64_t pages[$];
  u64_t va_low;
  u64_t va_high;
  u64_t first_low;
  u64_t first_high;

  function bit same(dvl_crowd_print other);
    if (other.bytes.size() != bytes.size()) return 0;
    foreach (bytes[pa]) if (!other.bytes.exists(pa)) return 0;
    return 1;
  endfunction

  function int page_rank(u64_t pa);
    foreach (pages[n]) if (pages[n] == pa >> 12) return n;
    return -1;
  endfunction
endclass

// loads and stores of every class crowded into a few clusters of two to four lines, some across a
// 4 KB page boundary, with ranges placed against the first and last bytes of recent stores so that
// they overlap by one byte, touch or miss by one. Strided stores with a stride just above a page reach
// four pages. Stores are often held uncommitted for up to 2,500 cycles, and random flushes squash ops
// in flight. A load that completes no later than the commit of an older store it shares a byte with
// fails the test
class dvl_test_line_crowd extends dvl_test_base;
  localparam u64_t CROWD_VA = 64'h0000_0012_5600_0000;
  localparam int PAGES = 10;
  localparam int RECENT = 8;

  u64_t frame[u64_t];
  u64_t cluster_va[$];
  int cluster_bytes[$];
  int page_clusters;
  int hot;
  u64_t recent_low[$];
  u64_t recent_high[$];
  dvl_crowd_print prints[string];
  int rs2_tags;
  int held_stores;

  // loads compared with the older stores they met, by load
  int loads_checked;
  int met_byte;
  int met_line;
  int early_byte;
  int early_line;
  int met_third;
  int one_byte_first;
  int one_byte_last;
  int touching;
  int wide_stores;
  int straddles;
  int early_reports;

  function void add_cluster(u64_t va, int lines);
    cluster_va.push_back(va);
    cluster_bytes.push_back(64 * lines);
  endfunction

  // identity of a dispatched op: every field the issue logic sends except its age and registers
  static function string op_key(dvl_uop op);
    return $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h %h", op.store, op.mop, op.umop, op.nf,
                     op.width, op.vm, op.vsew, op.vlmul, op.vta, op.vma, op.vl, op.vstart, op.rs1, op.rs2);
  endfunction

  function int max_align(u64_t va);
    for (int size = 8; size > 1; size /= 2) if (va % u64_t'(size) == 0) return size;
    return 1;
  endfunction

  function int pick_eew(dvl_env env, int limit);
    int eew;
    do eew = 1 << env.rng.range(0, 3); while (eew > limit);
    return eew;
  endfunction

  // a legal vtype whose vlmax holds vl, for a data width of eew bytes
  function bit pick_vtype(dvl_env env, dvl_uop op, int eew, int nf, int vl);
    int sew;
    int code;
    int lmul8;
    for (int attempt = 0; attempt < 80; attempt++) begin
      sew = 8 << env.rng.range(0, 3);
      code = env.rng.range(0, 6);
      if (code > 3) code++;
      if (attempt >= 40) begin
        sew = 8 << ((attempt - 40) / 10 % 4);
        code = (attempt - 40) % 10 < 4 ? (attempt - 40) % 10 : 3;
      end
      lmul8 = dvl_op_util::lmul8(3'(code));
      if (!dvl_op_util::legal_vtype(8 * eew, sew, lmul8, nf, 0)) continue;
      if (lmul8 * env.cfg.vlen / (8 * sew) < vl) continue;
      op.vsew = 3'($clog2(sew / 8));
      op.vlmul = 3'(code);
      return 1;
    end
    return 0;
  endfunction

  // line boundaries now and then, so that ranges also begin and end at the first and last byte of a
  // line and of a page
  function u64_t aligned(dvl_env env, u64_t point);
    case (env.rng.range(0, 9))
      0, 1: return point & ~u64_t'(63);
      2, 3, 4, 5: return point & ~u64_t'(7);
      default: return point;
    endcase
  endfunction

  // a point on an edge of a recent store, or anywhere in the cluster; at_end says the point is one
  // past the op's last byte rather than its first byte
  function void anchor(dvl_env env, int cluster, output u64_t point, output bit at_end);
    int pick;
    longint shift;
    at_end = env.rng.chance(50);
    if (recent_low.size() > 0 && env.rng.chance(65)) begin
      pick = env.rng.range(0, recent_low.size() - 1);
      case (env.rng.range(0, 9))
        0, 1, 2, 3: shift = 0;
        4, 5, 6, 7: shift = 1;
        8: shift = 2;
        default: shift = -1;
      endcase
      // a shift of 0 shares exactly the store's edge byte, 1 touches it and 2 leaves one byte between
      if (at_end) point = recent_low[pick] + 1 - u64_t'(shift);
      else point = recent_high[pick] + u64_t'(shift);
      return;
    end
    point = cluster_va[cluster] + u64_t'(env.rng.range(0, cluster_bytes[cluster] - 1));
    point = aligned(env, point);
  endfunction

  // fields, width and length of an op, masked in three ops of ten and from vstart > 0 in one of ten
  function void set_body(dvl_env env, dvl_uop op, int nseg, int eew, int vl);
    op.nf = 3'(nseg - 1);
    op.width = dvl_op_util::eew_width(8 * eew);
    op.vl = vl;
    op.vm = !env.rng.chance(30);
    if (vl > 1 && env.rng.chance(10)) op.vstart = env.rng.range(1, vl - 1);
  endfunction

  function void mask_source(dvl_env env, dvl_uop op, dvl_op_item item);
    int density;
    bit [7:0] bits;
    if (op.vm) return;
    case (env.rng.range(0, 2))
      0: density = 25;
      1: density = 60;
      default: density = 90;
    endcase
    repeat (env.cfg.vlenb()) begin
      for (int i = 0; i < 8; i++) bits[i] = env.rng.chance(density);
      item.v0_data.push_back(bits);
    end
  endfunction

  function bit unit_form(dvl_env env, dvl_uop op, dvl_op_item item, int cluster, bit segment);
    u64_t point;
    bit at_end;
    int nseg;
    int eew;
    int vl;
    nseg = segment ? env.rng.range(2, 8) : 1;
    anchor(env, cluster, point, at_end);
    eew = pick_eew(env, max_align(point));
    vl = env.rng.range(1, cluster_bytes[cluster] / (eew * nseg) > 1 ? cluster_bytes[cluster] / (eew * nseg) : 1);
    while (!pick_vtype(env, op, eew, nseg - 1, vl)) begin
      if (vl == 1) return 0;
      vl /= 2;
    end
    op.mop = `DVL_MOP_UNIT;
    op.umop = (!op.store && env.rng.chance(25)) ? `DVL_UMOP_FF : `DVL_UMOP_UNIT;
    set_body(env, op, nseg, eew, vl);
    op.rs1 = at_end ? point - u64_t'(vl * eew * nseg) : point;
    mask_source(env, op, item);
    return 1;
  endfunction

  // strides of -3 to 3 elements inside a cluster, or just above or below a page from the first or
  // the last page cluster, which takes the store over three or four pages
  function bit stride_form(dvl_env env, dvl_uop op, dvl_op_item item, int cluster);
    u64_t point;
    bit at_end;
    bit paged;
    int nseg;
    int eew;
    int vl;
    int room;
    longint stride;
    longint reach;
    nseg = env.rng.chance(25) ? env.rng.range(2, 4) : 1;
    paged = env.rng.chance(25);
    if (paged) begin
      cluster = env.rng.chance(50) ? 0 : page_clusters - 1;
      point = aligned(env, cluster_va[cluster] + u64_t'(env.rng.range(0, cluster_bytes[cluster] - 1)));
      at_end = 0;
    end else anchor(env, cluster, point, at_end);
    eew = pick_eew(env, max_align(point));
    if (paged) begin
      stride = 4096 + longint'(eew * env.rng.range(-3, 3));
      if (cluster != 0) stride = -stride;
      vl = env.rng.chance(75) ? env.rng.range(3, 4) : 2;
    end else begin
      stride = longint'(eew * env.rng.range(-3, 3));
      room = cluster_bytes[cluster] - nseg * eew;
      if (stride == 0 || room <= 0) vl = env.rng.range(1, 16);
      else vl = env.rng.range(1, room / int'(stride < 0 ? -stride : stride) + 1);
    end
    while (!pick_vtype(env, op, eew, nseg - 1, vl)) begin
      if (vl == 1) return 0;
      vl /= 2;
    end
    op.mop = `DVL_MOP_STRIDE;
    op.umop = 0;
    set_body(env, op, nseg, eew, vl);
    op.rs2 = u64_t'(stride);
    reach = stride * longint'(vl - 1);
    if (paged) op.rs1 = point;
    else if (at_end) op.rs1 = point - u64_t'(nseg * eew) - u64_t'(reach > 0 ? reach : 0);
    else op.rs1 = point - u64_t'(reach < 0 ? reach : 0);
    mask_source(env, op, item);
    return 1;
  endfunction

  // element addresses on store edges or anywhere in the cluster, reached from a base up to 200 bytes
  // below the lowest of them
  function bit index_form(dvl_env env, dvl_uop op, dvl_op_item item, int cluster);
    u64_t point;
    bit at_end;
    int nseg;
    int sew;
    int index_eew;
    int vl;
    int code;
    int lmul8;
    int regs;
    bit found;
    u64_t target[$];
    u64_t low;
    u64_t high;
    u64_t limit;
    u64_t slack;
    u64_t index;
    nseg = env.rng.chance(20) ? env.rng.range(2, 4) : 1;
    sew = pick_eew(env, 8);
    vl = env.rng.range(1, 24);
    found = 0;
    for (int attempt = 0; attempt < 200 && !found; attempt++) begin
      index_eew = 1 << env.rng.range(0, 3);
      code = env.rng.range(0, 6);
      if (code > 3) code++;
      lmul8 = dvl_op_util::lmul8(3'(code));
      if (!dvl_op_util::legal_vtype(8 * index_eew, 8 * sew, lmul8, nseg - 1, 1)) continue;
      if (lmul8 * env.cfg.vlen / (64 * sew) < vl) continue;
      found = 1;
    end
    if (!found) return 0;
    op.mop = env.rng.chance(50) ? `DVL_MOP_IDXO : `DVL_MOP_IDXU;
    op.umop = 0;
    op.vsew = 3'($clog2(sew));
    op.vlmul = 3'(code);
    set_body(env, op, nseg, index_eew, vl);

    for (int e = 0; e < vl; e++) begin
      anchor(env, cluster, point, at_end);
      if (at_end) point -= u64_t'(nseg * sew);
      target.push_back(point & ~u64_t'(sew - 1));
    end
    low = target[0];
    high = target[0];
    foreach (target[e]) begin
      if (target[e] < low) low = target[e];
      if (target[e] > high) high = target[e];
    end
    limit = index_eew == 8 ? 64'hffff_ffff_ffff_ffff : (u64_t'(1) << (8 * index_eew)) - 1;
    if (high - low > limit) return 0;
    slack = limit - (high - low);
    if (slack > 200) slack = 200;
    op.rs1 = low - u64_t'(env.rng.range(0, int'(slack)));

    regs = dvl_op_util::index_regs(op);
    repeat (regs * env.cfg.vlenb()) item.vs2_data.push_back(8'h00);
    foreach (target[e]) begin
      index = target[e] - op.rs1;
      for (int b = 0; b < index_eew; b++) item.vs2_data[e*index_eew+b] = index[8*b+:8];
    end
    mask_source(env, op, item);
    return 1;
  endfunction

  function bit whole_form(dvl_env env, dvl_uop op, dvl_op_item item, int cluster);
    u64_t point;
    bit at_end;
    int regs;
    int eew;
    int evl;
    anchor(env, cluster, point, at_end);
    do regs = 1 << env.rng.range(0, 3);
    while (regs > 1 && regs * env.cfg.vlenb() > cluster_bytes[cluster]);
    eew = op.store ? 1 : pick_eew(env, max_align(point));
    if (!pick_vtype(env, op, 1, 0, 0)) return 0;
    op.mop = `DVL_MOP_UNIT;
    op.umop = `DVL_UMOP_WHOLE;
    op.nf = 3'(regs - 1);
    op.width = dvl_op_util::eew_width(8 * eew);
    op.vl = env.rng.range(0, dvl_op_util::vlmax(op, env.cfg.vlen));
    evl = regs * env.cfg.vlenb() / eew;
    if (env.rng.chance(10)) op.vstart = env.rng.range(1, evl - 1);
    op.rs1 = at_end ? point - u64_t'(regs * env.cfg.vlenb()) : point;
    return 1;
  endfunction

  function bit mask_form(dvl_env env, dvl_uop op, dvl_op_item item, int cluster);
    u64_t point;
    bit at_end;
    int bytes;
    int vl;
    anchor(env, cluster, point, at_end);
    bytes = env.rng.range(1, env.cfg.vlenb() < cluster_bytes[cluster] ? env.cfg.vlenb() : cluster_bytes[cluster]);
    vl = 8 * bytes - env.rng.range(0, 7);
    if (!pick_vtype(env, op, 1, 0, vl)) return 0;
    op.mop = `DVL_MOP_UNIT;
    op.umop = `DVL_UMOP_MASK;
    op.nf = 0;
    op.width = `DVL_WIDTH_E8;
    op.vl = vl;
    if (bytes > 1 && env.rng.chance(10)) op.vstart = env.rng.range(1, bytes - 1);
    op.rs1 = at_end ? point - u64_t'(bytes) : point;
    return 1;
  endfunction

  function dvl_crowd_print footprint(dvl_env env, dvl_uop op, dvl_op_item item);
    dvl_crowd_print print;
    int eew;
    int nseg;
    int index_eew;
    int evl;
    bit first;
    u64_t index;
    u64_t va;
    u64_t pa;
    print = new();
    eew = dvl_op_util::data_eew(op) / 8;
    nseg = dvl_op_util::whole(op) ? 1 : int'(op.nf) + 1;
    index_eew = dvl_op_util::width_eew(op.width) / 8;
    evl = dvl_op_util::evl(op, env.cfg.vlenb());
    first = 1;
    for (int e = op.vstart; e < evl; e++) begin
      if (!op.vm && !item.v0_data[e/8][e%8]) continue;
      for (int f = 0; f < nseg; f++) begin
        case (op.mop)
          `DVL_MOP_STRIDE: va = op.rs1 + u64_t'(longint'(op.rs2) * longint'(e)) + u64_t'(f * eew);
          `DVL_MOP_IDXU, `DVL_MOP_IDXO: begin
            index = 0;
            for (int b = index_eew - 1; b >= 0; b--) index = (index << 8) | u64_t'(item.vs2_data[e*index_eew+b]);
            va = op.rs1 + index + u64_t'(f * eew);
          end
          default: va = op.rs1 + u64_t'((e * nseg + f) * eew);
        endcase
        if (first) begin
          print.va_low = va;
          print.va_high = va + u64_t'(eew - 1);
          print.first_low = va;
          print.first_high = va + u64_t'(nseg * eew - 1);
          first = 0;
        end
        if (va < print.va_low) print.va_low = va;
        if (va + u64_t'(eew - 1) > print.va_high) print.va_high = va + u64_t'(eew - 1);
        if (!frame.exists(va >> 12)) return null;
        if (print.page_rank(frame[va>>12]) < 0) print.pages.push_back(frame[va>>12] >> 12);
        pa = frame[va>>12] | (va & 64'hfff);
        for (int b = 0; b < eew; b++) begin
          print.bytes[pa+u64_t'(b)] = 1;
          print.lines[(pa+u64_t'(b))&~64'h3f] = 1;
        end
      end
    end
    return print;
  endfunction

  // an op whose fields match an earlier op's with other active bytes gets a tag in rs2, which only
  // strided ops read
  function bit register(dvl_env env, dvl_uop op, dvl_op_item item);
    dvl_crowd_print print;
    string key;
    print = footprint(env, op, item);
    if (print == null) return 0;
    key = op_key(op);
    for (int attempt = 0; prints.exists(key) && !prints[key].same(print); attempt++) begin
      if (op.mop == `DVL_MOP_STRIDE || attempt >= 4) return 0;
      op.rs2 = env.rng.next();
      rs2_tags++;
      key = op_key(op);
    end
    prints[key] = print;
    if (op.store && print.bytes.size() > 0) begin
      recent_low.push_back(print.va_low);
      recent_high.push_back(print.va_high);
      if (op.mop != `DVL_MOP_UNIT) begin
        recent_low.push_back(print.first_low);
        recent_high.push_back(print.first_high);
      end
      while (recent_low.size() > RECENT) begin
        void'(recent_low.pop_front());
        void'(recent_high.pop_front());
      end
    end
    return 1;
  endfunction

  function dvl_op_item crowd_op(dvl_env env, bit store);
    dvl_uop op;
    dvl_op_item item;
    int cluster;
    int pick;
    bit made;
    cluster = env.rng.chance(80) ? hot : env.rng.range(0, cluster_va.size() - 1);
    op = new();
    op.store = store;
    op.vm = 1;
    op.vta = env.rng.chance(50);
    op.vma = env.rng.chance(50);
    op.vd = -1;
    op.vs2 = -1;
    op.v0 = -1;
    item = item_of(op);
    pick = env.rng.range(0, 99);
    if (pick < 28) made = unit_form(env, op, item, cluster, 0);
    else if (pick < 38) made = unit_form(env, op, item, cluster, 1);
    else if (pick < 58) made = stride_form(env, op, item, cluster);
    else if (pick < 74) made = index_form(env, op, item, cluster);
    else if (pick < 86) made = whole_form(env, op, item, cluster);
    else made = mask_form(env, op, item, cluster);
    if (!made) return null;
    if (store) repeat (dvl_op_util::data_regs(op) * env.cfg.vlenb()) item.vs3_data.push_back(env.rng.byte8());
    if (!register(env, op, item)) return null;
    return item;
  endfunction

  function int hold_time(dvl_env env);
    case (env.rng.range(0, 9))
      0, 1, 2, 3, 4, 5: return env.rng.range(20, 200);
      6, 7, 8: return env.rng.range(200, 800);
      default: return env.rng.range(800, 2500);
    endcase
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    u64_t pa;
    bit used[u64_t];
    u64_t offset;
    int lines;
    int below;
    int next_switch;
    bit store;
    op_count = 1000;
    apply_plusargs();

    // guard pages at both ends, and some neighbouring pages on neighbouring frames
    start_paging(env, 4'd8, 64'h0010_0000);
    for (int p = 0; p < PAGES; p++) begin
      if (p > 0 && env.rng.chance(30) && !used.exists(frame[(CROWD_VA>>12)+u64_t'(p-1)] + 64'h1000))
        pa = frame[(CROWD_VA>>12)+u64_t'(p-1)] + 64'h1000;
      else
        do pa = 64'h0400_0000 + (u64_t'(env.rng.range(0, 8190)) << 12); while (used.exists(pa));
      used[pa] = 1;
      frame[(CROWD_VA>>12)+u64_t'(p)] = pa;
      pt.map(CROWD_VA + (u64_t'(p) << 12), pa, 0, FLAGS_RW);
      env.fill_random(pa, 4096);
    end
    region_va = CROWD_VA;
    region_bytes = PAGES * 4096;
    env.fence_va = CROWD_VA;
    env.fence_bytes = region_bytes;

    // one cluster at the same offset in each of pages 1 to 4, and two across the boundaries 5|6 and 7|8
    offset = u64_t'(64 * env.rng.range(6, 52));
    for (int k = 0; k < 4; k++) add_cluster(CROWD_VA + (u64_t'(k + 1) << 12) + offset, env.rng.range(2, 4));
    page_clusters = 4;
    for (int k = 0; k < 2; k++) begin
      lines = env.rng.range(2, 4);
      below = env.rng.range(1, lines - 1);
      add_cluster(CROWD_VA + (u64_t'(6 + 2 * k) << 12) - u64_t'(64 * below), lines);
    end

    mild_backpressure(env);
    env.knobs.flush_permille = 1;
    env.knobs.sfence_after_flush_pct = 10;
    if (600 * longint'(op_count) > env.knobs.max_cycles) env.knobs.max_cycles = 600 * longint'(op_count);

    next_switch = 0;
    for (int i = 0; i < op_count; i++) begin
      if (i == next_switch) begin
        hot = env.rng.range(0, cluster_va.size() - 1);
        next_switch = i + env.rng.range(15, 50);
      end
      store = env.rng.chance(45);
      item = null;
      for (int attempt = 0; attempt < 20 && item == null; attempt++) item = crowd_op(env, store);
      if (item == null) continue;
      if (store && env.rng.chance(40)) begin
        item.commit_delay = hold_time(env);
        held_stores++;
      end
      env.add(item);
    end
  endfunction

  function void report_early(dvl_env env, dvl_uop load, dvl_uop store, u64_t pa, longint done, longint commit);
    early_reports++;
    if (early_reports > 10) return;
    env.fail($sformatf("%s: load completed at %0d, no later than the commit at %0d of an older store it shares pa=%h with: load %s, store %s",
                       name, done, commit, pa, load.sprint(), store.sprint()));
  endfunction

  // the lines of a load's own footprint must be those the reference model lets it read
  function void check_lines(dvl_env env, dvl_uop load, dvl_crowd_print print);
    bit differ;
    if (!env.sb.loads.exists(load.seq)) begin
      env.fail($sformatf("%s: no scoreboard entry for %s", name, load.sprint()));
      return;
    end
    differ = env.sb.loads[load.seq].fx.read_lines.size() != print.lines.size();
    foreach (print.lines[line]) if (!env.sb.loads[load.seq].fx.read_lines.exists(line)) differ = 1;
    if (differ)
      env.fail($sformatf("%s: %0d lines in the footprint, %0d read lines in the reference model: %s", name,
                         print.lines.size(), env.sb.loads[load.seq].fx.read_lines.size(), load.sprint()));
  endfunction

  // every committed load against the committed older stores not yet committed when it was accepted
  function void count_meetings(dvl_env env);
    int index_of[int];
    dvl_uop load;
    dvl_uop store;
    dvl_crowd_print load_print;
    dvl_crowd_print store_print;
    longint accepted;
    longint done;
    longint commit;
    bit met[2];
    bit early[2];
    bit third_page;
    bit common;
    int shared;
    u64_t shared_pa;
    u64_t first_pa;
    foreach (env.dispatch_ops[n]) index_of[env.dispatch_ops[n].seq] = n;
    foreach (env.cpl_ops[n]) begin
      load = env.cpl_ops[n];
      if (load.store || !env.commit_cycles.exists(load.seq) || env.cpl_log[n].status != `DVL_CPL_OK) continue;
      if (!prints.exists(op_key(load))) begin
        env.fail($sformatf("%s: completed load not in the program: %s", name, load.sprint()));
        continue;
      end
      load_print = prints[op_key(load)];
      check_lines(env, load, load_print);
      if (load_print.bytes.size() == 0) continue;
      loads_checked++;
      accepted = env.dispatch_cycles[index_of[load.seq]];
      done = env.cpl_cycles[n];
      met = '{0, 0};
      early = '{0, 0};
      third_page = 0;
      for (int s = index_of[load.seq] - 1; s >= 0; s--) begin
        store = env.dispatch_ops[s];
        if (!store.store || !env.commit_cycles.exists(store.seq)) continue;
        commit = env.commit_cycles[store.seq];
        if (commit <= accepted) continue;
        store_print = prints[op_key(store)];
        shared = 0;
        first_pa = 0;
        shared_pa = 0;
        common = 0;
        foreach (load_print.lines[line])
        if (store_print.lines.exists(line)) begin
          common = 1;
          if (store_print.page_rank(line) >= 2) third_page = 1;
          for (u64_t pa = line; pa < line + 64; pa++)
          if (load_print.bytes.exists(pa) && store_print.bytes.exists(pa)) begin
            if (shared == 0) first_pa = pa;
            shared++;
            shared_pa = pa;
          end
        end
        if (!common) continue;
        if (shared > 0) begin
          met[1] = 1;
          if (shared == 1 && !load_print.bytes.exists(shared_pa - 1)) one_byte_first++;
          if (shared == 1 && !load_print.bytes.exists(shared_pa + 1)) one_byte_last++;
          if (done <= commit) begin
            early[1] = 1;
            report_early(env, load, store, first_pa, done, commit);
          end
        end else begin
          met[0] = 1;
          foreach (load_print.bytes[pa])
          if (store_print.bytes.exists(pa - 1) || store_print.bytes.exists(pa + 1)) begin
            touching++;
            break;
          end
          if (done <= commit) early[0] = 1;
        end
      end
      if (met[1]) met_byte++;
      else if (met[0]) met_line++;
      if (early[1]) early_byte++;
      else if (early[0]) early_line++;
      if (third_page) met_third++;
    end
  endfunction

  virtual function void final_check(dvl_env env);
    dvl_random_cover coverage;
    dvl_crowd_print print;
    string forms[$];
    foreach (env.cpl_ops[n])
    if (env.cpl_ops[n].store && env.commit_cycles.exists(env.cpl_ops[n].seq) && prints.exists(op_key(env.cpl_ops[n]))) begin
      print = prints[op_key(env.cpl_ops[n])];
      if (print.pages.size() >= 3) wide_stores++;
    end
    foreach (env.cpl_ops[n])
    if (prints.exists(op_key(env.cpl_ops[n]))) begin
      print = prints[op_key(env.cpl_ops[n])];
      if (print.va_high >> 12 != print.va_low >> 12 && print.va_high - print.va_low < 4096) straddles++;
    end
    count_meetings(env);
    $display("CROWD SUMMARY loads=%0d met_shared_byte=%0d met_no_byte=%0d early_shared_byte=%0d early_no_byte=%0d one_byte_first=%0d one_byte_last=%0d touching=%0d met_third_page=%0d wide_stores=%0d straddles=%0d held_stores=%0d rs2_tags=%0d",
             loads_checked, met_byte, met_line, early_byte, early_line, one_byte_first, one_byte_last, touching,
             met_third, wide_stores, straddles, held_stores, rs2_tags);
    if (early_byte > 0)
      env.fail($sformatf("%s: %0d loads completed no later than the commit of an older store they share a byte with",
                         name, early_byte));

    coverage = new();
    coverage.collect(env);
    coverage.add("crowd.met_shared_byte", met_byte);
    coverage.add("crowd.met_no_byte", met_line);
    coverage.add("crowd.one_byte_first", one_byte_first);
    coverage.add("crowd.one_byte_last", one_byte_last);
    coverage.add("crowd.wide_stores", wide_stores);
    coverage.add("crowd.straddles", straddles);
    forms = '{"unit", "stride", "idxu", "idxo", "whole", "mask"};
    foreach (forms[f]) begin
      coverage.promise({"class.", forms[f], ".load"});
      coverage.promise({"class.", forms[f], ".store"});
    end
    coverage.promise("class.ff.load");
    coverage.promise("class.seg_unit.load");
    coverage.promise("class.seg_unit.store");
    coverage.promise("crowd.met_shared_byte");
    coverage.promise("crowd.met_no_byte");
    coverage.promise("crowd.one_byte_first");
    coverage.promise("crowd.one_byte_last");
    coverage.promise("crowd.wide_stores");
    coverage.promise("crowd.straddles");
    coverage.report(env, name);
  endfunction
endclass
