`include "dvl_defs.vh"

module dvl_tlb_formal #(
    parameter VLEN = 128,
    parameter NLANES = 1,
    parameter AXI_DATA_W = 64,
    parameter NTRK = 4,
    parameter LQ_DEPTH = 2,
    parameter SQ_DEPTH = 2,
    parameter WBQ_DEPTH = 2,
    parameter NRP = 8,
    parameter TLB_SETS = 2,
    parameter TLB_WAYS = 2,
    parameter TLB_SP = 2,
    parameter NWALK = 1,
    parameter NADDR = 1,
    parameter NPARK = 2,
    parameter PA_W = 40,
    parameter AGE_W = 4,
    parameter PREG_W = 6,
    parameter SIG_W = 32,
    parameter SLOT_W = 3,
    parameter SQ_W = 1,
    parameter VL_W = 8,
    parameter WALK_W = 1,
    parameter RECORDS = 4,
    parameter PPN_W = 28
) (
    input                       clk,
    input                       rst,
    input                       s_flush_valid,
    input [          AGE_W-1:0] s_flush_age,
    input                       s_commit_valid,
    input [          AGE_W-1:0] s_commit_age,
    input [         SLOT_W-1:0] slot_head,
    input                       cancel_valid,
    input [          AGE_W-1:0] cancel_age,
    input                       ldreq_valid,
    input [          AGE_W-1:0] ldreq_age,
    input [     `DVL_REQ_W-1:0] ldreq_kind,
    input                       ldreq_dead,
    input [               63:0] ldreq_vaddr,
    input [                5:0] ldreq_vend_ofs,
    input [         SLOT_W-1:0] ldreq_slot,
    input                       tk_ready,
    input [       SQ_DEPTH-1:0] sq_sig_valid,
    input [ SQ_DEPTH*AGE_W-1:0] sq_sig_age,
    input [ SQ_DEPTH*SIG_W-1:0] sq_sig,
    input [        RECORDS-1:0] sq_page_valid,
    input [  RECORDS*PPN_W-1:0] sq_page,
    input [     RECORDS*12-1:0] sq_page_lo,
    input [     RECORDS*12-1:0] sq_page_hi,
    input [       SQ_DEPTH-1:0] sq_many,
    input                       streq_valid,
    input [          AGE_W-1:0] streq_age,
    input [           SQ_W-1:0] streq_sq,
    input                       streq_pass2,
    input [     `DVL_REQ_W-1:0] streq_kind,
    input                       streq_last,
    input [               63:0] streq_vaddr,
    input [               63:0] streq_vend,
    input [           VL_W-1:0] streq_elem,
    input [           VL_W-1:0] streq_seg,
    input [                2:0] streq_field,
    input [                5:0] streq_ofs,
    input [               63:0] streq_map,
    input [                6:0] streq_count,
    input [                1:0] streq_eew,
    input                       streq_emap,
    input                       sp_ready,
    input                       s_sfence_valid,
    input                       s_sfence_rs1_valid,
    input [               63:0] s_sfence_vaddr,
    input                       s_sfence_rs2_valid,
    input [    `DVL_ASID_W-1:0] s_sfence_asid,
    input [                3:0] csr_satp_mode,
    input [    `DVL_ASID_W-1:0] csr_asid,
    input [                1:0] csr_priv,
    input                       csr_sum,
    input                       csr_mxr,
    input                       m_ptw_req_ready,
    input                       m_ptw_rsp_valid,
    input [         WALK_W-1:0] m_ptw_rsp_id,
    input [                1:0] m_ptw_rsp_status,
    input [               63:0] m_ptw_rsp_pte,
    input [                1:0] m_ptw_rsp_level,
    input                       s_apb_psel,
    input                       s_apb_penable,
    input                       s_apb_pwrite,
    input [`DVL_APB_ADDR_W-1:0] s_apb_paddr,
    input [               31:0] s_apb_pwdata
);

  localparam VPN_W = `DVL_VPN_W;
  localparam LINE_W = PA_W - 6;
  localparam SIG_IDX_W = $clog2(SIG_W);
  localparam SEL_W = TLB_WAYS + TLB_SP;
  localparam PARK_W = (NPARK > 1) ? $clog2(NPARK) : 1;

  wire                    ldreq_ready;
  wire                    ld_fault_valid;
  wire [       AGE_W-1:0] ld_fault_age;
  wire                    tk_valid;
  wire [       AGE_W-1:0] tk_age;
  wire [      SLOT_W-1:0] tk_slot;
  wire [ `DVL_FILL_W-1:0] tk_fill;
  wire [`DVL_CAUSE_W-1:0] tk_cause;
  wire [      LINE_W-1:0] tk_line;
  wire                    tk_ni;
  wire                    streq_ready;
  wire                    p1_valid;
  wire [        SQ_W-1:0] p1_sq;
  wire                    p1_last;
  wire                    p1_fault;
  wire [`DVL_CAUSE_W-1:0] p1_cause;
  wire [        VL_W-1:0] p1_elem;
  wire [        VL_W-1:0] p1_seg;
  wire [            63:0] p1_tval;
  wire [            63:0] p1_va_lo;
  wire [            63:0] p1_va_hi;
  wire [   SIG_IDX_W-1:0] p1_sig_idx;
  wire [      LINE_W-1:0] p1_pa_line;
  wire                    sp_valid;
  wire [       AGE_W-1:0] sp_age;
  wire [ `DVL_FILL_W-1:0] sp_fill;
  wire [`DVL_CAUSE_W-1:0] sp_cause;
  wire [      LINE_W-1:0] sp_line;
  wire                    sp_ni;
  wire                    sp_last;
  wire [        VL_W-1:0] sp_elem;
  wire [        VL_W-1:0] sp_seg;
  wire [             2:0] sp_field;
  wire [             5:0] sp_ofs;
  wire [            63:0] sp_map;
  wire [             6:0] sp_count;
  wire [             1:0] sp_eew;
  wire                    sp_emap;
  wire [            63:0] sp_vaddr;
  wire                    s_sfence_ready;
  wire                    m_ptw_req_valid;
  wire [      WALK_W-1:0] m_ptw_req_id;
  wire [       VPN_W-1:0] m_ptw_req_vpn;
  wire [            31:0] s_apb_prdata;
  wire                    s_apb_pready;
  wire                    s_apb_pslverr;
  wire                    idle;

  dvl_tlb #(
      .VLEN(VLEN),
      .NLANES(NLANES),
      .AXI_DATA_W(AXI_DATA_W),
      .NTRK(NTRK),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH),
      .WBQ_DEPTH(WBQ_DEPTH),
      .NRP(NRP),
      .TLB_SETS(TLB_SETS),
      .TLB_WAYS(TLB_WAYS),
      .TLB_SP(TLB_SP),
      .NWALK(NWALK),
      .NADDR(NADDR),
      .NPARK(NPARK),
      .PA_W(PA_W),
      .AGE_W(AGE_W),
      .PREG_W(PREG_W),
      .SIG_W(SIG_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .s_commit_valid(s_commit_valid),
      .s_commit_age(s_commit_age),
      .slot_head(slot_head),
      .cancel_valid(cancel_valid),
      .cancel_age(cancel_age),
      .ldreq_valid(ldreq_valid),
      .ldreq_ready(ldreq_ready),
      .ldreq_age(ldreq_age),
      .ldreq_kind(ldreq_kind),
      .ldreq_dead(ldreq_dead),
      .ldreq_vaddr(ldreq_vaddr),
      .ldreq_vend_ofs(ldreq_vend_ofs),
      .ldreq_slot(ldreq_slot),
      .ld_fault_valid(ld_fault_valid),
      .ld_fault_age(ld_fault_age),
      .tk_valid(tk_valid),
      .tk_ready(tk_ready),
      .tk_age(tk_age),
      .tk_slot(tk_slot),
      .tk_fill(tk_fill),
      .tk_cause(tk_cause),
      .tk_line(tk_line),
      .tk_ni(tk_ni),
      .sq_sig_valid(sq_sig_valid),
      .sq_sig_age(sq_sig_age),
      .sq_sig(sq_sig),
      .sq_page_valid(sq_page_valid),
      .sq_page(sq_page),
      .sq_page_lo(sq_page_lo),
      .sq_page_hi(sq_page_hi),
      .sq_many(sq_many),
      .streq_valid(streq_valid),
      .streq_ready(streq_ready),
      .streq_age(streq_age),
      .streq_sq(streq_sq),
      .streq_pass2(streq_pass2),
      .streq_kind(streq_kind),
      .streq_last(streq_last),
      .streq_vaddr(streq_vaddr),
      .streq_vend(streq_vend),
      .streq_elem(streq_elem),
      .streq_seg(streq_seg),
      .streq_field(streq_field),
      .streq_ofs(streq_ofs),
      .streq_map(streq_map),
      .streq_count(streq_count),
      .streq_eew(streq_eew),
      .streq_emap(streq_emap),
      .p1_valid(p1_valid),
      .p1_sq(p1_sq),
      .p1_last(p1_last),
      .p1_fault(p1_fault),
      .p1_cause(p1_cause),
      .p1_elem(p1_elem),
      .p1_seg(p1_seg),
      .p1_tval(p1_tval),
      .p1_va_lo(p1_va_lo),
      .p1_va_hi(p1_va_hi),
      .p1_sig_idx(p1_sig_idx),
      .p1_pa_line(p1_pa_line),
      .sp_valid(sp_valid),
      .sp_ready(sp_ready),
      .sp_age(sp_age),
      .sp_fill(sp_fill),
      .sp_cause(sp_cause),
      .sp_line(sp_line),
      .sp_ni(sp_ni),
      .sp_last(sp_last),
      .sp_elem(sp_elem),
      .sp_seg(sp_seg),
      .sp_field(sp_field),
      .sp_ofs(sp_ofs),
      .sp_map(sp_map),
      .sp_count(sp_count),
      .sp_eew(sp_eew),
      .sp_emap(sp_emap),
      .sp_vaddr(sp_vaddr),
      .s_sfence_valid(s_sfence_valid),
      .s_sfence_ready(s_sfence_ready),
      .s_sfence_rs1_valid(s_sfence_rs1_valid),
      .s_sfence_vaddr(s_sfence_vaddr),
      .s_sfence_rs2_valid(s_sfence_rs2_valid),
      .s_sfence_asid(s_sfence_asid),
      .csr_satp_mode(csr_satp_mode),
      .csr_asid(csr_asid),
      .csr_priv(csr_priv),
      .csr_sum(csr_sum),
      .csr_mxr(csr_mxr),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .m_ptw_rsp_valid(m_ptw_rsp_valid),
      .m_ptw_rsp_id(m_ptw_rsp_id),
      .m_ptw_rsp_status(m_ptw_rsp_status),
      .m_ptw_rsp_pte(m_ptw_rsp_pte),
      .m_ptw_rsp_level(m_ptw_rsp_level),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .idle(idle)
  );

  // array ports
  wire fill_valid = dut.u_array.fill_valid;
  wire [VPN_W-1:0] fill_vpn = dut.u_array.fill_vpn;
  wire fence_valid = dut.u_array.sfence_valid;
  wire [2*TLB_WAYS-1:0] read_way = dut.u_array.read_way;
  wire [2*TLB_SP-1:0] read_sp = dut.u_array.read_sp;

  `include "dvl_func.vh"

  // reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire check = started && !rst;

  always @* begin
    if (!started) assume (rst);
  end

  // translation controls of the last cycle
  reg [3:0] last_mode;
  reg [`DVL_ASID_W-1:0] last_asid;
  reg [1:0] last_priv;
  reg last_sum;
  reg last_mxr;
  reg last_rst;

  always @(posedge clk) begin
    last_mode <= csr_satp_mode;
    last_asid <= csr_asid;
    last_priv <= csr_priv;
    last_sum  <= csr_sum;
    last_mxr  <= csr_mxr;
    last_rst  <= rst;
  end

  wire space_change = (csr_satp_mode != last_mode) || (csr_asid != last_asid);
  wire access_change = (csr_priv != last_priv) || (csr_sum != last_sum) || (csr_mxr != last_mxr);

