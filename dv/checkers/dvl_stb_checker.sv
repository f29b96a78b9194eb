`include "dvl_defs.vh"

module dvl_stb_checker #(
    parameter VLEN = 1024,
    parameter NLANES = 8,
    parameter AXI_DATA_W = 512,
    parameter NTRK = 64,
    parameter LQ_DEPTH = 8,
    parameter SQ_DEPTH = 8,
    parameter WBQ_DEPTH = 8,
    parameter NRP = 128,
    parameter TLB_SETS = 16,
    parameter TLB_WAYS = 4,
    parameter TLB_SP = 8,
    parameter NWALK = 2,
    parameter NADDR = 4,
    parameter NPARK = 8,
    parameter PA_W = 48,
    parameter AGE_W = 8,
    parameter PREG_W = 6,
    parameter SIG_W = 32
) (
    clk,
    rst,
    s_flush_valid,
    sth_valid,
    sth_age,
    sth_committed,
    sth_mode,
    sth_nf,
    sp_valid,
    sp_ready,
    sp_age,
    sp_fill,
    sp_cause,
    sp_line,
    sp_ni,
    sp_last,
    sp_elem,
    sp_ofs,
    sp_map,
    sp_count,
    sp_vaddr,
    m_lrdd_valid,
    m_lrdd_ready,
    m_lrdd_preg,
    m_lrdd_row,
    m_lrdd_rvalid,
    st_aw_valid,
    st_aw_ready,
    st_aw_addr,
    st_aw_len,
    st_aw_single,
    st_aw_size,
    st_w_valid,
    st_w_ready,
    st_w_data,
    st_w_strb,
    st_b_valid,
    st_b_ready,
    st_b_err,
    st_cpl_valid,
    st_cpl_ready,
    st_cpl_age,
    st_cpl_status,
    st_cpl_cause,
    st_cpl_vstart,
    st_cpl_tval,
    lb_age,
    lb_ni,
    lb_elem,
    lb_cur_elem,
    sp_emap,
    sth_vs3,
    sth_emul,
    gat_valid_reg,
    gat_seg_reg,
    sp_eew,
    in_strb,
    in_ent_valid,
    sth_eew,
    sp_take,
    gat_merge,
    merge_strb,
    merge_hi,
    lb_map,
    lb_map_hi,
    gat_rest,
    seg_field,
    rd_out_reg,
    gat_move,
    gat_cut,
    move_two,
    tail_any,
    head_any,
    tail_index,
    tail_ofs,
    tail_count,
    tail_index_reg,
    tail_ofs_reg,
    tail_count_reg
);

  `include "dvl_params.vh"

  localparam NWIN = 64 / ROW_BYTES + 1;
  localparam RD_W = $clog2(NWIN + 1);

  input clk;
  input rst;
  input s_flush_valid;
  input sth_valid;
  input [AGE_W-1:0] sth_age;
  input sth_committed;
  input [`DVL_MODE_W-1:0] sth_mode;
  input [2:0] sth_nf;
  input sp_valid;
  input sp_ready;
  input [AGE_W-1:0] sp_age;
  input [`DVL_FILL_W-1:0] sp_fill;
  input [`DVL_CAUSE_W-1:0] sp_cause;
  input [LINE_W-1:0] sp_line;
  input sp_ni;
  input sp_last;
  input [VL_W-1:0] sp_elem;
  input [5:0] sp_ofs;
  input [MAP_W-1:0] sp_map;
  input [COUNT_W-1:0] sp_count;
  input [63:0] sp_vaddr;
  input m_lrdd_valid;
  input m_lrdd_ready;
  input [PREG_W-1:0] m_lrdd_preg;
  input [ROW_W-1:0] m_lrdd_row;
  input m_lrdd_rvalid;
  input st_aw_valid;
  input st_aw_ready;
  input [PA_W-1:0] st_aw_addr;
  input [7:0] st_aw_len;
  input st_aw_single;
  input [2:0] st_aw_size;
  input st_w_valid;
  input st_w_ready;
  input [AXI_DATA_W-1:0] st_w_data;
  input [AXI_DATA_W/8-1:0] st_w_strb;
  input st_b_valid;
  input st_b_ready;
  input st_b_err;
  input st_cpl_valid;
  input st_cpl_ready;
  input [AGE_W-1:0] st_cpl_age;
  input [1:0] st_cpl_status;
  input [`DVL_CAUSE_W-1:0] st_cpl_cause;
  input [VL_W-1:0] st_cpl_vstart;
  input [63:0] st_cpl_tval;
  input [AGE_W-1:0] lb_age;
  input lb_ni;
  input [VL_W-1:0] lb_elem;
  input [VL_W-1:0] lb_cur_elem;
  input sp_emap;
  input [PREG_W-1:0] sth_vs3;
  input [1:0] sth_emul;
  input gat_valid_reg;
  input gat_seg_reg;
  input [1:0] sp_eew;
  input [63:0] in_strb;
  input [RUN_MAX-1:0] in_ent_valid;
  input [1:0] sth_eew;
  input sp_take;
  input gat_merge;
  input [63:0] merge_strb;
  input merge_hi;
  input [MAP_W-1:0] lb_map;
  input [63:0] lb_map_hi;
  input gat_rest;
  input [2:0] seg_field;
  input [RD_W-1:0] rd_out_reg;
  input gat_move;
  input gat_cut;
  input move_two;
  input tail_any;
  input head_any;
  input [2:0] tail_index;
  input [5:0] tail_ofs;
  input [5:0] tail_count;
  input [2:0] tail_index_reg;
  input [5:0] tail_ofs_reg;
  input [5:0] tail_count_reg;

  // handshake stability
  sp_stable :
  assert property (@(posedge clk) disable iff (rst)
      sp_valid && !sp_ready && !s_flush_valid |=> sp_valid && $stable(
      {sp_age, sp_fill, sp_cause,
      sp_line, sp_ni, sp_last, sp_elem, sp_ofs, sp_map, sp_count, sp_vaddr}
  ));

  lrdd_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_lrdd_valid && !m_lrdd_ready |=> m_lrdd_valid && $stable(
      {m_lrdd_preg, m_lrdd_row}
  ));

  aw_stable :
  assert property (@(posedge clk) disable iff (rst)
      st_aw_valid && !st_aw_ready |=> st_aw_valid
      && $stable(
      {st_aw_addr, st_aw_len, st_aw_single, st_aw_size}
  ));

  w_stable :
  assert property (@(posedge clk) disable iff (rst)
      st_w_valid && !st_w_ready |=> st_w_valid && $stable(
      {st_w_data, st_w_strb}
  ));

  b_stable :
  assert property (@(posedge clk) disable iff (rst)
      st_b_valid && !st_b_ready |=> st_b_valid && $stable(
      st_b_err
  ));

  cpl_stable :
  assert property (@(posedge clk) disable iff (rst)
      st_cpl_valid && !st_cpl_ready |=> st_cpl_valid && $stable(
      {st_cpl_age, st_cpl_status, st_cpl_cause, st_cpl_vstart, st_cpl_tval}
  ));

  // commit gate and head order
  aw_committed :
  assert property (@(posedge clk) disable iff (rst)
      st_aw_valid |-> sth_valid && sth_committed && lb_age == sth_age);

  cpl_head :
  assert property (@(posedge clk) disable iff (rst)
      st_cpl_valid |-> sth_valid && sth_age == st_cpl_age);

  // the trap fields of a completion are zero unless it traps
  cpl_ok_clean :
  assert property (@(posedge clk) disable iff (rst)
      st_cpl_valid && st_cpl_status == `DVL_CPL_OK |-> st_cpl_cause == '0 && st_cpl_vstart == '0
      && st_cpl_tval == '0);

  // pass-2 lines the unit handles today
  sp_no_dead :
  assert property (@(posedge clk) disable iff (rst) sp_valid |-> sp_fill != `DVL_FILL_DEAD);

  sp_live_built :
  assert property (@(posedge clk) disable iff (rst)
      sp_valid && sp_fill == `DVL_FILL_LIVE && sth_valid && sp_age == sth_age
      |-> sp_map != {MAP_W{1'b0}} && sth_mode != `DVL_MODE_FF);

  // a segment line reads rows only from the field groups of its op
  seg_rows_in_group :
  assert property (@(posedge clk) disable iff (rst)
      m_lrdd_valid && gat_valid_reg && gat_seg_reg
      |-> int'(PREG_W'(m_lrdd_preg - sth_vs3)) < ((int'(sth_nf) + 1) << sth_emul));

  // a run never writes a byte twice, so every valid entry owns its own element slot
  function automatic int count_ones(input logic [63:0] bits);
    count_ones = 0;
    for (int k = 0; k < 64; k++) count_ones += int'(bits[k]);
  endfunction

  run_disjoint :
  assert property (@(posedge clk) disable iff (rst)
      sp_take && sp_emap && sp_fill == `DVL_FILL_LIVE
      |-> count_ones(in_strb) == (count_ones({56'd0, in_ent_valid}) << sp_eew));

  // outside segment ops the line format follows the mode, and the element width is the op's
  sp_format :
  assert property (@(posedge clk) disable iff (rst)
      sp_valid && sp_fill == `DVL_FILL_LIVE && sth_valid && sp_age == sth_age && sth_nf == 3'd0
      |-> sp_eew == sth_eew && sp_emap == (sth_mode == `DVL_MODE_STRIDE
      || sth_mode == `DVL_MODE_IDXU || sth_mode == `DVL_MODE_IDXO));

  // elements join a transaction only where they write none of the bytes of their line in it
  merge_disjoint :
  assert property (@(posedge clk) disable iff (rst)
      gat_merge |-> merge_strb != 64'd0
      && (merge_strb & (merge_hi ? lb_map_hi : lb_map)) == 64'd0);

  // a segment joins whole, so the rest of a split segment run starts at a segment
  seg_rest_whole :
  assert property (@(posedge clk) disable iff (rst)
      gat_rest && gat_seg_reg |=> seg_field == 3'd0);

  // the move into the line buffer takes the straddle flags and the tail start as registered a
  // cycle before, so they must still describe the run when it moves
  straddle_settled :
  assert property (@(posedge clk) disable iff (rst)
      gat_move |-> gat_cut == (tail_any && head_any) && move_two == (tail_any && !head_any)
      && (!gat_cut || {tail_index_reg, tail_ofs_reg, tail_count_reg}
      == {tail_index, tail_ofs, tail_count}));

  // transaction shapes: a line burst from the line start, or one aligned element
  aw_shape :
  assert property (@(posedge clk) disable iff (rst)
      st_aw_valid |-> (st_aw_single ? (st_aw_addr & ((PA_W'(1) << st_aw_size) - 1)) == '0
      : st_aw_size == AXI_SIZE[2:0] && st_aw_addr[5:0] == 6'd0
      && (st_aw_len == 8'(BEATS - 1) || st_aw_len == 8'(2 * BEATS - 1) && st_aw_addr[11:6] != 6'h3f)));

  // one write transaction, and its beats match its burst
  integer txn_open;
  integer beats_expected;
  integer beats_seen;
  integer reads_open;
  logic order_valid;
  logic [AGE_W-1:0] order_age;
  logic [VL_W-1:0] order_elem;
  wire [VL_W-1:0] aw_elem = lb_ni ? lb_cur_elem : lb_elem;

  always @(posedge clk) begin
    if (rst) begin
      txn_open <= 0;
      order_valid <= 1'b0;
      beats_expected <= 0;
      beats_seen <= 0;
      reads_open <= 0;
    end else begin
      if (st_aw_valid) aw_single_txn : assert (txn_open == 0);
      if (st_b_valid) b_after_aw : assert (txn_open == 1);
      if (st_w_valid) w_in_burst : assert (txn_open == 1 && beats_seen < beats_expected);
      if (st_b_valid && st_b_ready) b_after_beats : assert (beats_seen == beats_expected);

      // transactions of one op start at increasing elements, so a byte written twice is written
      // again only by a later element
      if (st_aw_valid && order_valid && order_age == lb_age)
        aw_element_order : assert (aw_elem > order_elem);
      if (st_cpl_valid && st_cpl_ready) order_valid <= 1'b0;
      else if (st_aw_valid && st_aw_ready) begin
        order_valid <= 1'b1;
        order_age <= lb_age;
        order_elem <= aw_elem;
      end

      if (st_aw_valid && st_aw_ready) begin
        txn_open <= txn_open + 1;
        beats_seen <= 0;
        beats_expected <= st_aw_single ? 1 : int'(st_aw_len) + 1;
      end else if (st_b_valid && st_b_ready) begin
        txn_open <= txn_open - 1;
      end
      if (st_w_valid && st_w_ready) beats_seen <= beats_seen + 1;

      // port d reads in flight never exceed the row buffer
      if (m_lrdd_rvalid) rsp_after_req : assert (reads_open > 0);
      lrdd_bound : assert (reads_open <= NWIN && int'(rd_out_reg) <= NWIN);
      reads_open <= reads_open + ((m_lrdd_valid && m_lrdd_ready) ? 1 : 0) - (m_lrdd_rvalid ? 1 : 0);
    end
  end

endmodule

bind dvl_stb dvl_stb_checker #(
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
) u_stb_checker (
    .*,
    .gat_cut(u_join.gat_cut),
    .tail_any(u_join.tail_any),
    .head_any(u_join.head_any),
    .tail_index(u_join.tail_index),
    .tail_ofs(u_join.tail_ofs),
    .tail_count(u_join.tail_count),
    .tail_index_reg(u_join.tail_index_reg),
    .tail_ofs_reg(u_join.tail_ofs_reg),
    .tail_count_reg(u_join.tail_count_reg)
);
