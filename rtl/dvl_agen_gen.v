`include "dvl_defs.vh"

module dvl_agen_gen #(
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
    parameter SIG_W = 32,
    parameter STORE = 0,
    parameter TAG_W = 1,
    parameter MROWS = 4,
    parameter MCNT_W = 3
) (
    clk,
    rst,

    flush_valid,
    flush_age,
    stop_valid,
    stop_age,
    stop2_valid,
    stop2_age,

    op_valid,
    op_ready,
    op_age,
    op_tag,
    op_mode,
    op_nf,
    op_eew,
    op_vm,
    op_evl,
    op_vstart,
    op_base,
    op_v0,

    mrd_valid,
    mrd_ready,
    mrd_preg,
    mrd_row,
    mrd_age,
    mrsp_valid,
    mrsp_data,
    mask_held,

    req_valid,
    req_ready,
    req_age,
    req_tag,
    req_kind,
    req_last,
    req_dead,
    req_vaddr,
    req_vend_ofs,
    req_elem,
    req_seg,
    req_field,
    req_ofs,
    req_map,
    req_count,
    req_eew,
    req_page_enter,

    busy
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;

  input flush_valid;
  input [AGE_W-1:0] flush_age;
  input stop_valid;
  input [AGE_W-1:0] stop_age;
  input stop2_valid;
  input [AGE_W-1:0] stop2_age;

  // op in
  input op_valid;
  output op_ready;
  input [AGE_W-1:0] op_age;
  input [TAG_W-1:0] op_tag;
  input [`DVL_MODE_W-1:0] op_mode;
  input [2:0] op_nf;
  input [1:0] op_eew;
  input op_vm;
  input [VL_W-1:0] op_evl;
  input [VL_W-1:0] op_vstart;
  input [63:0] op_base;
  input [PREG_W-1:0] op_v0;

  // mask rows
  output mrd_valid;
  input mrd_ready;
  output [PREG_W-1:0] mrd_preg;
  output [ROW_W-1:0] mrd_row;
  output [AGE_W-1:0] mrd_age;
  input mrsp_valid;
  input [DATA_W-1:0] mrsp_data;
  output [MCNT_W-1:0] mask_held;

  // requests
  output req_valid;
  input req_ready;
  output [AGE_W-1:0] req_age;
  output [TAG_W-1:0] req_tag;
  output [`DVL_REQ_W-1:0] req_kind;
  output req_last;
  output req_dead;
  output [63:0] req_vaddr;
  output [5:0] req_vend_ofs;
  output [VL_W-1:0] req_elem;
  output [VL_W-1:0] req_seg;
  output [2:0] req_field;
  output [5:0] req_ofs;
  output [MAP_W-1:0] req_map;
  output [COUNT_W-1:0] req_count;
  output [1:0] req_eew;
  output req_page_enter;

  output busy;

  localparam FLAT_W = VL_W + 3;
  localparam OFS_W = VL_W + 6;
  localparam POS_W = VL_W + 1;
  localparam LOG_DW = $clog2(DATA_W);
  localparam SH_W = $clog2(DATA_W + 64) + 1;
  localparam CAT_W = 2 * DATA_W + 64;
  localparam MPTR_W = $clog2(MROWS);
  localparam HEAD_END_FULL = DATA_W + 64;
  localparam [SH_W:0] HEAD_END = HEAD_END_FULL[SH_W:0];

  function automatic [FLAT_W-1:0] times_fields;
    input [VL_W-1:0] count;
    input [2:0] nf;
    reg [FLAT_W-1:0] wide;
    begin
      wide = {3'b000, count};
      times_fields = wide + (nf[0] ? wide : {FLAT_W{1'b0}})
          + (nf[1] ? (wide << 1) : {FLAT_W{1'b0}})
          + (nf[2] ? (wide << 2) : {FLAT_W{1'b0}});
    end
  endfunction

  // lowest or highest set bit by a tree of halves, each node keeping the index found in the half it prefers
  function automatic [5:0] find_set;
    input [63:0] bits;
    input highest;
    reg [63:0] any;
    reg [383:0] index;
    reg take_high;
    integer level;
    integer node;
    begin
      any   = bits;
      index = 384'd0;
      for (level = 1; level <= 6; level = level + 1) begin
        for (node = 0; node < (64 >> level); node = node + 1) begin
          take_high = highest ? any[2*node+1] || !any[2*node] : any[2*node+1] && !any[2*node];
          index[node*6+:6] = take_high ? index[(2*node+1)*6+:6] | (6'd1 << (level - 1)) : index[(2*node)*6+:6];
          any[node] = any[2*node] || any[2*node+1];
        end
      end
      find_set = index[5:0];
    end
  endfunction

  function automatic [5:0] lowest_set;
    input [63:0] bits;
    begin
      lowest_set = find_set(bits, 1'b0);
    end
  endfunction

  function automatic [5:0] highest_set;
    input [63:0] bits;
    begin
      highest_set = find_set(bits, 1'b1);
    end
  endfunction

  // byte mask of the offsets from low to high inclusive
  function automatic [63:0] byte_range;
    input [5:0] low;
    input [5:0] high;
    reg [63:0] from_low;
    reg [63:0] to_high;
    begin
      from_low = {64{1'b1}} << low;
      to_high = {64{1'b1}} >> (6'd63 - high);
      byte_range = from_low & to_high;
    end
  endfunction

  // element mask bits spread over the bytes of each element
  function automatic [63:0] spread_mask;
    input [63:0] window;
    input [1:0] eew;
    integer j;
    begin
      spread_mask = 64'd0;
      for (j = 0; j < 64; j = j + 1) spread_mask[j] = window[j>>eew];
    end
  endfunction

  // the second stop, a load's cancellation, never reaches a store generator
  wire stop2_on = STORE == 0 && stop2_valid;

  // a fault or cancellation of a load turns its requests past stage 1 dead, so none reads after the pulse
  function automatic load_stop;
    input [AGE_W-1:0] age;
    begin
      load_stop = STORE == 0 && ((stop_valid && stop_age == age) || (stop2_valid && stop2_age == age));
    end
  endfunction

  // stage 0: op taken, flat sizes and byte offsets
  reg s0_valid_reg;
  reg s0_stop_reg;
  reg s0_fresh_reg;
  reg [AGE_W-1:0] s0_age_reg;
  reg [TAG_W-1:0] s0_tag_reg;
  reg [1:0] s0_eew_reg;
  reg s0_masked_reg;
  reg [PREG_W-1:0] s0_v0_reg;
  reg s0_end_only_reg;
  reg s0_misalign_reg;
  reg [2:0] s0_low_bits_reg;
  reg [63:0] s0_base_reg;
  reg [OFS_W-1:0] s0_ofs_start_reg;
  reg [OFS_W-1:0] s0_ofs_end_reg;
  reg [VL_W-1:0] s0_flat_start_reg;
  reg [VL_W-1:0] s0_flat_end_reg;
  reg [2:0] s0_nf_reg;
  reg [VL_W-1:0] s0_vstart_reg;
  reg [VL_W-1:0] s0_evl_reg;

  wire [2:0] in_low_mask = (3'b001 << op_eew) - 3'b001;
  wire in_end_only = op_vstart >= op_evl;

  // one shift-add serves the flat start at intake and, for a segment op, the flat end in the cycle after,
  // which holds the op back one cycle. other ops take evl as their flat end
  wire [FLAT_W-1:0] flat_product = times_fields(
      s0_fresh_reg ? s0_evl_reg : op_vstart, s0_fresh_reg ? s0_nf_reg : op_nf
  );

  wire s0_squash = flush_valid && age_younger(s0_age_reg, flush_age);
  wire s1_take;
  wire op_take = op_valid && op_ready;
  wire op_squash = flush_valid && age_younger(op_age, flush_age);

  always @(posedge clk) begin
    if (rst) begin
      s0_valid_reg <= 1'b0;
      s0_stop_reg  <= 1'b0;
      s0_fresh_reg <= 1'b0;
    end else if (op_take) begin
      s0_valid_reg <= !(STORE != 0 && op_squash);
      s0_stop_reg  <= op_squash;
      s0_fresh_reg <= op_nf != 3'd0;
    end else begin
      if (s1_take) s0_valid_reg <= 1'b0;
      else if (STORE != 0 && s0_squash) s0_valid_reg <= 1'b0;
      if (s0_squash) s0_stop_reg <= 1'b1;
      s0_fresh_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (op_take) begin
      s0_age_reg <= op_age;
      s0_tag_reg <= op_tag;
      s0_eew_reg <= op_eew;
      s0_masked_reg <= !op_vm;
      s0_v0_reg <= op_v0;
      s0_end_only_reg <= in_end_only;
      s0_misalign_reg <= (op_base[2:0] & in_low_mask) != 3'd0;
      s0_low_bits_reg <= op_base[2:0] & in_low_mask;
      s0_base_reg <= {op_base[63:3], op_base[2:0] & ~in_low_mask};
      s0_ofs_start_reg <= {3'b000, flat_product} << op_eew;
      s0_ofs_end_reg <= {6'd0, op_evl} << op_eew;
      s0_flat_start_reg <= flat_product[VL_W-1:0];
      s0_flat_end_reg <= op_evl;
      s0_nf_reg <= op_nf;
      s0_vstart_reg <= op_vstart;
      s0_evl_reg <= op_evl;
    end else if (s0_fresh_reg) begin
      s0_ofs_end_reg  <= {3'b000, flat_product} << s0_eew_reg;
      s0_flat_end_reg <= flat_product[VL_W-1:0];
    end
  end

  // stage 1: line walk
  reg s1_valid_reg;
  reg s1_stop_reg;
  reg s1_first_reg;
  reg [AGE_W-1:0] s1_age_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg [1:0] s1_eew_reg;
  reg s1_masked_reg;
  reg [PREG_W-1:0] s1_v0_reg;
  reg s1_end_only_reg;
  reg s1_misalign_reg;
  reg [2:0] s1_low_bits_reg;
  reg [63:0] s1_addr_reg;
  reg [OFS_W-1:0] s1_remain_reg;
  reg [POS_W-1:0] s1_pos_reg;
  reg [VL_W-1:0] s1_flat_end_reg;
  reg [2:0] s1_nf_reg;
  reg [VL_W-1:0] s1_evl_reg;
  reg [VL_W-1:0] s1_seg_reg;
  reg [2:0] s1_field_reg;

  // mask rows of the op in stage 1
  reg [MROWS * DATA_W-1:0] mbuf_reg;
  reg [MPTR_W-1:0] mbuf_head_reg;
  reg [MPTR_W-1:0] mbuf_tail_reg;
  reg [MCNT_W-1:0] mbuf_count_reg;
  reg [MCNT_W-1:0] mout_reg;
  reg [MCNT_W-1:0] mdrop_reg;
  reg [ROW_W-1:0] mhead_row_reg;
  reg [ROW_W-1:0] mlast_row_reg;
  reg [ROW_W-1:0] mreq_row_reg;
  reg mreq_on_reg;
  reg mrd_valid_reg;
  reg [ROW_W-1:0] mrd_row_reg;
  reg [PREG_W-1:0] mrd_preg_reg;
  reg [AGE_W-1:0] mrd_age_reg;

  wire stop_hit = (stop_valid && stop_age == s1_age_reg) || (stop2_on && stop2_age == s1_age_reg);
  wire s1_squash = flush_valid && age_younger(s1_age_reg, flush_age);
  wire s1_stop_now = s1_stop_reg || stop_hit || (STORE == 0 && s1_squash);
  wire s1_end_mode = s1_end_only_reg || s1_stop_now;

  wire [5:0] s1_ofs = s1_addr_reg[5:0];
  wire [6:0] s1_room = 7'd64 - {1'b0, s1_ofs};
  wire s1_line_last = s1_remain_reg <= {{OFS_W - 7{1'b0}}, s1_room};
  wire [5:0] s1_ofs_last = s1_line_last ? s1_ofs + s1_remain_reg[5:0] - 6'd1 : 6'd63;
  wire [6:0] s1_slots = 7'd64 >> s1_eew_reg;
  wire s1_item_last = s1_end_mode || s1_line_last;
  wire s1_page_enter = s1_first_reg || s1_addr_reg[11:6] == 6'd0;

  // mask window: bit k is the mask bit of element pos - 64 + k
  wire [POS_W-1:0] mhead_pos = {{POS_W - ROW_W{1'b0}}, mhead_row_reg} << LOG_DW;
  wire [POS_W-1:0] s1_shift_full = s1_pos_reg - mhead_pos;
  wire [SH_W-1:0] s1_shift = s1_shift_full[SH_W-1:0];
  wire [MPTR_W-1:0] mbuf_next = mbuf_head_reg + 1'b1;
  wire [CAT_W-1:0] s1_cat = {
    mbuf_reg[mbuf_next*DATA_W+:DATA_W], mbuf_reg[mbuf_head_reg*DATA_W+:DATA_W], 64'd0
  };
  wire [63:0] s1_window = s1_cat[s1_shift+:64];
  wire [SH_W:0] s1_window_end = {1'b0, s1_shift} + {{SH_W - 6{1'b0}}, s1_slots};
  wire s1_need_two = s1_window_end > HEAD_END && mhead_row_reg != mlast_row_reg;
  wire s1_pop = s1_window_end >= HEAD_END;
  wire s1_rows_ok = mbuf_count_reg != {MCNT_W{1'b0}} && (!s1_need_two || mbuf_count_reg >= {{MCNT_W - 2{1'b0}}, 2'd2});

  // stage 2 handshake
  reg s2_valid_reg;
  wire s2_accept;
  wire s2_abort;
  wire s1_kill = s2_abort || (STORE != 0 && s1_squash);
  wire s1_go = s1_valid_reg && !s1_kill && s2_accept && (s1_end_mode || !s1_masked_reg || s1_rows_ok);
  wire s1_done = s1_go && s1_item_last;
  wire s1_free = !s1_valid_reg || s1_done || s1_kill;
  assign s1_take = s0_valid_reg && !s0_fresh_reg && s1_free && !(STORE != 0 && s0_squash);
  wire mask_reset = s1_done || s1_kill;

  // an op is taken while stage 0 is empty or surely moves on to an empty stage 1. the ready comes from
  // registers alone, so the request ready stays off the op queue's start path
  assign op_ready = !rst && (!s0_valid_reg || (!s0_fresh_reg && !s1_valid_reg));

  // stage 1 entry values
  wire [5:0] s0_first_ofs = s0_base_reg[5:0] + s0_ofs_start_reg[5:0];
  wire [POS_W-1:0] s0_pos = {1'b0, s0_flat_start_reg} + {{POS_W - 7{1'b0}}, 7'd64}
      - {{POS_W - 6{1'b0}}, s0_first_ofs >> s0_eew_reg};
  wire [VL_W-1:0] s0_flat_last = s0_flat_end_reg - 1'b1;
  wire [VL_W-1:0] s0_row_first = s0_flat_start_reg >> LOG_DW;
  wire [VL_W-1:0] s0_row_last = s0_flat_last >> LOG_DW;
  wire s0_mask_on = s0_masked_reg && !s0_end_only_reg && !s0_stop_reg;

  // segment and field of the first element of the line, stepped by the elements from it to the line end
  wire [9:0] s1_step = split_fields(s1_room >> s1_eew_reg, s1_nf_reg);
  wire [3:0] s1_fields = {1'b0, s1_nf_reg} + 4'd1;
  wire [3:0] s1_field_sum = {1'b0, s1_field_reg} + {1'b0, s1_step[2:0]};
  wire s1_field_wrap = s1_field_sum >= s1_fields;
  wire [3:0] s1_field_next = s1_field_wrap ? s1_field_sum - s1_fields : s1_field_sum;
  wire [VL_W-1:0] s1_seg_next = s1_seg_reg + {{VL_W - 7{1'b0}}, s1_step[9:3]} + {{VL_W - 1{1'b0}}, s1_field_wrap};

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_stop_reg  <= 1'b0;
    end else if (s1_take) begin
      s1_valid_reg <= 1'b1;
      s1_stop_reg  <= s0_stop_reg || (STORE == 0 && s0_squash);
    end else begin
      if (s1_free) s1_valid_reg <= 1'b0;
      if (s1_stop_now) s1_stop_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s1_take) begin
      s1_first_reg <= 1'b1;
      s1_age_reg <= s0_age_reg;
      s1_tag_reg <= s0_tag_reg;
      s1_eew_reg <= s0_eew_reg;
      s1_masked_reg <= s0_masked_reg;
      s1_v0_reg <= s0_v0_reg;
      s1_end_only_reg <= s0_end_only_reg;
      s1_misalign_reg <= s0_misalign_reg;
      s1_low_bits_reg <= s0_low_bits_reg;
      s1_addr_reg <= s0_base_reg + {{64 - OFS_W{1'b0}}, s0_ofs_start_reg};
      s1_remain_reg <= s0_ofs_end_reg - s0_ofs_start_reg;
      s1_pos_reg <= s0_pos;
      s1_flat_end_reg <= s0_flat_end_reg;
      s1_nf_reg <= s0_nf_reg;
      s1_evl_reg <= s0_evl_reg;
      s1_seg_reg <= s0_vstart_reg;
      s1_field_reg <= 3'd0;
    end else if (s1_go) begin
      s1_first_reg <= 1'b0;
      s1_addr_reg <= {s1_addr_reg[63:6] + 58'd1, 6'd0};
      s1_remain_reg <= s1_remain_reg - {{OFS_W - 7{1'b0}}, s1_room};
      s1_pos_reg <= s1_pos_reg + {{POS_W - 7{1'b0}}, s1_slots};
      s1_seg_reg <= s1_seg_next;
      s1_field_reg <= s1_field_next[2:0];
    end
  end

  // mask row reads, at most MROWS buffered or in flight, and none once the op is ending
  wire mrd_take = mrd_valid_reg && mrd_ready;
  wire mrsp_drop = mrsp_valid && mdrop_reg != {MCNT_W{1'b0}};
  wire mrsp_keep = mrsp_valid && mdrop_reg == {MCNT_W{1'b0}};
  wire [MCNT_W+1:0] mheld = {2'b00, mbuf_count_reg} + {2'b00, mout_reg} + {2'b00, mdrop_reg};
  wire mreq_go = mreq_on_reg && s1_valid_reg && !s1_end_mode && !mask_reset && (!mrd_valid_reg || mrd_take)
      && mheld < MROWS;
  wire mbuf_pop = s1_go && !s1_end_mode && s1_masked_reg && s1_pop;

  always @(posedge clk) begin
    if (rst) begin
      mbuf_head_reg <= {MPTR_W{1'b0}};
      mbuf_tail_reg <= {MPTR_W{1'b0}};
      mbuf_count_reg <= {MCNT_W{1'b0}};
      mout_reg <= {MCNT_W{1'b0}};
      mdrop_reg <= {MCNT_W{1'b0}};
      mreq_on_reg <= 1'b0;
      mrd_valid_reg <= 1'b0;
    end else begin
      if (mrd_take) mrd_valid_reg <= 1'b0;
      if (mreq_go) mrd_valid_reg <= 1'b1;
      mdrop_reg <= mdrop_reg - {{MCNT_W - 1{1'b0}}, mrsp_drop};
      if (mask_reset) begin
        mbuf_head_reg <= {MPTR_W{1'b0}};
        mbuf_tail_reg <= {MPTR_W{1'b0}};
        mbuf_count_reg <= {MCNT_W{1'b0}};
        mout_reg <= {MCNT_W{1'b0}};
        mdrop_reg <= mdrop_reg - {{MCNT_W - 1{1'b0}}, mrsp_drop} + mout_reg - {{MCNT_W - 1{1'b0}}, mrsp_keep};
        mreq_on_reg <= 1'b0;
      end else begin
        mout_reg <= mout_reg + {{MCNT_W - 1{1'b0}}, mreq_go} - {{MCNT_W - 1{1'b0}}, mrsp_keep};
        mbuf_count_reg <= mbuf_count_reg + {{MCNT_W - 1{1'b0}}, mrsp_keep} - {{MCNT_W - 1{1'b0}}, mbuf_pop};
        if (mrsp_keep) mbuf_tail_reg <= mbuf_tail_reg + 1'b1;
        if (mbuf_pop) mbuf_head_reg <= mbuf_head_reg + 1'b1;
        if (mreq_go && mreq_row_reg == mlast_row_reg) mreq_on_reg <= 1'b0;
      end
      if (s1_take) mreq_on_reg <= s0_mask_on;
    end
  end

  always @(posedge clk) begin
    if (mrsp_keep) mbuf_reg[mbuf_tail_reg*DATA_W+:DATA_W] <= mrsp_data;
    if (mreq_go) begin
      mrd_row_reg  <= mreq_row_reg;
      mrd_preg_reg <= s1_v0_reg;
      mrd_age_reg  <= s1_age_reg;
      mreq_row_reg <= mreq_row_reg + 1'b1;
    end
    if (mbuf_pop) mhead_row_reg <= mhead_row_reg + 1'b1;
    if (s1_take) begin
      mreq_row_reg  <= s0_row_first[ROW_W-1:0];
      mhead_row_reg <= s0_row_first[ROW_W-1:0];
      mlast_row_reg <= s0_row_last[ROW_W-1:0];
    end
  end

  assign mrd_valid = mrd_valid_reg;
  assign mrd_row   = mrd_row_reg;
  assign mrd_preg  = mrd_preg_reg;
  // only a store's held mask read is reported by age
  assign mrd_age   = STORE != 0 ? mrd_age_reg : {AGE_W{1'b0}};
  assign mask_held = mout_reg + mdrop_reg;

  // stage 2: active bytes and element numbering
  reg s2_end_reg;
  reg s2_last_reg;
  reg s2_dead_reg;
  reg s2_first_reg;
  reg [AGE_W-1:0] s2_age_reg;
  reg [TAG_W-1:0] s2_tag_reg;
  reg [1:0] s2_eew_reg;
  reg s2_masked_reg;
  reg s2_misalign_reg;
  reg [2:0] s2_low_bits_reg;
  reg [57:0] s2_vline_reg;
  reg [63:0] s2_map_reg;
  reg [POS_W-1:0] s2_pos_reg;
  reg [VL_W-1:0] s2_flat_end_reg;
  reg s2_segment_reg;
  reg [VL_W-1:0] s2_seg_reg;
  reg [2:0] s2_field_reg;

  wire [63:0] s2_map = s2_map_reg;
  wire s2_any = |s2_map;
  wire [5:0] s2_low = lowest_set(s2_map);
  wire [5:0] s2_high = highest_set(s2_map);
  wire [5:0] s2_low_elem = s2_low >> s2_eew_reg;
  wire [5:0] s2_high_elem = s2_high >> s2_eew_reg;
  wire [POS_W-1:0] s2_elem_pos = s2_pos_reg + {{POS_W - 6{1'b0}}, s2_low_elem} - {{POS_W - 7{1'b0}}, 7'd64};
  wire [6:0] s2_count = {1'b0, s2_high_elem} - {1'b0, s2_low_elem} + 7'd1;

  wire s3_accept;
  wire s2_flushed = flush_valid && age_younger(s2_age_reg, flush_age);
  wire s2_squash = STORE != 0 && s2_flushed;
  wire s2_dead = s2_dead_reg || s2_flushed || load_stop(s2_age_reg);
  wire s2_go = s2_valid_reg && s3_accept;
  wire s2_is_end = s2_end_reg || (!s2_any && s2_last_reg);
  wire s2_is_misalign = !s2_end_reg && s2_any && s2_misalign_reg;
  wire s2_emit = s2_is_end || s2_any;
  assign s2_accept = !s2_valid_reg || s2_go;
  assign s2_abort  = s2_go && s2_is_misalign && !s2_last_reg && s1_valid_reg && s1_age_reg == s2_age_reg;

  always @(posedge clk) begin
    if (rst) s2_valid_reg <= 1'b0;
    else if (s2_accept) s2_valid_reg <= s1_go;
    else if (s2_squash) s2_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (s1_go) begin
      s2_end_reg <= s1_end_mode;
      s2_dead_reg <= s1_squash;
      s2_last_reg <= s1_item_last;
      s2_first_reg <= s1_page_enter;
      s2_age_reg <= s1_age_reg;
      s2_tag_reg <= s1_tag_reg;
      s2_eew_reg <= s1_eew_reg;
      s2_masked_reg <= s1_masked_reg;
      s2_misalign_reg <= s1_misalign_reg;
      s2_low_bits_reg <= s1_low_bits_reg;
      s2_vline_reg <= s1_addr_reg[63:6];
      s2_map_reg <= byte_range(s1_ofs, s1_ofs_last) & (s1_masked_reg ? spread_mask(s1_window, s1_eew_reg) : {64{1'b1}});
      s2_pos_reg <= s1_pos_reg;
      s2_flat_end_reg <= s1_flat_end_reg;
      s2_segment_reg <= s1_nf_reg != 3'd0;
      s2_seg_reg <= s1_end_mode ? s1_evl_reg : s1_seg_reg;
      s2_field_reg <= s1_end_mode ? 3'd0 : s1_field_reg;
    end else if (s2_flushed || load_stop(s2_age_reg)) begin
      s2_dead_reg <= 1'b1;
    end
  end

  // stage 3: request candidate
  reg s3_valid_reg;
  reg s3_dead_reg;
  reg [AGE_W-1:0] s3_age_reg;
  reg [TAG_W-1:0] s3_tag_reg;
  reg [`DVL_REQ_W-1:0] s3_kind_reg;
  reg s3_last_reg;
  reg [63:0] s3_vaddr_reg;
  reg [5:0] s3_vend_ofs_reg;
  reg [VL_W-1:0] s3_elem_reg;
  reg s3_segment_reg;
  reg [VL_W-1:0] s3_seg_reg;
  reg [2:0] s3_field_reg;
  reg [MAP_W-1:0] s3_map_reg;
  reg [COUNT_W-1:0] s3_count_reg;
  reg s3_page_enter_reg;
  reg [1:0] s3_eew_reg;

  reg s3_masked_reg;

  // stage 4: request register. a masked line that is not the last waits here until the next item of its
  // op is known, so that a trailing end marker folds into it as its last flag
  reg s4_valid_reg;
  reg s4_dead_reg;
  reg s4_masked_reg;
  reg [AGE_W-1:0] s4_age_reg;
  reg [TAG_W-1:0] s4_tag_reg;
  reg [`DVL_REQ_W-1:0] s4_kind_reg;
  reg s4_last_reg;
  reg [63:0] s4_vaddr_reg;
  reg [5:0] s4_vend_ofs_reg;
  reg [VL_W-1:0] s4_elem_reg;
  reg s4_segment_reg;
  reg [VL_W-1:0] s4_seg_reg;
  reg [2:0] s4_field_reg;
  reg [MAP_W-1:0] s4_map_reg;
  reg [COUNT_W-1:0] s4_count_reg;
  reg s4_page_enter_reg;
  reg [1:0] s4_eew_reg;

  wire s3_flushed = flush_valid && age_younger(s3_age_reg, flush_age);
  wire s4_flushed = flush_valid && age_younger(s4_age_reg, flush_age);
  wire s3_squash = STORE != 0 && s3_flushed;
  wire s4_squash = STORE != 0 && s4_flushed;
  wire s3_dead = s3_dead_reg || s3_flushed || load_stop(s3_age_reg);
  wire s4_wait = s4_masked_reg && s4_kind_reg == `DVL_REQ_LINE && !s4_last_reg;
  wire s3_is_end = s3_kind_reg == `DVL_REQ_END;
  wire s3_fold = s3_valid_reg && s3_is_end && s4_valid_reg && s4_wait;
  wire s4_show = s4_valid_reg && (!s4_wait || (s3_valid_reg && !s3_is_end));
  wire s4_leave = s4_show && req_ready;
  wire s3_go = s3_valid_reg && !s3_fold && (!s4_valid_reg || s4_leave);
  assign s3_accept = !s3_valid_reg || s3_go || s3_fold;

  always @(posedge clk) begin
    if (rst) s3_valid_reg <= 1'b0;
    else if (s3_accept) s3_valid_reg <= s2_go && s2_emit && !s2_squash;
    else if (s3_squash) s3_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst) s4_valid_reg <= 1'b0;
    else if (s3_go) s4_valid_reg <= !s3_squash;
    else if (s4_leave || s4_squash) s4_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (s3_go) begin
      s4_dead_reg <= s3_dead;
      s4_masked_reg <= s3_masked_reg;
      s4_age_reg <= s3_age_reg;
      s4_tag_reg <= s3_tag_reg;
      s4_kind_reg <= s3_kind_reg;
      s4_last_reg <= s3_last_reg;
      s4_vaddr_reg <= s3_vaddr_reg;
      s4_vend_ofs_reg <= s3_vend_ofs_reg;
      s4_elem_reg <= s3_elem_reg;
      s4_segment_reg <= s3_segment_reg;
      s4_seg_reg <= s3_seg_reg;
      s4_field_reg <= s3_field_reg;
      s4_map_reg <= s3_map_reg;
      s4_count_reg <= s3_count_reg;
      s4_page_enter_reg <= s3_page_enter_reg;
      s4_eew_reg <= s3_eew_reg;
    end else begin
      if (s3_fold) s4_last_reg <= 1'b1;
      if (s4_flushed || load_stop(s4_age_reg)) s4_dead_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s2_go) begin
      s3_dead_reg <= s2_dead;
      s3_age_reg <= s2_age_reg;
      s3_tag_reg <= s2_tag_reg;
      s3_masked_reg <= s2_masked_reg;
      s3_eew_reg <= s2_eew_reg;
      s3_page_enter_reg <= s2_first_reg && !s2_is_end && !s2_is_misalign;
      s3_segment_reg <= s2_segment_reg;
      s3_seg_reg <= s2_seg_reg;
      s3_field_reg <= s2_field_reg;
      if (s2_is_end) begin
        s3_kind_reg <= `DVL_REQ_END;
        s3_last_reg <= 1'b1;
        s3_vaddr_reg <= {s2_vline_reg, 6'd0};
        s3_vend_ofs_reg <= 6'd0;
        s3_elem_reg <= s2_flat_end_reg;
        s3_map_reg <= {MAP_W{1'b0}};
        s3_count_reg <= {COUNT_W{1'b0}};
      end else if (s2_is_misalign) begin
        s3_kind_reg <= `DVL_REQ_MISALIGN;
        s3_last_reg <= 1'b1;
        s3_vaddr_reg <= {s2_vline_reg, s2_low[5:3], s2_low[2:0] | s2_low_bits_reg};
        s3_vend_ofs_reg <= {s2_low[5:3], s2_low[2:0] | s2_low_bits_reg};
        s3_elem_reg <= s2_elem_pos[VL_W-1:0];
        s3_map_reg <= {MAP_W{1'b0}};
        s3_count_reg <= {{COUNT_W - 1{1'b0}}, 1'b1};
      end else begin
        s3_kind_reg <= `DVL_REQ_LINE;
        s3_last_reg <= s2_last_reg;
        s3_vaddr_reg <= {s2_vline_reg, s2_low};
        s3_vend_ofs_reg <= s2_high;
        s3_elem_reg <= s2_elem_pos[VL_W-1:0];
        s3_map_reg <= s2_map;
        s3_count_reg <= s2_count;
      end
    end else if (s3_flushed || load_stop(s3_age_reg)) begin
      s3_dead_reg <= 1'b1;
    end
  end

  assign req_valid = s4_show;
  assign req_age = s4_age_reg;
  assign req_tag = s4_tag_reg;
  assign req_kind = s4_kind_reg;
  assign req_last = s4_last_reg;
  // stores drop squashed requests and prefetch nothing, so each side leaves out the other's fields
  assign req_dead = STORE == 0 && (s4_dead_reg || s4_flushed || load_stop(s4_age_reg));
  assign req_vaddr = s4_vaddr_reg;
  assign req_vend_ofs = s4_vend_ofs_reg;
  assign req_elem = s4_elem_reg;
  assign req_seg = s4_segment_reg ? s4_seg_reg : s4_elem_reg;
  assign req_field = s4_field_reg;
  assign req_ofs = s4_vaddr_reg[5:0];
  assign req_map = s4_map_reg;
  assign req_count = s4_count_reg;
  assign req_eew = s4_eew_reg;
  assign req_page_enter = STORE == 0 && s4_page_enter_reg;

  assign busy = s0_valid_reg || s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg
      || mrd_valid_reg
      || mout_reg != {MCNT_W{1'b0}} || mdrop_reg != {MCNT_W{1'b0}};

  wire unused_bits = &{1'b0, op_mode, s1_shift_full, s0_row_first, s0_row_last, s2_elem_pos[POS_W-1:VL_W], s1_field_next[3]};

endmodule