`ifdef DVL_FORMAL_IDLE_RULE
  // the controls change only while idle is high and no request is offered
  always @* begin
    if (check && !last_rst && (space_change || access_change))
      assume (idle && !ldreq_valid && !streq_valid);
  end

  wire control_change = space_change || access_change;
`else
  // the controls change in any cycle, and only the mode and asid count
  wire control_change = space_change;
`endif

  wire fence_take = s_sfence_valid && s_sfence_ready;
  wire discard_event = check && (fence_take || control_change);

  // walker: one response per request, one or more cycles after it
  reg [NWALK-1:0] walk_out_reg;
  reg [NWALK-1:0] walk_old_reg;
  reg [NWALK*VPN_W-1:0] walk_vpn_reg;
  reg answer_valid_reg;
  reg answer_old_reg;
  reg [VPN_W-1:0] answer_vpn_reg;
  reg walk_held;
  reg [WALK_W-1:0] held_id;
  reg [VPN_W-1:0] held_vpn;

  always @* begin
    assume (m_ptw_rsp_id <= NWALK - 1);
    if (check && m_ptw_rsp_valid) assume (walk_out_reg[m_ptw_rsp_id]);
    if (rst) assume (!m_ptw_rsp_valid);
  end

  // walks requested and not answered, and whether a fence or control change met them
  integer w;

  always @(posedge clk) begin
    if (rst) begin
      walk_out_reg <= {NWALK{1'b0}};
      answer_valid_reg <= 1'b0;
    end else begin
      for (w = 0; w < NWALK; w = w + 1) begin
        if (discard_event && walk_out_reg[w]) walk_old_reg[w] <= 1'b1;
      end
      if (m_ptw_req_valid && m_ptw_req_ready) begin
        walk_out_reg[m_ptw_req_id] <= 1'b1;
        walk_old_reg[m_ptw_req_id] <= discard_event;
        walk_vpn_reg[m_ptw_req_id*VPN_W+:VPN_W] <= m_ptw_req_vpn;
      end
      answer_valid_reg <= m_ptw_rsp_valid;
      if (m_ptw_rsp_valid) begin
        walk_out_reg[m_ptw_rsp_id] <= 1'b0;
        answer_old_reg <= walk_old_reg[m_ptw_rsp_id] || discard_event;
        answer_vpn_reg <= walk_vpn_reg[m_ptw_rsp_id*VPN_W+:VPN_W];
      end
    end
    walk_held <= check && m_ptw_req_valid && !m_ptw_req_ready;
    held_id   <= m_ptw_req_id;
    held_vpn  <= m_ptw_req_vpn;
  end

`ifndef DVL_FORMAL_STORE_ORDER
  always @(posedge clk) begin
    if (check) begin
      // a walk request names a slot and holds until it is taken
      if (m_ptw_req_valid) walk_id_range : assert (m_ptw_req_id <= NWALK - 1);
      if (walk_held)
        walk_request_held :
        assert (m_ptw_req_valid && m_ptw_req_id == held_id && m_ptw_req_vpn == held_vpn);

