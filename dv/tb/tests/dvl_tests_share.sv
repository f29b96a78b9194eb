// one round of line_share: an older store held uncommitted and a younger load placed against its bytes
class dvl_share_round;
  int place;
  bit after;
  bit control;
  bit crossing;
  bit small_pages;
  int store_kind;
  int load_kind;
  u64_t line_va;
  u64_t store_base;
  u64_t store_lo;
  u64_t store_hi;
  u64_t load_lo;
  u64_t load_hi;
  int gap;
  int shared;
  string store_text;
  string load_text;
  longint release_cycle = -1;
  bit released_by_bound;
endclass

// a store held uncommitted and a younger load of bytes of the store's line that the store does not
// write, which must complete before the store's commit, and control rounds in which the load shares
// bytes with the store and must wait for it
class dvl_test_line_share extends dvl_test_held_base;

  // cycles from the load's acceptance after which the store's commit is released regardless
  localparam int BOUND = 500;

  localparam int PLACE_START = 0;
  localparam int PLACE_END = 1;
  localparam int PLACE_MIDDLE = 2;
  localparam int PLACE_NEXT = 3;

  localparam int STORE_E8 = 0;
  localparam int STORE_E16 = 1;
  localparam int STORE_E32 = 2;
  localparam int STORE_E64 = 3;
  localparam int STORE_WHOLE = 4;
  localparam int STORE_MASK = 5;
  localparam int STORE_SEGMENT = 6;
  localparam int STORE_ANY = 7;
  localparam int STORE_KINDS = 8;

  localparam int LOAD_UNIT = 0;
  localparam int LOAD_STRIDE = 1;
  localparam int LOAD_INDEX = 2;
  localparam int LOAD_SEGMENT = 3;
  localparam int LOAD_KINDS = 4;

  int rounds;
  int slot_bytes;
  dvl_share_round plan[$];
  dvl_random_cover coverage;

  // state of the round in flight, and the tally
  int first_dispatch;
  longint w_beats_before;
  int checked;
  int passed_apart;
  int passed_control;
  int failed_apart;
  int failed_control;
  longint slowest_apart;

  function u64_t pa_at(dvl_share_round rd, u64_t va);
    if (!rd.small_pages) return va - GIGA_VA + GIGA_PA;
    return pa_of(va);
  endfunction

  static function int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  static function int max2(int a, int b);
    return a > b ? a : b;
  endfunction

  // lmul codes from 1/8 to 8
  static function bit [2:0] lmul_code(int n);
    return n < 3 ? 3'(5 + n) : 3'(n - 3);
  endfunction

  // a multiple of step in [low, high], or -1
  function int pick_multiple(dvl_env env, int low, int high, int step);
    int first;
    int last;
    if (low < 0) low = 0;
    first = (low + step - 1) / step;
    last = high / step;
    if (high < 0 || last < first) return -1;
    return step * env.rng.range(first, last);
  endfunction

  // names

  function string op_name(dvl_uop op);
    string name;
    string fields;
    string dir;
    int eew;
    eew = dvl_op_util::width_eew(op.width);
    dir = op.store ? string'("vs") : string'("vl");
    fields = op.nf != 0 ? $sformatf("seg%0d", op.nf + 1) : string'("");
    if (dvl_op_util::whole(op)) return op.store ? $sformatf("vs%0dr.v", op.nf + 1) : $sformatf("vl%0dre%0d.v", op.nf + 1, eew);
    if (dvl_op_util::mask_op(op)) return $sformatf("%s vl=%0d", op.store ? string'("vsm.v") : string'("vlm.v"), op.vl);
    case (op.mop)
      2'b10: name = $sformatf("%ss%se%0d.v", dir, fields, eew);
      2'b01: name = $sformatf("%sux%sei%0d.v", dir, fields, eew);
      2'b11: name = $sformatf("%sox%sei%0d.v", dir, fields, eew);
      default: name = $sformatf("%s%se%0d.v", dir, fields, eew);
    endcase
    if (op.vlmul < 4) name = $sformatf("%s sew=%0d lmul=%0d", name, dvl_op_util::sew(op), dvl_op_util::lmul8(op.vlmul) / 8);
    else name = $sformatf("%s sew=%0d lmul=1/%0d", name, dvl_op_util::sew(op), 8 / dvl_op_util::lmul8(op.vlmul));
    name = $sformatf("%s vl=%0d", name, op.vl);
    if (op.vstart != 0) name = $sformatf("%s vstart=%0d", name, op.vstart);
    if (op.mop == 2'b10) name = $sformatf("%s stride=%0d", name, longint'(op.rs2));
    if (!op.vm) name = {name, " masked"};
    return name;
  endfunction

  function string place_name(dvl_share_round rd);
    string name;
    case (rd.place)
      PLACE_START: name = "store at the line start";
      PLACE_END: name = "store at the line end";
      PLACE_MIDDLE: name = "store in the line middle";
      default: name = "store in the next line";
    endcase
    return rd.control ? {"control, ", name} : name;
  endfunction

  function string address_list(u64_t lows[$]);
    string text;
    text = "";
    foreach (lows[n]) text = {text, n == 0 ? string'("") : string'(" "), $sformatf("%h", lows[n])};
    return text;
  endfunction

  // stores

  function void pick_group(dvl_env env, int eew, int fields, output int sew, output int vlmul);
    int sews[$];
    int codes[$];
    int pick;
    for (int s = 8; s <= 64; s *= 2)
      for (int n = 0; n < 7; n++)
        if (dvl_op_util::legal_vtype(eew, s, dvl_op_util::lmul8(lmul_code(n)), fields - 1, 0)) begin
          sews.push_back(s);
          codes.push_back(int'(lmul_code(n)));
        end
    pick = env.rng.range(0, sews.size() - 1);
    sew = sews[pick];
    vlmul = codes[pick];
  endfunction

  // first and last body elements active, the rest at random
  function void store_mask(dvl_env env, dvl_op_item item);
    bit [7:0] bits;
    item.op.vm = 0;
    item.v0_data.delete();
    for (int b = 0; b < env.cfg.vlenb(); b++) begin
      for (int i = 0; i < 8; i++) bits[i] = env.rng.chance(60);
      item.v0_data.push_back(bits);
    end
    item.v0_data[item.op.vstart/8][item.op.vstart%8] = 1;
    item.v0_data[(item.op.vl-1)/8][(item.op.vl-1)%8] = 1;
  endfunction

  // a store of the kind writing low to high bytes from its first body byte, or null
  function dvl_op_item shape_store(dvl_env env, int kind, int low, int high, output int bytes, output int align);
    dvl_op_item item;
    dvl_uop op;
    int eew;
    int sew;
    int vlmul;
    int fields;
    int per;
    int vlmax;
    int first;
    int count_low;
    int count_high;
    int count;
    bytes = 0;
    align = 1;
    for (int attempt = 0; attempt < 100; attempt++) begin
      if (kind == STORE_WHOLE) begin
        count = 1 << env.rng.range(0, 3);
        if (count * env.cfg.vlenb() < low || count * env.cfg.vlenb() > high) continue;
        op = unit_op(1, 8, 8, 0, env.rng.range(0, env.cfg.vlen / 8), 0, 0);
        op.umop = 5'b01000;
        op.nf = 3'(count - 1);
        bytes = count * env.cfg.vlenb();
        return item_of(op);
      end
      if (kind == STORE_MASK) begin
        count_low = max2(low, 1);
        count_high = min2(high, env.cfg.vlenb());
        if (count_high < count_low) return null;
        count = env.rng.range(count_low, count_high);
        op = unit_op(1, 8, 8, 3, 8 * count - env.rng.range(0, 7), 0, 0);
        op.umop = 5'b01011;
        bytes = count;
        return item_of(op);
      end

      case (kind)
        STORE_E8: eew = 8;
        STORE_E16: eew = 16;
        STORE_E32: eew = 32;
        STORE_E64: eew = 64;
        default: eew = 8 << env.rng.range(0, 3);
      endcase
      fields = kind == STORE_SEGMENT ? env.rng.range(2, 8) : 1;
      if (kind == STORE_E64 && env.rng.chance(50)) begin
        sew = 64;
        vlmul = 3;
      end else pick_group(env, eew, fields, sew, vlmul);
      op = unit_op(1, eew, sew, vlmul, 0, 0, 0);
      op.nf = 3'(fields - 1);
      vlmax = dvl_op_util::vlmax(op, env.cfg.vlen);
      per = eew / 8 * fields;
      first = 0;
      if ((kind == STORE_E32 || kind == STORE_ANY || kind == STORE_SEGMENT) && env.rng.chance(35))
        first = env.rng.range(1, 3);
      count_low = max2((low + per - 1) / per, 1);
      count_high = min2(high / per, vlmax - first);
      if (count_high < count_low) continue;
      count = env.rng.range(count_low, count_high);
      op.vstart = first;
      op.vl = first + count;
      op.vta = env.rng.chance(50);
      op.vma = env.rng.chance(50);
      item = item_of(op);
      if (kind == STORE_E16 || kind == STORE_E64 || ((kind == STORE_SEGMENT || kind == STORE_ANY) && env.rng.chance(50)))
        store_mask(env, item);
      bytes = count * per;
      align = eew / 8;
      return item;
    end
    return null;
  endfunction

  // the group index of the store data byte written at offset bytes past the first body byte
  function int source_index(dvl_env env, dvl_uop op, int offset);
    int eb;
    int seg;
    int element;
    int field;
    int field_regs;
    int emul8;
    if (dvl_op_util::whole(op) || dvl_op_util::mask_op(op)) return op.vstart + offset;
    eb = dvl_op_util::width_eew(op.width) / 8;
    seg = eb * (int'(op.nf) + 1);
    element = op.vstart + offset / seg;
    field = (offset % seg) / eb;
    emul8 = dvl_op_util::data_emul8(op);
    field_regs = emul8 < 8 ? 1 : emul8 / 8;
    return field * field_regs * env.cfg.vlenb() + element * eb + offset % eb;
  endfunction

  // whether the store writes the byte at offset bytes past its first body byte, by its mask
  function bit writes_byte(dvl_env env, dvl_op_item item, int offset);
    int element;
    if (item.op.vm) return 1;
    element = item.op.vstart + offset / (dvl_op_util::width_eew(item.op.width) / 8 * (int'(item.op.nf) + 1));
    return item.v0_data[element/8][element%8];
  endfunction

  // every store byte differs from the memory it replaces, so a load that reads the line before the
  // write returns data the model does not expect
  function void fresh_data(dvl_env env, dvl_share_round rd, dvl_op_item item);
    item.vs3_data.delete();
    repeat (dvl_op_util::data_regs(item.op) * env.cfg.vlenb()) item.vs3_data.push_back(env.rng.byte8());
    for (int n = 0; n <= int'(rd.store_hi - rd.store_lo); n++)
      item.vs3_data[source_index(env, item.op, n)] = ~env.dut_mem.rd8(pa_at(rd, rd.store_lo + u64_t'(n)));
  endfunction

  // loads

  function bit group_legal(dvl_uop op, int sew, bit [2:0] vlmul, bit indexed);
    return dvl_op_util::legal_vtype(dvl_op_util::width_eew(op.width), sew, dvl_op_util::lmul8(vlmul), op.nf, indexed);
  endfunction

  // the most elements any legal group of the op holds
  function int most_elements(dvl_env env, dvl_uop op, bit indexed, int data_eew);
    int most;
    most = 0;
    for (int s = 8; s <= 64; s *= 2)
      for (int n = 0; n < 7; n++) begin
        if (indexed && s != data_eew) continue;
        if (!group_legal(op, s, lmul_code(n), indexed)) continue;
        op.vsew = 3'($clog2(s / 8));
        op.vlmul = lmul_code(n);
        most = max2(most, dvl_op_util::vlmax(op, env.cfg.vlen));
      end
    return most;
  endfunction

  // for each sew, the smallest legal group that holds vl elements, one of them at random
  function void fit_group(dvl_env env, dvl_uop op, int vl, bit indexed, int data_eew);
    int sews[$];
    int codes[$];
    int pick;
    for (int s = 8; s <= 64; s *= 2) begin
      if (indexed && s != data_eew) continue;
      for (int n = 0; n < 7; n++) begin
        if (!group_legal(op, s, lmul_code(n), indexed)) continue;
        op.vsew = 3'($clog2(s / 8));
        op.vlmul = lmul_code(n);
        if (dvl_op_util::vlmax(op, env.cfg.vlen) < vl) continue;
        sews.push_back(s);
        codes.push_back(int'(lmul_code(n)));
        break;
      end
    end
    pick = env.rng.range(0, sews.size() - 1);
    op.vsew = 3'($clog2(sews[pick] / 8));
    op.vlmul = 3'(codes[pick]);
    op.vl = vl;
  endfunction

  // a load of the kind whose byte closest to the store is nearest, with an element of eb bytes starting
  // there (above the store) or ending there (below it), reaching away from the store; null if the
  // element cannot be aligned there
  function dvl_op_item make_load(dvl_env env, dvl_share_round rd, int kind, u64_t nearest, int eb, ref u64_t lows[$],
                                 output int size);
    dvl_uop op;
    dvl_op_item item;
    u64_t anchor;
    u64_t base;
    u64_t offsets[$];
    u64_t far_low;
    longint stride;
    int room;
    int count;
    int fields;
    int seg;
    int magnitude;
    int index_eew;
    lows.delete();
    size = eb;

    // the element at that byte, and the bytes of the line from it on away from the store
    anchor = rd.after ? nearest : nearest - u64_t'(eb - 1);
    if (anchor % u64_t'(eb) != 0) return null;
    room = rd.after ? int'(rd.line_va + 64 - anchor) : int'(anchor + u64_t'(eb) - rd.line_va);

    // the lines past the shared one on the load's side hold no store byte
    far_low = rd.after ? rd.line_va : rd.line_va - 192;

    case (kind)
      LOAD_UNIT, LOAD_SEGMENT: begin
        fields = kind == LOAD_SEGMENT ? env.rng.range(2, 4) : 1;
        seg = fields * eb;
        room = max2(rd.after ? int'(rd.line_va + 64 - nearest) : int'(nearest + 1 - rd.line_va), seg);
        if (env.rng.chance(30)) room += 64;
        op = unit_op(0, eb * 8, eb * 8, 0, 0, 0, 0);
        op.nf = 3'(fields - 1);
        count = env.rng.range(1, min2(room / seg, most_elements(env, op, 0, 0)));
        fit_group(env, op, count, 0, 0);
        base = rd.after ? nearest : nearest + 1 - u64_t'(count * seg);
        op.rs1 = base;
        for (int n = 0; n < count * fields; n++) lows.push_back(base + u64_t'(n * eb));
      end
      LOAD_STRIDE: begin
        count = env.rng.range(2, 8);
        case (env.rng.range(0, 5))
          0: magnitude = 0;
          1: magnitude = eb;
          2: magnitude = 2 * eb;
          3: magnitude = 64;
          4: magnitude = 64 + eb;
          default: magnitude = eb * env.rng.range(3, 24 / eb + 3);
        endcase
        while (count > 2 && magnitude * (count - 1) > 180) count--;
        if (magnitude * (count - 1) > 180) magnitude = eb;
        stride = rd.after ? longint'(magnitude) : -longint'(magnitude);
        op = strided_op(0, eb * 8, 0, 0, 0, 0);
        count = min2(count, most_elements(env, op, 0, 0));
        fit_group(env, op, count, 0, 0);

        // away from the store from that element, or toward it ending there
        base = anchor;
        if (env.rng.chance(40)) begin
          base = anchor + u64_t'(stride * (count - 1));
          stride = -stride;
        end
        op.rs1 = base;
        op.rs2 = u64_t'(stride);
        for (int n = 0; n < count; n++) lows.push_back(base + u64_t'(stride * n));
      end
      default: begin
        // offsets from a base at or below the line into the line's bytes on the load's side and the
        // lines past it
        index_eew = 8 << env.rng.range(0, 3);
        op = indexed_op(0, env.rng.chance(50), eb * 8, index_eew, 0, far_low);
        count = min2(env.rng.range(2, 12), most_elements(env, op, 1, eb * 8));
        fit_group(env, op, count, 1, eb * 8);
        for (int n = 0; n < count; n++) begin
          if (env.rng.chance(50))
            lows.push_back(rd.after ? anchor + u64_t'(eb * env.rng.range(0, max2(room / eb - 1, 0))) :
                                      anchor - u64_t'(eb * env.rng.range(0, max2(room / eb - 1, 0))));
          else if (rd.after) lows.push_back(rd.line_va + 64 + u64_t'(eb * env.rng.range(0, 192 / eb - 1)));
          else lows.push_back(far_low + u64_t'(eb * env.rng.range(0, 192 / eb - 1)));
        end
        lows[env.rng.range(0, count - 1)] = anchor;
        foreach (lows[n]) offsets.push_back(lows[n] - far_low);
        item = item_of(op);
        index_data(env, item, index_eew, offsets);
      end
    endcase
    if (item == null) item = item_of(op);
    item.op.vta = env.rng.chance(50);
    if (kind == LOAD_UNIT || kind == LOAD_SEGMENT) rd.load_text = $sformatf("%s at %h", op_name(op), op.rs1);
    else rd.load_text = $sformatf("%s at %h, elements at %s", op_name(op), op.rs1, address_list(lows));
    return item;
  endfunction

  // round plan

  function bit place_store(dvl_env env, dvl_share_round rd, u64_t boundary, int bytes, int align);
    int piece;
    case (rd.place)
      PLACE_START: begin
        // the store ends piece bytes into the line, from the line start or from below it
        if (rd.crossing) piece = pick_multiple(env, align, min2(bytes - align, 64 - align), align);
        else if (bytes <= 64 - align && env.rng.chance(60)) piece = bytes;
        else piece = pick_multiple(env, align, min2(bytes, 64 - align), align);
        if (piece < 0) return 0;
        if (rd.crossing) rd.line_va = boundary;
        rd.store_hi = rd.line_va + u64_t'(piece - 1);
        rd.store_lo = rd.store_hi + 1 - u64_t'(bytes);
      end
      PLACE_END: begin
        // the store starts piece bytes into the line and runs to its end or past it
        if (rd.crossing) piece = pick_multiple(env, max2(align, 64 - bytes + align), 64 - align, align);
        else if (bytes <= 64 - align && env.rng.chance(60)) piece = 64 - bytes;
        else piece = pick_multiple(env, max2(align, 64 - bytes), 64 - align, align);
        if (piece < 0) return 0;
        if (rd.crossing) rd.line_va = boundary - 64;
        rd.store_lo = rd.line_va + u64_t'(piece);
        rd.store_hi = rd.store_lo + u64_t'(bytes - 1);
      end
      PLACE_MIDDLE: begin
        piece = pick_multiple(env, align, 64 - bytes - align, align);
        if (piece < 0) return 0;
        rd.store_lo = rd.line_va + u64_t'(piece);
        rd.store_hi = rd.store_lo + u64_t'(bytes - 1);
      end
      default: begin
        // the store ends at the end of the line below, or starts at the start of the line above
        if (rd.after) begin
          rd.store_hi = rd.line_va - 1;
          rd.store_lo = rd.store_hi + 1 - u64_t'(bytes);
        end else begin
          rd.store_lo = rd.line_va + 64;
          rd.store_hi = rd.store_lo + u64_t'(bytes - 1);
        end
      end
    endcase
    return 1;
  endfunction

  // the byte of the load nearest the store, at least gap bytes clear of it and aligned for eb
  function u64_t edge_for_gap(dvl_share_round rd, int gap, int eb);
    u64_t low;
    if (rd.after) begin
      low = rd.store_hi + 1 + u64_t'(gap);
      return (low + u64_t'(eb - 1)) & ~u64_t'(eb - 1);
    end
    low = rd.store_lo - u64_t'(gap) - u64_t'(eb);
    return (low & ~u64_t'(eb - 1)) + u64_t'(eb - 1);
  endfunction

  function int gap_target(dvl_env env, int serial);
    case (serial % 8)
      0, 3, 6: return 0;
      1: return 1;
      2: return env.rng.range(2, 7);
      4: return 8;
      5: return env.rng.range(9, 40);
      default: return env.rng.range(0, 3);
    endcase
  endfunction

  function void plan_round(dvl_env env, int round, output dvl_op_item store, output dvl_op_item load);
    dvl_share_round rd;
    u64_t window;
    u64_t boundary;
    u64_t page;
    u64_t nearest;
    u64_t lows[$];
    bit touched[u64_t];
    int serial;
    int position;
    int low;
    int high;
    int bytes;
    int align;
    int eb;
    int size;
    int overlap;
    int gap;
    int spanned;
    store = null;
    load = null;
    serial = round / 8;
    position = round % 8;
    window = 0;
    if (serial % 2 == 1) begin
      window = new_window();
      for (int n = 6; n < 10; n++) pt.map(window + (u64_t'(n) << 12), new_frame(env), 0, FLAGS_RW);
    end

    for (int attempt = 0; attempt < 200 && load == null; attempt++) begin
      rd = new();
      rd.store_kind = (round + serial) % STORE_KINDS;
      rd.load_kind = (position / 2 + serial + attempt) % LOAD_KINDS;
      rd.small_pages = serial % 2 == 1;
      case (position)
        0: rd.place = PLACE_START;
        1: rd.place = PLACE_END;
        2: rd.place = PLACE_MIDDLE;
        4: begin
          rd.place = PLACE_START;
          rd.crossing = 1;
        end
        5: begin
          rd.place = PLACE_END;
          rd.crossing = 1;
        end
        6: rd.place = PLACE_NEXT;
        default: rd.control = 1;
      endcase
      // controls take turns at the line edge, in the line middle and over a page boundary
      if (rd.control) begin
        rd.after = position == 3 ? serial % 2 == 0 : serial % 2 == 1;
        rd.place = (serial + attempt / 8) % 3 == 1 ? PLACE_MIDDLE : rd.after ? PLACE_START : PLACE_END;
        rd.crossing = (serial + attempt / 8) % 3 == 2;
      end else if (rd.place == PLACE_START || rd.place == PLACE_END) rd.after = rd.place == PLACE_START;
      else rd.after = (serial + position / 4) % 2 == 0;

      // pages: one 1 GB page cut in slots, or a fresh window of 4 KB pages on scattered frames
      if (rd.small_pages) begin
        page = window + (u64_t'(7 + env.rng.range(0, 1)) << 12);
        boundary = window + 64'h8000;
      end else begin
        page = GIGA_VA + u64_t'(round) * u64_t'(slot_bytes) + (u64_t'(env.rng.range(1, slot_bytes / 4096 - 2)) << 12);
        boundary = page + (u64_t'(env.rng.range(0, 1)) << 12);
      end
      rd.line_va = page + 64'h400 + u64_t'(64 * env.rng.range(0, 31));

      low = rd.crossing ? 16 : 1;
      high = rd.place == PLACE_MIDDLE ? 48 : (rd.store_kind == STORE_WHOLE ? 512 : 256);
      store = shape_store(env, rd.store_kind, low, high, bytes, align);
      if (store == null && rd.place == PLACE_MIDDLE) begin
        rd.place = rd.after ? PLACE_START : PLACE_END;
        store = shape_store(env, rd.store_kind, low, 256, bytes, align);
      end
      if (store == null) continue;
      if (!place_store(env, rd, boundary, bytes, align)) continue;
      if (dvl_op_util::whole(store.op) || dvl_op_util::mask_op(store.op)) store.op.rs1 = rd.store_lo;
      else store.op.rs1 = rd.store_lo - u64_t'(store.op.vstart * (int'(store.op.nf) + 1) * align);

      // the load's byte nearest the store, clear of it by the gap, or inside it by the shared count
      eb = 1 << env.rng.range(0, 3);
      if (rd.control) begin
        overlap = position == 3 ? 1 : eb * env.rng.range(1, 4);
        if (overlap == 1) eb = 1;
        if (overlap > bytes) overlap = eb;
        if (overlap > bytes) continue;
        nearest = rd.after ? rd.store_hi + 1 - u64_t'(overlap) : rd.store_lo + u64_t'(overlap - 1);
      end else begin
        gap = gap_target(env, serial + position + attempt);
        if (rd.place == PLACE_NEXT) gap = gap % 16;
        if (gap == 0 && (rd.after ? rd.store_hi + 1 : rd.store_lo) % u64_t'(eb) != 0) eb = 1;
        nearest = edge_for_gap(rd, gap, eb);
      end
      if (nearest < rd.line_va || nearest >= rd.line_va + 64) continue;
      load = make_load(env, rd, rd.load_kind, nearest, eb, lows, size);
      if (load == null) continue;

      // the plan checks itself: a control load reads bytes the store writes and any other load no byte
      // of the store's span, the load's nearest byte is in the line, and so is the store unless it was
      // placed in the next line
      touched.delete();
      foreach (lows[n]) for (int b = 0; b < size; b++) touched[lows[n]+u64_t'(b)] = 1;
      rd.shared = 0;
      spanned = 0;
      rd.load_lo = lows[0];
      rd.load_hi = lows[0];
      foreach (touched[va]) begin
        if (va >= rd.store_lo && va <= rd.store_hi) begin
          spanned++;
          if (writes_byte(env, store, int'(va - rd.store_lo))) rd.shared++;
        end
        if (va < rd.load_lo) rd.load_lo = va;
        if (va > rd.load_hi) rd.load_hi = va;
      end
      rd.gap = rd.after ? int'(nearest - rd.store_hi) - 1 : int'(rd.store_lo - nearest) - 1;
      if ((rd.control ? rd.shared == 0 : spanned > 0) || !touched.exists(nearest) ||
          (rd.place == PLACE_NEXT) == (rd.store_lo < rd.line_va + 64 && rd.store_hi >= rd.line_va))
        load = null;
    end
    if (load == null) begin
      env.fail($sformatf("%s: round %0d could not be planned", name, round));
      return;
    end

    store.hold_commit = 1;
    rd.store_base = store.op.rs1;
    fresh_data(env, rd, store);
    rd.store_text = $sformatf("%s at %h, bytes %h..%h (pa %h..%h)", op_name(store.op), store.op.rs1, rd.store_lo,
                              rd.store_hi, pa_at(rd, rd.store_lo), pa_at(rd, rd.store_hi));
    plan.push_back(rd);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item store;
    dvl_op_item load;
    op_count = 96;
    apply_plusargs();
    rounds = op_count < 1024 ? op_count : 1024;
    slot_bytes = start_held(env, rounds);
    coverage = new();

    for (int round = 0; round < rounds; round++) begin
      plan_round(env, round, store, load);
      if (load == null) return;
      add_action(env, 2 * round, 0);
      env.add(store);
      env.add(load);
      add_action(env, 2 * round + 1, 0, 1);
    end
    add_action(env, 2 * rounds, 0);
  endfunction

  // round checks

  function bit round_ops(dvl_env env, output dvl_uop store, output dvl_uop load, output longint load_accept);
    store = null;
    load = null;
    load_accept = -1;
    for (int n = first_dispatch; n < env.dispatch_ops.size(); n++)
      if (env.dispatch_ops[n].store && store == null) store = env.dispatch_ops[n];
      else if (!env.dispatch_ops[n].store && load == null) begin
        load = env.dispatch_ops[n];
        load_accept = env.dispatch_cycles[n];
      end
    return store != null && load != null;
  endfunction

  function void tally(dvl_share_round rd);
    string side;
    side = rd.after ? string'("above") : string'("below");
    coverage.hit($sformatf("share.store.%0d", rd.store_kind));
    coverage.hit($sformatf("share.load.%0d", rd.load_kind));
    coverage.hit(rd.small_pages ? "share.pages.4k" : "share.pages.1g");
    if (rd.control) begin
      coverage.hit($sformatf("share.control.%s", side));
      if (rd.shared == 1) coverage.hit($sformatf("share.control_one_byte.%s", side));
      if (rd.crossing) coverage.hit("share.control_crossing.any");
      return;
    end
    coverage.hit($sformatf("share.place.%0d", rd.place));
    if (rd.crossing) coverage.hit($sformatf("share.crossing.%s", side));
    if (rd.gap == 0 && rd.place != PLACE_NEXT) begin
      coverage.hit($sformatf("share.adjacent.%s", side));
      coverage.hit($sformatf("share.adjacent_load.%0d", rd.load_kind));
    end
    if (rd.gap == 0 && rd.place == PLACE_NEXT) coverage.hit($sformatf("share.adjacent_next.%s", side));

    // the load reads bytes of store elements below vstart, which the store does not write
    if (!rd.after && rd.load_hi >= rd.store_base) coverage.hit("share.prestart.below");
  endfunction

  function void check_round(dvl_env env, int round);
    dvl_share_round rd;
    dvl_uop store;
    dvl_uop load;
    longint load_accept;
    longint load_done;
    longint store_commit;
    longint store_done;
    string what;
    string freed;
    string where;
    string measure;
    rd = plan[round];
    if (!round_ops(env, store, load, load_accept)) begin
      env.fail($sformatf("%s: round %0d, the store or the load was never accepted", name, round));
      return;
    end
    load_done = completion_cycle(env, load);
    store_done = completion_cycle(env, store);
    if (load_done < 0 || store_done < 0 || !env.commit_cycles.exists(store.seq)) begin
      env.fail($sformatf("%s: round %0d, the store or the load has no completion or the store no commit", name, round));
      return;
    end
    store_commit = env.commit_cycles[store.seq];
    checked++;
    tally(rd);
    freed = rd.released_by_bound ? $sformatf("released by the %0d-cycle bound at %0d", BOUND, rd.release_cycle) :
        $sformatf("released at the load's completion");
    // string variables, because literals of unequal length in a conditional are padded
    where = rd.small_pages ? string'("4 KB pages") : string'("1 GB page");
    if (rd.crossing) where = {where, ", store over a page boundary"};
    where = {where, rd.after ? string'(", load above the store") : string'(", load below the store")};
    measure = rd.control ? $sformatf("%0d bytes shared", rd.shared) : $sformatf("gap %0d", rd.gap);
    what = $sformatf("round %0d (%s, %s): store %s; load %s, bytes %h..%h, %s; load accepted at %0d, completed at %0d; store commit presented at %0d (%s), store completed at %0d",
                     round, place_name(rd), where, rd.store_text, rd.load_text, rd.load_lo, rd.load_hi, measure,
                     load_accept, load_done, store_commit, freed, store_done);

    if (rd.control) begin
      if (env.w_beats == w_beats_before) begin
        failed_control++;
        env.fail($sformatf("%s: %s, the store wrote nothing", name, what));
      end else if (load_done <= store_commit || load_done <= env.w_last_cycle) begin
        failed_control++;
        env.fail($sformatf("%s: %s, last W beat at %0d; expected the load, which shares %0d bytes with the store, to complete after the commit and the last W beat, observed completion at %0d",
                           name, what, env.w_last_cycle, rd.shared, load_done));
      end else begin
        passed_control++;
        $display("%s: %s, last W beat at %0d", name, what, env.w_last_cycle);
      end
      return;
    end
    if (load_done >= store_commit) begin
      failed_apart++;
      env.fail($sformatf("%s: %s; expected the load, which shares no byte with the store, to complete before the commit, at most %0d cycles after its acceptance (by %0d), observed completion at %0d",
                         name, what, BOUND, load_accept + BOUND, load_done));
    end else begin
      passed_apart++;
      if (load_done - load_accept > slowest_apart) slowest_apart = load_done - load_accept;
      $display("%s: %s", name, what);
    end
  endfunction

  // even steps start a round on a drained unit and check the one before, odd steps release the commit
  virtual function void act(dvl_env env, int step);
    if (step % 2 == 1) begin
      env.commit_hold = 0;
      return;
    end
    if (step > 0) check_round(env, step / 2 - 1);
    first_dispatch = env.dispatch_ops.size();
    w_beats_before = env.w_beats;
    env.commit_hold = 1;
  endfunction

  // the commit waits for the load's completion, or for the bound after the load's acceptance
  virtual function bit act_ready(dvl_env env, int step, longint cycle);
    dvl_uop store;
    dvl_uop load;
    longint load_accept;
    if (step % 2 == 0) return 1;
    if (!round_ops(env, store, load, load_accept)) return 0;
    plan[step/2].release_cycle = cycle;
    if (completion_cycle(env, load) >= 0) return 1;
    if (cycle >= load_accept + BOUND) begin
      plan[step/2].released_by_bound = 1;
      return 1;
    end
    return 0;
  endfunction

  virtual function void final_check(dvl_env env);
    if (checked != rounds) env.fail($sformatf("%s: %0d of %0d rounds checked", name, checked, rounds));
    $display("%s: %0d of %0d loads sharing no byte with the older store completed before its commit (slowest %0d cycles after acceptance), %0d did not",
             name, passed_apart, passed_apart + failed_apart, slowest_apart, failed_apart);
    $display("%s: %0d of %0d loads sharing bytes with the older store completed after its commit and last W beat, %0d did not",
             name, passed_control, passed_control + failed_control, failed_control);
    for (int kind = 0; kind < STORE_KINDS; kind++) coverage.promise($sformatf("share.store.%0d", kind));
    for (int kind = 0; kind < LOAD_KINDS; kind++) coverage.promise($sformatf("share.load.%0d", kind));
    for (int place = PLACE_START; place <= PLACE_NEXT; place++) coverage.promise($sformatf("share.place.%0d", place));
    coverage.promise("share.pages.4k");
    coverage.promise("share.pages.1g");
    coverage.promise("share.crossing.above");
    coverage.promise("share.crossing.below");
    coverage.promise("share.adjacent.above");
    coverage.promise("share.adjacent.below");
    coverage.promise("share.control.above");
    coverage.promise("share.control.below");
    coverage.promise("share.control_one_byte.above");
    coverage.promise("share.control_one_byte.below");
    coverage.promise("share.control_crossing.any");
    coverage.report(env, name);
  endfunction
endclass
