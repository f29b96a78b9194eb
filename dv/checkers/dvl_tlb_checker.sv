`include "dvl_defs.vh"

module dvl_tlb_checker #(
    parameter TLB_SETS = 16,
    parameter TLB_WAYS = 4,
    parameter TLB_SP = 8,
    parameter NWALK = 2,
    parameter NPARK = 8,
    parameter NRP = 128,
    parameter PA_W = 48,
    parameter AGE_W = 8,
    parameter SLOT_W = 7,
    parameter LINE_W = 42,
    parameter PARK_W = 3,
    parameter WALK_W = 1,
    parameter TAG_W = 30
) (
    input clk,
    input rst,
    input s_flush_valid,
    input [AGE_W-1:0] s_flush_age,
    input cancel_valid,

    input                  ldreq_valid,
    input                  ldreq_ready,
    input [     AGE_W-1:0] ldreq_age,
    input [`DVL_REQ_W-1:0] ldreq_kind,
    input [          63:0] ldreq_vaddr,
    input [    SLOT_W-1:0] ldreq_slot,

    input                   tk_valid,
    input                   tk_ready,
    input [      AGE_W-1:0] tk_age,
    input [     SLOT_W-1:0] tk_slot,
    input [`DVL_FILL_W-1:0] tk_fill,
    input [     LINE_W-1:0] tk_line,
    input                   tk_ni,
    input [     SLOT_W-1:0] slot_head,
    input                   s_commit_valid,
    input [      AGE_W-1:0] s_commit_age,

    input        streq_valid,
    input        streq_ready,
    input [63:0] streq_vaddr,
    input [AGE_W-1:0] streq_age,

    input                   sp_valid,
    input                   sp_ready,
    input [      AGE_W-1:0] sp_age,
    input [`DVL_FILL_W-1:0] sp_fill,
    input [     LINE_W-1:0] sp_line,

    input                  st_emit,
    input                  st_pass2,
    input                  st_emap,
    input [`DVL_REQ_W-1:0] st_kind,
    input                  st_last,
    input [     AGE_W-1:0] st_age,
    input [          51:0] st_vpage,
    input                  st_reuse,
    input                  st_fault,
    input [    LINE_W-7:0] st_page,
    input                  st_ni,
    input                  table_write,

    input              s_sfence_valid,
    input              s_sfence_ready,
    input [      63:0] s_sfence_vaddr,
    input              s_apb_psel,
    input              s_apb_penable,
    input              s_apb_pready,

    input                  m_ptw_req_valid,
    input                  m_ptw_req_ready,
    input [    WALK_W-1:0] m_ptw_req_id,
    input [`DVL_VPN_W-1:0] m_ptw_req_vpn,
    input                  m_ptw_rsp_valid,
    input [    WALK_W-1:0] m_ptw_rsp_id,

    input [           NWALK-1:0] walk_busy,
    input [           NWALK-1:0] walk_sent,
    input [           NWALK-1:0] walk_inval,
    input [NWALK*`DVL_VPN_W-1:0] walk_vpn,
    input                        f1_valid,
    input [          WALK_W-1:0] f1_id,

    input              park_alloc,
    input [PARK_W-1:0] park_alloc_index,
    input [ NPARK-1:0] park_own,
    input              park_valid,
    input [PARK_W-1:0] park_index,
    input [ NPARK-1:0] park_parked,

    input                                   fill_valid,
    input [TLB_SETS*TLB_WAYS*4-1:0]         slot_valid,
    input [TLB_SETS*TLB_WAYS*TAG_W-1:0]     tag,
    input [TLB_SETS*TLB_WAYS-1:0]           global_bit,
    input [TLB_SETS*TLB_WAYS*`DVL_ASID_W-1:0] asid,
    input [TLB_SP-1:0]                      sp_valid_bits,
    input [TLB_SP*`DVL_VPN_W-1:0]           sp_vpn,
    input [TLB_SP*2-1:0]                    sp_level,
    input [TLB_SP-1:0]                      sp_global,
    input [TLB_SP*`DVL_ASID_W-1:0]          sp_asid
);

  `include "dvl_func.vh"

  localparam ENTRIES = TLB_SETS * TLB_WAYS;
  localparam VPN_W = `DVL_VPN_W;
  localparam ASID_W = `DVL_ASID_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // commit point, kept apart from the design
  reg committed_any;
  reg [AGE_W-1:0] committed_age;

  always @(posedge clk) begin
    if (rst) begin
      committed_any <= 1'b0;
    end else if (s_commit_valid) begin
      committed_any <= 1'b1;
      committed_age <= s_commit_age;
    end
  end

  wire [AGE_W-1:0] tk_past_commit = tk_age - committed_age;

  // a non-idempotent request leaves only from the head slot of a committed op
  a_ni_head_committed: assert property (tk_valid && tk_fill == `DVL_FILL_LIVE && tk_ni |-> tk_slot == slot_head
      && committed_any && (tk_past_commit == '0 || tk_past_commit[AGE_W-1]));

  // handshake stability
  a_ldreq_hold: assert property (ldreq_valid && !ldreq_ready && !s_flush_valid && !cancel_valid |=> ldreq_valid
      && $stable(ldreq_age) && $stable(ldreq_kind) && $stable(ldreq_vaddr) && $stable(ldreq_slot));
  a_streq_hold: assert property (streq_valid && !streq_ready && !s_flush_valid |=> streq_valid
      && $stable(streq_vaddr) && $stable(streq_age));
  a_tk_hold: assert property (tk_valid && !tk_ready |=> tk_valid && $stable(tk_slot) && $stable(tk_age)
      && ($stable(tk_fill) || (tk_fill == `DVL_FILL_DEAD)) && ($stable(tk_line) || (tk_fill == `DVL_FILL_DEAD)));
  a_sp_hold: assert property (sp_valid && !sp_ready && !s_flush_valid |=> sp_valid && $stable(sp_age)
      && $stable(sp_fill) && $stable(sp_line));
  a_ptw_hold: assert property (m_ptw_req_valid && !m_ptw_req_ready |=> m_ptw_req_valid
      && $stable(m_ptw_req_id) && $stable(m_ptw_req_vpn));
  a_sfence_hold: assert property (s_sfence_valid && !s_sfence_ready |=> s_sfence_valid
      && $stable(s_sfence_vaddr));
  a_apb_ready: assert property (s_apb_psel && s_apb_penable |-> s_apb_pready);

  // exactly one tk output per slot-carrying request
  bit [NRP-1:0] slot_open;
  int unsigned requests_in;
  int unsigned fills_out;
  bit [NRP-1:0] open_next;

  always @(posedge clk) begin
    if (rst) begin
      slot_open <= '0;
      requests_in <= 0;
      fills_out <= 0;
    end else begin
      open_next = slot_open;
      if (tk_valid && tk_ready) begin
        a_fill_open: assert (open_next[tk_slot])
        else $error("tk output for slot %0d with no request", tk_slot);
        open_next[tk_slot] = 1'b0;
        fills_out <= fills_out + 1;
      end
      if (ldreq_valid && ldreq_ready && (ldreq_kind != `DVL_REQ_PREFETCH)) begin
        a_slot_unique: assert (!open_next[ldreq_slot])
        else $error("slot %0d requested twice", ldreq_slot);
        open_next[ldreq_slot] = 1'b1;
        requests_in <= requests_in + 1;
      end
      slot_open <= open_next;
    end
  end

  a_fill_count: assert property (fills_out <= requests_in);

  // walk slots
  function automatic bit walk_duplicate(input bit [NWALK-1:0] busy, input bit [NWALK-1:0] inval,
                                        input bit [NWALK*VPN_W-1:0] vpn);
    for (int i = 0; i < NWALK; i++)
      for (int j = i + 1; j < NWALK; j++)
        if (busy[i] && !inval[i] && busy[j] && !inval[j] && (vpn[i*VPN_W+:VPN_W] == vpn[j*VPN_W+:VPN_W]))
          return 1'b1;
    return 1'b0;
  endfunction

  a_walk_unique: assert property (!walk_duplicate(walk_busy, walk_inval, walk_vpn));
  a_walk_rsp_busy: assert property (m_ptw_rsp_valid |-> walk_busy[m_ptw_rsp_id] && walk_sent[m_ptw_rsp_id]
      && !(f1_valid && (f1_id == m_ptw_rsp_id)));
  a_walk_req_busy: assert property (m_ptw_req_valid |-> walk_busy[m_ptw_req_id] && !walk_sent[m_ptw_req_id]);

  // park queue
  a_park_alloc_free: assert property (park_alloc |-> !park_own[park_alloc_index]);
  a_park_owned: assert property (park_valid |-> park_own[park_index] && !park_parked[park_index]);
  a_parked_owned: assert property ((park_parked & ~park_own) == '0);

  // no two entries of one array can match one lookup after a fill
  function automatic bit covers(input bit [VPN_W-1:0] a, input bit [VPN_W-1:0] b, input bit [1:0] level);
    bit [VPN_W-1:0] diff;
    diff = a ^ b;
    if (diff[35:27] != 0) return 1'b0;
    if (level < 3 && diff[26:18] != 0) return 1'b0;
    if (level < 2 && diff[17:9] != 0) return 1'b0;
    if (level < 1 && diff[8:0] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit array_multi();
    for (int set = 0; set < TLB_SETS; set++)
      for (int a = 0; a < TLB_WAYS; a++)
        for (int b = a + 1; b < TLB_WAYS; b++) begin
          int ea = set * TLB_WAYS + a;
          int eb = set * TLB_WAYS + b;
          if ((slot_valid[ea*4+:4] & slot_valid[eb*4+:4]) != 0 && tag[ea*TAG_W+:TAG_W] == tag[eb*TAG_W+:TAG_W]
              && (global_bit[ea] || global_bit[eb] || asid[ea*ASID_W+:ASID_W] == asid[eb*ASID_W+:ASID_W]))
            return 1'b1;
        end
    for (int a = 0; a < TLB_SP; a++)
      for (int b = a + 1; b < TLB_SP; b++) begin
        bit [1:0] level;
        level = (sp_level[a*2+:2] > sp_level[b*2+:2]) ? sp_level[a*2+:2] : sp_level[b*2+:2];
        if (sp_valid_bits[a] && sp_valid_bits[b] && covers(sp_vpn[a*VPN_W+:VPN_W], sp_vpn[b*VPN_W+:VPN_W], level)
            && (sp_global[a] || sp_global[b] || sp_asid[a*ASID_W+:ASID_W] == sp_asid[b*ASID_W+:ASID_W]))
          return 1'b1;
      end
    return 1'b0;
  endfunction

  a_fill_no_multi: assert property (fill_valid |=> !array_multi());

  // Contiguous pass-2 lines are translated once per page of their op. The first line of a page
  // that translates without a fault is recorded here, and every later line of the op in that
  // page must take the recorded translation without a lookup. Only one store is in pass 2 at a
  // time, so the last line of a pass ends every record.
  typedef struct packed {
    bit [LINE_W-7:0] page;
    bit ni;
  } held_t;

  held_t held[bit [AGE_W+51:0]];
  bit [AGE_W+51:0] held_key;
  bit [AGE_W+51:0] held_keys[$];

  always @(posedge clk) begin
    if (rst) begin
      held.delete();
    end else begin
      held_key = {st_age, st_vpage};
      if (st_emit && st_pass2 && !st_emap && st_kind == `DVL_REQ_LINE) begin
        if (st_reuse) begin
          a_reuse_held: assert (held.exists(held_key))
          else $error("age %0d page %h: line takes a held translation that no earlier line gave", st_age,
                      st_vpage);
          if (held.exists(held_key)) begin
            a_reuse_same: assert (!st_fault && st_page == held[held_key].page
                                  && st_ni == held[held_key].ni)
            else $error("age %0d page %h: held translation %h ni %0d, line gives %h ni %0d fault %0d", st_age,
                        st_vpage, held[held_key].page, held[held_key].ni, st_page, st_ni,
                        st_fault);
          end
        end else begin
          a_reuse_taken: assert (!held.exists(held_key))
          else $error("age %0d page %h: line looked up again in a page its op already translated", st_age,
                      st_vpage);
          if (!st_fault) held[held_key] = '{page: st_page, ni: st_ni};
        end
      end
      held_keys.delete();
      foreach (held[key]) begin
        if ((st_emit && st_pass2 && st_last) || (s_flush_valid && age_younger(key[AGE_W+51:52], s_flush_age))
            || (s_sfence_valid && s_sfence_ready) || table_write)
          held_keys.push_back(key);
      end
      foreach (held_keys[i]) held.delete(held_keys[i]);
    end
  end

endmodule

bind dvl_tlb dvl_tlb_checker #(
    .TLB_SETS(TLB_SETS),
    .TLB_WAYS(TLB_WAYS),
    .TLB_SP(TLB_SP),
    .NWALK(NWALK),
    .NPARK(NPARK),
    .NRP(NRP),
    .PA_W(PA_W),
    .AGE_W(AGE_W),
    .SLOT_W(SLOT_W),
    .LINE_W(LINE_W),
    .PARK_W(PARK_W),
    .WALK_W(WALK_W),
    .TAG_W(`DVL_VPN_W - 2 - SET_W)
) u_tlb_checker (
    .clk(clk),
    .rst(rst),
    .s_flush_valid(s_flush_valid),
    .s_flush_age(s_flush_age),
    .cancel_valid(cancel_valid),
    .ldreq_valid(ldreq_valid),
    .ldreq_ready(ldreq_ready),
    .ldreq_age(ldreq_age),
    .ldreq_kind(ldreq_kind),
    .ldreq_vaddr(ldreq_vaddr),
    .ldreq_slot(ldreq_slot),
    .tk_valid(tk_valid),
    .tk_ready(tk_ready),
    .tk_age(tk_age),
    .tk_slot(tk_slot),
    .tk_fill(tk_fill),
    .tk_line(tk_line),
    .tk_ni(tk_ni),
    .slot_head(slot_head),
    .s_commit_valid(s_commit_valid),
    .s_commit_age(s_commit_age),
    .streq_valid(streq_valid),
    .streq_ready(streq_ready),
    .streq_vaddr(streq_vaddr),
    .streq_age(streq_age),
    .sp_valid(sp_valid),
    .sp_ready(sp_ready),
    .sp_age(sp_age),
    .sp_fill(sp_fill),
    .sp_line(sp_line),
    .st_emit(u_st.st_emit),
    .st_pass2(u_st.s2_pass2_reg),
    .st_emap(u_st.s2_emap_reg),
    .st_kind(u_st.s2_kind_reg),
    .st_last(u_st.s2_last_reg),
    .st_age(u_st.s2_age_reg),
    .st_vpage(u_st.s2_vaddr_reg[63:12]),
    .st_reuse(u_st.st_reuse),
    .st_fault(u_st.st_fault),
    .st_page(u_st.st_line[LINE_W-1:6]),
    .st_ni(u_st.st_ni),
    .table_write(table_write),
    .s_sfence_valid(s_sfence_valid),
    .s_sfence_ready(s_sfence_ready),
    .s_sfence_vaddr(s_sfence_vaddr),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .m_ptw_req_valid(m_ptw_req_valid),
    .m_ptw_req_ready(m_ptw_req_ready),
    .m_ptw_req_id(m_ptw_req_id),
    .m_ptw_req_vpn(m_ptw_req_vpn),
    .m_ptw_rsp_valid(m_ptw_rsp_valid),
    .m_ptw_rsp_id(m_ptw_rsp_id),
    .walk_busy(u_walk.walk_busy_reg),
    .walk_sent(u_walk.walk_sent_reg),
    .walk_inval(u_walk.walk_inval_reg),
    .walk_vpn(u_walk.walk_vpn_reg),
    .f1_valid(u_walk.f1_valid_reg),
    .f1_id(u_walk.f1_id_reg),
    .park_alloc(u_ld.take_new),
    .park_alloc_index(u_ld.park_alloc_index),
    .park_own(u_ld.u_park.own_reg),
    .park_valid(u_ld.ld_park),
    .park_index(u_ld.l2_entry_reg),
    .park_parked(u_ld.u_park.parked_reg),
    .fill_valid(f1_ok),
    .slot_valid(u_array.slot_valid_reg),
    .tag(u_array.tag_reg),
    .global_bit(u_array.global_reg),
    .asid(u_array.asid_reg),
    .sp_valid_bits(u_array.sp_valid_reg),
    .sp_vpn(u_array.sp_vpn_reg),
    .sp_level(u_array.sp_level_reg),
    .sp_global(u_array.sp_global_reg),
    .sp_asid(u_array.sp_asid_reg)
);