`ifndef DVL_FORMAL_WALK_FLUSH
      // the slot has no walk outstanding
      if (m_ptw_req_valid) walk_single : assert (!walk_out_reg[m_ptw_req_id]);

      // a fill installs last cycle's answer, of a walk that no fence or control change met
      if (fill_valid) begin
        fill_answered : assert (answer_valid_reg && fill_vpn == answer_vpn_reg);
        fill_not_discarded : assert (!answer_old_reg && !discard_event);
      end
      fence_fill_apart : assert (!(fill_valid && fence_valid));
`endif
    end
  end
`endif

`ifdef DVL_FORMAL_STORE_ORDER
  // Store order at the load port. The harness keeps the bytes of every request, by park entry,
  // from its acceptance, and checks each T2 decision against them and the store records. The
  // signature index is the one the port reads with the translation, since the fold is not under
  // proof here.
  localparam PAGES = RECORDS / SQ_DEPTH;

  // a line request reads ldreq_vaddr[5:0] to ldreq_vend_ofs of its line, and a store's age holds
  // while its signature is valid, because the port compares the age of the cycle before
  reg [SQ_DEPTH*AGE_W-1:0] last_sq_age;

  always @(posedge clk) last_sq_age <= sq_sig_age;

  integer q;

  always @* begin
    if (ldreq_valid && ldreq_kind == `DVL_REQ_LINE) assume (ldreq_vend_ofs >= ldreq_vaddr[5:0]);
    if (started) begin
      for (q = 0; q < SQ_DEPTH; q = q + 1) begin
        if (sq_sig_valid[q]) assume (sq_sig_age[q*AGE_W+:AGE_W] == last_sq_age[q*AGE_W+:AGE_W]);
      end
    end
  end

  reg [NPARK*12-1:0] span_first;
  reg [NPARK*6-1:0] span_end;

  always @(posedge clk) begin
    if (dut.u_ld.take_new) begin
      span_first[dut.u_ld.park_alloc_index*12+:12] <= ldreq_vaddr[11:0];
      span_end[dut.u_ld.park_alloc_index*6+:6] <= ldreq_vend_ofs;
    end
  end

  wire [PARK_W-1:0] t2_entry = dut.u_ld.l2_entry_reg;
  wire [11:0] t2_first = span_first[t2_entry*12+:12];
  wire [11:0] t2_last = {t2_first[11:6], span_end[t2_entry*6+:6]};
  wire [LINE_W-1:0] t2_line = dut.u_ld.l2_bare_reg ? dut.u_ld.ld_line_bare : dut.u_ld.ld_line_tr;
  wire [SIG_IDX_W-1:0] t2_sig = dut.u_ld.l2_bare_reg ? dut.u_ld.l2_bare_sig_reg : dut.u_ld.ld_sig_idx;
  wire t2_park = dut.u_ld.ld_park;
  wire t2_live = dut.u_ld.ld_emit && dut.u_ld.ld_emit_fill == `DVL_FILL_LIVE;

  // older stores whose signature has the line and whose records meet its bytes
  reg [SQ_DEPTH-1:0] t2_holds;
  reg t2_meet;
  integer st;
  integer rp;

  always @* begin
    for (st = 0; st < SQ_DEPTH; st = st + 1) begin
      t2_meet = sq_many[st];
      for (rp = 0; rp < PAGES; rp = rp + 1) begin
        if (sq_page_valid[st*PAGES+rp] && sq_page[(st*PAGES+rp)*PPN_W+:PPN_W] == t2_line[LINE_W-1:6]
            && t2_last >= sq_page_lo[(st*PAGES+rp)*12+:12] && t2_first <= sq_page_hi[(st*PAGES+rp)*12+:12])
          t2_meet = 1'b1;
      end
      t2_holds[st] = sq_sig_valid[st] && age_younger(dut.u_ld.l2_age_reg, sq_sig_age[st*AGE_W+:AGE_W])
          && sq_sig[st*SIG_W+t2_sig] && t2_meet;
    end
  end

  wire [NPARK-1:0] park_own = dut.u_ld.u_park.own_reg;
  wire [NPARK-1:0] park_parked = dut.u_ld.u_park.parked_reg;
  wire [PARK_W-1:0] t1_entry = dut.u_ld.l1_entry_reg;

  always @(posedge clk) begin
    if (check) begin
      // a request parks on a store only where the store holds it, and never leaves past one
      if (t2_park) park_on_holder : assert ((dut.u_ld.ld_park_sig & ~t2_holds) == {SQ_DEPTH{1'b0}});
      if (t2_live) live_past_none : assert (t2_holds == {SQ_DEPTH{1'b0}});
      if (t2_park || t2_live) t2_own_line : assert (t2_line[5:0] == t2_first[11:6]);

      // strengthening: every request in T1 and T2 carries the bytes it came with
      if (dut.u_ld.l1_valid_reg)
        t1_span : assert (park_own[t1_entry] && !park_parked[t1_entry]
                          && dut.u_ld.l1_vaddr_reg[11:0] == span_first[t1_entry*12+:12]
                          && dut.u_ld.l1_vend_ofs_reg == span_end[t1_entry*6+:6]);
      if (dut.u_ld.l2_valid_reg)
        t2_span : assert (park_own[t2_entry] && !park_parked[t2_entry]
                          && dut.u_ld.l2_vaddr_reg[11:0] == t2_first
                          && dut.u_ld.l2_vend_ofs_reg == span_end[t2_entry*6+:6]);
      if (dut.u_ld.l1_valid_reg && dut.u_ld.l2_valid_reg) t1_t2_apart : assert (t1_entry != t2_entry);
    end
  end

  // strengthening: so does every request in the park queue
  genvar pe;
  generate
    for (pe = 0; pe < NPARK; pe = pe + 1) begin : g_park_span
      always @(posedge clk) begin
        if (check && park_own[pe])
          park_span : assert (dut.u_ld.u_park.vaddr_reg[pe*64+:12] == span_first[pe*12+:12]
                              && dut.u_ld.u_park.vend_ofs_reg[pe*6+:6] == span_end[pe*6+:6]);
        if (check && park_parked[pe]) parked_owned : assert (park_own[pe]);
      end
    end
  endgenerate
`endif

`ifdef DVL_FORMAL_IDLE_RULE
  // multiple hits
  localparam SET_W = (TLB_SETS > 1) ? $clog2(TLB_SETS) : 1;
  localparam TAG_W = VPN_W - 2 - SET_W;
  localparam ASID_W = `DVL_ASID_W;

  function automatic one_hot;
    input [SEL_W-1:0] select;
    begin
      one_hot = (select != {SEL_W{1'b0}}) && ((select & (select - 1'b1)) == {SEL_W{1'b0}});
    end
  endfunction

  function automatic two_or_more;
    input [SEL_W-1:0] select;
    begin
      two_or_more = (select & (select - 1'b1)) != {SEL_W{1'b0}};
    end
  endfunction

  function automatic covers;
    input [VPN_W-1:0] a;
    input [VPN_W-1:0] b;
    input [1:0] level;
    begin
      covers = (a[35:27] == b[35:27]) && ((level == 2'd3) || (a[26:18] == b[26:18]))
          && ((level >= 2'd2) || (a[17:9] == b[17:9])) && ((level != 2'd0) || (a[8:0] == b[8:0]));
    end
  endfunction

  // resident translations that match a page under the current asid
  function automatic [SEL_W-1:0] resident;
    input [VPN_W-1:0] vpn;
    integer way;
    integer set;
    integer sp;
    begin
      resident = {SEL_W{1'b0}};
      for (way = 0; way < TLB_WAYS; way = way + 1) begin
        for (set = 0; set < TLB_SETS; set = set + 1) begin
          if ((set == vpn[SET_W+1:2]) && dut.u_array.slot_valid_reg[(set*TLB_WAYS+way)*4+vpn[1:0]]
              && (dut.u_array.tag_reg[(set*TLB_WAYS+way)*TAG_W+:TAG_W] == vpn[VPN_W-1:SET_W+2])
              && (dut.u_array.global_reg[set*TLB_WAYS+way]
                  || (dut.u_array.asid_reg[(set*TLB_WAYS+way)*ASID_W+:ASID_W] == csr_asid)))
            resident[way] = 1'b1;
        end
      end
      for (sp = 0; sp < TLB_SP; sp = sp + 1) begin
        if (dut.u_array.sp_valid_reg[sp] && covers(
                dut.u_array.sp_vpn_reg[sp*VPN_W+:VPN_W], vpn, dut.u_array.sp_level_reg[sp*2+:2]
            ) && (dut.u_array.sp_global_reg[sp] ||
                  (dut.u_array.sp_asid_reg[sp*ASID_W+:ASID_W] == csr_asid)))
          resident[TLB_WAYS+sp] = 1'b1;
      end
    end
  endfunction

`ifdef DVL_FORMAL_WALK_FLUSH
  wire [SEL_W-1:0] walk_matches = resident(m_ptw_req_vpn);
  wire [SEL_W-1:0] load_matches = resident(dut.u_ld.l2_vpn);
  wire [SEL_W-1:0] store_matches = resident(dut.u_st.s2_vpn);

  always @(posedge clk) begin
    if (check) begin
      // a page that two resident translations match is flushed before it is walked again
      if (m_ptw_req_valid && !walk_held) walk_after_flush : assert (!two_or_more(walk_matches));

      // strengthening: the t2 hit flags follow the hit vectors, and a t2 lookup that no array
      // write has raced still matches the arrays
      if (dut.u_ld.l2_valid) begin
        load_lookup_flags :
        assert (dut.u_ld.l2_hit_reg == one_hot(
            {dut.u_ld.l2_sp, dut.u_ld.l2_way}
        ) && dut.u_ld.l2_multi_reg == two_or_more(
            {dut.u_ld.l2_sp, dut.u_ld.l2_way}
        ));
        if (!dut.u_ld.l2_stale_reg)
          load_lookup_current : assert ({dut.u_ld.l2_sp, dut.u_ld.l2_way} == load_matches);
      end
      if (dut.u_st.s2_valid) begin
        store_lookup_flags :
        assert (dut.u_st.s2_hit_reg == one_hot(
            {dut.u_st.s2_sp, dut.u_st.s2_way}
        ) && dut.u_st.s2_multi_reg == two_or_more(
            {dut.u_st.s2_sp, dut.u_st.s2_way}
        ));
        if (!dut.u_st.s2_stale_reg)
          store_lookup_current : assert ({dut.u_st.s2_sp, dut.u_st.s2_way} == store_matches);
      end
    end
  end
`else
  // store requests from acceptance to their result (t1, t2 and the result register or the entry
  // into the pass-2 output queue), oldest first, so that a pass-1 result can be told from an end
  // marker
  localparam STORE_DEPTH = 3;

  reg [STORE_DEPTH-1:0] store_valid_reg;
  reg [STORE_DEPTH*`DVL_REQ_W-1:0] store_kind_reg;
  reg [STORE_DEPTH*AGE_W-1:0] store_age_reg;
  reg [STORE_DEPTH-1:0] store_valid_next;
  reg [STORE_DEPTH*`DVL_REQ_W-1:0] store_kind_next;
  reg [STORE_DEPTH*AGE_W-1:0] store_age_next;

  wire bare_mode = (csr_satp_mode == `DVL_SATP_BARE) || (csr_priv == `DVL_PRIV_M);
  reg tk_held;
  reg sp_enter;
  reg sp_enter_live;
  reg sp_reused;
  reg [SEL_W-1:0] load_select;
  reg [SEL_W-1:0] store_select;
  wire sp_push = dut.u_st.st_emit && dut.u_st.s2_pass2_reg;

  always @(posedge clk) begin
    tk_held <= check && tk_valid && !tk_ready;
    sp_enter <= check && sp_push;
    sp_enter_live <= dut.u_st.st_fill == `DVL_FILL_LIVE;
    sp_reused <= dut.u_st.st_reuse;
    load_select <= {read_sp[0+:TLB_SP], read_way[0+:TLB_WAYS]};
    store_select <= {read_sp[TLB_SP+:TLB_SP], read_way[TLB_WAYS+:TLB_WAYS]};
  end

  wire tk_new = tk_valid && !tk_held;
  wire store_out = p1_valid || sp_enter;

  // pass-2 lines from t2 to sp_*, in order, each until it is taken or a flush kills it
  localparam SP_DEPTH = 2;

  reg [SP_DEPTH-1:0] line_valid_reg;
  reg [SP_DEPTH*AGE_W-1:0] line_age_reg;
  reg [SP_DEPTH*`DVL_FILL_W-1:0] line_fill_reg;
  reg [SP_DEPTH*LINE_W-1:0] line_pa_reg;
  reg [SP_DEPTH-1:0] line_valid_next;
  reg [SP_DEPTH*AGE_W-1:0] line_age_next;
  reg [SP_DEPTH*`DVL_FILL_W-1:0] line_fill_next;
  reg [SP_DEPTH*LINE_W-1:0] line_pa_next;
  reg line_room;

  integer l;
  integer lines_kept;

  always @* begin
    line_valid_next = {SP_DEPTH{1'b0}};
    line_age_next = line_age_reg;
    line_fill_next = line_fill_reg;
    line_pa_next = line_pa_reg;
    lines_kept = 0;
    for (l = 0; l < SP_DEPTH; l = l + 1) begin
      if (line_valid_reg[l] && !(sp_ready && l == 0) && !(s_flush_valid && age_younger(
              line_age_reg[l*AGE_W+:AGE_W], s_flush_age
          ))) begin
        line_valid_next[lines_kept] = 1'b1;
        line_age_next[lines_kept*AGE_W+:AGE_W] = line_age_reg[l*AGE_W+:AGE_W];
        line_fill_next[lines_kept*`DVL_FILL_W+:`DVL_FILL_W] = line_fill_reg[l*`DVL_FILL_W+:`DVL_FILL_W];
        line_pa_next[lines_kept*LINE_W+:LINE_W] = line_pa_reg[l*LINE_W+:LINE_W];
        lines_kept = lines_kept + 1;
      end
    end
    line_room = lines_kept < SP_DEPTH;
    if (sp_push && line_room) begin
      line_valid_next[lines_kept] = 1'b1;
      line_age_next[lines_kept*AGE_W+:AGE_W] = dut.u_st.s2_age_reg;
      line_fill_next[lines_kept*`DVL_FILL_W+:`DVL_FILL_W] = dut.u_st.st_fill;
      line_pa_next[lines_kept*LINE_W+:LINE_W] = dut.u_st.st_line;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      line_valid_reg <= {SP_DEPTH{1'b0}};
    end else begin
      line_valid_reg <= line_valid_next;
      line_age_reg   <= line_age_next;
      line_fill_reg  <= line_fill_next;
      line_pa_reg    <= line_pa_next;
    end
  end

  integer e;
  integer kept;

  always @* begin
    store_valid_next = {STORE_DEPTH{1'b0}};
    store_kind_next = store_kind_reg;
    store_age_next = store_age_reg;
    kept = 0;
    for (e = 0; e < STORE_DEPTH; e = e + 1) begin
      if (store_valid_reg[e] && !(store_out && e == 0) && !(s_flush_valid && age_younger(
              store_age_reg[e*AGE_W+:AGE_W], s_flush_age
          ))) begin
        store_valid_next[kept] = 1'b1;
        store_kind_next[kept*`DVL_REQ_W+:`DVL_REQ_W] = store_kind_reg[e*`DVL_REQ_W+:`DVL_REQ_W];
        store_age_next[kept*AGE_W+:AGE_W] = store_age_reg[e*AGE_W+:AGE_W];
        kept = kept + 1;
      end
    end
    if (streq_valid && streq_ready && !(s_flush_valid && age_younger(
            streq_age, s_flush_age
        )) && kept < STORE_DEPTH) begin
      store_valid_next[kept] = 1'b1;
      store_kind_next[kept*`DVL_REQ_W+:`DVL_REQ_W] = streq_kind;
      store_age_next[kept*AGE_W+:AGE_W] = streq_age;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      store_valid_reg <= {STORE_DEPTH{1'b0}};
    end else begin
      store_valid_reg <= store_valid_next;
      store_kind_reg  <= store_kind_next;
      store_age_reg   <= store_age_next;
    end
  end

  wire store_line = store_valid_reg[0] && (store_kind_reg[0+:`DVL_REQ_W] == `DVL_REQ_LINE);

  always @(posedge clk) begin
    if (check) begin
      // every store result belongs to the oldest request in flight
      if (store_out) store_result_owned : assert (store_valid_reg[0]);
      if (streq_valid && streq_ready)
        store_room : assert (!store_valid_reg[STORE_DEPTH-1] || store_out);

      // every pass-2 line emitted leaves on sp_* in order, with the age, fill and line of t2
      if (sp_push) sp_room : assert (line_room);
      sp_order :
      assert (sp_valid == line_valid_reg[0] && (!sp_valid || (sp_age == line_age_reg[0+:AGE_W]
          && sp_fill == line_fill_reg[0+:`DVL_FILL_W] && sp_line == line_pa_reg[0+:LINE_W])));

      // a translated result comes only from a lookup that matched exactly one entry, except a
      // contiguous pass-2 line that takes the page its op held from such a lookup
      if (tk_new && tk_fill == `DVL_FILL_LIVE && !bare_mode)
        load_single : assert (one_hot(load_select));
      if (sp_enter && sp_enter_live && !bare_mode && !sp_reused)
        store_single : assert (one_hot(store_select));
      if (p1_valid && !p1_fault && store_line && !bare_mode)
        pass1_single : assert (one_hot(store_select));
    end
  end
`endif
`endif

endmodule
