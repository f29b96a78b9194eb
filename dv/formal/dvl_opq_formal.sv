`include "dvl_defs.vh"

module dvl_opq_formal (
    input                    clk,
    input                    rst,
    input                    s_uop_valid,
    input [             3:0] s_uop_age,
    input                    s_uop_store,
    input [             1:0] s_uop_mop,
    input [             4:0] s_uop_umop,
    input [             2:0] s_uop_nf,
    input [             2:0] s_uop_width,
    input                    s_uop_vm,
    input [             2:0] s_uop_vsew,
    input [             2:0] s_uop_vlmul,
    input                    s_uop_vta,
    input                    s_uop_vma,
    input [             7:0] s_uop_vl,
    input [             7:0] s_uop_vstart,
    input [            63:0] s_uop_rs1,
    input [            63:0] s_uop_rs2,
    input [             5:0] s_uop_vd,
    input [             5:0] s_uop_vs2,
    input [             5:0] s_uop_v0,
    input                    s_commit_valid,
    input [             3:0] s_commit_age,
    input                    s_flush_valid,
    input [             3:0] s_flush_age,
    input                    m_cpl_ready,
    input                    agen_ld_ready,
    input                    wbq_ready,
    input                    st_op_ready,
    input                    p1_valid,
    input                    p1_sq,
    input                    p1_last,
    input                    p1_fault,
    input [`DVL_CAUSE_W-1:0] p1_cause,
    input [             7:0] p1_elem,
    input [            63:0] p1_tval,
    input [            63:0] p1_va_lo,
    input [            63:0] p1_va_hi,
    input [             1:0] p1_sig_idx,
    input [             7:0] p1_pa_line,
    input                    ld_cpl_valid,
    input [             3:0] ld_cpl_age,
    input [             1:0] ld_cpl_status,
    input [`DVL_CAUSE_W-1:0] ld_cpl_cause,
    input [             7:0] ld_cpl_vstart,
    input [            63:0] ld_cpl_tval,
    input [             7:0] ld_cpl_vl,
    input                    st_cpl_valid,
    input [             3:0] st_cpl_age,
    input [             1:0] st_cpl_status,
    input [`DVL_CAUSE_W-1:0] st_cpl_cause,
    input [             7:0] st_cpl_vstart,
    input [            63:0] st_cpl_tval,
    input                    flush_reuse
);

  localparam AGE_W = 4;
  localparam LQ_DEPTH = 2;
  localparam SQ_DEPTH = 2;
  localparam VL_W = 8;
  localparam SIG_W = 4;
  localparam PA_W = 14;
  localparam PPN_W = PA_W - 12;
  localparam LINE_W = PA_W - 6;
  localparam SQ_PAGES = 2;
  localparam RECORDS = SQ_DEPTH * SQ_PAGES;

  wire                      s_uop_ready;
  wire                      m_cpl_valid;
  wire [         AGE_W-1:0] m_cpl_age;
  wire                      m_cpl_store;
  wire [               1:0] m_cpl_status;
  wire [  `DVL_CAUSE_W-1:0] m_cpl_cause;
  wire [          VL_W-1:0] m_cpl_vstart;
  wire [              63:0] m_cpl_tval;
  wire [          VL_W-1:0] m_cpl_vl;
  wire                      ld_start;
  wire [         AGE_W-1:0] ld_op_age;
  wire [   `DVL_MODE_W-1:0] ld_op_mode;
  wire [               2:0] ld_op_nf;
  wire [               1:0] ld_op_eew;
  wire [               1:0] ld_op_ieew;
  wire [               1:0] ld_op_emul;
  wire [               1:0] ld_op_iemul;
  wire                      ld_op_vm;
  wire                      ld_op_vta;
  wire                      ld_op_vma;
  wire [          VL_W-1:0] ld_op_evl;
  wire [          VL_W-1:0] ld_op_vstart;
  wire [              63:0] ld_op_base;
  wire [              63:0] ld_op_stride;
  wire [               5:0] ld_op_vd;
  wire [               5:0] ld_op_vs2;
  wire [               5:0] ld_op_v0;
  wire                      st_op_valid;
  wire                      st_op_pass2;
  wire                      st_op_sq;
  wire [          VL_W-1:0] st_op_limit;
  wire [         AGE_W-1:0] st_op_age;
  wire [   `DVL_MODE_W-1:0] st_op_mode;
  wire [               2:0] st_op_nf;
  wire [               1:0] st_op_eew;
  wire [               1:0] st_op_ieew;
  wire [               1:0] st_op_emul;
  wire [               1:0] st_op_iemul;
  wire                      st_op_vm;
  wire [          VL_W-1:0] st_op_evl;
  wire [          VL_W-1:0] st_op_vstart;
  wire [              63:0] st_op_base;
  wire [              63:0] st_op_stride;
  wire [               5:0] st_op_vs2;
  wire [               5:0] st_op_v0;
  wire [      SQ_DEPTH-1:0] sq_sig_valid;
  wire [SQ_DEPTH*AGE_W-1:0] sq_sig_age;
  wire [SQ_DEPTH*SIG_W-1:0] sq_sig;
  wire [       RECORDS-1:0] sq_page_valid;
  wire [ RECORDS*PPN_W-1:0] sq_page;
  wire [    RECORDS*12-1:0] sq_page_lo;
  wire [    RECORDS*12-1:0] sq_page_hi;
  wire [      SQ_DEPTH-1:0] sq_many;
  wire                      ld_cpl_ready;
  wire                      sth_valid;
  wire [         AGE_W-1:0] sth_age;
  wire                      sth_sq;
  wire                      sth_committed;
  wire [   `DVL_MODE_W-1:0] sth_mode;
  wire [               2:0] sth_nf;
  wire [               1:0] sth_eew;
  wire [               1:0] sth_emul;
  wire [               5:0] sth_vs3;
  wire                      st_cpl_ready;
  wire                      idle;

  dvl_opq #(
      .VLEN(128),
      .NLANES(1),
      .AXI_DATA_W(64),
      .NTRK(4),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH),
      .WBQ_DEPTH(2),
      .NRP(8),
      .TLB_SETS(2),
      .TLB_WAYS(2),
      .TLB_SP(2),
      .NWALK(1),
      .NADDR(1),
      .NPARK(2),
      .PA_W(PA_W),
      .AGE_W(AGE_W),
      .SIG_W(SIG_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_uop_valid(s_uop_valid),
      .s_uop_ready(s_uop_ready),
      .s_uop_age(s_uop_age),
      .s_uop_store(s_uop_store),
      .s_uop_mop(s_uop_mop),
      .s_uop_umop(s_uop_umop),
      .s_uop_nf(s_uop_nf),
      .s_uop_width(s_uop_width),
      .s_uop_vm(s_uop_vm),
      .s_uop_vsew(s_uop_vsew),
      .s_uop_vlmul(s_uop_vlmul),
      .s_uop_vta(s_uop_vta),
      .s_uop_vma(s_uop_vma),
      .s_uop_vl(s_uop_vl),
      .s_uop_vstart(s_uop_vstart),
      .s_uop_rs1(s_uop_rs1),
      .s_uop_rs2(s_uop_rs2),
      .s_uop_vd(s_uop_vd),
      .s_uop_vs2(s_uop_vs2),
      .s_uop_v0(s_uop_v0),
      .s_commit_valid(s_commit_valid),
      .s_commit_age(s_commit_age),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .m_cpl_valid(m_cpl_valid),
      .m_cpl_ready(m_cpl_ready),
      .m_cpl_age(m_cpl_age),
      .m_cpl_store(m_cpl_store),
      .m_cpl_status(m_cpl_status),
      .m_cpl_cause(m_cpl_cause),
      .m_cpl_vstart(m_cpl_vstart),
      .m_cpl_tval(m_cpl_tval),
      .m_cpl_vl(m_cpl_vl),
      .agen_ld_ready(agen_ld_ready),
      .wbq_ready(wbq_ready),
      .ld_start(ld_start),
      .ld_op_age(ld_op_age),
      .ld_op_mode(ld_op_mode),
      .ld_op_nf(ld_op_nf),
      .ld_op_eew(ld_op_eew),
      .ld_op_ieew(ld_op_ieew),
      .ld_op_emul(ld_op_emul),
      .ld_op_iemul(ld_op_iemul),
      .ld_op_vm(ld_op_vm),
      .ld_op_vta(ld_op_vta),
      .ld_op_vma(ld_op_vma),
      .ld_op_evl(ld_op_evl),
      .ld_op_vstart(ld_op_vstart),
      .ld_op_base(ld_op_base),
      .ld_op_stride(ld_op_stride),
      .ld_op_vd(ld_op_vd),
      .ld_op_vs2(ld_op_vs2),
      .ld_op_v0(ld_op_v0),
      .st_op_valid(st_op_valid),
      .st_op_ready(st_op_ready),
      .st_op_pass2(st_op_pass2),
      .st_op_sq(st_op_sq),
      .st_op_limit(st_op_limit),
      .st_op_age(st_op_age),
      .st_op_mode(st_op_mode),
      .st_op_nf(st_op_nf),
      .st_op_eew(st_op_eew),
      .st_op_ieew(st_op_ieew),
      .st_op_emul(st_op_emul),
      .st_op_iemul(st_op_iemul),
      .st_op_vm(st_op_vm),
      .st_op_evl(st_op_evl),
      .st_op_vstart(st_op_vstart),
      .st_op_base(st_op_base),
      .st_op_stride(st_op_stride),
      .st_op_vs2(st_op_vs2),
      .st_op_v0(st_op_v0),
      .p1_valid(p1_valid),
      .p1_sq(p1_sq),
      .p1_last(p1_last),
      .p1_fault(p1_fault),
      .p1_cause(p1_cause),
      .p1_elem(p1_elem),
      .p1_tval(p1_tval),
      .p1_va_lo(p1_va_lo),
      .p1_va_hi(p1_va_hi),
      .p1_sig_idx(p1_sig_idx),
      .p1_pa_line(p1_pa_line),
      .sq_sig_valid(sq_sig_valid),
      .sq_sig_age(sq_sig_age),
      .sq_sig(sq_sig),
      .sq_page_valid(sq_page_valid),
      .sq_page(sq_page),
      .sq_page_lo(sq_page_lo),
      .sq_page_hi(sq_page_hi),
      .sq_many(sq_many),
      .ld_cpl_valid(ld_cpl_valid),
      .ld_cpl_ready(ld_cpl_ready),
      .ld_cpl_age(ld_cpl_age),
      .ld_cpl_status(ld_cpl_status),
      .ld_cpl_cause(ld_cpl_cause),
      .ld_cpl_vstart(ld_cpl_vstart),
      .ld_cpl_tval(ld_cpl_tval),
      .ld_cpl_vl(ld_cpl_vl),
      .sth_valid(sth_valid),
      .sth_age(sth_age),
      .sth_sq(sth_sq),
      .sth_committed(sth_committed),
      .sth_mode(sth_mode),
      .sth_nf(sth_nf),
      .sth_eew(sth_eew),
      .sth_emul(sth_emul),
      .sth_vs3(sth_vs3),
      .st_cpl_valid(st_cpl_valid),
      .st_cpl_ready(st_cpl_ready),
      .st_cpl_age(st_cpl_age),
      .st_cpl_status(st_cpl_status),
      .st_cpl_cause(st_cpl_cause),
      .st_cpl_vstart(st_cpl_vstart),
      .st_cpl_tval(st_cpl_tval),
      .idle(idle)
  );

  `include "dvl_func.vh"

  // reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire check = started && !rst;

  always @* begin
    if (!started) assume (rst);
  end

  wire [LQ_DEPTH-1:0] lq_valid = dut.lq_valid_reg;
  wire [SQ_DEPTH-1:0] sq_valid = dut.sq_valid_reg;
  wire lq_head = dut.u_lq.lq_head_reg;
  wire sq_head = dut.u_sq.sq_head_reg;

  function automatic [AGE_W-1:0] lq_age;
    input integer index;
    begin
      lq_age = dut.u_lq.lq_age_reg[index*AGE_W+:AGE_W];
    end
  endfunction

  function automatic [AGE_W-1:0] sq_age;
    input integer index;
    begin
      sq_age = dut.sq_age_reg[index*AGE_W+:AGE_W];
    end
  endfunction

  // Neighbour rules. The issue logic numbers micro-ops in program order and keeps every age in
  // flight, and the last commit age, within half the age space. A flush names an issued age no
  // older than the last commit, and dispatch may go on from the age after it. Pass-1 results come
  // only for a store whose pass 1 runs, and a store completes only at the head after its pass 2.
  localparam [AGE_W-1:0] WINDOW = 4'd7;

  reg [AGE_W-1:0] issue_age;
  reg [AGE_W-1:0] commit_age;

  wire uop_accept = s_uop_valid && s_uop_ready;

  always @(posedge clk) begin
    if (rst) begin
      issue_age  <= s_uop_age;
      commit_age <= s_uop_age - 1'b1;
    end else begin
      if (s_flush_valid && flush_reuse) issue_age <= s_flush_age + 1'b1;
      else if (uop_accept) issue_age <= issue_age + 1'b1;
      if (s_commit_valid) commit_age <= s_commit_age;
    end
  end

  integer n;

  always @* begin
    if (check) begin
      if (s_uop_valid) assume (s_uop_age == issue_age && issue_age - commit_age < WINDOW);
      for (n = 0; n < LQ_DEPTH; n = n + 1) begin
        if (s_uop_valid && lq_valid[n]) assume (issue_age - lq_age(n) < WINDOW);
      end
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if (s_uop_valid && sq_valid[n]) assume (issue_age - sq_age(n) < WINDOW);
      end
      if (s_flush_valid)
        assume (issue_age - 1'b1 - s_flush_age < WINDOW && s_flush_age - commit_age < WINDOW);
      if (s_commit_valid)
        assume (issue_age - 1'b1 - s_commit_age < WINDOW && s_commit_age - commit_age < WINDOW);
      if (p1_valid)
        assume (sq_valid[p1_sq] && dut.u_sq.sq_p1_started_reg[p1_sq] && !dut.sq_p1_done_reg[p1_sq]);
      if (st_cpl_valid)
        assume (sth_valid && st_cpl_age == sth_age && dut.u_sq.sq_p2_started_reg[sq_head]);
    end
  end

  // the flush of the cycle before, to check that it left no younger op queued
  reg flushed = 1'b0;
  reg [AGE_W-1:0] flushed_age;

  always @(posedge clk) begin
    flushed <= check && s_flush_valid;
    flushed_age <= s_flush_age;
  end

  wire check_head = dut.u_lq.check_index_reg;
  wire check_second = dut.u_lq.check_index_reg + 1'b1;

  genvar i;
  generate
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin : g_load
      always @(posedge clk) begin
        if (check && lq_valid[i]) begin
          if (flushed) load_flushed : assert (!age_younger(lq_age(i), flushed_age));

          // strengthening: queued ages lie in the window behind the issue age
          load_window : assert (issue_age - 1'b1 - lq_age(i) < WINDOW);
        end
      end
    end

    for (i = 0; i < SQ_DEPTH; i = i + 1) begin : g_store
      always @(posedge clk) begin
        if (check && sq_valid[i]) begin
          if (flushed) store_flushed : assert (!age_younger(sq_age(i), flushed_age));
          store_window : assert (issue_age - 1'b1 - sq_age(i) < WINDOW);

          // strengthening: a registered clear of an older store means its pass 1 is done
          if (lq_valid[lq_head] && check_head == lq_head && dut.u_lq.first_clear_reg[i] && age_younger(
                  lq_age(check_head), sq_age(i)
              ))
            first_clear_done : assert (dut.sq_p1_done_reg[i]);
          if (lq_valid[lq_head] && check_second == lq_head && dut.u_lq.second_clear_reg[i] && age_younger(
                  lq_age(check_second), sq_age(i)
              ))
            second_clear_done : assert (dut.sq_p1_done_reg[i]);
        end
        if (check) begin
          // a load starts only once every older store has finished pass 1
          if (ld_start && sq_valid[i] && age_younger(ld_op_age, sq_age(i)))
            start_after_pass1 : assert (dut.sq_p1_done_reg[i]);
          pass1_done_started :
          assert (!(sq_valid[i] && dut.sq_p1_done_reg[i] && !dut.u_sq.sq_p1_started_reg[i]));
          pass2_after_pass1 :
          assert (!(sq_valid[i] && dut.u_sq.sq_p2_started_reg[i] && !dut.sq_p1_done_reg[i]));
        end
      end
    end
  endgenerate

  wire lq_second = lq_head + 1'b1;
  wire sq_second = sq_head + 1'b1;

  always @(posedge clk) begin
    if (check) begin
      // age order: entries are contiguous from the head and each is younger than the one before
      lq_contiguous : assert (!lq_valid[lq_second] || lq_valid[lq_head]);
      lq_order : assert (!lq_valid[lq_second] || age_younger(lq_age(lq_second), lq_age(lq_head)));
      sq_contiguous : assert (!sq_valid[sq_second] || sq_valid[sq_head]);
      sq_order : assert (!sq_valid[sq_second] || age_younger(sq_age(sq_second), sq_age(sq_head)));

      // pass 1 in queue order, pass 2 for the oldest store and then for the second, each once
      pass1_in_order :
      assert (!(sq_valid[sq_second] && dut.u_sq.sq_p1_started_reg[sq_second]
                                 && !dut.u_sq.sq_p1_started_reg[sq_head]));
      pass2_oldest_two :
      assert (!(sq_valid[sq_second] && dut.u_sq.sq_p2_started_reg[sq_second]
                                 && !dut.u_sq.sq_p2_started_reg[sq_head]));
      if (st_op_valid) store_op_entry : assert (sq_valid[st_op_sq]);
      if (st_op_valid && st_op_pass2)
        pass2_head :
        assert ((st_op_sq == sq_head || (st_op_sq == sq_second && dut.u_sq.sq_p2_started_reg[sq_head]))
                && dut.sq_p1_done_reg[st_op_sq]);
      if (st_op_valid && !st_op_pass2) pass1_fresh : assert (!dut.u_sq.sq_p1_started_reg[st_op_sq]);

      // strengthening: held store requests and registered pass-1 results
      if (st_op_valid && st_op_pass2) pass2_fresh : assert (!dut.u_sq.sq_p2_started_reg[st_op_sq]);
      if (st_op_valid && !st_op_pass2)
        pass1_next : assert (st_op_sq == sq_head || dut.u_sq.sq_p1_started_reg[sq_head]);
      if (dut.u_sq.p1_valid_reg)
        p1_held_entry : assert (sq_valid[dut.u_sq.p1_sq_reg] && dut.u_sq.sq_p1_started_reg[dut.u_sq.p1_sq_reg]);

      // loads start from the head of the load queue
      if (ld_start) start_head : assert (lq_valid[lq_head] && ld_op_age == lq_age(lq_head));

      // nothing lost: the tail is the first free entry behind the queued ones
      lq_tail :
      assert (dut.u_lq.lq_tail_reg == lq_head + (lq_valid[lq_head] && lq_valid[lq_second]
                        ? 1'b0 : lq_valid[lq_head]));
      sq_tail :
      assert (dut.u_sq.sq_tail_reg == sq_head + (sq_valid[sq_head] && sq_valid[sq_second]
                        ? 1'b0 : sq_valid[sq_head]));
    end
  end

  // Store page records. A pass-1 line lies in one line of the physical page it names, and its
  // record bounds are the page offsets of its first and last byte.
  reg [LINE_W-1:0] p1_pa_line_seen;
  reg [63:0] p1_va_lo_seen;
  reg [63:0] p1_va_hi_seen;

  always @(posedge clk) begin
    p1_pa_line_seen <= p1_pa_line;
    p1_va_lo_seen <= p1_va_lo;
    p1_va_hi_seen <= p1_va_hi;
  end

  wire p1_line = dut.u_sq.p1_line;
  wire p1_entry = dut.u_sq.p1_sq_reg;
  wire [PPN_W-1:0] line_page = p1_pa_line_seen[LINE_W-1:6];
  wire [11:0] line_lo = p1_va_lo_seen[11:0];
  wire [11:0] line_hi = p1_va_hi_seen[11:0];

  always @* begin
    if (check && p1_line)
      assume (p1_va_lo_seen <= p1_va_hi_seen && p1_va_lo_seen[63:6] == p1_va_hi_seen[63:6]
              && p1_pa_line_seen[5:0] == p1_va_lo_seen[11:6]);
  end

  // the records of the entry a line updates, as they were before the update
  reg update_seen = 1'b0;
  reg update_entry;
  reg [PPN_W-1:0] update_page;
  reg [11:0] update_lo;
  reg [11:0] update_hi;
  reg [SQ_PAGES-1:0] before_valid;
  reg [SQ_PAGES*PPN_W-1:0] before_page;
  reg [SQ_PAGES*12-1:0] before_lo;
  reg [SQ_PAGES*12-1:0] before_hi;
  reg before_many;

  always @(posedge clk) begin
    update_seen <= check && p1_line;
    update_entry <= p1_entry;
    update_page <= line_page;
    update_lo <= line_lo;
    update_hi <= line_hi;
    before_valid <= dut.u_sq.sq_page_valid_reg[p1_entry*SQ_PAGES+:SQ_PAGES];
    before_page <= dut.u_sq.sq_page_reg[p1_entry*SQ_PAGES*PPN_W+:SQ_PAGES*PPN_W];
    before_lo <= dut.u_sq.sq_page_lo_reg[p1_entry*SQ_PAGES*12+:SQ_PAGES*12];
    before_hi <= dut.u_sq.sq_page_hi_reg[p1_entry*SQ_PAGES*12+:SQ_PAGES*12];
    before_many <= dut.u_sq.sq_many_reg[p1_entry];
  end

  // The record of the line's page widens to exactly the line's bytes, or the first free record
  // takes the page and those bytes, or the entry is marked many. The other records stay.
  reg [SQ_PAGES-1:0] expect_valid;
  reg [SQ_PAGES*PPN_W-1:0] expect_page;
  reg [SQ_PAGES*12-1:0] expect_lo;
  reg [SQ_PAGES*12-1:0] expect_hi;
  reg expect_hit;
  reg expect_placed;
  integer rp;

  always @* begin
    expect_hit = 1'b0;
    for (rp = 0; rp < SQ_PAGES; rp = rp + 1)
      if (before_valid[rp] && before_page[rp*PPN_W+:PPN_W] == update_page) expect_hit = 1'b1;
    expect_placed = 1'b0;
    expect_valid = before_valid;
    expect_page = before_page;
    expect_lo = before_lo;
    expect_hi = before_hi;
    for (rp = 0; rp < SQ_PAGES; rp = rp + 1) begin
      if (before_valid[rp] && before_page[rp*PPN_W+:PPN_W] == update_page) begin
        if (update_lo < before_lo[rp*12+:12]) expect_lo[rp*12+:12] = update_lo;
        if (update_hi > before_hi[rp*12+:12]) expect_hi[rp*12+:12] = update_hi;
      end else if (!before_valid[rp] && !expect_hit && !expect_placed) begin
        expect_placed = 1'b1;
        expect_valid[rp] = 1'b1;
        expect_page[rp*PPN_W+:PPN_W] = update_page;
        expect_lo[rp*12+:12] = update_lo;
        expect_hi[rp*12+:12] = update_hi;
      end
    end
  end

  // a valid record's page, low and high bytes, from the registers
  function automatic [PPN_W+24:0] record_now;
    input integer entry;
    input integer slot;
    begin
      record_now = {
        dut.u_sq.sq_page_valid_reg[entry*SQ_PAGES+slot],
        dut.u_sq.sq_page_reg[(entry*SQ_PAGES+slot)*PPN_W+:PPN_W],
        dut.u_sq.sq_page_lo_reg[(entry*SQ_PAGES+slot)*12+:12],
        dut.u_sq.sq_page_hi_reg[(entry*SQ_PAGES+slot)*12+:12]
      };
    end
  endfunction

  generate
    for (i = 0; i < SQ_PAGES; i = i + 1) begin : g_record_update
      always @(posedge clk) begin
        if (check && update_seen) begin
          if (expect_valid[i])
            record_exact : assert (record_now(update_entry, i) == {1'b1, expect_page[i*PPN_W+:PPN_W],
                                                                   expect_lo[i*12+:12], expect_hi[i*12+:12]});
          else record_free : assert (!dut.u_sq.sq_page_valid_reg[update_entry*SQ_PAGES+i]);
        end
      end
    end

    for (i = 0; i < SQ_DEPTH; i = i + 1) begin : g_records
      always @(posedge clk) begin
        if (check && update_seen && update_entry == i)
          many_exact : assert (dut.u_sq.sq_many_reg[i] == (before_many || (!expect_hit && !expect_placed)));

        // records hold distinct pages, fill from the first, bound a range of bytes, and the
        // entry is many only with every record in use
        if (check) begin
          records_ordered :
          assert (!(dut.u_sq.sq_page_valid_reg[i*SQ_PAGES+1] && !dut.u_sq.sq_page_valid_reg[i*SQ_PAGES]));
          records_distinct :
          assert (!(dut.u_sq.sq_page_valid_reg[i*SQ_PAGES+1]
                    && dut.u_sq.sq_page_reg[(i*SQ_PAGES+1)*PPN_W+:PPN_W]
                       == dut.u_sq.sq_page_reg[i*SQ_PAGES*PPN_W+:PPN_W]));
          if (dut.u_sq.sq_many_reg[i]) many_full : assert (&dut.u_sq.sq_page_valid_reg[i*SQ_PAGES+:SQ_PAGES]);
          if (dut.u_sq.sq_page_valid_reg[i*SQ_PAGES])
            record0_range : assert (dut.u_sq.sq_page_lo_reg[i*SQ_PAGES*12+:12]
                                    <= dut.u_sq.sq_page_hi_reg[i*SQ_PAGES*12+:12]);
          if (dut.u_sq.sq_page_valid_reg[i*SQ_PAGES+1])
            record1_range : assert (dut.u_sq.sq_page_lo_reg[(i*SQ_PAGES+1)*12+:12]
                                    <= dut.u_sq.sq_page_hi_reg[(i*SQ_PAGES+1)*12+:12]);
        end
      end
    end
  endgenerate

  // every live pass-1 line lands in a record of its page that holds its bytes, or the entry is many
  reg line_held;

  always @* begin
    line_held = dut.u_sq.sq_many_reg[update_entry];
    for (rp = 0; rp < SQ_PAGES; rp = rp + 1)
      if (dut.u_sq.sq_page_valid_reg[update_entry*SQ_PAGES+rp]
          && dut.u_sq.sq_page_reg[(update_entry*SQ_PAGES+rp)*PPN_W+:PPN_W] == update_page
          && update_lo >= dut.u_sq.sq_page_lo_reg[(update_entry*SQ_PAGES+rp)*12+:12]
          && update_hi <= dut.u_sq.sq_page_hi_reg[(update_entry*SQ_PAGES+rp)*12+:12])
        line_held = 1'b1;
  end

  always @(posedge clk) begin
    if (check && update_seen) line_recorded : assert (line_held);
  end

endmodule
