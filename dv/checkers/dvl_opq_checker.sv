`include "dvl_defs.vh"

module dvl_opq_checker #(
    parameter VLEN = 1024,
    parameter LQ_DEPTH = 8,
    parameter SQ_DEPTH = 8,
    parameter SQ_PAGES = 2,
    parameter PA_W = 48,
    parameter AGE_W = 8
) (
    input clk,
    input rst,
    input s_uop_ready,
    input s_flush_valid,
    input [AGE_W-1:0] s_flush_age,
    input m_cpl_valid,
    input m_cpl_ready,
    input [AGE_W-1:0] m_cpl_age,
    input m_cpl_store,
    input [1:0] m_cpl_status,
    input [$clog2(VLEN):0] m_cpl_vstart,
    input [63:0] m_cpl_tval,
    input agen_ld_ready,
    input wbq_ready,
    input ld_start,
    input st_op_valid,
    input st_op_ready,
    input st_op_pass2,
    input [(SQ_DEPTH > 1 ? $clog2(SQ_DEPTH) : 1)-1:0] st_op_sq,
    input [$clog2(VLEN):0] st_op_limit,
    input [AGE_W-1:0] st_op_age,
    input p1_valid,
    input [(SQ_DEPTH > 1 ? $clog2(SQ_DEPTH) : 1)-1:0] p1_sq,
    input ld_cpl_ready,
    input st_cpl_valid,
    input st_cpl_ready,
    input [AGE_W-1:0] st_cpl_age,
    input sth_valid,
    input [AGE_W-1:0] sth_age,
    input sth_committed,
    input idle,
    input [LQ_DEPTH-1:0] lq_valid_reg,
    input [(LQ_DEPTH > 1 ? $clog2(LQ_DEPTH) : 1)-1:0] lq_head_reg,
    input [SQ_DEPTH-1:0] sq_valid_reg,
    input [SQ_DEPTH-1:0] sq_p1_started_reg,
    input [SQ_DEPTH-1:0] sq_p1_done_reg,
    input [SQ_DEPTH-1:0] sq_p2_started_reg,
    input [SQ_DEPTH-1:0] sq_fault_reg,
    input [(SQ_DEPTH > 1 ? $clog2(SQ_DEPTH) : 1)-1:0] sq_head_reg,
    input [SQ_DEPTH-1:0] ld_block
);

  `include "dvl_func.vh"

  localparam LQ_W = LQ_DEPTH > 1 ? $clog2(LQ_DEPTH) : 1;
  localparam SQ_W = SQ_DEPTH > 1 ? $clog2(SQ_DEPTH) : 1;
  localparam VL_W = $clog2(VLEN) + 1;

  function automatic bit seg_holds(input logic [VL_W-1:0] segment, input logic [2:0] nf,
                                   input logic [VL_W-1:0] element);
    int first;
    first = int'(segment) * (int'(nf) + 1);
    seg_holds = int'(element) >= first && int'(element) <= first + int'(nf);
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // nothing is accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_uop_ready && !m_cpl_valid && !st_op_valid && !ld_start
                                  && !ld_cpl_ready && !st_cpl_ready);

  // completion port
  a_cpl_stable :
  assert property (m_cpl_valid && !m_cpl_ready && !s_flush_valid |=> m_cpl_valid && $stable(
      m_cpl_age
  ) && $stable(
      m_cpl_store
  ) && $stable(
      m_cpl_status
  ) && $stable(
      m_cpl_vstart
  ) && $stable(
      m_cpl_tval
  ));
  a_cpl_not_squashed :
  assert property (s_flush_valid |=> !m_cpl_valid || !age_younger(m_cpl_age, $past(s_flush_age)));
  a_cpl_status :
  assert property (m_cpl_valid |-> m_cpl_status != 2'd3);
  a_cpl_trim_load :
  assert property (m_cpl_valid && m_cpl_status == `DVL_CPL_TRIM |-> !m_cpl_store);

  // store pass requests hold until taken
  a_st_op_stable :
  assert property (st_op_valid && !st_op_ready && !s_flush_valid |=> st_op_valid && $stable(
      st_op_age
  ) && $stable(
      st_op_pass2
  ) && $stable(
      st_op_sq
  ) && $stable(
      st_op_limit
  ));
  a_st_op_entry :
  assert property (st_op_valid |-> sq_valid_reg[st_op_sq]);
  a_pass2_head :
  assert property (st_op_valid && st_op_pass2 |-> sq_p1_done_reg[st_op_sq] && (st_op_sq == sq_head_reg
      || (st_op_sq == SQ_W'(sq_head_reg + 1'b1) && sq_p2_started_reg[sq_head_reg])));
  a_pass1_fresh :
  assert property (st_op_valid && !st_op_pass2 |-> !sq_p1_started_reg[st_op_sq]);

  // pass 2 is requested once
  a_pass2_fresh :
  assert property (st_op_valid && st_op_pass2 |-> !sq_p2_started_reg[st_op_sq]);

  // nothing lost: the tail is the first free entry behind the queued ones
  a_lq_tail :
  assert property (dvl_opq.u_lq.lq_tail_reg == LQ_W'(lq_head_reg + $countones(lq_valid_reg)));
  a_sq_tail :
  assert property (dvl_opq.u_sq.sq_tail_reg == SQ_W'(sq_head_reg + $countones(sq_valid_reg)));

  // load start
  a_start_ready :
  assert property (ld_start |-> agen_ld_ready && wbq_ready);
  a_start_gate :
  assert property (ld_start |-> lq_valid_reg[lq_head_reg] && ld_block == {SQ_DEPTH{1'b0}});

  // pass-1 results and store completions name live entries
  a_p1_entry :
  assert property (p1_valid && !s_flush_valid |-> sq_valid_reg[p1_sq] && sq_p1_started_reg[p1_sq]
                               && !sq_p1_done_reg[p1_sq]);
  a_st_cpl_head :
  assert property (st_cpl_valid && st_cpl_ready |-> sth_valid && st_cpl_age == sth_age);
  a_committed_sticky :
  assert property (sth_valid && sth_committed && !(st_cpl_valid && st_cpl_ready)
                                       |=> sth_valid && sth_committed);

  // flat element of each entry's first pass-1 fault, from the result port
  logic [VL_W-1:0] p1_elem_chk;
  logic [SQ_DEPTH*VL_W-1:0] kelem_chk;

  always @(posedge clk) begin
    p1_elem_chk <= dvl_opq.p1_elem;
    if (dvl_opq.u_sq.p1_first_fault) kelem_chk[dvl_opq.u_sq.p1_sq_reg*VL_W+:VL_W] <= p1_elem_chk;
  end

  // queue shape: valid entries are contiguous from the head, in age order, and pass 1 starts in queue order
  genvar i;
  generate
    for (i = 1; i < LQ_DEPTH; i = i + 1) begin : g_lq
      wire [LQ_W-1:0] here = lq_head_reg + i[LQ_W-1:0];
      wire [LQ_W-1:0] prev = here - 1'b1;
      a_lq_contiguous :
      assert property (lq_valid_reg[here] |-> lq_valid_reg[prev]);
      a_lq_order :
      assert property (lq_valid_reg[here] |-> age_younger(
          dvl_opq.u_lq.lq_age_reg[here*AGE_W+:AGE_W], dvl_opq.u_lq.lq_age_reg[prev*AGE_W+:AGE_W]
      ));
    end
    for (i = 1; i < SQ_DEPTH; i = i + 1) begin : g_sq
      wire [SQ_W-1:0] here = sq_head_reg + i[SQ_W-1:0];
      wire [SQ_W-1:0] prev = here - 1'b1;
      a_sq_contiguous :
      assert property (sq_valid_reg[here] |-> sq_valid_reg[prev]);
      a_sq_order :
      assert property (sq_valid_reg[here] |-> age_younger(
          dvl_opq.sq_age_reg[here*AGE_W+:AGE_W], dvl_opq.sq_age_reg[prev*AGE_W+:AGE_W]
      ));
      a_p1_in_order :
      assert property (sq_valid_reg[here] && sq_p1_started_reg[here] |-> sq_p1_started_reg[prev]);
      // pass 2 runs for the oldest store, and for the second once the oldest has started its own
      a_p2_oldest_two :
      assert property (sq_valid_reg[here] && sq_p2_started_reg[here] |-> i == 1 && sq_p2_started_reg[prev]);
    end
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin : g_start
      // a load starts only once every older store has finished pass 1
      a_start_after_pass1 :
      assert property (ld_start && sq_valid_reg[i] && age_younger(dvl_opq.ld_op_age, dvl_opq.sq_age_reg[i*AGE_W+:AGE_W])
                       |-> sq_p1_done_reg[i]);

      // a flush leaves no younger op queued
      a_sq_flushed :
      assert property (s_flush_valid |=> !(sq_valid_reg[i] && age_younger(
          dvl_opq.sq_age_reg[i*AGE_W+:AGE_W], $past(s_flush_age)
      )));
    end
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin : g_lq_flush
      a_lq_flushed :
      assert property (s_flush_valid |=> !(lq_valid_reg[i] && age_younger(
          dvl_opq.u_lq.lq_age_reg[i*AGE_W+:AGE_W], $past(s_flush_age)
      )));
    end
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin : g_sq_state
      a_done_started :
      assert property (sq_valid_reg[i] && sq_p1_done_reg[i] |-> sq_p1_started_reg[i]);
      a_p2_after_p1 :
      assert property (sq_valid_reg[i] && sq_p2_started_reg[i] |-> sq_p1_done_reg[i]);

      // the recorded range is ordered, and the first fault is kept until the entry leaves
      a_range_ordered :
      assert property (sq_valid_reg[i] && dvl_opq.sq_any_reg[i]
                       |-> dvl_opq.sq_lo_reg[i*64+:64] <= dvl_opq.sq_hi_reg[i*64+:64]);
      a_fault_kept :
      assert property (sq_valid_reg[i] && sq_fault_reg[i] && !(st_cpl_valid && st_cpl_ready && i == sq_head_reg)
                       && !s_flush_valid |=> sq_fault_reg[i] && $stable(
          dvl_opq.u_sq.sq_kseg_reg[i*VL_W+:VL_W]
      ) && $stable(
          kelem_chk[i*VL_W+:VL_W]
      ));

      // the segment of a pass-1 fault holds the faulting flat element
      a_kseg_bounds :
      assert property (sq_valid_reg[i] && sq_fault_reg[i]
                       |-> seg_holds(dvl_opq.u_sq.sq_kseg_reg[i*VL_W+:VL_W], dvl_opq.u_sq.sq_nf_reg[i*3+:3],
                                     kelem_chk[i*VL_W+:VL_W]));
    end

    // strided and indexed loads have no virtual range and rely on the line signature
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin : g_lq_range
      a_range_contiguous_only :
      assert property (lq_valid_reg[i] && dvl_opq.u_lq.lq_known_reg[i]
                       |-> dvl_opq.u_lq.lq_mode_reg[i*`DVL_MODE_W+:`DVL_MODE_W] != `DVL_MODE_STRIDE
                       && dvl_opq.u_lq.lq_mode_reg[i*`DVL_MODE_W+:`DVL_MODE_W] != `DVL_MODE_IDXU
                       && dvl_opq.u_lq.lq_mode_reg[i*`DVL_MODE_W+:`DVL_MODE_W] != `DVL_MODE_IDXO);
    end
  endgenerate

  // a pass-1 request gives the lowest and highest active byte, and the store range takes the
  // minimum and maximum over the requests below the fault
  a_p1_request_ordered :
  assert property (dvl_opq.u_sq.p1_line |-> dvl_opq.u_sq.p1_lo_reg <= dvl_opq.u_sq.p1_hi_reg);
  a_p1_range_grows :
  assert property (dvl_opq.u_sq.p1_line && !s_flush_valid |=> dvl_opq.sq_any_reg[$past(
      dvl_opq.u_sq.p1_sq_reg
  )] && dvl_opq.sq_lo_reg[$past(
      dvl_opq.u_sq.p1_sq_reg
  )*64+:64] <= $past(
      dvl_opq.u_sq.p1_lo_reg
  ) && dvl_opq.sq_hi_reg[$past(
      dvl_opq.u_sq.p1_sq_reg
  )*64+:64] >= $past(
      dvl_opq.u_sq.p1_hi_reg
  ));

  // Every live pass-1 line lands in the page records of its entry, or the entry is marked many.
  // The records of one entry hold distinct pages, fill from the first, and have low <= high.
  // Record bounds are page offsets of bytes, and a line's bytes have the same offsets in the
  // virtual and the physical page.
  localparam PPN_W = PA_W - 12;
  localparam LINE_W = PA_W - 6;

  logic [LINE_W-1:0] p1_pa_line_chk;
  logic [63:0] p1_va_lo_chk;
  logic [63:0] p1_va_hi_chk;

  always @(posedge clk) begin
    p1_pa_line_chk <= dvl_opq.p1_pa_line;
    p1_va_lo_chk <= dvl_opq.p1_va_lo;
    p1_va_hi_chk <= dvl_opq.p1_va_hi;
  end

  function automatic bit records_hold(input int entry, input logic [PPN_W-1:0] page, input logic [11:0] lo,
                                      input logic [11:0] hi);
    if (dvl_opq.u_sq.sq_many_reg[entry]) return 1'b1;
    for (int p = 0; p < SQ_PAGES; p++) begin
      int rec = entry * SQ_PAGES + p;
      if (dvl_opq.u_sq.sq_page_valid_reg[rec] && dvl_opq.u_sq.sq_page_reg[rec*PPN_W+:PPN_W] == page
          && lo >= dvl_opq.u_sq.sq_page_lo_reg[rec*12+:12] && hi <= dvl_opq.u_sq.sq_page_hi_reg[rec*12+:12])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit records_sound(input int entry);
    for (int p = 0; p < SQ_PAGES; p++) begin
      int rec = entry * SQ_PAGES + p;
      if (!dvl_opq.u_sq.sq_page_valid_reg[rec]) begin
        if (p + 1 < SQ_PAGES && dvl_opq.u_sq.sq_page_valid_reg[rec+1]) return 1'b0;
        if (dvl_opq.u_sq.sq_many_reg[entry]) return 1'b0;
        continue;
      end
      if (dvl_opq.u_sq.sq_page_lo_reg[rec*12+:12] > dvl_opq.u_sq.sq_page_hi_reg[rec*12+:12]) return 1'b0;
      for (int q = p + 1; q < SQ_PAGES; q++)
        if (dvl_opq.u_sq.sq_page_valid_reg[entry*SQ_PAGES+q]
            && dvl_opq.u_sq.sq_page_reg[(entry*SQ_PAGES+q)*PPN_W+:PPN_W] == dvl_opq.u_sq.sq_page_reg[rec*PPN_W+:PPN_W])
          return 1'b0;
    end
    return 1'b1;
  endfunction

  // a pass-1 line lies in one line, whose index is that of its physical line
  a_p1_request_one_line :
  assert property (dvl_opq.u_sq.p1_line |-> p1_va_lo_chk[63:6] == p1_va_hi_chk[63:6]
                   && p1_pa_line_chk[5:0] == p1_va_lo_chk[11:6]);

  a_p1_line_recorded :
  assert property (dvl_opq.u_sq.p1_line && !s_flush_valid |=> records_hold(
      int'($past(dvl_opq.u_sq.p1_sq_reg)),
      $past(p1_pa_line_chk[LINE_W-1:6]),
      $past(p1_va_lo_chk[11:0]),
      $past(p1_va_hi_chk[11:0])
  ));

  for (genvar entry = 0; entry < SQ_DEPTH; entry++) begin : g_records
    a_records_sound :
    assert property (sq_valid_reg[entry] |-> records_sound(entry));
  end

  // A pass-1 line widens the record of its page to exactly its own bytes, or takes the first
  // free record with them, or marks the entry many, and leaves the other records as they were.
  // A record wider than the bytes written would hold loads that meet none of them.
  logic [SQ_PAGES-1:0] before_valid;
  logic [SQ_PAGES*PPN_W-1:0] before_page;
  logic [SQ_PAGES*12-1:0] before_lo;
  logic [SQ_PAGES*12-1:0] before_hi;
  logic before_many;
  logic update_seen;
  int update_entry;
  logic [PPN_W-1:0] update_page;
  logic [11:0] update_lo;
  logic [11:0] update_hi;

  always @(posedge clk) begin
    update_seen <= !rst && dvl_opq.u_sq.p1_line;
    update_entry <= int'(dvl_opq.u_sq.p1_sq_reg);
    update_page <= p1_pa_line_chk[LINE_W-1:6];
    update_lo <= p1_va_lo_chk[11:0];
    update_hi <= p1_va_hi_chk[11:0];
    for (int p = 0; p < SQ_PAGES; p++) begin
      automatic int rec = int'(dvl_opq.u_sq.p1_sq_reg) * SQ_PAGES + p;
      before_valid[p] <= dvl_opq.u_sq.sq_page_valid_reg[rec];
      before_page[p*PPN_W+:PPN_W] <= dvl_opq.u_sq.sq_page_reg[rec*PPN_W+:PPN_W];
      before_lo[p*12+:12] <= dvl_opq.u_sq.sq_page_lo_reg[rec*12+:12];
      before_hi[p*12+:12] <= dvl_opq.u_sq.sq_page_hi_reg[rec*12+:12];
    end
    before_many <= dvl_opq.u_sq.sq_many_reg[dvl_opq.u_sq.p1_sq_reg];
  end

  function automatic bit record_update_exact();
    bit hit = 1'b0;
    bit placed = 1'b0;
    for (int p = 0; p < SQ_PAGES; p++)
      hit |= before_valid[p] && before_page[p*PPN_W+:PPN_W] == update_page;
    for (int p = 0; p < SQ_PAGES; p++) begin
      int rec = update_entry * SQ_PAGES + p;
      logic valid_now = dvl_opq.u_sq.sq_page_valid_reg[rec];
      logic [PPN_W-1:0] page_now = dvl_opq.u_sq.sq_page_reg[rec*PPN_W+:PPN_W];
      logic [11:0] lo_now = dvl_opq.u_sq.sq_page_lo_reg[rec*12+:12];
      logic [11:0] hi_now = dvl_opq.u_sq.sq_page_hi_reg[rec*12+:12];
      logic [11:0] lo_was = before_lo[p*12+:12];
      logic [11:0] hi_was = before_hi[p*12+:12];
      if (before_valid[p] && before_page[p*PPN_W+:PPN_W] == update_page) begin
        if (!valid_now || page_now != update_page || lo_now != (update_lo < lo_was ? update_lo : lo_was)
            || hi_now != (update_hi > hi_was ? update_hi : hi_was))
          return 1'b0;
      end else if (before_valid[p]) begin
        if (!valid_now || page_now != before_page[p*PPN_W+:PPN_W] || lo_now != lo_was || hi_now != hi_was)
          return 1'b0;
      end else if (!hit && !placed) begin
        placed = 1'b1;
        if (!valid_now || page_now != update_page || lo_now != update_lo || hi_now != update_hi) return 1'b0;
      end else if (valid_now) begin
        return 1'b0;
      end
    end
    return dvl_opq.u_sq.sq_many_reg[update_entry] == (before_many || (!hit && !placed));
  endfunction

  a_record_update_exact :
  assert property (update_seen |-> record_update_exact())
  else $error("pass-1 line of page %h bytes %h to %h left the records of entry %0d other than exact", update_page,
              update_lo, update_hi, update_entry);

  // the load port compares a store's age from the cycle before, so it holds while the store's
  // signature is valid
  for (genvar entry = 0; entry < SQ_DEPTH; entry++) begin : g_sig_age
    a_sig_age_stable :
    assert property (dvl_opq.sq_sig_valid[entry] |-> $stable(dvl_opq.sq_sig_age[entry*AGE_W+:AGE_W]));
  end

  a_idle_empty :
  assert property (idle |-> !m_cpl_valid && !st_op_valid && !sth_valid && !ld_start);

  c_overlap_wait :
  cover property (lq_valid_reg[lq_head_reg] && |ld_block && |(sq_p1_done_reg & ld_block));
  c_p1_trap :
  cover property (st_cpl_valid && st_cpl_ready && sq_fault_reg[sq_head_reg]);

endmodule

bind dvl_opq dvl_opq_checker #(
    .VLEN(VLEN),
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH),
    .SQ_PAGES(SQ_PAGES),
    .PA_W(PA_W),
    .AGE_W(AGE_W)
) u_opq_checker (
    .clk(clk),
    .rst(rst),
    .s_uop_ready(s_uop_ready),
    .s_flush_valid(s_flush_valid),
    .s_flush_age(s_flush_age),
    .m_cpl_valid(m_cpl_valid),
    .m_cpl_ready(m_cpl_ready),
    .m_cpl_age(m_cpl_age),
    .m_cpl_store(m_cpl_store),
    .m_cpl_status(m_cpl_status),
    .m_cpl_vstart(m_cpl_vstart),
    .m_cpl_tval(m_cpl_tval),
    .agen_ld_ready(agen_ld_ready),
    .wbq_ready(wbq_ready),
    .ld_start(ld_start),
    .st_op_valid(st_op_valid),
    .st_op_ready(st_op_ready),
    .st_op_pass2(st_op_pass2),
    .st_op_sq(st_op_sq),
    .st_op_limit(st_op_limit),
    .st_op_age(st_op_age),
    .p1_valid(p1_valid),
    .p1_sq(p1_sq),
    .ld_cpl_ready(ld_cpl_ready),
    .st_cpl_valid(st_cpl_valid),
    .st_cpl_ready(st_cpl_ready),
    .st_cpl_age(st_cpl_age),
    .sth_valid(sth_valid),
    .sth_age(sth_age),
    .sth_committed(sth_committed),
    .idle(idle),
    .lq_valid_reg(lq_valid_reg),
    .lq_head_reg(u_lq.lq_head_reg),
    .sq_valid_reg(sq_valid_reg),
    .sq_p1_started_reg(u_sq.sq_p1_started_reg),
    .sq_p1_done_reg(sq_p1_done_reg),
    .sq_p2_started_reg(u_sq.sq_p2_started_reg),
    .sq_fault_reg(u_sq.sq_fault_reg),
    .sq_head_reg(u_sq.sq_head_reg),
    .ld_block(u_lq.ld_block)
);
