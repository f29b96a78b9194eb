`include "dvl_defs.vh"

module dvl_ldal_checker #(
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
    s_flush_age,
    ld_start,
    wbq_ready,
    ld_op_age,
    ld_op_mode,
    ld_op_nf,
    ld_op_eew,
    ld_op_emul,
    ld_op_vd,
    wb_valid,
    wb_ready,
    wb_fill,
    wb_err,
    wb_cause,
    wb_beat,
    wb_beat_last,
    wb_data,
    wb_pl_last,
    wb_pl_kind,
    wb_pl_elem,
    wb_pl_seg,
    wb_pl_field,
    wb_pl_ofs,
    wb_pl_map,
    wb_pl_count,
    wb_pl_vline,
    cancel_valid,
    cancel_age,
    ld_cpl_valid,
    ld_cpl_ready,
    ld_cpl_age,
    ld_cpl_status,
    ld_cpl_cause,
    ld_cpl_vstart,
    ld_cpl_tval,
    ld_cpl_vl,
    m_lwr_valid,
    m_lwr_ready,
    m_lwr_preg,
    m_lwr_row,
    m_lwr_data,
    m_lwr_be,
    idle,
    wbq_valid_reg,
    wbq_wr_reg,
    wbq_rd_reg,
    wbq_cur_reg,
    wbq_pop,
    drain_reg,
    lwr_idx_reg,
    i_valid_reg,
    i_lo_reg,
    i_hi_reg
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam POS_W = $clog2(VLEN) + 1;

  input clk;
  input rst;
  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;
  input ld_start;
  input wbq_ready;
  input [AGE_W-1:0] ld_op_age;
  input [`DVL_MODE_W-1:0] ld_op_mode;
  input [2:0] ld_op_nf;
  input [1:0] ld_op_eew;
  input [1:0] ld_op_emul;
  input [PREG_W-1:0] ld_op_vd;
  input wb_valid;
  input wb_ready;
  input [`DVL_FILL_W-1:0] wb_fill;
  input wb_err;
  input [`DVL_CAUSE_W-1:0] wb_cause;
  input [BEAT_W-1:0] wb_beat;
  input wb_beat_last;
  input [AXI_DATA_W-1:0] wb_data;
  input wb_pl_last;
  input [`DVL_REQ_W-1:0] wb_pl_kind;
  input [VL_W-1:0] wb_pl_elem;
  input [VL_W-1:0] wb_pl_seg;
  input [2:0] wb_pl_field;
  input [5:0] wb_pl_ofs;
  input [MAP_W-1:0] wb_pl_map;
  input [COUNT_W-1:0] wb_pl_count;
  input [63:6] wb_pl_vline;
  input cancel_valid;
  input [AGE_W-1:0] cancel_age;
  input ld_cpl_valid;
  input ld_cpl_ready;
  input [AGE_W-1:0] ld_cpl_age;
  input [1:0] ld_cpl_status;
  input [`DVL_CAUSE_W-1:0] ld_cpl_cause;
  input [VL_W-1:0] ld_cpl_vstart;
  input [63:0] ld_cpl_tval;
  input [VL_W-1:0] ld_cpl_vl;
  input [NLANES-1:0] m_lwr_valid;
  input m_lwr_ready;
  input [NLANES*PREG_W-1:0] m_lwr_preg;
  input [NLANES*ROW_W-1:0] m_lwr_row;
  input [64*NLANES-1:0] m_lwr_data;
  input [8*NLANES-1:0] m_lwr_be;
  input idle;
  input [WBQ_DEPTH-1:0] wbq_valid_reg;
  input [WBQ_W-1:0] wbq_wr_reg;
  input [WBQ_W-1:0] wbq_rd_reg;
  input [WBQ_W-1:0] wbq_cur_reg;
  input wbq_pop;
  input drain_reg;
  input [WBQ_W-1:0] lwr_idx_reg;
  input i_valid_reg;
  input [POS_W-1:0] i_lo_reg;
  input [POS_W-1:0] i_hi_reg;

  localparam RB_LOG = $clog2(ROW_BYTES);

  // handshake stability, a flush may withdraw a squashed payload
  wb_stable :
  assert property (@(posedge clk) disable iff (rst) wb_valid && !wb_ready && !s_flush_valid |=> wb_valid && $stable(
      {wb_fill, wb_err, wb_cause,
      wb_beat, wb_beat_last, wb_data, wb_pl_last, wb_pl_kind, wb_pl_elem, wb_pl_ofs, wb_pl_map,
      wb_pl_count, wb_pl_vline}
  ));

  lwr_stable :
  assert property (@(posedge clk) disable iff (rst) |m_lwr_valid && !m_lwr_ready |=> (m_lwr_valid == $past(
      m_lwr_valid
  ) && $stable(
      {m_lwr_preg, m_lwr_row, m_lwr_data, m_lwr_be}
  )) || ($past(
      s_flush_valid
  ) && m_lwr_valid == {NLANES{1'b0}}));

  cpl_stable :
  assert property (@(posedge clk) disable iff (rst) ld_cpl_valid && !ld_cpl_ready && !(s_flush_valid && age_younger(
      ld_cpl_age, s_flush_age
  )) |=> ld_cpl_valid && $stable(
      {ld_cpl_age, ld_cpl_status, ld_cpl_cause, ld_cpl_vstart, ld_cpl_tval, ld_cpl_vl}
  ));

  // write-back queue bounds
  wbq_no_overflow :
  assert property (@(posedge clk) disable iff (rst) ld_start |-> wbq_ready);

  wbq_no_underflow :
  assert property (@(posedge clk) disable iff (rst) wbq_pop |-> wbq_valid_reg[wbq_rd_reg]);

  wbq_push_free :
  assert property (@(posedge clk) disable iff (rst) ld_start |-> !wbq_valid_reg[wbq_wr_reg]);

  wb_has_descriptor :
  assert property (@(posedge clk) disable iff (rst) wb_valid |-> wbq_valid_reg[wbq_cur_reg]);

  // an item or segment sub-item never reaches back below its own start
  region_ordered :
  assert property (@(posedge clk) disable iff (rst) i_valid_reg |-> i_hi_reg >= i_lo_reg);

  // completion fields follow the status
  cpl_fields :
  assert property (@(posedge clk) disable iff (rst)
      ld_cpl_valid |-> ld_cpl_status != 2'd3
      && (ld_cpl_status == `DVL_CPL_TRAP || (ld_cpl_cause == 0 && ld_cpl_vstart == 0
      && ld_cpl_tval == 0))
      && (ld_cpl_status == `DVL_CPL_TRIM) == (ld_cpl_vl != 0));

  // own view of the queue: age, squash and mode per entry
  reg [AGE_W-1:0] age_chk[0:WBQ_DEPTH-1];
  reg [WBQ_DEPTH-1:0] live_chk;
  reg [WBQ_DEPTH-1:0] squashed_chk;
  int fields_chk[0:WBQ_DEPTH-1];
  reg [WBQ_DEPTH-1:0] emap_chk;
  reg [1:0] eew_chk[0:WBQ_DEPTH-1];
  reg [1:0] emul_chk[0:WBQ_DEPTH-1];
  reg [PREG_W-1:0] vd_chk[0:WBQ_DEPTH-1];
  int order_age[$];
  bit order_squashed[$];
  int skip;
  int prior_beat;
  int entry_beat;
  integer i;

  always @(posedge clk) begin
    if (rst) begin
      live_chk <= {WBQ_DEPTH{1'b0}};
      squashed_chk <= {WBQ_DEPTH{1'b0}};
      order_age.delete();
      order_squashed.delete();
    end else begin
      // completions in queue order, squashed entries never complete after the flush cycle
      if (ld_cpl_valid) cpl_live : assert (!squashed_chk[wbq_rd_reg]);
      if (ld_cpl_valid && ld_cpl_ready) begin
        skip = 0;
        while (skip < order_age.size() && order_squashed[skip]) skip = skip + 1;
        cpl_in_order :
        assert (skip < order_age.size() && order_age[skip] == int'(ld_cpl_age))
        else
          $error(
              "completion age %0d, expected %0d of %0d outstanding",
              ld_cpl_age,
              skip < order_age.size() ? order_age[skip] : -1,
              order_age.size()
          );
        if (skip < order_age.size()) begin
          repeat (skip + 1) begin
            void'(order_age.pop_front());
            void'(order_squashed.pop_front());
          end
        end
      end
      if (s_flush_valid) begin
        for (i = 0; i < order_age.size(); i = i + 1) begin
          if (age_younger(order_age[i][AGE_W-1:0], s_flush_age)) order_squashed[i] = 1'b1;
        end
      end

      // no lane write of a squashed op after its flush cycle
      if (|m_lwr_valid) lwr_live : assert (!squashed_chk[lwr_idx_reg]);

      // a dead fill only reaches a squashed or faulted op
      if (wb_valid && wb_fill == `DVL_FILL_DEAD)
        dead_expected :
        assert (squashed_chk[wbq_cur_reg] || drain_reg || (s_flush_valid && age_younger(
            age_chk[wbq_cur_reg], s_flush_age
        )));

      // an element map lists its valid entries in non-decreasing beat order, and a live item names a
      // beat that holds one of them
      if (wb_valid && live_chk[wbq_cur_reg] && emap_chk[wbq_cur_reg] && wb_fill == `DVL_FILL_LIVE) begin
        skip = 0;
        prior_beat = 0;
        for (i = 0; i < RUN_MAX; i = i + 1) begin
          if (wb_pl_map[7*i+6]) begin
            entry_beat = BEATS > 1 ? int'(wb_pl_map[7*i+:6]) / BEAT_BYTES : 0;
            emap_beat_order : assert (entry_beat >= prior_beat);
            prior_beat = entry_beat;
            if (entry_beat == (BEATS > 1 ? int'(wb_beat) : 0)) skip = 1;
          end
        end
        emap_item_used : assert (skip == 1);
      end

      // every item names the segment and field of its slot's first element (END: evl segments)
      if (wb_valid && live_chk[wbq_cur_reg])
        seg_field_flat :
        assert (int'(wb_pl_field) < fields_chk[wbq_cur_reg]
                && int'(wb_pl_seg) * fields_chk[wbq_cur_reg] + int'(wb_pl_field) == int'(wb_pl_elem))
        else
          $error(
              "item elem %0d, seg %0d field %0d, %0d fields", wb_pl_elem, wb_pl_seg, wb_pl_field, fields_chk[wbq_cur_reg]
          );

      // a cancellation names an op still held
      if (cancel_valid) begin
        skip = 0;
        for (i = 0; i < WBQ_DEPTH; i = i + 1) begin
          if (live_chk[i] && age_chk[i] == cancel_age) skip = 1;
        end
        cancel_known : assert (skip == 1);
      end

      for (i = 0; i < WBQ_DEPTH; i = i + 1) begin
        if (s_flush_valid && live_chk[i] && age_younger(age_chk[i], s_flush_age)) squashed_chk[i] <= 1'b1;
      end
      if (wbq_pop) live_chk[wbq_rd_reg] <= 1'b0;
      if (ld_start) begin
        live_chk[wbq_wr_reg] <= 1'b1;
        squashed_chk[wbq_wr_reg] <= 1'b0;
        age_chk[wbq_wr_reg] <= ld_op_age;
        fields_chk[wbq_wr_reg] <= ld_op_mode == `DVL_MODE_WHOLE ? 1 : int'(ld_op_nf) + 1;
        emap_chk[wbq_wr_reg] <= ld_op_mode == `DVL_MODE_STRIDE || ld_op_mode ==
        `DVL_MODE_IDXU
        || ld_op_mode == `DVL_MODE_IDXO;
        eew_chk[wbq_wr_reg] <= ld_op_eew;
        emul_chk[wbq_wr_reg] <= ld_op_emul;
        vd_chk[wbq_wr_reg] <= ld_op_vd;
        order_age.push_back(int'(ld_op_age));
        order_squashed.push_back(s_flush_valid && age_younger(ld_op_age, s_flush_age));
      end
    end
  end

  // highest byte written per op inside its field groups (the whole group for other ops), checked
  // against the fault point at completion
  int top_chk[0:WBQ_DEPTH-1];
  int group_pos;
  int regs_chk;
  int limit_chk;
  reg [PREG_W-1:0] reg_offset_chk;
  int top_lane;
  int top_byte;
  int top_reg;

  always @(posedge clk) begin
    if (!rst) begin
      if (ld_start) top_chk[wbq_wr_reg] = -1;
      if (|m_lwr_valid && m_lwr_ready) begin
        regs_chk = fields_chk[lwr_idx_reg] << emul_chk[lwr_idx_reg];
        for (top_lane = 0; top_lane < NLANES; top_lane = top_lane + 1) begin
          for (top_byte = 0; top_byte < 8; top_byte = top_byte + 1) begin
            if (m_lwr_valid[top_lane] && m_lwr_be[8*top_lane+top_byte]) begin
              reg_offset_chk = m_lwr_preg[PREG_W*top_lane+:PREG_W] - vd_chk[lwr_idx_reg];
              top_reg = int'(reg_offset_chk);
              lwr_in_group : assert (top_reg < regs_chk);
              group_pos = top_reg * VLENB + ((ROWS > 1 ? int'(m_lwr_row[ROW_W*top_lane+:ROW_W]) : 0) << RB_LOG) + 8 * top_lane + top_byte;
              if (fields_chk[lwr_idx_reg] > 1) group_pos = group_pos % (VLENB << emul_chk[lwr_idx_reg]);
              if (group_pos > top_chk[lwr_idx_reg]) top_chk[lwr_idx_reg] = group_pos;
            end
          end
        end
      end
      if (ld_cpl_valid && ld_cpl_ready && (ld_cpl_status == `DVL_CPL_TRAP || ld_cpl_status == `DVL_CPL_TRIM)) begin
        limit_chk = (ld_cpl_status == `DVL_CPL_TRAP ? int'(ld_cpl_vstart) : int'(ld_cpl_vl)) << eew_chk[wbq_rd_reg];
        below_fault_point :
        assert (top_chk[wbq_rd_reg] < limit_chk)
        else
          $error(
              "op age %0d wrote group byte %0d, fault point at byte %0d", ld_cpl_age, top_chk[wbq_rd_reg], limit_chk
          );
      end
    end
  end

  // every destination byte written at most once per op
  reg [VLENB-1:0] written_chk[0:(1<<PREG_W)-1];
  reg [31:0] seq_chk[0:WBQ_DEPTH-1];
  reg [31:0] seq_next;
  reg [WBQ_W-1:0] op_chk;
  reg [31:0] op_seq_chk;
  reg op_chk_valid;
  integer lane;
  integer b;
  integer p;
  reg [$clog2(VLENB)-1:0] byte_index;

  always @(posedge clk) begin
    if (rst) begin
      op_chk_valid <= 1'b0;
      seq_next <= 32'd0;
    end else begin
      if (ld_start) begin
        seq_chk[wbq_wr_reg] <= seq_next;
        seq_next <= seq_next + 32'd1;
      end
    end
    if (!rst && |m_lwr_valid && m_lwr_ready) begin
      if (!op_chk_valid || op_chk != lwr_idx_reg || op_seq_chk != seq_chk[lwr_idx_reg]) begin
        for (p = 0; p < (1 << PREG_W); p = p + 1) written_chk[p] = {VLENB{1'b0}};
      end
      op_chk_valid <= 1'b1;
      op_chk <= lwr_idx_reg;
      op_seq_chk <= seq_chk[lwr_idx_reg];
      for (lane = 0; lane < NLANES; lane = lane + 1) begin
        if (m_lwr_valid[lane]) begin
          lwr_has_bytes : assert (m_lwr_be[8*lane+:8] != 8'd0);
          for (b = 0; b < 8; b = b + 1) begin
            if (m_lwr_be[8*lane+b]) begin
              byte_index =
                  $bits(byte_index)'(((ROWS > 1 ? int'(m_lwr_row[ROW_W*lane+:ROW_W]) : 0) << RB_LOG) + 8 * lane + b);
              p = int'(m_lwr_preg[PREG_W*lane+:PREG_W]);
              written_once : assert (!written_chk[p][byte_index]);
              written_chk[p][byte_index] = 1'b1;
            end
          end
        end
      end
    end
  end

  // the segment unit steps from field 0 of the first and of the partial segment of an item, counted in
  // elements from the slot's first element, and forms them without a product
  int seg_fields_chk;
  int seg_flat_chk;
  always @* begin
    seg_fields_chk = int'(dvl_ldal.cur_nf) + 1;
    seg_flat_chk = int'(dvl_ldal.u_seg.cap_seg_reg) * seg_fields_chk
        + int'(dvl_ldal.u_seg.cap_first_count_reg) - int'(dvl_ldal.u_seg.cap_first_step_reg);
  end

  seg_first_step :
  assert property (@(posedge clk) disable iff (rst) dvl_ldal.u_seg.setup_go && dvl_ldal.u_seg.has_data
      |-> int'(dvl_ldal.u_seg.d_lo_reg) * seg_fields_chk - seg_flat_chk
      == int'($signed(dvl_ldal.u_seg.d_lo_step_reg)));
  seg_partial_step :
  assert property (@(posedge clk) disable iff (rst) dvl_ldal.u_seg.setup_go && dvl_ldal.u_seg.partial
      |-> int'(dvl_ldal.u_seg.d_hi_reg) * seg_fields_chk - seg_flat_chk
      == int'($signed(dvl_ldal.u_seg.d_hi_step_reg)));

  // idle means nothing held
  idle_empty :
  assert property (@(posedge clk) disable iff (rst)
      idle |-> wbq_valid_reg == {WBQ_DEPTH{1'b0}} && m_lwr_valid == {NLANES{1'b0}});

endmodule

bind dvl_ldal dvl_ldal_checker #(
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
) u_ldal_checker (
    .*,
    .wbq_wr_reg(u_wbq.wbq_wr_reg),
    .wbq_pop(u_wbq.wbq_pop),
    .i_valid_reg(u_lane.i_valid_reg),
    .i_lo_reg(u_lane.i_lo_reg),
    .i_hi_reg(u_lane.i_hi_reg),
    .lwr_idx_reg(u_lane.lwr_idx_reg)
);
