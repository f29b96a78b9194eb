`include "dvl_defs.vh"

module dvl_trk_ni #(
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

    start_valid,
    start_trk,
    start_line,

    pl_map,
    pl_eew,
    pl_emap,

    busy,
    trk,

    ar_valid,
    ar_ready,
    ar_line,
    ar_ofs,
    ar_size,

    r_valid,
    r_data,
    r_err,

    wr_beat,
    wr_data,
    arrive_mask,
    arrive_err,
    finish,
    err_valid,
    err_ofs
);

  `include "dvl_params.vh"

  localparam LANE_W = (BEAT_BYTES > 1) ? AXI_SIZE : 1;
  localparam ENTRY_W = 7;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_ISSUE = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;

  input clk;
  input rst;

  input start_valid;
  input [TRK_W-1:0] start_trk;
  input [LINE_W-1:0] start_line;

  input [MAP_W-1:0] pl_map;
  input [1:0] pl_eew;
  input pl_emap;

  output busy;
  output [TRK_W-1:0] trk;

  output ar_valid;
  input ar_ready;
  output [LINE_W-1:0] ar_line;
  output [5:0] ar_ofs;
  output [2:0] ar_size;

  input r_valid;
  input [AXI_DATA_W-1:0] r_data;
  input r_err;

  output [BEAT_W-1:0] wr_beat;
  output [AXI_DATA_W-1:0] wr_data;
  output [BEATS-1:0] arrive_mask;
  output [BEATS-1:0] arrive_err;
  output finish;
  output err_valid;
  output [5:0] err_ofs;

  function automatic [MAP_W-1:0] first_one;
    input [MAP_W-1:0] vec;
    reg [MAP_W-1:0] below;
    integer step;
    begin
      below = vec << 1;
      for (step = 1; step < MAP_W; step = step * 2) begin
        below = below | (below << step);
      end
      first_one = vec & ~below;
    end
  endfunction

  function automatic [5:0] encode;
    input [MAP_W-1:0] onehot;
    integer i;
    begin
      encode = 6'd0;
      for (i = 0; i < MAP_W; i = i + 1) begin
        if (onehot[i]) begin
          encode = encode | i[5:0];
        end
      end
    end
  endfunction

  // elements still to read: element starts of a byte mask, or valid run entries
  function automatic [MAP_W-1:0] element_starts;
    input [MAP_W-1:0] map;
    input [1:0] eew;
    input emap;
    integer b;
    begin
      element_starts = {MAP_W{1'b0}};
      for (b = 0; b < MAP_W; b = b + 1) begin
        if (emap) begin
          if (b < RUN_MAX) element_starts[b] = map[b*ENTRY_W+6];
        end else begin
          element_starts[b] = map[b] && ((b & ((1 << eew) - 1)) == 0);
        end
      end
    end
  endfunction

  reg [2:0] state_reg;
  reg [TRK_W-1:0] trk_reg;
  reg [LINE_W-1:0] line_reg;
  reg [MAP_W-1:0] map_reg;
  reg [1:0] eew_reg;
  reg emap_reg;
  reg [MAP_W-1:0] pending_reg;
  reg prev_valid_reg;
  reg [BEAT_W-1:0] prev_beat_reg;
  reg [AXI_DATA_W-1:0] acc_reg;

  // current element
  wire [MAP_W-1:0] cur_onehot = first_one(pending_reg);
  wire [5:0] cur_index = encode(cur_onehot);
  wire [5:0] cur_ofs = emap_reg ? map_reg[cur_index[2:0]*ENTRY_W+:6] : cur_index;
  wire [BEAT_W-1:0] cur_beat;

  generate
    if (BEATS > 1) begin : g_beat
      assign cur_beat = cur_ofs[5:AXI_SIZE];
    end else begin : g_beat_one
      assign cur_beat = 1'b0;
    end
  endgenerate
  wire [MAP_W-1:0] pending_rest = pending_reg & ~cur_onehot;

  wire take = (state_reg == ST_WAIT) && r_valid;
  wire stop = take && (r_err || (pending_rest == {MAP_W{1'b0}}));

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:  if (start_valid) state_reg <= ST_LOAD;
        ST_LOAD:  state_reg <= ST_ISSUE;
        ST_ISSUE: if (ar_ready) state_reg <= ST_WAIT;
        ST_WAIT:  if (take) state_reg <= stop ? ST_IDLE : ST_ISSUE;
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start_valid && state_reg == ST_IDLE) begin
      trk_reg  <= start_trk;
      line_reg <= start_line;
    end
    if (state_reg == ST_LOAD) begin
      map_reg <= pl_map;
      eew_reg <= pl_eew;
      emap_reg <= pl_emap;
      pending_reg <= element_starts(pl_map, pl_eew, pl_emap);
      prev_valid_reg <= 1'b0;
    end
    if (take) begin
      pending_reg <= pending_rest;
      prev_valid_reg <= 1'b1;
      prev_beat_reg <= cur_beat;
      acc_reg <= wr_data;
    end
  end

  assign busy = (state_reg != ST_IDLE);
  assign trk = trk_reg;

  assign ar_valid = (state_reg == ST_ISSUE);
  assign ar_line = line_reg;
  assign ar_ofs = cur_ofs;
  assign ar_size = {1'b0, eew_reg};

  // element bytes of the response merged over the beat built so far
  wire [31:0] lane_lo = {{(32 - LANE_W) {1'b0}}, cur_ofs[LANE_W-1:0]};
  wire [31:0] lane_hi = lane_lo + (32'd1 << eew_reg);
  reg [AXI_DATA_W-1:0] merged;
  integer k;

  always @* begin
    for (k = 0; k < BEAT_BYTES; k = k + 1) begin
      if ((k >= lane_lo) && (k < lane_hi)) begin
        merged[k*8+:8] = r_data[k*8+:8];
      end else begin
        merged[k*8+:8] = acc_reg[k*8+:8];
      end
    end
  end

  // A beat is complete once a later beat is read, and every beat once the slot
  // stops. An error covers its own beat and every later one.
  wire [BEATS-1:0] prev_onehot = {{(BEATS - 1) {1'b0}}, 1'b1} << prev_beat_reg;
  wire [BEATS-1:0] cur_onehot_beat = {{(BEATS - 1) {1'b0}}, 1'b1} << cur_beat;
  wire [BEATS-1:0] from_cur = ~(cur_onehot_beat - 1'b1);

  assign wr_beat = cur_beat;
  assign wr_data = merged;
  assign arrive_mask = stop ? {BEATS{1'b1}} : (prev_valid_reg && prev_beat_reg != cur_beat) ? prev_onehot : {BEATS{1'b0}};
  assign arrive_err = r_err ? from_cur : {BEATS{1'b0}};
  assign finish = stop;
  assign err_valid = take && r_err;
  assign err_ofs = cur_ofs;

endmodule
