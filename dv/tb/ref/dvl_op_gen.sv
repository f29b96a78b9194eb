typedef enum int {
  DVL_OP_UNIT,
  DVL_OP_STRIDE,
  DVL_OP_IDXU,
  DVL_OP_IDXO,
  DVL_OP_SEGMENT,
  DVL_OP_WHOLE,
  DVL_OP_MASK,
  DVL_OP_FF
} dvl_op_kind_e;

// register allocation supplied by the test; returns a base aligned to align, or -1 when none is free
virtual class dvl_preg_pool;
  pure virtual function int alloc(int count, int align);
endclass

// round-robin allocation over [first, last]; the caller keeps groups in use from coming round again
class dvl_preg_ring extends dvl_preg_pool;
  int first;
  int last;
  int next;

  function new(int first, int last);
    this.first = first;
    this.last = last;
    next = first;
  endfunction

  virtual function int alloc(int count, int align);
    int base;
    base = (next + align - 1) / align * align;
    if (base + count > last + 1) base = (first + align - 1) / align * align;
    if (base + count > last + 1) return -1;
    next = base + count;
    return base;
  endfunction
endclass

class dvl_op_gen;
  dvl_cfg cfg;

  // vtype and width
  int sew_set[$];
  int eew_set[$];
  int lmul_set[$];
  int nf_max = 8;
  int segment_pct = 0;

  // vl, vstart, mask and policies (percent)
  int vl0_pct = 3;
  int vl_max_pct = 30;
  int vstart_pct = 10;
  int vstart_ge_vl_pct = 3;
  int masked_pct = 30;
  int active_pct = 70;
  // when not empty, each masked op takes its share of active elements from this set instead
  int active_pct_set[$];
  int vta_pct = 50;
  int vma_pct = 50;

  // addresses
  u64_t window_low[$];
  u64_t window_high[$];
  int line_align_pct = 50;
  int misalign_pct = 0;
  longint stride_min = -512;
  longint stride_max = 512;
  u64_t index_max = 4096;
  int index_repeat_pct = 10;
  int index_one_line_pct = 5;

  // registers: a pool, or fixed bases when not negative
  dvl_preg_pool pool;
  int fixed_vd = -1;
  int fixed_vs2 = -1;
  int fixed_v0 = -1;
  bit fill_dest = 1;

  // source register contents of the last op; the test writes them into both register files
  int src_preg[$];
  int src_offset[$];
  bit [7:0] src_data[$];

  int next_seq;

  function new(dvl_cfg cfg);
    this.cfg = cfg;
    sew_set = '{1, 2, 4, 8};
    eew_set = '{1, 2, 4, 8};
    lmul_set = '{0, 1, 2, 3, 5, 6, 7};
  endfunction

  function void add_window(u64_t low, u64_t high);
    window_low.push_back(low);
    window_high.push_back(high);
  endfunction

  function void apply_sources(dvl_vrf vrf);
    foreach (src_preg[n]) vrf.wr8(src_preg[n], src_offset[n], src_data[n]);
  endfunction

  // random helpers

  protected function longint pick(longint low, longint high);
    longint unsigned span;
    longint unsigned value;
    if (high <= low) return low;
    span = longint'(high - low) + 1;
    value = {$urandom(), $urandom()};
    return low + longint'(value % span);
  endfunction

  protected function bit chance(int pct);
    return ($urandom() % 100) < pct;
  endfunction

  protected function int pick_from(int set[$]);
    return set[$urandom()%set.size()];
  endfunction

  static function bit [2:0] width_code(int bytes);
    case (bytes)
      2: return `DVL_WIDTH_E16;
      4: return `DVL_WIDTH_E32;
      8: return `DVL_WIDTH_E64;
      default: return `DVL_WIDTH_E8;
    endcase
  endfunction

  static function bit [2:0] sew_code(int bytes);
    case (bytes)
      2: return 3'd1;
      4: return 3'd2;
      8: return 3'd3;
      default: return 3'd0;
    endcase
  endfunction

  protected function void add_source(int preg, int offset, bit [7:0] data);
    src_preg.push_back(preg);
    src_offset.push_back(offset);
    src_data.push_back(data);
  endfunction

  protected function int alloc(int fixed, int count, int align);
    dvl_preg_ring ring;
    if (fixed >= 0) return fixed;
    if (pool == null) begin
      ring = new(0, cfg.npreg - 1);
      pool = ring;
    end
    return pool.alloc(count, align);
  endfunction

  // one legal op of the given kind, or null when no register group could be allocated
  function dvl_uop gen(dvl_op_kind_e kind, bit store);
    dvl_uop op;
    int mode;
    int nseg;
    int sew;
    int lmul8;
    int eew;
    int index_eew;
    int emul8;
    int index_emul8;
    int data_regs;
    int data_align;
    int index_regs;
    int vlmax;
    int evl;
    int capacity;
    int window;
    u64_t low;
    u64_t high;
    u64_t size;
    u64_t span;
    u64_t base;
    longint stride;
    bit found;
    int regs_in_use[int];

    src_preg.delete();
    src_offset.delete();
    src_data.delete();
    if (window_low.size() == 0) $fatal(1, "op gen: no address window");

    op = new();
    op.seq = next_seq++;
    op.age = op.seq;
    op.store = store;
    if (kind == DVL_OP_FF && store) kind = DVL_OP_UNIT;

    // access mode and fields
    case (kind)
      DVL_OP_STRIDE: mode = `DVL_MODE_STRIDE;
      DVL_OP_IDXU: mode = `DVL_MODE_IDXU;
      DVL_OP_IDXO: mode = `DVL_MODE_IDXO;
      DVL_OP_WHOLE: mode = `DVL_MODE_WHOLE;
      DVL_OP_MASK: mode = `DVL_MODE_MASK;
      DVL_OP_FF: mode = `DVL_MODE_FF;
      DVL_OP_SEGMENT: begin
        case ($urandom() % (store ? 4 : 5))
          0: mode = `DVL_MODE_UNIT;
          1: mode = `DVL_MODE_STRIDE;
          2: mode = `DVL_MODE_IDXU;
          3: mode = `DVL_MODE_IDXO;
          default: mode = `DVL_MODE_FF;
        endcase
      end
      default: mode = `DVL_MODE_UNIT;
    endcase
    nseg = 1;
    if (nf_max > 1 && (kind == DVL_OP_SEGMENT || (mode != `DVL_MODE_WHOLE &&
        mode != `DVL_MODE_MASK && chance(segment_pct))))
      nseg = int'(pick(2, nf_max));
    if (mode == `DVL_MODE_WHOLE) nseg = 1 << ($urandom() % 4);

    op.mop = (mode == `DVL_MODE_STRIDE) ? `DVL_MOP_STRIDE :
        (mode == `DVL_MODE_IDXU) ? `DVL_MOP_IDXU : (mode == `DVL_MODE_IDXO) ? `DVL_MOP_IDXO :
        `DVL_MOP_UNIT;
    op.umop = (mode == `DVL_MODE_WHOLE) ? `DVL_UMOP_WHOLE : (mode == `DVL_MODE_MASK) ?
        `DVL_UMOP_MASK : (mode == `DVL_MODE_FF) ? `DVL_UMOP_FF : `DVL_UMOP_UNIT;

    // vtype and widths that give a legal emul
    found = 0;
    for (int attempt = 0; attempt < 200 && !found; attempt++) begin
      sew = pick_from(sew_set);
      op.vlmul = pick_from(lmul_set);
      lmul8 = dvl_ref_model::lmul_eighths(op.vlmul);
      eew = pick_from(eew_set);
      if (sew > lmul8) continue;
      index_eew = 0;
      if (mode == `DVL_MODE_IDXU || mode == `DVL_MODE_IDXO) begin
        index_eew = eew;
        eew = sew;
        emul8 = lmul8;
        index_emul8 = index_eew * lmul8 / sew;
        if (index_emul8 < 1 || index_emul8 > 64) continue;
      end else if (mode == `DVL_MODE_MASK) begin
        eew = 1;
        emul8 = 8;
      end else if (mode == `DVL_MODE_WHOLE) begin
        if (store) eew = 1;
        emul8 = 8 * nseg;
      end else begin
        emul8 = eew * lmul8 / sew;
        if (emul8 < 1 || emul8 > 64) continue;
      end
      if (mode != `DVL_MODE_WHOLE && nseg * emul8 > 64) continue;
      found = 1;
    end
    if (!found) $fatal(1, "op gen: no legal vtype in the knob sets");

    op.vsew = sew_code(sew);
    op.nf = nseg - 1;
    op.width = (mode == `DVL_MODE_IDXU || mode == `DVL_MODE_IDXO) ? width_code(index_eew) :
        width_code(eew);
    if (mode == `DVL_MODE_WHOLE || mode == `DVL_MODE_MASK) begin
      op.vm = 1;
      if (mode == `DVL_MODE_MASK) op.width = `DVL_WIDTH_E8;
      if (mode == `DVL_MODE_WHOLE && store) op.width = `DVL_WIDTH_E8;
    end else begin
      op.vm = !chance(masked_pct);
    end
    op.vta = chance(vta_pct);
    op.vma = chance(vma_pct);

    // vl and vstart
    vlmax = lmul8 * cfg.vlen / (8 * 8 * sew);
    if (chance(vl0_pct)) op.vl = 0;
    else if (chance(vl_max_pct)) op.vl = vlmax;
    else op.vl = int'(pick(1, vlmax));
    if (mode == `DVL_MODE_WHOLE) begin
      evl = nseg * cfg.vlenb() / eew;
      capacity = evl;
    end else if (mode == `DVL_MODE_MASK) begin
      evl = (op.vl + 7) / 8;
      capacity = cfg.vlenb();
    end else begin
      evl = op.vl;
      capacity = (emul8 < 8 ? 1 : emul8 / 8) * cfg.vlenb() / eew;
    end
    if (chance(vstart_ge_vl_pct)) op.vstart = int'(pick(evl, (capacity > evl) ? capacity - 1 : evl));
    else if (evl > 1 && chance(vstart_pct)) op.vstart = int'(pick(1, evl - 1));
    else op.vstart = 0;

    // register groups
    data_align = (mode == `DVL_MODE_WHOLE) ? nseg : (emul8 < 8 ? 1 : emul8 / 8);
    data_regs = (mode == `DVL_MODE_WHOLE) ? nseg : nseg * data_align;
    op.vd = alloc(fixed_vd, data_regs, data_align);
    if (op.vd < 0) return null;
    for (int r = 0; r < data_regs; r++) regs_in_use[op.vd+r] = 1;
    index_regs = 0;
    if (mode == `DVL_MODE_IDXU || mode == `DVL_MODE_IDXO) begin
      index_regs = index_emul8 < 8 ? 1 : index_emul8 / 8;
      op.vs2 = alloc(fixed_vs2, index_regs, index_regs);
      if (op.vs2 < 0) return null;
      for (int r = 0; r < index_regs; r++) begin
        if (regs_in_use.exists(op.vs2 + r)) return null;
        regs_in_use[op.vs2+r] = 1;
      end
    end
    if (!op.vm) begin
      op.v0 = alloc(fixed_v0, 1, 1);
      if (op.v0 < 0 || regs_in_use.exists(op.v0)) return null;
    end
    if (op.vd + data_regs > cfg.npreg || op.vs2 + index_regs > cfg.npreg || op.v0 >= cfg.npreg)
      return null;

    // mask register
    if (!op.vm) begin
      int density;
      density = (active_pct_set.size() > 0) ? pick_from(active_pct_set) : active_pct;
      for (int b = 0; b < cfg.vlenb(); b++) begin
        bit [7:0] bits;
        for (int i = 0; i < 8; i++) bits[i] = chance(density);
        add_source(op.v0, b, bits);
      end
    end

    // base address inside one window
    window = $urandom() % window_low.size();
    low = window_low[window];
    high = window_high[window];
    size = high - low;
    stride = 0;
    case (mode)
      `DVL_MODE_STRIDE: begin
        stride = pick(stride_min, stride_max);
        stride = stride / eew * eew;
        if (op.vl > 1) begin
          longint limit;
          limit = longint'(size) - nseg * eew;
          limit = (limit < 0) ? 0 : limit / (op.vl - 1) / eew * eew;
          if (stride > limit) stride = limit;
          if (stride < -limit) stride = -limit;
        end
        span = u64_t'((stride < 0 ? -stride : stride) * ((op.vl > 0) ? op.vl - 1 : 0) + nseg * eew);
      end
      `DVL_MODE_IDXU, `DVL_MODE_IDXO: span = 0;
      `DVL_MODE_WHOLE, `DVL_MODE_MASK: span = u64_t'(evl * eew);
      default: span = u64_t'(evl * nseg * eew);
    endcase
    if (span > size) span = size;
    if (chance(line_align_pct)) base = low + (u64_t'(pick(0, longint'((size - span) / 64))) * 64);
    else base = low + (u64_t'(pick(0, longint'((size - span) / u64_t'(eew)))) * u64_t'(eew));
    if (stride < 0) base += u64_t'(-stride * ((op.vl > 0) ? op.vl - 1 : 0));
    if (eew > 1 && chance(misalign_pct)) base += u64_t'(pick(1, eew - 1));
    if (mode == `DVL_MODE_IDXU || mode == `DVL_MODE_IDXO) base = low;
    op.rs1 = base;
    op.rs2 = u64_t'(stride);

    // index values, each keeping its segment inside the window
    if (mode == `DVL_MODE_IDXU || mode == `DVL_MODE_IDXO) begin
      u64_t top;
      u64_t values[$];
      u64_t index;
      int index_capacity;
      bit repeats;
      bit one_line;
      top = (size > u64_t'(nseg * eew)) ? size - u64_t'(nseg * eew) : 0;
      if (top > index_max) top = index_max;
      if (index_eew < 8 && top > (64'd1 << (8 * index_eew)) - 1)
        top = (64'd1 << (8 * index_eew)) - 1;
      repeats = chance(index_repeat_pct);
      one_line = chance(index_one_line_pct);
      for (int n = 0; n < 4; n++) values.push_back(u64_t'(pick(0, longint'(top))) / eew * eew);
      index_capacity = index_regs * cfg.vlenb() / index_eew;
      for (int i = 0; i < index_capacity; i++) begin
        if (repeats) index = values[$urandom()%4];
        else if (one_line) index = (values[0] & ~64'h3f) + u64_t'(pick(0, 63)) / eew * eew;
        else index = u64_t'(pick(0, longint'(top))) / eew * eew;
        if (index > top) index = top / eew * eew;
        if (eew > 1 && chance(misalign_pct)) index += u64_t'(pick(1, eew - 1));
        for (int b = 0; b < index_eew; b++)
        add_source(op.vs2 + (i * index_eew + b) / cfg.vlenb(), (i * index_eew + b) % cfg.vlenb(),
                   index[8*b+:8]);
      end
    end

    // store data, or the old contents of the destination
    if (store || fill_dest)
      for (int r = 0; r < data_regs; r++)
      for (int b = 0; b < cfg.vlenb(); b++) add_source(op.vd + r, b, 8'($urandom()));
    return op;
  endfunction
endclass
