typedef class dvl_env;
typedef class dvl_op_item;

// xorshift generator, so a seed replays the same run on every host
class dvl_rng;
  u64_t state;

  function new(u64_t seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 1;
    repeat (8) void'(next());
  endfunction

  function u64_t next();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // inclusive range
  function int range(int lo, int hi);
    u64_t span;
    if (hi <= lo) return lo;
    span = u64_t'(hi - lo) + 1;
    return lo + int'(next() % span);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  function bit [7:0] byte8();
    u64_t value;
    value = next();
    return value[7:0];
  endfunction
endclass

class dvl_knobs;
  // axi memory
  int ar_ready_pct = 100;
  int r_valid_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_valid_pct = 100;
  int rd_lat_min = 4;
  int rd_lat_max = 30;
  int b_lat_min = 1;
  int b_lat_max = 10;
  bit rd_interleave = 1;
  // when set, every read returns its first beat this many cycles after AR and every write its B this many
  // cycles after the last W beat, with no stall on any channel
  int fixed_latency = 0;
  // AWREADY stays low until WVALID has been seen for the next transaction, as AXI lets a slave do
  bit aw_wait_w = 0;

  // lanes
  int lane_rd_ready_pct = 100;
  int lane_lat_min = 1;
  int lane_lat_max = 4;
  int lwr_ready_pct = 100;
  // port d alone, when not negative
  int lrdd_ready_pct = -1;
  int lrdd_lat_max = -1;

  // walker
  int ptw_ready_pct = 100;
  int ptw_lat_min = 5;
  int ptw_lat_max = 40;

  // issue logic
  int dispatch_pct = 100;
  int commit_pct = 100;
  int cpl_ready_pct = 100;
  int flush_permille = 0;
  int sfence_after_flush_pct = 0;
  bit redispatch = 1;
  int age_reuse_pct = 50;
  int age_gap_pct = 5;

  // run control
  longint max_cycles = 400000;
  longint stall_limit = 20000;
  bit reset_mid = 0;
  // the mid-run reset waits for a write burst part-way through its beats instead of an outstanding walk
  bit reset_mid_burst = 0;
  longint reset_min_cycle = 200;
  int reset_cycles = 4;
  // mid-run resets, each waiting reset_min_cycle cycles after the one before
  int reset_count = 1;
  // every neighbour ready is driven high while reset is asserted, which the unit must ignore
  bit ready_in_reset = 0;

  // read stall of one line, released a while after a write to that line completes
  bit stall_line_en = 0;
  u64_t stall_line = 0;
  int stall_from_beat = 1;
  int stall_release_delay = 30;
  int stall_max_cycles = 3000;
  // the stalled read keeps the error responses it was given, and later reads of its beats return OKAY
  bit stall_error_once = 0;
endclass

// a step of the program: an op, or an action taken while the unit is idle
typedef enum int {
  ITEM_OP,
  ITEM_CSR,
  ITEM_SFENCE,
  ITEM_DRAIN,
  ITEM_ACTION,
  ITEM_APB
} dvl_item_kind_e;

class dvl_action;
  // applied once no op is in flight, without waiting for idle
  bit busy_ok;
  // applied in its turn among the ops, with older ops still in flight
  bit anytime;

  virtual function void apply(dvl_env env);
  endfunction

  // an anytime action waits in its turn until this holds
  virtual function bit ready(dvl_env env, longint cycle);
    return 1;
  endfunction
endclass

// scoreboard calls are queued and delivered once a cycle in a fixed order
typedef enum int {
  EV_DISPATCH,
  EV_LANE_WRITE,
  EV_AXI_READ,
  EV_AXI_WRITE,
  EV_AXI_READ_DONE,
  EV_FLUSH,
  EV_CPL,
  EV_COMMIT,
  EV_NI_ACCESS,
  EV_AXI_AW,
  EV_AXI_WDATA,
  EV_WALK_RSP,
  EV_SFENCE,
  EV_WALK_REQ,
  EV_IDLE,
  EV_KINDS
} dvl_event_kind_e;

class dvl_event;
  dvl_event_kind_e kind;
  longint cycle;
  dvl_uop op;
  dvl_cpl cpl;
  bit [31:0] age;
  int preg;
  int row;
  int lane;
  bit [63:0] data;
  bit [7:0] be;
  u64_t pa;
  int id;
  int len;
  int size;
  bit [3:0] cache;
  bit write;
  // WSTRB of every beat of a write transaction, lane by lane
  bit strobe[$];
endclass

class dvl_flight;
  dvl_op_item item;
  dvl_uop op;
  bit completed;
  bit trapped;
  bit committed;
  int dest_base = -1;
  int dest_n;
  int src_base[$];
  int src_n[$];
  longint dispatch_cycle;
  longint oldest_store_cycle = -1;
  int writes_at_dispatch;
  longint write_cycle = -1;
endclass

class dvl_op_item;
  dvl_item_kind_e kind = ITEM_OP;
  dvl_uop op;

  // source contents placed in the allocated registers at dispatch
  bit [7:0] v0_data[$];
  bit [7:0] vs2_data[$];
  bit [7:0] vs3_data[$];

  // directed flush of this op once the stalled read is seen; it is not dispatched again
  bit flush_on_stall;
  // with flush_on_stall, the flush also comes once a stale walk is in flight
  bit flush_on_walk;
  // when above 0, the op is held uncommitted and flushed this many cycles after its dispatch, with
  // flush_when_oldest this many cycles after it became the oldest store not completed, or with
  // flush_after_write this many cycles after the first write the memory performed after its
  // dispatch or after it became the oldest store; the copy sent again after that flush is an
  // ordinary op
  int flush_after;
  bit flush_when_oldest;
  bit flush_after_write;
  // timed flushes left for the copies sent again after this one
  int flush_repeat;
  // the op is not committed before commit_delay cycles after its dispatch, and with hold_commit not
  // while env.commit_hold is set
  int commit_delay;
  bit hold_commit;

  // csr step
  bit [3:0] satp_mode;
  u64_t root_ppn;
  bit [15:0] asid;
  bit [1:0] priv;
  bit sum;
  bit mxr;

  // sfence step, offered once a stale walk is in flight when wait_walk is set
  bit wait_walk;
  bit rs1_valid;
  u64_t vaddr;
  bit rs2_valid;
  bit [15:0] sfence_asid;

  dvl_action action;

  // apb write step
  bit [11:0] apb_addr;
  bit [31:0] apb_data;

  function dvl_op_item clone();
    dvl_op_item other;
    other = new();
    other.kind = kind;
    other.op = op;
    other.v0_data = v0_data;
    other.vs2_data = vs2_data;
    other.vs3_data = vs3_data;
    other.satp_mode = satp_mode;
    other.root_ppn = root_ppn;
    other.asid = asid;
    other.priv = priv;
    other.sum = sum;
    other.mxr = mxr;
    other.flush_after = flush_after;
    other.flush_when_oldest = flush_when_oldest;
    other.flush_after_write = flush_after_write;
    other.flush_repeat = flush_repeat;
    other.commit_delay = commit_delay;
    other.hold_commit = hold_commit;
    other.wait_walk = wait_walk;
    other.rs1_valid = rs1_valid;
    other.vaddr = vaddr;
    other.rs2_valid = rs2_valid;
    other.sfence_asid = sfence_asid;
    other.action = action;
    other.apb_addr = apb_addr;
    other.apb_data = apb_data;
    return other;
  endfunction
endclass

// op geometry in the terms of the vector specification
class dvl_op_util;
  static function dvl_uop clone(dvl_uop op);
    dvl_uop other;
    other = new();
    other.seq = op.seq;
    other.age = op.age;
    other.store = op.store;
    other.mop = op.mop;
    other.umop = op.umop;
    other.nf = op.nf;
    other.width = op.width;
    other.vm = op.vm;
    other.vsew = op.vsew;
    other.vlmul = op.vlmul;
    other.vta = op.vta;
    other.vma = op.vma;
    other.vl = op.vl;
    other.vstart = op.vstart;
    other.rs1 = op.rs1;
    other.rs2 = op.rs2;
    other.vd = op.vd;
    other.vs2 = op.vs2;
    other.v0 = op.v0;
    return other;
  endfunction

  static function int width_eew(bit [2:0] width);
    case (width)
      3'b000: return 8;
      3'b101: return 16;
      3'b110: return 32;
      default: return 64;
    endcase
  endfunction

  static function bit [2:0] eew_width(int eew);
    case (eew)
      8: return 3'b000;
      16: return 3'b101;
      32: return 3'b110;
      default: return 3'b111;
    endcase
  endfunction

  static function int sew(dvl_uop op);
    return 8 << op.vsew;
  endfunction

  // lmul and emul are kept as eighths
  static function int lmul8(bit [2:0] vlmul);
    if (vlmul < 4) return 8 << vlmul;
    return 8 >> (8 - vlmul);
  endfunction

  static function bit indexed(dvl_uop op);
    return op.mop == 2'b01 || op.mop == 2'b11;
  endfunction

  static function bit whole(dvl_uop op);
    return op.mop == 2'b00 && op.umop == 5'b01000;
  endfunction

  static function bit mask_op(dvl_uop op);
    return op.mop == 2'b00 && op.umop == 5'b01011;
  endfunction

  static function int data_eew(dvl_uop op);
    if (mask_op(op)) return 8;
    if (whole(op) && op.store) return 8;
    if (indexed(op)) return sew(op);
    return width_eew(op.width);
  endfunction

  static function int data_emul8(dvl_uop op);
    if (indexed(op)) return lmul8(op.vlmul);
    return lmul8(op.vlmul) * width_eew(op.width) / sew(op);
  endfunction

  static function int index_regs(dvl_uop op);
    int emul8;
    if (!indexed(op)) return 0;
    emul8 = lmul8(op.vlmul) * width_eew(op.width) / sew(op);
    return emul8 < 8 ? 1 : emul8 / 8;
  endfunction

  // the generator's source bytes of the op, placed group-relative into the item's v0 and vs2 images,
  // which the caller has already filled to size
  static function void place_sources(dvl_op_gen gen, dvl_uop op, dvl_op_item item, int vlenb);
    int regs;
    regs = index_regs(op);
    foreach (gen.src_preg[n]) begin
      if (!op.vm && gen.src_preg[n] == op.v0) item.v0_data[gen.src_offset[n]] = gen.src_data[n];
      else if (regs > 0 && gen.src_preg[n] >= op.vs2 && gen.src_preg[n] < op.vs2 + regs)
        item.vs2_data[(gen.src_preg[n] - op.vs2) * vlenb + gen.src_offset[n]] = gen.src_data[n];
    end
  endfunction

  // registers of the data group, every field included
  static function int data_regs(dvl_uop op);
    int emul8;
    if (whole(op)) return int'(op.nf) + 1;
    if (mask_op(op)) return 1;
    emul8 = data_emul8(op);
    return (int'(op.nf) + 1) * (emul8 < 8 ? 1 : emul8 / 8);
  endfunction

  static function int vlmax(dvl_uop op, int vlen);
    return data_emul8(op) * vlen / (8 * data_eew(op));
  endfunction

  static function int evl(dvl_uop op, int vlenb);
    if (whole(op)) return (int'(op.nf) + 1) * vlenb / (width_eew(op.width) / 8);
    if (mask_op(op)) return (op.vl + 7) / 8;
    return op.vl;
  endfunction

  static function bit legal_vtype(int eew, int sew, int lmul8_value, int nf, bit idx);
    int emul8;
    if (sew > 8 * lmul8_value) return 0;
    emul8 = lmul8_value * eew / sew;
    if (!idx && (emul8 < 1 || emul8 > 64)) return 0;
    if (idx && (emul8 < 1 || emul8 > 64)) return 0;
    if (idx) emul8 = lmul8_value;
    if ((nf + 1) * (emul8 < 8 ? 1 : emul8 / 8) > 8) return 0;
    return 1;
  endfunction
endclass

class dvl_ni_op;
  dvl_uop op;
  dvl_ni_access_t expected[$];
  bit committed;
endclass

// the device side of non-idempotent regions: program order, one element per access, after commit
class dvl_ni_checker;
  dvl_cfg cfg;
  dvl_ni_op ops[$];
  int errors;
  int accesses;
  bit read_open;
  int read_id;
  // accesses seen per physical address, and the cycles of the accesses of each op by its seq
  int count_at[u64_t];
  longint access_cycles[int][$];

  function new(dvl_cfg cfg);
    this.cfg = cfg;
  endfunction

  protected function void error(string text);
    errors++;
    if (errors <= 50) $display("NI ERROR %s", text);
  endfunction

  function void on_dispatch(dvl_uop op, dvl_ref_effects fx);
    dvl_ni_op entry;
    entry = new();
    entry.op = op;
    entry.expected = fx.ni;
    ops.push_back(entry);
  endfunction

  function void on_commit(bit [31:0] age);
    foreach (ops[n]) if (!cfg.younger(ops[n].op.age, age)) ops[n].committed = 1;
    while (ops.size() > 0 && ops[0].committed && ops[0].expected.size() == 0) void'(ops.pop_front());
  endfunction

  function void on_flush(bit [31:0] age);
    while (ops.size() > 0 && cfg.younger(ops[$].op.age, age)) begin
      if (ops[$].committed) error($sformatf("flush of a committed op: %s", ops[$].op.sprint()));
      void'(ops.pop_back());
    end
  endfunction

  // every access that a memory region marked non-idempotent sees, reads at the ar handshake
  function void on_access(dvl_event e);
    dvl_ni_op owner;
    dvl_ni_access_t want;
    string what;
    accesses++;
    if (count_at.exists(e.pa)) count_at[e.pa]++;
    else count_at[e.pa] = 1;
    what = $sformatf("pa=%h len=%0d size=%0d cache=%b cycle=%0d", e.pa, e.len, e.size, e.cache, e.cycle);
    if (e.write) what = {"write ", what};
    else what = {"read ", what};
    if (e.len != 0 || e.cache != 4'b0000) error($sformatf("non-idempotent %s is not a single element access", what));
    if (!e.write) begin
      if (read_open) error($sformatf("non-idempotent %s while read id %0d is outstanding", what, read_id));
      read_open = 1;
      read_id = e.id;
    end
    owner = null;
    foreach (ops[n]) if (owner == null && ops[n].expected.size() > 0) owner = ops[n];
    if (owner == null) begin
      error($sformatf("non-idempotent %s belongs to no op", what));
      return;
    end
    want = owner.expected[0];
    access_cycles[owner.op.seq].push_back(e.cycle);
    if (!owner.committed) error($sformatf("non-idempotent %s before commit of %s", what, owner.op.sprint()));
    if (want.pa != e.pa || want.write != e.write || (1 << e.size) != want.bytes)
      error($sformatf("non-idempotent %s, expected a %0d-byte access (write %0d) of pa=%h next for %s", what,
                      want.bytes, want.write, want.pa, owner.op.sprint()));
    void'(owner.expected.pop_front());
  endfunction

  function void on_read_done(int id);
    if (read_open && id == read_id) read_open = 0;
  endfunction

  function void check_final();
    foreach (ops[n])
    if (ops[n].expected.size() > 0)
      error($sformatf("%0d non-idempotent accesses never made, first pa=%h, by %s", ops[n].expected.size(),
                      ops[n].expected[0].pa, ops[n].op.sprint()));
    $display("NI SUMMARY accesses=%0d errors=%0d", accesses, errors);
  endfunction
endclass

class dvl_env;
  dvl_cfg cfg;
  dvl_xlate_cfg xcfg;
  dvl_err_map errs;
  dvl_knobs knobs;
  dvl_rng rng;
  u64_t seed;
  string test_name;
  string build_name;

  // design side and model side images
  dvl_mem dut_mem;
  dvl_vrf dut_vrf;
  dvl_mem model_mem;
  dvl_vrf model_vrf;
  dvl_ref_model model;
  dvl_scoreboard sb;
  dvl_ni_checker ni;
  dvl_addr_monitor addr;

  dvl_op_item steps[$];

  bit trace;
  int errors;
  int sb_errors_before_reset;
  int ops_dispatched;
  int ops_completed;
  int ops_squashed;
  int flushes;
  int sfences;
  int resets;
  int traps;
  int trims;
  int random_flushes;
  // timed flushes, those that met a store as the oldest store not completed, and those that met a
  // store behind an older committed store not completed
  int timed_flushes;
  int timed_flushes_oldest;
  int timed_flushes_behind;
  int apb_writes;

  // translation seen at the walker and issue ports: leaves by level, walks that failed, sv48 walks,
  // csr changes, fences by form (global, address, asid, both) and actions taken with ops in flight
  int walk_leaves[4];
  int walk_access_faults;
  int walk_page_faults;
  int sv48_walks;
  int asid_changes;
  int mode_changes;
  int sfence_forms[4];
  int actions_in_flight;

  // memory behaviour seen at the port: error beats and responses taken, reads finished ahead of an older
  // one, beats of one read between those of another, and cycles a ready beat or response was held back
  int r_slverr;
  int r_decerr;
  int b_slverr;
  int b_decerr;
  // cycles of the error responses taken on B
  longint b_error_cycles[$];
  int r_reordered;
  int r_interleaved;
  int r_held;
  int b_held;

  // completions taken, with their ops, in the order taken
  dvl_cpl cpl_log[$];
  dvl_uop cpl_ops[$];
  longint cpl_cycles[$];

  // ops accepted, in the order accepted
  dvl_uop dispatch_ops[$];
  longint dispatch_cycles[$];

  // neighbour status
  int walks_outstanding;
  int walks_served;
  int reads_served;
  int writes_served;
  int lane_writes;
  bit issue_hold;
  // resets in which every neighbour ready was high for two cycles or more with every valid low
  int ready_resets;
  bit first_cycle_offer;
  // ops marked hold_commit stay uncommitted while this is set
  bit commit_hold;
  // cycle in which the unit saw the commit of each op, by its seq
  longint commit_cycles[int];

  // virtual window the random fences aim at
  u64_t fence_va;
  int fence_bytes;
  int tlb_reach_bytes;

  // every neighbour clears its state once per reset
  int reset_epoch;
  int issue_epoch;
  int lanes_epoch;
  int walker_epoch;
  int memory_epoch;
  longint last_progress;

  // directed read stall
  bit stall_hit;
  bit stall_release;
  bit stall_released_by_write;
  bit stall_timed_out;
  longint stall_release_cycle = -1;
  longint stall_hit_cycle = -1;

  // cycles in which each fence was first offered and accepted
  longint sfence_offered[$];
  longint sfence_accepted[$];

  // port traffic for the performance tests
  longint lw_cycle[$];
  int lw_bytes[$];
  longint r_beats;
  longint r_first_cycle = -1;
  longint r_last_cycle = -1;
  longint w_beats;
  longint w_bytes;
  longint w_first_cycle = -1;
  longint w_last_cycle = -1;
  longint reads_open_sum;
  int reads_open_max;

  // write side: transactions whose first W beat came ahead of their AW, cycles of a burst part-way
  // through in which no beat was offered or an offered one waited for WREADY, and whether a burst is
  // part-way through now
  int w_ahead_of_aw;
  longint w_gap_cycles;
  longint w_stall_cycles;
  bit w_burst_open;
  // cycles of a burst part-way through in which a port d request waited for ready
  longint d_stall_cycles;

  // every cycle of a lane row request on port a (0) or d (1), kept while log_lane_reads is set
  bit log_lane_reads;
  longint lane_read_cycle[$];
  bit lane_read_port[$];
  int lane_read_preg[$];
  int lane_read_row[$];
  bit lane_read_taken[$];

  function new(dvl_cfg cfg, u64_t seed);
    this.cfg = cfg;
    this.seed = seed;
    xcfg = new();
    errs = new();
    knobs = new();
    rng = new(seed);
    dut_mem = new();
    dut_vrf = new(cfg.npreg, cfg.vlenb());
    xcfg.satp_mode = 4'd0;
    xcfg.priv = 2'd1;
  endfunction

  dvl_event events[$];

  function void post(dvl_event e);
    events.push_back(e);
    if (trace) begin
      case (e.kind)
        EV_DISPATCH: $display("trace %0d dispatch %s", e.cycle, e.op.sprint());
        EV_FLUSH: $display("trace %0d flush age=%0d", e.cycle, e.age);
        EV_COMMIT: $display("trace %0d commit age=%0d", e.cycle, e.age);
        EV_CPL: $display("trace %0d complete %s", e.cycle, e.cpl.sprint());
        EV_AXI_READ: $display("trace %0d ar addr=%h id=%0d", e.cycle, e.pa, e.id);
        EV_AXI_AW: $display("trace %0d aw addr=%h len=%0d size=%0d cache=%b", e.cycle, e.pa, e.len, e.size, e.cache);
        EV_WALK_REQ: $display("trace %0d walk slot=%0d vpn=%h", e.cycle, e.id, e.pa);
        EV_WALK_RSP: $display("trace %0d walk done slot=%0d status=%0d pte=%h level=%0d", e.cycle, e.id, e.size,
                              e.data, e.len);
        EV_SFENCE: $display("trace %0d sfence rs1=%0d vaddr=%h rs2=%0d asid=%h", e.cycle, e.write, e.pa, e.be[0],
                            e.id);
        default: ;
      endcase
    end
  endfunction

  function void deliver(dvl_event e);
    case (e.kind)
      EV_DISPATCH: begin
        sb.on_dispatch(e.op);
        ni.on_dispatch(e.op, sb.ops[$].fx);
        addr.on_dispatch(e.op, sb.ops[$].fx);
      end
      EV_LANE_WRITE: sb.on_lane_write(e.preg, e.row, e.lane, e.data, e.be, e.cycle);
      EV_AXI_READ: begin
        sb.on_axi_read(e.pa, e.id, e.cycle);
        addr.on_read(e.pa, e.len, e.size, e.cache, e.cycle);
      end
      EV_AXI_WRITE: sb.on_axi_write(e.pa, e.data[7:0], e.cycle);
      EV_AXI_READ_DONE: begin
        sb.on_axi_read_done(e.id, e.cycle);
        ni.on_read_done(e.id);
      end
      EV_FLUSH: begin
        sb.on_flush(e.age, e.cycle);
        ni.on_flush(e.age);
        addr.on_flush(e.age);
      end
      EV_CPL: begin
        sb.on_cpl(e.cpl, e.cycle);
        addr.on_cpl(e.cpl, e.cycle);
      end
      EV_COMMIT: begin
        sb.on_commit(e.age, e.cycle);
        ni.on_commit(e.age);
        addr.on_commit(e.age);
      end
      EV_NI_ACCESS: ni.on_access(e);
      EV_AXI_AW: addr.on_write(e.pa, e.len, e.size, e.cache, e.cycle);
      EV_AXI_WDATA: addr.on_wdata(e.pa, e.len, e.size, e.strobe, e.cycle);
      EV_WALK_REQ: addr.on_walk_request(e.id, e.pa, 16'(e.data));
      EV_WALK_RSP: addr.on_walk_response(e.id, 2'(e.size), e.data, e.len);
      EV_SFENCE: addr.on_sfence(e.write, e.pa, e.be[0], 16'(e.id));
      EV_IDLE: addr.on_idle();
      default: ;
    endcase
  endfunction

  // every event of a cycle up to limit, oldest cycle first, then by kind
  function void drain_events(longint limit);
    longint first;
    bit found;
    dvl_event rest[$];
    forever begin
      found = 0;
      first = 0;
      foreach (events[i]) begin
        if (events[i].cycle <= limit && (!found || events[i].cycle < first)) begin
          first = events[i].cycle;
          found = 1;
        end
      end
      if (!found) return;
      for (int k = 0; k < EV_KINDS; k++)
        foreach (events[i]) if (events[i].cycle == first && events[i].kind == k) deliver(events[i]);
      rest.delete();
      foreach (events[i]) if (events[i].cycle != first) rest.push_back(events[i]);
      events = rest;
    end
  endfunction

  // the scoreboard checks a load's group some cycles after its completion, so the group stays
  // reserved until then
  function bit sb_settled(dvl_uop op);
    if (op == null || op.store || sb == null) return 1;
    if (!sb.loads.exists(op.seq)) return 1;
    if (sb.loads[op.seq].op != op) return 1;
    return sb.loads[op.seq].resolved;
  endfunction

  function void fail(string msg);
    errors++;
    $display("TB ERROR %s", msg);
  endfunction

  function void randomize_vrf();
    foreach (dut_vrf.bytes[r, b]) dut_vrf.bytes[r][b] = rng.byte8();
  endfunction

  function void fill_random(u64_t pa, int bytes);
    for (int i = 0; i < bytes; i++) dut_mem.wr8(pa + u64_t'(i), rng.byte8());
  endfunction

  // model side starts as a copy of the design side
  function void start_model();
    model_mem = dut_mem.copy();
    model_vrf = dut_vrf.copy();
    model = new(cfg);
    model.xcfg = xcfg;
    model.errs = errs;
    sb = new(cfg, model, model_mem, model_vrf);
    sb.attach_dut_vrf(dut_vrf);
    ni = new(cfg);
    addr = new(cfg, xcfg, model);
  endfunction

  function int total_errors();
    return errors + sb_errors_before_reset + (sb != null ? sb.errors : 0) + (ni != null ? ni.errors : 0) +
        (addr != null ? addr.errors : 0);
  endfunction

  // a reset abandons every op in flight, so checking restarts from the design's state
  function void resync_after_reset();
    drain_events(64'h7fff_ffff_ffff_ffff);
    if (sb != null) sb_errors_before_reset += sb.errors;
    if (ni != null) sb_errors_before_reset += ni.errors;
    if (addr != null) sb_errors_before_reset += addr.errors;
    steps.delete();
    start_model();
  endfunction

  function void add(dvl_op_item item);
    steps.push_back(item);
  endfunction

  function void log_lane_read(longint cycle, bit port, int preg, int row, bit taken);
    lane_read_cycle.push_back(cycle);
    lane_read_port.push_back(port);
    lane_read_preg.push_back(preg);
    lane_read_row.push_back(row);
    lane_read_taken.push_back(taken);
  endfunction

  function void log_lane_write(longint cycle, int bytes);
    if (lw_cycle.size() > 0 && lw_cycle[$] == cycle) lw_bytes[$] += bytes;
    else begin
      lw_cycle.push_back(cycle);
      lw_bytes.push_back(bytes);
    end
  endfunction

  // a performance test measures from here on, after its warm-up ops have drained
  function void restart_traffic();
    lw_cycle.delete();
    lw_bytes.delete();
    r_beats = 0;
    r_first_cycle = -1;
    r_last_cycle = -1;
    w_beats = 0;
    w_bytes = 0;
    w_first_cycle = -1;
    w_last_cycle = -1;
    reads_open_sum = 0;
    reads_open_max = 0;
  endfunction

  // r beats per cycle from the first to the last beat of the stream
  function real read_bandwidth();
    if (r_beats == 0 || r_last_cycle <= r_first_cycle) return 0.0;
    return real'(r_beats) / real'(r_last_cycle - r_first_cycle + 1);
  endfunction

  // lane-write bytes per cycle between 10% and 90% of the total, as a fraction of the port
  function real steady_bandwidth();
    longint total;
    longint sum;
    longint start_cycle;
    longint end_cycle;
    longint window_bytes;
    bit started;
    total = 0;
    foreach (lw_bytes[i]) total += lw_bytes[i];
    if (total == 0) return 0.0;
    sum = 0;
    started = 0;
    start_cycle = 0;
    end_cycle = 0;
    window_bytes = 0;
    foreach (lw_bytes[i]) begin
      if (!started && sum >= total / 10) begin
        started = 1;
        start_cycle = lw_cycle[i];
      end
      if (started) window_bytes += lw_bytes[i];
      sum += lw_bytes[i];
      if (started && sum >= total * 9 / 10) begin
        end_cycle = lw_cycle[i];
        break;
      end
    end
    if (end_cycle <= start_cycle) return 0.0;
    return real'(window_bytes) / (real'(end_cycle - start_cycle + 1) * real'(cfg.beat_bytes()));
  endfunction
endclass

// one read burst held by the memory, data taken when its address was accepted
class dvl_rd_burst;
  int id;
  u64_t addr;
  int len;
  int size;
  bit [7:0] data[$];
  bit [1:0] resp[$];
  longint due;
  int beat;
  bit stalled;
  longint accept_cycle;
endclass
