module dvl_tb_ptw
  import dvl_tb_pkg::*;
#(
    parameter WALK_ID_W = 1,
    parameter NWALK = 2,
    parameter PA_W = 48
) (
    input clk,
    input rst,
    input [63:0] cycle,

    input                  m_ptw_req_valid,
    output                 m_ptw_req_ready,
    input  [WALK_ID_W-1:0] m_ptw_req_id,
    input  [         35:0] m_ptw_req_vpn,
    output                 m_ptw_rsp_valid,
    output reg [WALK_ID_W-1:0] m_ptw_rsp_id,
    output reg [          1:0] m_ptw_rsp_status,
    output reg [         63:0] m_ptw_rsp_pte,
    output reg [          1:0] m_ptw_rsp_level
);

  dvl_env env;

  bit ready_q;
  bit rsp_valid_q;
  reg ready_r;
  reg rsp_valid_r;
  reg reset_ready_r = 1'b0;

  int walk_id[$];
  u64_t walk_vpn[$];
  longint walk_due[$];
  bit walk_stale[$];
  u64_t walk_stale_pte[$];
  int walk_stale_level[$];

  assign m_ptw_req_ready = rst ? reset_ready_r : ready_r;
  assign m_ptw_rsp_valid = rsp_valid_r && !rst;

  function automatic void reset_state();
    ready_q = 0;
    rsp_valid_q = 0;
    walk_id.delete();
    walk_vpn.delete();
    walk_due.delete();
    walk_stale.delete();
    walk_stale_pte.delete();
    walk_stale_level.delete();
    env.walks_outstanding = 0;
  endfunction

  // a response is seen by the unit in the cycle after it is chosen
  function automatic void post_walk(dvl_event_kind_e kind, longint at, int slot, u64_t vpn, bit [1:0] status,
                                    u64_t data, int level);
    dvl_event e;
    e = new();
    e.kind = kind;
    e.cycle = at;
    e.id = slot;
    e.pa = vpn;
    e.size = int'(status);
    e.data = data;
    e.len = level;
    env.post(e);
  endfunction

  // a pte read fails when its beat carries an axi error in the shared error map
  function automatic bit pte_read_fails(u64_t pa);
    u64_t beat_pa;
    bit [1:0] resp;
    beat_pa = pa & ~u64_t'(env.cfg.beat_bytes() - 1);
    resp = env.errs.lookup(beat_pa);
    return resp[1];
  endfunction

  // sv39 and sv48 walk over the design-side memory
  function automatic void walk(u64_t vpn, output bit [1:0] status, output u64_t pte,
                               output int level);
    int levels;
    u64_t table_pa;
    u64_t pte_pa;
    u64_t ppn;
    int index;
    levels = env.xcfg.satp_mode == 4'd9 ? 4 : 3;
    table_pa = env.xcfg.root_ppn << 12;
    status = 2'd0;
    pte = 0;
    level = 0;
    for (int i = levels - 1; i >= 0; i--) begin
      index = int'((vpn >> (9 * i)) & 64'h1ff);
      pte_pa = table_pa + u64_t'(index) * 8;
      if (pte_read_fails(pte_pa) || (pte_pa >> PA_W) != 0) begin
        status = 2'd2;
        return;
      end
      pte = env.dut_mem.rd64(pte_pa);
      ppn = (pte >> 10) & 64'h0000_0fff_ffff_ffff;
      if (!pte[0] || (pte[2] && !pte[1])) begin
        status = 2'd1;
        return;
      end
      if (pte[1] || pte[3]) begin
        if (i > 0 && (ppn & ((u64_t'(1) << (9 * i)) - 1)) != 0) begin
          status = 2'd1;
          return;
        end
        level = i;
        return;
      end
      if (i == 0) begin
        status = 2'd1;
        return;
      end
      table_pa = ppn << 12;
    end
  endfunction

  always @(posedge clk) begin
    bit [1:0] status;
    u64_t pte;
    int level;
    int pick;
    int ready_count;
    int choice;
    dvl_walk_ctl ctl;
    env = dvl_tb_pkg::g_env;
    ctl = dvl_walk_ctl::current;
    if (env != null) begin
      if (rst) begin
        if (env.walker_epoch != env.reset_epoch) reset_state();
        env.walker_epoch = env.reset_epoch;
      end else begin
        if (m_ptw_req_valid && ready_q) begin
          foreach (walk_id[i])
            if (walk_id[i] == int'(m_ptw_req_id))
              env.fail($sformatf("cycle %0d: walk request on slot %0d, which is still outstanding",
                                 cycle, m_ptw_req_id));
          if (int'(m_ptw_req_id) >= NWALK)
            env.fail($sformatf("cycle %0d: walk request on slot %0d of %0d", cycle, m_ptw_req_id, NWALK));
          post_walk(EV_WALK_REQ, longint'(cycle), int'(m_ptw_req_id), u64_t'(m_ptw_req_vpn), 2'd0,
                    u64_t'(env.xcfg.asid), 0);
          if (env.xcfg.satp_mode == 4'd9) env.sv48_walks++;
          walk_id.push_back(int'(m_ptw_req_id));
          walk_vpn.push_back(u64_t'(m_ptw_req_vpn));
          walk_stale.push_back(0);
          walk_stale_pte.push_back(0);
          walk_stale_level.push_back(0);
          if (ctl != null && ctl.stale_pte.exists(u64_t'(m_ptw_req_vpn))) begin
            walk_stale[$] = 1;
            walk_stale_pte[$] = ctl.stale_pte[u64_t'(m_ptw_req_vpn)];
            walk_stale_level[$] = ctl.stale_level[u64_t'(m_ptw_req_vpn)];
            ctl.stale_pte.delete(u64_t'(m_ptw_req_vpn));
            ctl.stale_level.delete(u64_t'(m_ptw_req_vpn));
            ctl.stale_open[u64_t'(m_ptw_req_vpn)] = 1;
            ctl.stale_requested[u64_t'(m_ptw_req_vpn)] = longint'(cycle);
            walk_due.push_back(longint'(cycle) + longint'(ctl.stale_latency));
          end else if (ctl != null && ctl.latency.exists(u64_t'(m_ptw_req_vpn)))
            walk_due.push_back(longint'(cycle) + longint'(ctl.latency[u64_t'(m_ptw_req_vpn)]));
          else
            walk_due.push_back(longint'(cycle) +
                               longint'(env.rng.range(env.knobs.ptw_lat_min, env.knobs.ptw_lat_max)));
          if (ctl != null) begin
            if (ctl.requests.exists(u64_t'(m_ptw_req_vpn))) ctl.requests[u64_t'(m_ptw_req_vpn)]++;
            else ctl.requests[u64_t'(m_ptw_req_vpn)] = 1;
            ctl.last_request[u64_t'(m_ptw_req_vpn)] = longint'(cycle);
          end
        end

        // any walk that is due may answer, so slots return out of order
        rsp_valid_q = 0;
        ready_count = 0;
        foreach (walk_due[i]) if (walk_due[i] <= longint'(cycle) + 1) ready_count++;
        if (ready_count > 0) begin
          choice = env.rng.range(0, ready_count - 1);
          pick = -1;
          foreach (walk_due[i]) begin
            if (walk_due[i] <= longint'(cycle) + 1) begin
              if (choice == 0 && pick < 0) pick = i;
              choice--;
            end
          end
          walk(walk_vpn[pick], status, pte, level);
          if (ctl != null) ctl.last_answer[walk_vpn[pick]] = longint'(cycle);
          if (walk_stale[pick]) begin
            status = 2'd0;
            pte = walk_stale_pte[pick];
            level = walk_stale_level[pick];
            if (ctl != null) begin
              ctl.stale_open.delete(walk_vpn[pick]);
              ctl.stale_answered[walk_vpn[pick]] = longint'(cycle) + 1;
            end
          end
          case (status)
            2'd0: env.walk_leaves[level]++;
            2'd1: env.walk_page_faults++;
            default: env.walk_access_faults++;
          endcase
          rsp_valid_q = 1;
          post_walk(EV_WALK_RSP, longint'(cycle) + 1, walk_id[pick], walk_vpn[pick], status,
                    status == 2'd0 ? pte : 64'd0, level);
          m_ptw_rsp_id <= WALK_ID_W'(walk_id[pick]);
          m_ptw_rsp_status <= status;
          m_ptw_rsp_pte <= status == 2'd0 ? pte : 64'd0;
          m_ptw_rsp_level <= 2'(level);
          walk_id.delete(pick);
          walk_vpn.delete(pick);
          walk_due.delete(pick);
          walk_stale.delete(pick);
          walk_stale_pte.delete(pick);
          walk_stale_level.delete(pick);
          env.walks_served++;
        end
        env.walks_outstanding = walk_id.size();
        if (ctl != null && walk_id.size() > ctl.most_outstanding) ctl.most_outstanding = walk_id.size();
        ready_q = env.rng.chance(env.knobs.ptw_ready_pct);
      end
      ready_r <= ready_q;
      rsp_valid_r <= rsp_valid_q;
      reset_ready_r <= env.knobs.ready_in_reset;
    end
  end

endmodule
