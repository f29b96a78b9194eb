module dvl_tb_issue
  import dvl_tb_pkg::*;
#(
    parameter AGE_W  = 8,
    parameter PREG_W = 6,
    parameter VL_W   = 11
) (
    input clk,
    input rst,
    input [63:0] cycle,

    output                   s_uop_valid,
    input                    s_uop_ready,
    output reg [  AGE_W-1:0] s_uop_age,
    output reg               s_uop_store,
    output reg [        1:0] s_uop_mop,
    output reg [        4:0] s_uop_umop,
    output reg [        2:0] s_uop_nf,
    output reg [        2:0] s_uop_width,
    output reg               s_uop_vm,
    output reg [        2:0] s_uop_vsew,
    output reg [        2:0] s_uop_vlmul,
    output reg               s_uop_vta,
    output reg               s_uop_vma,
    output reg [   VL_W-1:0] s_uop_vl,
    output reg [   VL_W-1:0] s_uop_vstart,
    output reg [       63:0] s_uop_rs1,
    output reg [       63:0] s_uop_rs2,
    output reg [ PREG_W-1:0] s_uop_vd,
    output reg [ PREG_W-1:0] s_uop_vs2,
    output reg [ PREG_W-1:0] s_uop_v0,

    output                 s_commit_valid,
    output reg [AGE_W-1:0] s_commit_age,
    output                 s_flush_valid,
    output reg [AGE_W-1:0] s_flush_age,

    input              m_cpl_valid,
    output             m_cpl_ready,
    input  [AGE_W-1:0] m_cpl_age,
    input              m_cpl_store,
    input  [      1:0] m_cpl_status,
    input  [      4:0] m_cpl_cause,
    input  [ VL_W-1:0] m_cpl_vstart,
    input  [     63:0] m_cpl_tval,
    input  [ VL_W-1:0] m_cpl_vl,

    output            s_sfence_valid,
    input             s_sfence_ready,
    output reg        s_sfence_rs1_valid,
    output reg [63:0] s_sfence_vaddr,
    output reg        s_sfence_rs2_valid,
    output reg [15:0] s_sfence_asid,

    output reg [3:0] csr_satp_mode,
    output reg [15:0] csr_asid,
    output reg [1:0] csr_priv,
    output reg csr_sum,
    output reg csr_mxr,
    input idle,

    output            s_apb_psel,
    output            s_apb_penable,
    output reg        s_apb_pwrite,
    output reg [11:0] s_apb_paddr,
    output reg [31:0] s_apb_pwdata,
    input      [31:0] s_apb_prdata,
    input             s_apb_pready,
    input             s_apb_pslverr,

    output reg done
);

  localparam NPREG = 1 << PREG_W;
  localparam int AGE_WINDOW = 1 << (AGE_W - 1);

  localparam int RUN = 0;
  localparam int SFENCE_WAIT = 1;
  localparam int SFENCE_SEND = 2;
  localparam int APB_SETUP = 3;
  localparam int APB_ACCESS = 4;

  dvl_env env;
  dvl_flight flights[$];
  dvl_flight presented;
  // the op a timed flush aims at, whose copy is sent again without the timer
  dvl_op_item timed_victim;

  bit uop_valid_q;
  bit commit_q;
  bit flush_q;
  bit cpl_ready_q;
  bit sfence_q;
  bit apb_sel_q;
  bit apb_enable_q;
  bit apb_readback;
  bit [31:0] apb_expect;
  bit in_reset;
  int state;
  longint fence_wait_since = -1;

  bit [AGE_W-1:0] next_age;
  bit [AGE_W-1:0] last_retired_age;
  bit have_commit_age;
  bit [AGE_W-1:0] last_commit_age;
  bit have_flush_age;
  bit [AGE_W-1:0] last_flush_age;
  longint last_flush_cycle;
  bit trap_pending;
  bit [AGE_W-1:0] trap_age;
  bit [AGE_W-1:0] squashed_now[$];
  bit [AGE_W-1:0] squashed_prev[$];

  int dest_busy[NPREG];
  int src_use[NPREG];
  int late_preg[$];
  bit late_source[$];
  longint late_until[$];
  dvl_uop late_op[$];
  int quarantine_preg[$];
  longint quarantine_until[$];

  // the state above is blocking, the pins below follow it through registers
  reg uop_valid_r;
  reg commit_r;
  reg flush_r;
  reg cpl_ready_r;
  reg sfence_r;
  reg apb_sel_r;
  reg apb_enable_r;
  reg reset_ready_r = 1'b0;

  assign s_uop_valid = uop_valid_r && !rst;
  assign s_commit_valid = commit_r && !rst;
  assign s_flush_valid = flush_r && !rst;
  assign m_cpl_ready = rst ? reset_ready_r : cpl_ready_r;
  assign s_sfence_valid = sfence_r && !rst;
  assign s_apb_psel = apb_sel_r && !rst;
  assign s_apb_penable = apb_enable_r && !rst;

  function automatic bit younger(bit [AGE_W-1:0] a, bit [AGE_W-1:0] b);
    bit [AGE_W-1:0] diff;
    diff = a - b;
    return diff != 0 && !diff[AGE_W-1];
  endfunction

  function automatic void load_csr();
    csr_satp_mode <= env.xcfg.satp_mode;
    csr_asid <= env.xcfg.asid;
    csr_priv <= env.xcfg.priv;
    csr_sum <= env.xcfg.sum;
    csr_mxr <= env.xcfg.mxr;
  endfunction

  function automatic void reset_state();
    flights.delete();
    presented = null;
    uop_valid_q = 0;
    commit_q = 0;
    flush_q = 0;
    cpl_ready_q = 0;
    sfence_q = 0;
    apb_sel_q = 0;
    apb_enable_q = 0;
    state = RUN;
    fence_wait_since = -1;
    for (int n = 0; n < 8; n++) begin
      env.xcfg.attr_en[n] = 0;
      env.xcfg.attr_ni[n] = 0;
      env.xcfg.attr_noload[n] = 0;
      env.xcfg.attr_nostore[n] = 0;
      env.xcfg.attr_size[n] = 0;
      env.xcfg.attr_base[n] = 0;
    end
    next_age = AGE_W'(env.rng.range(0, (1 << AGE_W) - 1));
    last_retired_age = next_age - 1;
    trap_pending = 0;
    have_commit_age = 0;
    have_flush_age = 0;
    squashed_now.delete();
    squashed_prev.delete();
    quarantine_preg.delete();
    quarantine_until.delete();
    late_preg.delete();
    late_source.delete();
    late_until.delete();
    late_op.delete();
    for (int r = 0; r < NPREG; r++) begin
      dest_busy[r] = 0;
      src_use[r] = 0;
    end
    load_csr();
  endfunction

  // registers
  function automatic bit range_free(int base, int n, bit exclusive, int avoid_base, int avoid_n);
    if (base < 0 || base + n > NPREG) return 0;
    for (int r = base; r < base + n; r++) begin
      if (dest_busy[r] != 0) return 0;
      if (exclusive && src_use[r] != 0) return 0;
      if (avoid_n > 0 && r >= avoid_base && r < avoid_base + avoid_n) return 0;
    end
    return 1;
  endfunction

  function automatic int find_range(int n, bit exclusive, int avoid_base[$], int avoid_n[$]);
    int base;
    bit ok;
    for (int attempt = 0; attempt < 24 + NPREG; attempt++) begin
      base = attempt < 24 ? env.rng.range(0, NPREG - n) : attempt - 24;
      if (base > NPREG - n) break;
      ok = 1;
      if (avoid_base.size() == 0) ok = range_free(base, n, exclusive, 0, 0);
      foreach (avoid_base[i]) if (!range_free(base, n, exclusive, avoid_base[i], avoid_n[i])) ok = 0;
      if (ok) return base;
    end
    return -1;
  endfunction

  function automatic void write_group(int base, bit [7:0] data[$]);
    int vlenb;
    vlenb = env.cfg.vlenb();
    foreach (data[i]) begin
      env.dut_vrf.wr8(base + i / vlenb, i % vlenb, data[i]);
      env.model_vrf.wr8(base + i / vlenb, i % vlenb, data[i]);
    end
  endfunction

  // destination first, then the sources around it
  function automatic bit allocate(dvl_flight f);
    dvl_uop op;
    int taken_base[$];
    int taken_n[$];
    int n;
    int base;
    op = f.op;
    if (!op.store) begin
      n = dvl_op_util::data_regs(op);
      base = find_range(n, 1, taken_base, taken_n);
      if (base < 0) return 0;
      f.dest_base = base;
      f.dest_n = n;
      taken_base.push_back(base);
      taken_n.push_back(n);
    end
    if (op.store) begin
      n = dvl_op_util::data_regs(op);
      base = find_range(n, f.item.vs3_data.size() > 0, taken_base, taken_n);
      if (base < 0) return 0;
      op.vd = base;
      taken_base.push_back(base);
      taken_n.push_back(n);
      f.src_base.push_back(base);
      f.src_n.push_back(n);
    end
    if (dvl_op_util::indexed(op)) begin
      n = dvl_op_util::index_regs(op);
      base = find_range(n, f.item.vs2_data.size() > 0, taken_base, taken_n);
      if (base < 0) return 0;
      op.vs2 = base;
      taken_base.push_back(base);
      taken_n.push_back(n);
      f.src_base.push_back(base);
      f.src_n.push_back(n);
    end else op.vs2 = env.rng.range(0, NPREG - 1);
    if (!op.vm) begin
      base = find_range(1, f.item.v0_data.size() > 0, taken_base, taken_n);
      if (base < 0) return 0;
      op.v0 = base;
      f.src_base.push_back(base);
      f.src_n.push_back(1);
    end else op.v0 = env.rng.range(0, NPREG - 1);
    if (!op.store) op.vd = f.dest_base;

    // claim and fill
    if (f.dest_base >= 0) for (int r = f.dest_base; r < f.dest_base + f.dest_n; r++) dest_busy[r]++;
    foreach (f.src_base[i]) for (int r = f.src_base[i]; r < f.src_base[i] + f.src_n[i]; r++) src_use[r]++;
    if (op.store && f.item.vs3_data.size() > 0) write_group(op.vd, f.item.vs3_data);
    if (dvl_op_util::indexed(op) && f.item.vs2_data.size() > 0) write_group(op.vs2, f.item.vs2_data);
    if (!op.vm && f.item.v0_data.size() > 0) write_group(op.v0, f.item.v0_data);
    return 1;
  endfunction

  function automatic void release_sources(dvl_flight f);
    foreach (f.src_base[i]) for (int r = f.src_base[i]; r < f.src_base[i] + f.src_n[i]; r++) src_use[r]--;
    f.src_base.delete();
    f.src_n.delete();
  endfunction

  // registers come free only after the scoreboard has checked the group, some cycles after completion
  function automatic void retire(dvl_flight f);
    foreach (f.src_base[i])
      for (int r = f.src_base[i]; r < f.src_base[i] + f.src_n[i]; r++) begin
        late_preg.push_back(r);
        late_source.push_back(1);
        late_until.push_back(longint'(cycle) + 3);
        late_op.push_back(null);
      end
    f.src_base.delete();
    f.src_n.delete();
    if (f.dest_base >= 0)
      for (int r = f.dest_base; r < f.dest_base + f.dest_n; r++) begin
        late_preg.push_back(r);
        late_source.push_back(0);
        late_until.push_back(longint'(cycle) + 3);
        late_op.push_back(f.op);
      end
    f.dest_base = -1;
  endfunction

  function automatic void release_late();
    int r;
    for (int i = 0; i < late_preg.size(); i++) begin
      if (late_until[i] <= longint'(cycle) &&
          (env.sb_settled(late_op[i]) || longint'(cycle) > late_until[i] + 5000)) begin
        r = late_preg[i];
        if (late_source[i]) src_use[r]--;
        else dest_busy[r]--;
        late_preg.delete(i);
        late_source.delete(i);
        late_until.delete(i);
        late_op.delete(i);
        i--;
      end
    end
  endfunction

  // a squashed load may have written part of its group, so the group gets a fresh value on both sides
  function automatic void squash_regs(dvl_flight f);
    release_sources(f);
    if (f.dest_base >= 0) begin
      for (int r = f.dest_base; r < f.dest_base + f.dest_n; r++) begin
        quarantine_preg.push_back(r);
        quarantine_until.push_back(longint'(cycle) + 4);
      end
      f.dest_base = -1;
    end
  endfunction

  function automatic void release_quarantine();
    int r;
    bit [7:0] value;
    while (quarantine_preg.size() > 0 && quarantine_until[0] <= longint'(cycle)) begin
      r = quarantine_preg.pop_front();
      void'(quarantine_until.pop_front());
      for (int b = 0; b < env.cfg.vlenb(); b++) begin
        value = env.rng.byte8();
        env.dut_vrf.wr8(r, b, value);
        env.model_vrf.wr8(r, b, value);
      end
      dest_busy[r]--;
    end
  endfunction

  // handshakes
  function automatic void accept();
    flights.push_back(presented);
    presented.dispatch_cycle = longint'(cycle);
    presented.writes_at_dispatch = env.writes_served;
    begin
      dvl_event e;
      e = new();
      e.kind = EV_DISPATCH;
      e.cycle = longint'(cycle);
      e.op = presented.op;
      env.post(e);
    end
    env.dispatch_ops.push_back(presented.op);
    env.dispatch_cycles.push_back(longint'(cycle));
    env.ops_dispatched++;
    env.last_progress = longint'(cycle);
    presented = null;
    uop_valid_q = 0;
  endfunction

  function automatic void complete();
    dvl_cpl c;
    dvl_flight f;
    int index;
    index = -1;
    foreach (flights[i]) if (flights[i].op.age[AGE_W-1:0] == m_cpl_age) index = i;
    if (index < 0) begin
      foreach (squashed_prev[i]) if (squashed_prev[i] == m_cpl_age) return;
      env.fail($sformatf("cycle %0d: completion for age %0d, which is not in flight", cycle, m_cpl_age));
      return;
    end
    f = flights[index];
    if (f.completed) begin
      env.fail($sformatf("cycle %0d: second completion for %s", cycle, f.op.sprint()));
      return;
    end
    if (m_cpl_store != f.op.store)
      env.fail($sformatf("cycle %0d: completion store bit %0d for %s", cycle, m_cpl_store, f.op.sprint()));
    c = new();
    c.age = 32'(m_cpl_age);
    c.store = m_cpl_store;
    c.status = m_cpl_status;
    c.cause = m_cpl_cause;
    c.vstart = int'(m_cpl_vstart);
    c.tval = m_cpl_tval;
    c.vl = int'(m_cpl_vl);
    begin
      dvl_event e;
      e = new();
      e.kind = EV_CPL;
      e.cycle = longint'(cycle);
      e.cpl = c;
      env.post(e);
    end
    env.cpl_log.push_back(c);
    env.cpl_ops.push_back(f.op);
    env.cpl_cycles.push_back(longint'(cycle));
    f.completed = 1;
    f.trapped = m_cpl_status == 2'd1;
    env.ops_completed++;
    env.last_progress = longint'(cycle);
    if (m_cpl_status == 2'd1) env.traps++;
    if (m_cpl_status == 2'd2) env.trims++;
    if (f.trapped && (!trap_pending || younger(trap_age, m_cpl_age))) begin
      trap_pending = 1;
      trap_age = m_cpl_age;
    end
  endfunction

  // flush
  function automatic void do_flush(bit [AGE_W-1:0] age);
    dvl_flight f;
    dvl_op_item again[$];
    dvl_op_item item;
    flush_q = 1;
    s_flush_age <= age;
    have_flush_age = 1;
    last_flush_age = age;
    last_flush_cycle = longint'(cycle);
    begin
      dvl_event e;
      e = new();
      e.kind = EV_FLUSH;
      e.cycle = longint'(cycle) + 1;
      e.age = 32'(age);
      env.post(e);
    end
    env.flushes++;
    while (flights.size() > 0 && younger(flights[$].op.age[AGE_W-1:0], age)) begin
      f = flights.pop_back();
      squashed_now.push_back(f.op.age[AGE_W-1:0]);
      squash_regs(f);
      env.ops_squashed++;
      if (env.knobs.redispatch && !f.item.flush_on_stall) begin
        item = f.item.clone();
        item.op = dvl_op_util::clone(f.item.op);
        if (f.item == timed_victim && f.item.flush_repeat > 0) begin
          item.flush_repeat = f.item.flush_repeat - 1;
        end else if (f.item == timed_victim) begin
          item.flush_after = 0;
          item.flush_when_oldest = 0;
        end
        again.push_front(item);
      end
    end
    for (int i = again.size() - 1; i >= 0; i--) env.steps.push_front(again[i]);
    if (trap_pending && (trap_age == age || younger(trap_age, age))) trap_pending = 0;
    if (env.rng.chance(env.knobs.age_reuse_pct)) next_age = age + 1;
  endfunction

  // every age in use, the latest commit and flush ages included, stays inside half the age space
  function automatic bit age_window_ok();
    bit [AGE_W-1:0] span;
    if (flights.size() > 0) begin
      span = next_age - flights[0].op.age[AGE_W-1:0];
      if (int'(span) + 4 >= AGE_WINDOW) return 0;
    end
    if (have_commit_age) begin
      span = next_age - last_commit_age;
      if (int'(span) + 4 >= AGE_WINDOW) return 0;
    end
    // the flush age stops mattering once every op it could have squashed has drained
    if (have_flush_age && longint'(cycle) > last_flush_cycle + 64 &&
        (flights.size() == 0 || younger(flights[0].op.age[AGE_W-1:0], last_flush_age)))
      have_flush_age = 0;
    if (have_flush_age) begin
      span = next_age - last_flush_age;
      if (int'(span) + 4 >= AGE_WINDOW) return 0;
    end
    return 1;
  endfunction

  // a micro-op not yet taken is withdrawn in the flush cycle and offered again later
  function automatic void withdraw();
    dvl_op_item item;
    if (!uop_valid_q) return;
    release_sources(presented);
    if (presented.dest_base >= 0)
      for (int r = presented.dest_base; r < presented.dest_base + presented.dest_n; r++) dest_busy[r]--;
    item = presented.item.clone();
    item.op = dvl_op_util::clone(presented.item.op);
    env.steps.push_front(item);
    presented = null;
    uop_valid_q = 0;
  endfunction

  function automatic int random_flush_age(output bit [AGE_W-1:0] age);
    int committed_index;
    int pick;
    committed_index = -1;
    foreach (flights[i]) if (flights[i].committed) committed_index = i;
    if (flights.size() < 1 || committed_index >= flights.size() - 1) return 0;
    pick = env.rng.range(committed_index, flights.size() - 2);
    if (pick < 0) age = flights[0].op.age[AGE_W-1:0] - 1;
    else age = flights[pick].op.age[AGE_W-1:0];
    return 1;
  endfunction

  function automatic bit commit_held(dvl_flight f);
    if (f.item.hold_commit && env.commit_hold) return 1;
    return longint'(cycle) < f.dispatch_cycle + longint'(f.item.commit_delay);
  endfunction

  // commit every op whose older ops completed without a trap
  function automatic void update_commit();
    int target;
    target = -1;
    foreach (flights[i]) begin
      if ((flights[i].item.flush_on_stall || flights[i].item.flush_after > 0 || commit_held(flights[i])) &&
          !flights[i].committed)
        break;
      target = i;
      if (!(flights[i].completed && !flights[i].trapped)) break;
    end
    if (target < 0 || flights[target].committed) return;
    if (!env.rng.chance(env.knobs.commit_pct)) return;
    commit_q = 1;
    s_commit_age <= flights[target].op.age[AGE_W-1:0];
    have_commit_age = 1;
    last_commit_age = flights[target].op.age[AGE_W-1:0];
    for (int i = 0; i <= target; i++) begin
      if (!flights[i].committed) env.commit_cycles[flights[i].op.seq] = longint'(cycle) + 1;
      flights[i].committed = 1;
    end
    begin
      dvl_event e;
      e = new();
      e.kind = EV_COMMIT;
      e.cycle = longint'(cycle) + 1;
      e.age = 32'(flights[target].op.age[AGE_W-1:0]);
      env.post(e);
    end
  endfunction

  function automatic void retire_head();
    while (flights.size() > 0 && flights[0].completed && flights[0].committed) begin
      last_retired_age = flights[0].op.age[AGE_W-1:0];
      retire(flights[0]);
      void'(flights.pop_front());
    end
  endfunction

  function automatic void present_op(dvl_op_item item);
    dvl_flight f;
    f = new();
    f.item = item;
    f.op = dvl_op_util::clone(item.op);
    f.op.age = 32'(next_age);
    f.op.seq = env.ops_dispatched;
    if (!allocate(f)) return;
    void'(env.steps.pop_front());
    next_age = next_age + 1;
    if (env.rng.chance(env.knobs.age_gap_pct)) next_age = next_age + AGE_W'(env.rng.range(1, 3));
    presented = f;
    uop_valid_q = 1;
    s_uop_age <= f.op.age[AGE_W-1:0];
    s_uop_store <= f.op.store;
    s_uop_mop <= f.op.mop;
    s_uop_umop <= f.op.umop;
    s_uop_nf <= f.op.nf;
    s_uop_width <= f.op.width;
    s_uop_vm <= f.op.vm;
    s_uop_vsew <= f.op.vsew;
    s_uop_vlmul <= f.op.vlmul;
    s_uop_vta <= f.op.vta;
    s_uop_vma <= f.op.vma;
    s_uop_vl <= VL_W'(f.op.vl);
    s_uop_vstart <= VL_W'(f.op.vstart);
    s_uop_rs1 <= f.op.rs1;
    s_uop_rs2 <= f.op.rs2;
    s_uop_vd <= PREG_W'(f.op.vd);
    s_uop_vs2 <= PREG_W'(f.op.vs2);
    s_uop_v0 <= PREG_W'(f.op.v0);
  endfunction

  function automatic void present_sfence(bit rs1_valid, u64_t vaddr, bit rs2_valid, bit [15:0] asid);
    env.sfence_offered.push_back(longint'(cycle) + 1);
    sfence_q = 1;
    s_sfence_rs1_valid <= rs1_valid;
    s_sfence_vaddr <= vaddr;
    s_sfence_rs2_valid <= rs2_valid;
    s_sfence_asid <= asid;
    state = SFENCE_SEND;
  endfunction

  // attribute table register as software reads it back after a write
  function automatic bit [31:0] attr_register(bit [11:0] addr);
    int region;
    region = int'(addr[6:4]);
    if (addr[11:7] != 0) return 0;
    case (addr[3:0])
      4'h0:
      return {18'd0, 6'(env.xcfg.attr_size[region]), 4'd0, env.xcfg.attr_nostore[region],
              env.xcfg.attr_noload[region], env.xcfg.attr_ni[region], env.xcfg.attr_en[region]};
      4'h4: return {env.xcfg.attr_base[region][31:12], 12'd0};
      4'h8: return {16'd0, env.xcfg.attr_base[region][47:32]};
      default: return 0;
    endcase
  endfunction

  // the write takes effect at the end of its access phase, on both sides
  function automatic void apb_write_done();
    int region;
    region = int'(s_apb_paddr[6:4]);
    if (s_apb_paddr[11:7] == 0)
      case (s_apb_paddr[3:0])
        4'h0: begin
          env.xcfg.attr_en[region] = s_apb_pwdata[0];
          env.xcfg.attr_ni[region] = s_apb_pwdata[1];
          env.xcfg.attr_noload[region] = s_apb_pwdata[2];
          env.xcfg.attr_nostore[region] = s_apb_pwdata[3];
          env.xcfg.attr_size[region] = int'(s_apb_pwdata[13:8]);
        end
        4'h4: env.xcfg.attr_base[region][31:12] = s_apb_pwdata[31:12];
        4'h8: env.xcfg.attr_base[region][47:32] = s_apb_pwdata[15:0];
        default: ;
      endcase
  endfunction

  function automatic void apb_step();
    if (state == APB_SETUP) begin
      apb_enable_q = 1;
      state = APB_ACCESS;
      return;
    end
    if (!s_apb_pready) return;
    if (s_apb_pslverr) env.fail($sformatf("cycle %0d: apb pslverr at offset %h", cycle, s_apb_paddr));
    if (apb_readback) begin
      if (s_apb_prdata != apb_expect)
        env.fail($sformatf("cycle %0d: attribute register %h reads %h, expected %h", cycle, s_apb_paddr,
                           s_apb_prdata, apb_expect));
      apb_sel_q = 0;
      apb_enable_q = 0;
      state = RUN;
      return;
    end
    apb_write_done();
    apb_readback = 1;
    apb_expect = attr_register(s_apb_paddr);
    s_apb_pwrite <= 0;
    apb_enable_q = 0;
    state = APB_SETUP;
  endfunction

  function automatic bit stale_walk_open();
    return dvl_walk_ctl::current != null && dvl_walk_ctl::current.stale_open.size() > 0;
  endfunction

  // program steps other than ops wait for an empty, idle unit
  function automatic void dispatch();
    dvl_op_item item;
    if (uop_valid_q || trap_pending || state != RUN || env.issue_hold) return;
    if (env.steps.size() == 0) return;
    item = env.steps[0];
    if (item.kind == ITEM_OP) begin
      if (!age_window_ok()) return;
      if (!env.rng.chance(env.knobs.dispatch_pct)) return;
      present_op(item);
      return;
    end
    if (item.kind == ITEM_ACTION && item.action.anytime) begin
      if (!item.action.ready(env, longint'(cycle))) return;
      if (flights.size() > 0) env.actions_in_flight++;
      void'(env.steps.pop_front());
      item.action.apply(env);
      return;
    end
    // a fence needs only the older ops completed, so it may meet walks of squashed ops
    if (flights.size() != 0 || in_reset) return;
    if (!idle && !(item.kind == ITEM_SFENCE || (item.kind == ITEM_ACTION && item.action.busy_ok)))
      return;

    // a fence aimed at a stale walk waits for it, for a bounded time
    if (item.kind == ITEM_SFENCE && item.wait_walk && !stale_walk_open()) begin
      if (fence_wait_since < 0) fence_wait_since = longint'(cycle);
      if (longint'(cycle) < fence_wait_since + 400) return;
    end
    fence_wait_since = -1;
    void'(env.steps.pop_front());
    case (item.kind)
      ITEM_CSR: begin
        if (item.asid != env.xcfg.asid) env.asid_changes++;
        if (item.satp_mode != env.xcfg.satp_mode) env.mode_changes++;
        env.xcfg.satp_mode = item.satp_mode;
        env.xcfg.root_ppn = item.root_ppn;
        env.xcfg.asid = item.asid;
        env.xcfg.priv = item.priv;
        env.xcfg.sum = item.sum;
        env.xcfg.mxr = item.mxr;
        load_csr();
      end
      ITEM_SFENCE: present_sfence(item.rs1_valid, item.vaddr, item.rs2_valid, item.sfence_asid);
      ITEM_ACTION: item.action.apply(env);
      ITEM_APB: begin
        env.apb_writes++;
        apb_sel_q = 1;
        apb_enable_q = 0;
        apb_readback = 0;
        s_apb_pwrite <= 1;
        s_apb_paddr <= item.apb_addr;
        s_apb_pwdata <= item.apb_data;
        state = APB_SETUP;
      end
      default: ;
    endcase
  endfunction

  function automatic void step();
    bit [AGE_W-1:0] age;
    bit flushing;

    squashed_prev = squashed_now;
    squashed_now.delete();
    commit_q = 0;
    flush_q = 0;

    // handshakes of the cycle that just ended
    if (uop_valid_q && s_uop_ready) accept();
    if (m_cpl_valid && cpl_ready_q) complete();
    if (sfence_q && s_sfence_ready) begin
      dvl_event e;
      e = new();
      e.kind = EV_SFENCE;
      e.cycle = longint'(cycle);
      e.write = s_sfence_rs1_valid;
      e.pa = s_sfence_vaddr;
      e.be = {7'd0, s_sfence_rs2_valid};
      e.id = int'(s_sfence_asid);
      env.post(e);
      sfence_q = 0;
      env.sfences++;
      env.sfence_forms[{s_sfence_rs2_valid, s_sfence_rs1_valid}]++;
      env.sfence_accepted.push_back(longint'(cycle));
      state = RUN;
    end
    if (state == APB_SETUP || state == APB_ACCESS) apb_step();

    release_quarantine();
    release_late();
    retire_head();

    // flushes, withdrawing the micro-op on offer
    flushing = 0;
    if (trap_pending) begin
      withdraw();
      do_flush(trap_age);
      flushing = 1;
    end else begin
      foreach (flights[i]) begin
        if (!flushing && flights[i].item.flush_on_stall &&
            (env.stall_hit || longint'(cycle) > flights[i].dispatch_cycle + 2000 ||
             (flights[i].item.flush_on_walk && stale_walk_open()))) begin
          withdraw();
          do_flush(flights[i].op.age[AGE_W-1:0] - 1);
          flushing = 1;
        end
        if (!flushing && flights[i].item.flush_when_oldest && flights[i].oldest_store_cycle < 0) begin
          flights[i].oldest_store_cycle = longint'(cycle);
          for (int j = 0; j < i; j++)
          if (!flights[j].completed && flights[j].op.store) flights[i].oldest_store_cycle = -1;
        end
        // a victim that became the oldest store sees no write while it is held, so its count starts then
        if (!flushing && flights[i].item.flush_after_write && flights[i].write_cycle < 0) begin
          bit none_ahead;
          none_ahead = 1;
          for (int j = 0; j < i; j++) if (!flights[j].completed && flights[j].op.store) none_ahead = 0;
          if (env.writes_served > flights[i].writes_at_dispatch || none_ahead)
            flights[i].write_cycle = longint'(cycle);
        end
        if (!flushing && flights[i].item.flush_after > 0 && !flights[i].completed &&
            (flights[i].item.flush_when_oldest ?
                 flights[i].oldest_store_cycle >= 0 &&
                 longint'(cycle) >= flights[i].oldest_store_cycle + longint'(flights[i].item.flush_after) :
             flights[i].item.flush_after_write ?
                 flights[i].write_cycle >= 0 &&
                 longint'(cycle) >= flights[i].write_cycle + longint'(flights[i].item.flush_after) :
                 longint'(cycle) >= flights[i].dispatch_cycle + longint'(flights[i].item.flush_after))) begin
          env.timed_flushes++;
          begin
            bit oldest;
            bit behind;
            oldest = flights[i].op.store;
            behind = 0;
            for (int j = 0; j < i; j++)
            if (!flights[j].completed && flights[j].op.store) begin
              oldest = 0;
              if (flights[j].committed) behind = flights[i].op.store;
            end
            if (oldest) env.timed_flushes_oldest++;
            if (behind) env.timed_flushes_behind++;
          end
          timed_victim = flights[i].item;
          withdraw();
          do_flush(flights[i].op.age[AGE_W-1:0] - 1);
          flushing = 1;
        end
      end
    end
    if (!flushing && state == RUN && env.knobs.flush_permille > 0 &&
        env.rng.range(0, 999) < env.knobs.flush_permille) begin
      if (random_flush_age(age)) begin
        withdraw();
        do_flush(age);
        flushing = 1;
        env.random_flushes++;
        // the eighth random flush of a run that has sent no fence yet is always followed by one,
        // so the fence the cover summary promises does not rest on chance alone
        if (env.rng.chance(env.knobs.sfence_after_flush_pct) ||
            (env.knobs.sfence_after_flush_pct > 0 && env.sfences == 0 && env.random_flushes >= 8))
          state = SFENCE_WAIT;
      end
    end

    // a commit may share the cycle of a flush, covering only ops the flush keeps
    if (!flushing || env.rng.chance(50)) update_commit();

    if (state == SFENCE_WAIT && flights.size() == 0 && !uop_valid_q)
      present_sfence(env.rng.chance(50), env.fence_va + u64_t'(env.rng.range(0, env.fence_bytes)),
                     env.rng.chance(30), env.rng.chance(80) ? env.xcfg.asid : 16'(env.rng.range(0, 65535)));

    if (!flushing) dispatch();

    cpl_ready_q = env.rng.chance(env.knobs.cpl_ready_pct);
    done <= env.steps.size() == 0 && flights.size() == 0 && !uop_valid_q && !sfence_q &&
        state == RUN && !trap_pending && quarantine_preg.size() == 0 && late_preg.size() == 0;
  endfunction

  // state for a watchdog report
  function automatic void dump();
    int busy;
    int reading;
    busy = 0;
    reading = 0;
    for (int r = 0; r < NPREG; r++) begin
      if (dest_busy[r] != 0) busy++;
      if (src_use[r] != 0) reading++;
    end
    $display("issue: state=%0d offered=%0d trap_pending=%0d steps=%0d flights=%0d idle=%0d", state,
             uop_valid_q, trap_pending, env.steps.size(), flights.size(), idle);
    $display("issue: next age %0d, window %0d, %0d registers written and %0d read by ops in flight",
             next_age, age_window_ok(), busy, reading);
    if (env.steps.size() > 0 && env.steps[0].op != null) $display("issue: next %s", env.steps[0].op.sprint());
    foreach (flights[i])
      $display("issue:   completed=%0d trapped=%0d committed=%0d since=%0d %s", flights[i].completed,
               flights[i].trapped, flights[i].committed, flights[i].dispatch_cycle, flights[i].op.sprint());
  endfunction

  always @(posedge clk) begin
    env = dvl_tb_pkg::g_env;
    if (env != null) begin
      if (rst) begin
        if (env.issue_epoch != env.reset_epoch) reset_state();
        env.issue_epoch = env.reset_epoch;
        in_reset = 1;
        done <= 0;
        dispatch();
      end else begin
        in_reset = 0;
        step();
      end
      uop_valid_r <= uop_valid_q;
      commit_r <= commit_q;
      flush_r <= flush_q;
      cpl_ready_r <= cpl_ready_q;
      sfence_r <= sfence_q;
      apb_sel_r <= apb_sel_q;
      apb_enable_r <= apb_enable_q;
      reset_ready_r <= env.knobs.ready_in_reset;
    end
  end

endmodule
