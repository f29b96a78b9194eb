`include "dvl_defs.vh"

module dvl_trk_head #(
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

    tail_ptr,
    slot_filled,
    slot_fill,
    slot_buf,
    slot_cause,
    slot_beats,
    buf_arrived,
    buf_err,

    pl_rd_en,
    pl_rd_addr,
    pl_rd_data,
    data_rd_en,
    data_rd_addr,
    data_rd_data,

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
    wb_pl_ofs,
    wb_pl_map,
    wb_pl_count,
    wb_pl_vline,
    wb_pl_seg,
    wb_pl_field,

    issue_ptr,
    consume_valid,
    consume_live,
    consume_buf
);

  `include "dvl_params.vh"

  localparam PTR_W = SLOT_W + 1;
  localparam PL_W = VL_W + 3 + 1 + `DVL_REQ_W + VL_W + 6 + MAP_W + COUNT_W + 58;
  localparam DADDR_W = (BEATS > 1) ? SLOT_W + BEAT_W : SLOT_W;
  localparam SIDE_W = `DVL_FILL_W + `DVL_CAUSE_W + BEAT_W + 2 + SLOT_W;
  localparam OUT_W = SIDE_W + PL_W + AXI_DATA_W;

  input clk;
  input rst;

  input [PTR_W-1:0] tail_ptr;
  input [NRP-1:0] slot_filled;
  input [NRP*`DVL_FILL_W-1:0] slot_fill;
  input [NRP*SLOT_W-1:0] slot_buf;
  input [NRP*`DVL_CAUSE_W-1:0] slot_cause;
  input [NRP*BEATS-1:0] slot_beats;
  input [NRP*BEATS-1:0] buf_arrived;
  input [NRP*BEATS-1:0] buf_err;

  output pl_rd_en;
  output [SLOT_W-1:0] pl_rd_addr;
  input [PL_W-1:0] pl_rd_data;
  output data_rd_en;
  output [DADDR_W-1:0] data_rd_addr;
  input [AXI_DATA_W-1:0] data_rd_data;

  output wb_valid;
  input wb_ready;
  output [`DVL_FILL_W-1:0] wb_fill;
  output wb_err;
  output [`DVL_CAUSE_W-1:0] wb_cause;
  output [BEAT_W-1:0] wb_beat;
  output wb_beat_last;
  output [AXI_DATA_W-1:0] wb_data;
  output wb_pl_last;
  output [`DVL_REQ_W-1:0] wb_pl_kind;
  output [VL_W-1:0] wb_pl_elem;
  output [5:0] wb_pl_ofs;
  output [MAP_W-1:0] wb_pl_map;
  output [COUNT_W-1:0] wb_pl_count;
  output [63:6] wb_pl_vline;
  output [VL_W-1:0] wb_pl_seg;
  output [2:0] wb_pl_field;

  output [PTR_W-1:0] issue_ptr;
  output consume_valid;
  output consume_live;
  output [SLOT_W-1:0] consume_buf;

  function automatic [BEATS-1:0] first_beat;
    input [BEATS-1:0] vec;
    reg [BEATS-1:0] below;
    integer i;
    begin
      below = {BEATS{1'b0}};
      for (i = 1; i < BEATS; i = i + 1) begin
        below[i] = below[i-1] | vec[i-1];
      end
      first_beat = vec & ~below;
    end
  endfunction

  function automatic [BEAT_W-1:0] encode_beat;
    input [BEATS-1:0] onehot;
    integer i;
    begin
      encode_beat = {BEAT_W{1'b0}};
      for (i = 0; i < BEATS; i = i + 1) begin
        if (onehot[i]) begin
          encode_beat = encode_beat | i[BEAT_W-1:0];
        end
      end
    end
  endfunction

  // buffer word of a beat, without a beat bit for one-beat lines
  function automatic [DADDR_W-1:0] beat_addr;
    input [SLOT_W-1:0] buffer;
    input [BEAT_W-1:0] beat;
    reg [SLOT_W+BEAT_W-1:0] full;
    begin
      full = {buffer, beat};
      if (BEATS == 1) begin
        full = full >> BEAT_W;
      end
      beat_addr = full[DADDR_W-1:0];
    end
  endfunction

  // h0: the slot at the issue pointer, its state looked up one cycle ahead.
  // The cur registers lag the slot arrays by a cycle. The tail compare keeps a
  // slot index that has wrapped from showing the fill of its old occupant.
  reg  [       PTR_W-1:0] issue_ptr_reg;
  reg  [       PTR_W-1:0] issue_ptr_next;
  reg  [       BEATS-1:0] done_reg;
  reg  [       BEATS-1:0] done_next;
  reg                     cur_filled_reg;
  reg  [ `DVL_FILL_W-1:0] cur_fill_reg;
  reg  [      SLOT_W-1:0] cur_buf_reg;
  reg  [`DVL_CAUSE_W-1:0] cur_cause_reg;
  reg  [       BEATS-1:0] cur_beats_reg;

  // h1: ram outputs and the item they belong to
  reg                     h1_valid_reg;
  reg  [ `DVL_FILL_W-1:0] h1_fill_reg;
  reg  [`DVL_CAUSE_W-1:0] h1_cause_reg;
  reg  [      BEAT_W-1:0] h1_beat_reg;
  reg                     h1_last_reg;
  reg                     h1_err_reg;
  reg  [      SLOT_W-1:0] h1_buf_reg;

  wire                    out_ready;

  wire [      SLOT_W-1:0] index0 = issue_ptr_reg[SLOT_W-1:0];
  wire [      SLOT_W-1:0] index1 = index0 + 1'b1;

  wire                    cur_live = (cur_fill_reg == `DVL_FILL_LIVE);
  wire [       BEATS-1:0] remaining = cur_beats_reg & ~done_reg;
  wire [       BEATS-1:0] beat_onehot = first_beat(remaining);
  wire [      BEAT_W-1:0] beat_sel = encode_beat(beat_onehot);
  wire                    item_last = !cur_live || ((remaining & ~beat_onehot) == {BEATS{1'b0}});
  wire [     DADDR_W-1:0] sel_addr = beat_addr(cur_buf_reg, beat_sel);
  wire                    sel_arrived = buf_arrived[sel_addr];
  wire                    sel_err = buf_err[sel_addr];

  wire                    slot_ready = (issue_ptr_reg != tail_ptr) && cur_filled_reg;
  wire                    h1_free = !h1_valid_reg || out_ready;
  wire                    issue = slot_ready && (!cur_live || sel_arrived) && h1_free;
  wire                    issue_last = issue && item_last;

  always @* begin
    issue_ptr_next = issue_ptr_reg;
    done_next = done_reg;
    if (issue_last) begin
      issue_ptr_next = issue_ptr_reg + 1'b1;
      done_next = {BEATS{1'b0}};
    end else if (issue) begin
      done_next = done_reg | beat_onehot;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      issue_ptr_reg  <= {PTR_W{1'b0}};
      done_reg       <= {BEATS{1'b0}};
      cur_filled_reg <= 1'b0;
      h1_valid_reg   <= 1'b0;
    end else begin
      issue_ptr_reg  <= issue_ptr_next;
      done_reg       <= done_next;
      cur_filled_reg <= issue_last ? slot_filled[index1] : slot_filled[index0];
      h1_valid_reg   <= issue || (h1_valid_reg && !out_ready);
    end
  end

  always @(posedge clk) begin
    if (issue_last) begin
      cur_fill_reg  <= slot_fill[index1*`DVL_FILL_W+:`DVL_FILL_W];
      cur_buf_reg   <= slot_buf[index1*SLOT_W+:SLOT_W];
      cur_cause_reg <= slot_cause[index1*`DVL_CAUSE_W+:`DVL_CAUSE_W];
      cur_beats_reg <= slot_beats[index1*BEATS+:BEATS];
    end else begin
      cur_fill_reg  <= slot_fill[index0*`DVL_FILL_W+:`DVL_FILL_W];
      cur_buf_reg   <= slot_buf[index0*SLOT_W+:SLOT_W];
      cur_cause_reg <= slot_cause[index0*`DVL_CAUSE_W+:`DVL_CAUSE_W];
      cur_beats_reg <= slot_beats[index0*BEATS+:BEATS];
    end
    if (issue) begin
      h1_fill_reg  <= cur_fill_reg;
      h1_cause_reg <= cur_cause_reg;
      h1_beat_reg  <= cur_live ? beat_sel : {BEAT_W{1'b0}};
      h1_last_reg  <= item_last;
      h1_err_reg   <= cur_live && sel_err;
      h1_buf_reg   <= cur_buf_reg;
    end
  end

  assign pl_rd_en     = issue;
  assign pl_rd_addr   = index0;
  assign data_rd_en   = issue;
  assign data_rd_addr = sel_addr;
  assign issue_ptr    = issue_ptr_reg;

  // output skid, so wb_ready reaches only flops
  wire [ OUT_W-1:0] out_data;
  wire [SIDE_W-1:0] out_side = out_data[OUT_W-1:PL_W+AXI_DATA_W];
  wire [  PL_W-1:0] out_pl = out_data[PL_W+AXI_DATA_W-1:AXI_DATA_W];

  dvl_skid #(
      .WIDTH(OUT_W)
  ) u_wb_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(h1_valid_reg),
      .s_ready(out_ready),
      .s_data({
        h1_fill_reg,
        h1_cause_reg,
        h1_beat_reg,
        h1_last_reg,
        h1_err_reg,
        h1_buf_reg,
        pl_rd_data,
        data_rd_data
      }),
      .m_valid(wb_valid),
      .m_ready(wb_ready),
      .m_data(out_data)
  );

  assign {wb_fill, wb_cause, wb_beat, wb_beat_last, wb_err, consume_buf} = out_side;
  assign {
      wb_pl_seg,
      wb_pl_field,
      wb_pl_last,
      wb_pl_kind,
      wb_pl_elem,
      wb_pl_ofs,
      wb_pl_map,
      wb_pl_count,
      wb_pl_vline
  } = out_pl;
  assign wb_data = out_data[AXI_DATA_W-1:0];

  assign consume_valid = wb_valid && wb_ready && wb_beat_last;
  assign consume_live = (wb_fill == `DVL_FILL_LIVE);

endmodule
