`include "dvl_defs.vh"

module dvl_ldal #(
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
    ld_op_vm,
    ld_op_vta,
    ld_op_vma,
    ld_op_evl,
    ld_op_vstart,
    ld_op_vd,

    wb_valid,
    wb_ready,
    wb_fill,
    wb_err,
    wb_cause,
    wb_beat,
    wb_err_ofs,
    wb_err_single,
    wb_beat_last,
    wb_data,
    wb_pl_last,
    wb_pl_kind,
    wb_pl_elem,
    wb_pl_ofs,
    wb_pl_map,
    wb_pl_count,
    wb_pl_vline,
    wb_pl_seg,
    wb_pl_field,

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

    idle
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;

  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;

  // write-back descriptors
  input ld_start;
  output wbq_ready;
  input [AGE_W-1:0] ld_op_age;
  input [`DVL_MODE_W-1:0] ld_op_mode;
  input [2:0] ld_op_nf;
  input [1:0] ld_op_eew;
  input [1:0] ld_op_emul;
  input ld_op_vm;
  input ld_op_vta;
  input ld_op_vma;
  input [VL_W-1:0] ld_op_evl;
  input [VL_W-1:0] ld_op_vstart;
  input [PREG_W-1:0] ld_op_vd;

  // head slot items
  input wb_valid;
  output wb_ready;
  input [`DVL_FILL_W-1:0] wb_fill;
  input wb_err;
  input [`DVL_CAUSE_W-1:0] wb_cause;
  input [BEAT_W-1:0] wb_beat;
  input [5:0] wb_err_ofs;
  input wb_err_single;
  input wb_beat_last;
  input [AXI_DATA_W-1:0] wb_data;
  input wb_pl_last;
  input [`DVL_REQ_W-1:0] wb_pl_kind;
  input [VL_W-1:0] wb_pl_elem;
  input [5:0] wb_pl_ofs;
  input [MAP_W-1:0] wb_pl_map;
  input [COUNT_W-1:0] wb_pl_count;
  input [63:6] wb_pl_vline;
  input [VL_W-1:0] wb_pl_seg;
  input [2:0] wb_pl_field;

  // fault cancellation
  output cancel_valid;
  output [AGE_W-1:0] cancel_age;

  // completion
  output ld_cpl_valid;
  input ld_cpl_ready;
  output [AGE_W-1:0] ld_cpl_age;
  output [1:0] ld_cpl_status;
  output [`DVL_CAUSE_W-1:0] ld_cpl_cause;
  output [VL_W-1:0] ld_cpl_vstart;
  output [63:0] ld_cpl_tval;
  output [VL_W-1:0] ld_cpl_vl;

  // lane writes
  output [NLANES-1:0] m_lwr_valid;
  input m_lwr_ready;
  output [NLANES * PREG_W-1:0] m_lwr_preg;
  output [NLANES * ROW_W-1:0] m_lwr_row;
  output [64 * NLANES-1:0] m_lwr_data;
  output [8 * NLANES-1:0] m_lwr_be;

  output idle;

  // group byte positions run from 0 to VLEN (eight registers), with one sign bit where a beat
  // can start below the group
  localparam BB = BEAT_BYTES;
  localparam BB_LOG = $clog2(BB);
  localparam COPIES = 64 / BB;
  localparam POS_W = $clog2(VLEN) + 1;
  localparam SP_W = POS_W + 1;
  localparam [SP_W-1:0] BB_POS = BB[SP_W-1:0];
  localparam [SP_W-1:0] VLENB_POS = VLENB[SP_W-1:0];

  // lowest set bit as a one-hot vector and an or tree per index bit, to keep the carry chain of
  // the usual x & -x out of the intake path
  function automatic [BB_LOG-1:0] lowest_set;
    input [BB-1:0] bits;
    reg [BB-1:0] below;
    reg [BB-1:0] first;
    reg index_bit;
    integer n;
    integer k;
    begin
      lowest_set = {BB_LOG{1'b0}};
      below = {BB{1'b0}};
      for (n = 0; n < BB; n = n + 1) begin
        first[n] = bits[n] && !(|(bits & below));
        below[n] = 1'b1;
      end
      for (k = 0; k < BB_LOG; k = k + 1) begin
        index_bit = 1'b0;
        for (n = 0; n < BB; n = n + 1) begin
          if (((n >> k) & 1) == 1) index_bit = index_bit | first[n];
        end
        lowest_set[k] = index_bit;
      end
    end
  endfunction

  function automatic [BB_LOG-1:0] highest_set;
    input [BB-1:0] bits;
    reg [BB-1:0] reversed;
    integer n;
    begin
      for (n = 0; n < BB; n = n + 1) reversed[n] = bits[BB-1-n];
      highest_set = BB[BB_LOG-1:0] - 1'b1 - lowest_set(reversed);
    end
  endfunction

  // current op, the one the head items belong to
  wire [AGE_W-1:0] cur_age;
  wire [`DVL_MODE_W-1:0] cur_mode;
  wire [2:0] cur_nf;
  wire [1:0] cur_eew;
  wire [1:0] cur_emul;
  wire cur_vm;
  wire cur_vta;
  wire cur_vma;
  wire [VL_W-1:0] cur_evl;
  wire [VL_W-1:0] cur_vstart;
  wire [PREG_W-1:0] cur_vd;

  // descriptor queue state
  wire [WBQ_DEPTH-1:0] squashed;
  wire [WBQ_DEPTH-1:0] wbq_valid_reg;
  wire [WBQ_W-1:0] wbq_rd_reg;
  wire [WBQ_W-1:0] wbq_cur_reg;
  wire rd_pending;

  wire cur_squash = squashed[wbq_cur_reg];
  wire cur_line_mode = cur_mode == `DVL_MODE_UNIT || cur_mode == `DVL_MODE_FF || cur_mode ==
  `DVL_MODE_WHOLE
  || cur_mode == `DVL_MODE_MASK;
  // slot format by op, as the generator chooses it: element maps for strided and indexed ops and for
  // masked segment ops of the contiguous modes
  wire cur_elements = !(cur_line_mode && (cur_vm || cur_nf == 3'd0));
  wire cur_segment = cur_nf != 3'd0 && cur_mode != `DVL_MODE_WHOLE;
  wire cur_empty = cur_vstart >= cur_evl;
  wire fill_ma = cur_vma && !cur_vm;
  wire fill_ta = cur_mode == `DVL_MODE_MASK || (cur_mode != `DVL_MODE_WHOLE && cur_vta);

  wire [SP_W-1:0] evl_bytes = {1'b0, cur_evl} << cur_eew;
  wire [SP_W-1:0] vstart_bytes = {1'b0, cur_vstart} << cur_eew;
  wire [SP_W-1:0] group_end = VLENB_POS << cur_emul;

  // op state at the head
  reg fresh_reg;
  reg drain_reg;
  reg [POS_W-1:0] front_reg;
  wire [POS_W-1:0] front = fresh_reg ? vstart_bytes[POS_W-1:0] : front_reg;

  // item decode
  wire item_live = wb_fill == `DVL_FILL_LIVE;
  wire item_fault = wb_fill == `DVL_FILL_FAULT;
  wire op_end = (!item_live || wb_beat_last) && wb_pl_last;
  wire [BEAT_W-1:0] beat = (BEATS > 1) ? wb_beat : {BEAT_W{1'b0}};
  wire [11:0] beat_wide = {{12 - BEAT_W{1'b0}}, beat} << BB_LOG;
  wire [5:0] beat_base = beat_wide[5:0];
  wire [BB-1:0] beat_map = wb_pl_map[beat_base+:BB];

  // placement of the beat in the destination group
  wire [SP_W-1:0] elem_bytes = {1'b0, wb_pl_elem} << cur_eew;
  wire [SP_W-1:0] beat_start = elem_bytes - {{SP_W - 6{1'b0}}, wb_pl_ofs}
      + {{SP_W - 6{1'b0}}, beat_base};
  wire [SP_W-1:0] beat_end = elem_bytes - {{SP_W - 6{1'b0}}, wb_pl_ofs}
      + ({{SP_W - 6{1'b0}}, beat_base} + BB_POS);
  wire [SP_W-1:0] cover_end = ({1'b0, wb_pl_elem} + {{SP_W - COUNT_W{1'b0}}, wb_pl_count}) << cur_eew;

  // element map entries of this beat, packed from group byte elem x EB upward. During a segment
  // item the segment unit supplies the entries instead.
  wire seg_gather;
  wire seg_done;
  wire seg_emit;
  wire [POS_W-1:0] seg_lo;
  wire [POS_W-1:0] seg_hi;
  wire [POS_W-1:0] seg_dlo;
  wire [POS_W-1:0] seg_dhi;
  wire [POS_W-1:0] seg_split;
  wire seg_data;
  wire [5:0] seg_rotate;
  wire [VL_W-1:0] seg_k;
  wire [5:0] seg_k_ofs;
  wire seg_fault;
  wire [MAP_W-1:0] seg_map;
  wire seg_hold;
  wire [63:0] seg_hold_value;
  wire [MAP_W-1:0] gather_map = seg_gather ? seg_map : wb_pl_map;
  wire [511:0] packed_data;
  wire [63:0] packed_map;
  wire entry_any;
  wire [2:0] first_index;
  wire [2:0] last_index;
  wire entry_error;
  wire [2:0] fault_index;
  wire [5:0] entry_fault_ofs;

  dvl_ldal_gather #(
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
  ) u_gather (
      .beat_data(wb_data),
      .beat(beat),
      .map(gather_map),
      .eew(cur_eew),
      .err_ofs(wb_err_ofs),
      .err_single(wb_err_single),
      .fault_slot(item_fault),
      .hold_first(seg_hold),
      .hold_value(seg_hold_value),
      .packed_data(packed_data),
      .packed_map(packed_map),
      .entry_any(entry_any),
      .first_index(first_index),
      .last_index(last_index),
      .error_any(entry_error),
      .fault_index(fault_index),
      .fault_ofs(entry_fault_ofs)
  );

  wire [SP_W-1:0] first_pos = elem_bytes + ({{SP_W - 3{1'b0}}, first_index} << cur_eew);
  wire [SP_W-1:0] last_end = elem_bytes + ({{SP_W - 4{1'b0}}, {1'b0, last_index} + 4'd1} << cur_eew);
  wire [SP_W-1:0] entry_fault_pos = elem_bytes + ({{SP_W - 3{1'b0}}, fault_index} << cur_eew);

  // rotation: byte q of the rotated source is the group byte g with g mod 64 = q. A contiguous beat
  // is repeated to 64 bytes first, so one rotator serves both slot formats.
  wire [5:0] rotate = cur_segment ? seg_rotate : cur_elements ? elem_bytes[5:0] : beat_start[5:0];
  wire [511:0] source_data = (cur_elements || cur_segment) ? packed_data : {COPIES{wb_data}};
  wire [63:0] source_map = (cur_elements || cur_segment) ? packed_map : {COPIES{beat_map}};
  wire [1023:0] data_twice = {source_data, source_data} << {rotate, 3'b000};
  wire [127:0] map_twice = {source_map, source_map} << rotate;

  // byte map error element: the first active byte at or above the error offset, which is the beat
  // start for a line read and the failing element for a single-element read
  wire [BB-1:0] error_map = beat_map & ({BB{1'b1}} << wb_err_ofs[BB_LOG-1:0]);

  // fault point
  wire op_live = !cur_squash && !drain_reg;
  wire error_hit = item_live && wb_err && (cur_elements ? entry_error : |error_map);
  wire fault_now = op_live && (item_fault || error_hit);
  wire end_now = op_live && op_end && !fault_now;
  wire data_now = op_live && item_live && !fault_now;

  // an error item still writes the elements of its beat that were read before the failing one
  wire part_now = fault_now && !item_fault;

  wire [BB_LOG-1:0] first_active = lowest_set(beat_map);
  wire [BB_LOG-1:0] error_active = lowest_set(error_map);
  wire [SP_W-1:0] error_bytes = beat_start + {{SP_W - BB_LOG{1'b0}}, error_active};
  wire [SP_W-1:0] error_elem = error_bytes >> cur_eew;
  wire [SP_W-1:0] line_fault_bytes = item_fault ? elem_bytes : error_bytes;
  wire [VL_W-1:0] line_fault_elem = item_fault ? wb_pl_elem : error_elem[VL_W-1:0];
  wire [5:0] line_fault_ofs = item_fault ? wb_pl_ofs : beat_base | {{6 - BB_LOG{1'b0}}, error_active};
  wire [VL_W-1:0] entry_fault_elem = wb_pl_elem + {{VL_W - 3{1'b0}}, fault_index};
  wire entry_misalign = wb_pl_kind == `DVL_REQ_MISALIGN;
  wire [SP_W-1:0] fault_bytes = cur_elements ? entry_fault_pos : line_fault_bytes;
  wire [VL_W-1:0] fault_elem = cur_elements ? entry_fault_elem : line_fault_elem;
  wire [5:0] fault_ofs = !cur_elements ? line_fault_ofs : entry_misalign ? wb_pl_ofs : entry_fault_ofs;
  wire [`DVL_CAUSE_W-1:0] fault_cause = item_fault ? wb_cause : `DVL_CAUSE_LD_ACCESS;

  // segment ops: elements of the item counted from the slot's first element, then sub-items from the
  // segment unit
  wire [BB_LOG-1:0] last_active = highest_set(beat_map);
  wire [5:0] first_byte_step = (beat_base | {{6 - BB_LOG{1'b0}}, first_active}) - wb_pl_ofs;
  wire [5:0] last_byte_step = (beat_base | {{6 - BB_LOG{1'b0}}, last_active}) - wb_pl_ofs;
  wire [5:0] error_byte_step = (beat_base | {{6 - BB_LOG{1'b0}}, error_active}) - wb_pl_ofs;
  wire [6:0] first_step = cur_elements ? {4'd0, first_index} : {1'b0, first_byte_step >> cur_eew};
  wire [6:0] last_step = cur_elements ? {4'd0, last_index} : {1'b0, last_byte_step >> cur_eew};
  wire [6:0] fault_step = cur_elements ? {4'd0, fault_index} : item_fault ? 7'd0 : {1'b0, error_byte_step >> cur_eew};
  wire seg_item = wb_valid && op_live && cur_segment;
  wire i_free;

  dvl_ldal_seg #(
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
  ) u_seg (
      .clk(clk),
      .rst(rst),
      .item_valid(seg_item),
      .item_live(item_live),
      .item_fault(fault_now),
      .op_end(op_end),
      .fresh(fresh_reg),
      .empty(cur_empty),
      .slot_seg(wb_pl_seg),
      .slot_field(wb_pl_field),
      .first_step(first_step),
      .last_step(last_step),
      .fault_step(fault_step),
      .fault_ofs(fault_ofs),
      .pl_ofs(wb_pl_ofs),
      .map(wb_pl_map),
      .element_map(cur_elements),
      .nf(cur_nf),
      .eew(cur_eew),
      .emul(cur_emul),
      .evl(cur_evl),
      .vstart(cur_vstart),
      .fill_ma(fill_ma),
      .fill_ta(fill_ta),
      .out_free(i_free),
      .gather_on(seg_gather),
      .gather_map(seg_map),
      .gather_hold(seg_hold),
      .gather_hold_value(seg_hold_value),
      .packed_data(packed_data),
      .packed_map(packed_map),
      .item_done(seg_done),
      .emit(seg_emit),
      .sub_lo(seg_lo),
      .sub_hi(seg_hi),
      .sub_dlo(seg_dlo),
      .sub_dhi(seg_dhi),
      .sub_split(seg_split),
      .sub_data(seg_data),
      .sub_rotate(seg_rotate),
      .fault_seg(seg_k),
      .fault_item(seg_fault),
      .fault_seg_ofs(seg_k_ofs)
  );

  // item region: data from the beat, fills from the frontier
  wire start_after = $signed(beat_start) > $signed({1'b0, front});
  wire end_first = $signed(beat_end) < $signed(cover_end);
  wire [POS_W-1:0] line_lo = start_after ? beat_start[POS_W-1:0] : front;
  wire [POS_W-1:0] line_hi = end_first ? beat_end[POS_W-1:0] : cover_end[POS_W-1:0];
  wire [POS_W-1:0] entry_hi = error_hit ? entry_fault_pos[POS_W-1:0] : last_end[POS_W-1:0];
  wire [POS_W-1:0] data_lo = cur_elements ? first_pos[POS_W-1:0] : line_lo;
  wire [POS_W-1:0] data_hi = cur_elements ? entry_hi : error_hit ? error_bytes[POS_W-1:0] : line_hi;
  wire [POS_W-1:0] fill_end = fill_ta ? group_end[POS_W-1:0] : evl_bytes[POS_W-1:0];
  wire extend = op_end && !cur_empty && (fill_ma || fill_ta);

  reg [POS_W-1:0] item_lo;
  reg [POS_W-1:0] item_hi;
  reg item_final;

  always @* begin
    if (fault_now) begin
      item_lo = (fill_ma || !part_now) ? front : data_lo;
      item_hi = (fill_ma || part_now) ? fault_bytes[POS_W-1:0] : front;
      item_final = 1'b1;
    end else if (data_now) begin
      item_lo = fill_ma ? front : data_lo;
      item_hi = extend ? fill_end : data_hi;
      item_final = op_end;
    end else begin
      item_lo = front;
      item_hi = extend ? fill_end : front;
      item_final = 1'b1;
    end
  end

  wire send = fault_now || (end_now && !cur_empty) || data_now;

  assign wb_ready = seg_item ? seg_done : i_free;
  wire take = wb_valid && wb_ready;

  wire i_load = seg_item ? seg_emit : take && send;

  // stage 2 and the lane writes
  wire lane_idle;

  dvl_ldal_lane #(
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
  ) u_lane (
      .clk(clk),
      .rst(rst),
      .i_load(i_load),
      .i_free(i_free),
      .load_idx(wbq_cur_reg),
      .load_vd(cur_vd),
      .load_data(cur_segment ? seg_data : data_now || part_now),
      .load_final(cur_segment || item_final),
      .load_ma(fill_ma),
      .load_ta(fill_ta),
      .load_lo(cur_segment ? seg_lo : item_lo),
      .load_hi(cur_segment ? seg_hi : item_hi),
      .load_dlo(cur_segment ? seg_dlo : data_lo),
      .load_dhi(cur_segment ? seg_dhi : data_hi),
      .load_split(cur_segment ? seg_split : evl_bytes[POS_W-1:0]),
      .load_rot_data(data_twice[1023:512]),
      .load_rot_map(map_twice[127:64]),
      .squashed(squashed),
      .wbq_rd_reg(wbq_rd_reg),
      .rd_pending(rd_pending),
      .m_lwr_valid(m_lwr_valid),
      .m_lwr_ready(m_lwr_ready),
      .m_lwr_preg(m_lwr_preg),
      .m_lwr_row(m_lwr_row),
      .m_lwr_data(m_lwr_data),
      .m_lwr_be(m_lwr_be),
      .lane_idle(lane_idle)
  );

  // a segment item decides its fault when it is decoded, because the gather serves its later steps
  wire take_fault = seg_item ? seg_fault : fault_now;
  wire result_write = take && !drain_reg && (take_fault || op_end);

  dvl_ldal_wbq #(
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
  ) u_wbq (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .ld_start(ld_start),
      .wbq_ready(wbq_ready),
      .ld_op_age(ld_op_age),
      .ld_op_mode(ld_op_mode),
      .ld_op_nf(ld_op_nf),
      .ld_op_eew(ld_op_eew),
      .ld_op_emul(ld_op_emul),
      .ld_op_vm(ld_op_vm),
      .ld_op_vta(ld_op_vta),
      .ld_op_vma(ld_op_vma),
      .ld_op_evl(ld_op_evl),
      .ld_op_vstart(ld_op_vstart),
      .ld_op_vd(ld_op_vd),
      .cur_age(cur_age),
      .cur_mode(cur_mode),
      .cur_nf(cur_nf),
      .cur_eew(cur_eew),
      .cur_emul(cur_emul),
      .cur_vm(cur_vm),
      .cur_vta(cur_vta),
      .cur_vma(cur_vma),
      .cur_evl(cur_evl),
      .cur_vstart(cur_vstart),
      .cur_vd(cur_vd),
      .take(take),
      .op_end(op_end),
      .result_write(result_write),
      .record(take && !drain_reg),
      .record_fault(take_fault),
      .record_cause(fault_cause),
      .record_k(seg_item ? seg_k : fault_elem),
      .record_tval({wb_pl_vline, seg_item ? seg_k_ofs : fault_ofs}),
      .ld_cpl_valid(ld_cpl_valid),
      .ld_cpl_ready(ld_cpl_ready),
      .ld_cpl_age(ld_cpl_age),
      .ld_cpl_status(ld_cpl_status),
      .ld_cpl_cause(ld_cpl_cause),
      .ld_cpl_vstart(ld_cpl_vstart),
      .ld_cpl_tval(ld_cpl_tval),
      .ld_cpl_vl(ld_cpl_vl),
      .rd_pending(rd_pending),
      .squashed(squashed),
      .wbq_valid_reg(wbq_valid_reg),
      .wbq_rd_reg(wbq_rd_reg),
      .wbq_cur_reg(wbq_cur_reg)
  );

  // head op state
  always @(posedge clk) begin
    if (rst) begin
      fresh_reg <= 1'b1;
      drain_reg <= 1'b0;
    end else if (take) begin
      fresh_reg <= op_end;
      drain_reg <= !op_end && (drain_reg || take_fault);
    end
  end

  always @(posedge clk) begin
    if (take) front_reg <= data_now ? item_hi : front;
  end

  // fault cancellation, one cycle after the head takes the faulting item
  reg cancel_valid_reg;
  reg [AGE_W-1:0] cancel_age_reg;

  always @(posedge clk) begin
    if (rst) cancel_valid_reg <= 1'b0;
    else cancel_valid_reg <= take && take_fault;
  end

  always @(posedge clk) begin
    if (take && take_fault) cancel_age_reg <= cur_age;
  end

  assign cancel_valid = cancel_valid_reg;
  assign cancel_age = cancel_age_reg;

  assign idle = !(|wbq_valid_reg) && lane_idle && !cancel_valid_reg;

  wire unused_ok = &{1'b0, beat_wide[11:6], data_twice[511:0], map_twice[63:0], fault_bytes[SP_W-1],
      error_elem[SP_W-1:VL_W], error_bytes[SP_W-1],
      beat_end[SP_W-1], cover_end[SP_W-1], group_end[SP_W-1], evl_bytes[SP_W-1],
      vstart_bytes[SP_W-1], beat_start[SP_W-1], first_pos[SP_W-1], last_end[SP_W-1], entry_any};

endmodule
