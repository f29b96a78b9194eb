`include "dvl_defs.vh"

module dvl_stb_line #(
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

    sth_valid,
    sth_age,
    sth_committed,
    sth_nf,

    gat_move,
    gat_merge,
    gat_squash,
    gat_age,
    gat_fill,
    gat_cause,
    gat_line,
    gat_ni,
    gat_last,
    gat_emap,
    gat_seg,
    gat_elem,
    gat_vaddr,
    gat_ent,
    gat_ent_valid,
    gat_ent_ofs,
    gat_eew,
    gat_data,
    seg_segment,
    seg_field,

    move_two,
    move_map,
    join_all,
    merge_strb,
    merge_hi,
    lb_next_known,

    txn_valid,
    cpl_valid,
    cpl_set,

    st_aw_valid,
    st_aw_ready,
    st_aw_addr,
    st_aw_two,
    st_aw_single,
    st_aw_size,
    st_w_valid,
    st_w_ready,
    st_w_data,
    st_w_strb,

    aw_take,
    w_take,
    lb_squash,
    lb_done_live,
    lb_close,

    lb_valid,
    lb_live,
    lb_age,
    lb_fill,
    lb_cause,
    lb_line,
    lb_ni,
    lb_last,
    lb_seg,
    lb_segment,
    lb_elem,
    lb_vaddr,
    lb_two,
    lb_aw_done,
    lb_map,
    lb_map_hi,
    lb_cur_segment,
    lb_cur_elem,
    cur_vaddr,
    cur_final
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam BEAT_LOG = $clog2(BEAT_BYTES);
  localparam [2:0] SIZE_PORT = AXI_SIZE[2:0];
  localparam TBEAT_W = $clog2(2 * BEATS);
  localparam [TBEAT_W-1:0] LAST_TWO = {TBEAT_W{1'b1}};
  localparam [TBEAT_W-1:0] LAST_ONE = BEATS[TBEAT_W-1:0] - 1'b1;

  input clk;
  input rst;

  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;

  input sth_valid;
  input [AGE_W-1:0] sth_age;
  input sth_committed;
  input [2:0] sth_nf;

  // run leaving the gather slot
  input gat_move;
  input gat_merge;
  input gat_squash;
  input [AGE_W-1:0] gat_age;
  input [`DVL_FILL_W-1:0] gat_fill;
  input [`DVL_CAUSE_W-1:0] gat_cause;
  input [LINE_W-1:0] gat_line;
  input gat_ni;
  input gat_last;
  input gat_emap;
  input gat_seg;
  input [VL_W-1:0] gat_elem;
  input [63:0] gat_vaddr;
  input [2:0] gat_ent;
  input [RUN_MAX-1:0] gat_ent_valid;
  input [RUN_MAX*6-1:0] gat_ent_ofs;
  input [1:0] gat_eew;
  input [511:0] gat_data;
  input [VL_W-1:0] seg_segment;
  input [2:0] seg_field;

  // join decision
  input move_two;
  input [63:0] move_map;
  input join_all;
  input [63:0] merge_strb;
  input merge_hi;
  input lb_next_known;

  input txn_valid;
  input cpl_valid;
  input cpl_set;

  output st_aw_valid;
  input st_aw_ready;
  output [PA_W-1:0] st_aw_addr;
  output st_aw_two;
  output st_aw_single;
  output [2:0] st_aw_size;
  output st_w_valid;
  input st_w_ready;
  output [AXI_DATA_W-1:0] st_w_data;
  output [AXI_DATA_W / 8-1:0] st_w_strb;

  output aw_take;
  output w_take;
  output lb_squash;
  output lb_done_live;
  output lb_close;

  // transaction held for the write and its completion
  output lb_valid;
  output lb_live;
  output [AGE_W-1:0] lb_age;
  output [`DVL_FILL_W-1:0] lb_fill;
  output [`DVL_CAUSE_W-1:0] lb_cause;
  output [LINE_W-1:0] lb_line;
  output lb_ni;
  output lb_last;
  output lb_seg;
  output [VL_W-1:0] lb_segment;
  output [VL_W-1:0] lb_elem;
  output [63:0] lb_vaddr;
  output lb_two;
  output lb_aw_done;
  output [MAP_W-1:0] lb_map;
  output [63:0] lb_map_hi;
  output [VL_W-1:0] lb_cur_segment;
  output [VL_W-1:0] lb_cur_elem;
  output [63:0] cur_vaddr;
  output cur_final;

  integer i;

  // line buffer, one transaction of one or two lines being formed or written
  reg lb_valid_reg;
  reg lb_two_reg;
  reg [AGE_W-1:0] lb_age_reg;
  reg [`DVL_FILL_W-1:0] lb_fill_reg;
  reg [`DVL_CAUSE_W-1:0] lb_cause_reg;
  reg [LINE_W-1:0] lb_line_reg;
  reg lb_ni_reg;
  reg lb_last_reg;
  reg lb_emap_reg;
  reg lb_seg_reg;
  reg [VL_W-1:0] lb_segment_reg;
  reg [VL_W-1:0] lb_elem_reg;
  reg [MAP_W-1:0] lb_map_reg;
  reg [63:0] lb_map_hi_reg;
  reg [63:0] lb_vaddr_reg;
  reg [RUN_MAX-1:0] lb_ent_valid_reg;
  reg [RUN_MAX*6-1:0] lb_ent_ofs_reg;
  reg [1:0] lb_eew_reg;
  reg [1023:0] lb_data_reg;
  reg lb_aw_done_reg;
  reg [TBEAT_W-1:0] lb_beat_reg;

  // element cursor for non-idempotent lines
  reg [5:0] lb_cur_reg;
  reg [2:0] lb_ent_reg;
  reg [VL_W-1:0] lb_cur_elem_reg;
  reg [VL_W-1:0] lb_cur_segment_reg;
  reg [2:0] lb_cur_field_reg;

  assign lb_live = lb_valid_reg && lb_fill_reg == `DVL_FILL_LIVE;

  // element bytes at the cursor
  reg [7:0] eew_ones;

  always @* begin
    case (lb_eew_reg)
      2'd0: eew_ones = 8'h01;
      2'd1: eew_ones = 8'h03;
      2'd2: eew_ones = 8'h0f;
      default: eew_ones = 8'hff;
    endcase
  end

  wire [3:0] ent_next = {1'b0, lb_ent_reg} + 4'd1;
  wire [RUN_MAX-1:0] ent_after = {RUN_MAX{1'b1}} << ent_next;
  wire [5:0] ent_next_ofs = lb_ent_ofs_reg[ent_next[2:0]*6+:6];
  wire [6:0] cur_end = {1'b0, lb_cur_reg} + ({6'd0, 1'b1} << lb_eew_reg);
  wire [63:0] cur_mask = {56'd0, eew_ones} << lb_cur_reg;
  wire [63:0] after_mask = {64{1'b1}} << cur_end;
  wire cur_active = lb_emap_reg ? lb_ent_valid_reg[lb_ent_reg] : lb_map_reg[lb_cur_reg];
  wire cur_field_wrap = lb_cur_field_reg == sth_nf;
  wire [TBEAT_W-1:0] cur_beat;

  assign cur_final = lb_emap_reg ? (lb_ent_valid_reg & ent_after) == {RUN_MAX{1'b0}}
      : (lb_map_reg & after_mask) == 64'd0;
  assign cur_vaddr = {lb_vaddr_reg[63:6], lb_cur_reg};

  generate
    if (BEATS > 1) begin : g_beats
      assign cur_beat = {1'b0, lb_cur_reg[5:BEAT_LOG]};
    end else begin : g_one_beat
      assign cur_beat = 1'b0;
    end
  endgenerate

  // commit gate, the line's op must be the committed head
  wire head_ok = sth_valid && sth_committed && sth_age == lb_age_reg && !cpl_valid;

  wire lb_skip = lb_live && lb_ni_reg && !lb_aw_done_reg && !cur_active;

  assign st_aw_valid = lb_live && !lb_aw_done_reg && !txn_valid && head_ok && lb_next_known
      && (!lb_ni_reg || cur_active);
  assign st_aw_addr = {lb_line_reg, lb_ni_reg ? lb_cur_reg : 6'd0};
  assign st_aw_two = lb_two_reg;
  assign st_aw_single = lb_ni_reg;
  assign st_aw_size = lb_ni_reg ? {1'b0, lb_eew_reg} : SIZE_PORT;

  assign aw_take = st_aw_valid && st_aw_ready;

  wire [MAP_W-1:0] w_map = lb_ni_reg ? lb_map_reg & cur_mask : lb_map_reg;
  wire [127:0] w_strb = {lb_map_hi_reg, w_map[63:0]};
  wire w_end = lb_ni_reg || lb_beat_reg == (lb_two_reg ? LAST_TWO : LAST_ONE);

  assign st_w_valid = lb_live && lb_aw_done_reg;
  assign st_w_data = lb_data_reg[lb_beat_reg*AXI_DATA_W+:AXI_DATA_W];
  assign st_w_strb = w_strb[lb_beat_reg*BEAT_BYTES+:BEAT_BYTES];

  assign w_take = st_w_valid && st_w_ready;
  wire lb_step = (w_take && w_end && lb_ni_reg) || lb_skip;
  assign lb_done_live = (w_take && w_end && !lb_ni_reg) || (lb_step && cur_final);

  // end and fault lines close once every earlier write has its response
  assign lb_close = lb_valid_reg && !lb_live && !txn_valid && head_ok;

  // squash by flush, an uncommitted op never has a transaction
  assign lb_squash = s_flush_valid && lb_valid_reg && age_younger(lb_age_reg, s_flush_age);

  assign lb_valid = lb_valid_reg;
  assign lb_age = lb_age_reg;
  assign lb_fill = lb_fill_reg;
  assign lb_cause = lb_cause_reg;
  assign lb_line = lb_line_reg;
  assign lb_ni = lb_ni_reg;
  assign lb_last = lb_last_reg;
  assign lb_seg = lb_seg_reg;
  assign lb_segment = lb_segment_reg;
  assign lb_elem = lb_elem_reg;
  assign lb_vaddr = lb_vaddr_reg;
  assign lb_two = lb_two_reg;
  assign lb_aw_done = lb_aw_done_reg;
  assign lb_map = lb_map_reg;
  assign lb_map_hi = lb_map_hi_reg;
  assign lb_cur_segment = lb_cur_segment_reg;
  assign lb_cur_elem = lb_cur_elem_reg;

  // control state
  always @(posedge clk) begin
    if (rst) begin
      lb_valid_reg <= 1'b0;
      lb_aw_done_reg <= 1'b0;
      lb_beat_reg <= {TBEAT_W{1'b0}};
    end else begin
      if (gat_move && !gat_squash && !cpl_set) begin
        lb_valid_reg <= 1'b1;
        lb_aw_done_reg <= 1'b0;
        lb_beat_reg <= {TBEAT_W{1'b0}};
      end else if (lb_squash || cpl_set || lb_done_live || lb_close) begin
        lb_valid_reg <= 1'b0;
        lb_aw_done_reg <= 1'b0;
        lb_beat_reg <= {TBEAT_W{1'b0}};
      end else begin
        if (aw_take) begin
          lb_aw_done_reg <= 1'b1;
          lb_beat_reg <= lb_ni_reg ? cur_beat : {TBEAT_W{1'b0}};
        end
        if (w_take) begin
          if (w_end) lb_aw_done_reg <= 1'b0;
          else lb_beat_reg <= lb_beat_reg + 1'b1;
        end
      end
    end
  end

  // payload registers
  always @(posedge clk) begin
    if (gat_move) begin
      lb_age_reg <= gat_age;
      lb_fill_reg <= gat_fill;
      lb_cause_reg <= gat_cause;
      lb_line_reg <= gat_line;
      lb_ni_reg <= gat_ni;
      lb_last_reg <= gat_last;
      lb_emap_reg <= gat_emap;
      lb_seg_reg <= gat_seg;
      lb_segment_reg <= seg_segment;
      lb_cur_segment_reg <= seg_segment;
      lb_cur_field_reg <= seg_field;
      lb_elem_reg <= gat_elem;
      lb_two_reg <= move_two;
      lb_map_reg <= move_map;
      lb_map_hi_reg <= 64'd0;
      lb_vaddr_reg <= gat_vaddr;
      lb_ent_valid_reg <= gat_ent_valid;
      lb_ent_ofs_reg <= gat_ent_ofs;
      lb_eew_reg <= gat_eew;
      lb_data_reg[511:0] <= gat_data;
      lb_cur_reg <= gat_vaddr[5:0];
      lb_ent_reg <= gat_ent;
      lb_cur_elem_reg <= gat_elem;
    end else begin
      if (gat_merge) begin
        if (join_all) lb_last_reg <= gat_last;
        if (merge_hi) lb_map_hi_reg <= lb_map_hi_reg | merge_strb;
        else lb_map_reg <= lb_map_reg | merge_strb;
        for (i = 0; i < 64; i = i + 1) begin
          if (merge_strb[i] && !merge_hi) lb_data_reg[i*8+:8] <= gat_data[i*8+:8];
          if (merge_strb[i] && merge_hi) lb_data_reg[512+i*8+:8] <= gat_data[i*8+:8];
        end
      end
      if (lb_step) begin
        lb_cur_reg <= lb_emap_reg ? ent_next_ofs : cur_end[5:0];
        lb_ent_reg <= ent_next[2:0];
        lb_cur_elem_reg <= lb_cur_elem_reg + {{VL_W - 1{1'b0}}, 1'b1};
        lb_cur_field_reg <= cur_field_wrap ? 3'd0 : lb_cur_field_reg + 3'd1;
        if (cur_field_wrap) lb_cur_segment_reg <= lb_cur_segment_reg + {{VL_W - 1{1'b0}}, 1'b1};
      end
    end
  end

endmodule
