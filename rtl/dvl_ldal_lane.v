`include "dvl_defs.vh"

module dvl_ldal_lane #(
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

    i_load,
    i_free,
    load_idx,
    load_vd,
    load_data,
    load_final,
    load_ma,
    load_ta,
    load_lo,
    load_hi,
    load_dlo,
    load_dhi,
    load_split,
    load_rot_data,
    load_rot_map,

    squashed,
    wbq_rd_reg,
    rd_pending,

    m_lwr_valid,
    m_lwr_ready,
    m_lwr_preg,
    m_lwr_row,
    m_lwr_data,
    m_lwr_be,

    lane_idle
);

  `include "dvl_params.vh"

  localparam NL_LOG = $clog2(NLANES);
  localparam POS_W = $clog2(VLEN) + 1;
  localparam WD_W = POS_W - 3;
  localparam WPR_LOG = $clog2(VLEN / 64);
  localparam LANE_TOP = NLANES - 1;
  localparam ROW_TOP = ROWS - 1;
  localparam [WD_W-1:0] LANE_MASK = LANE_TOP[WD_W-1:0];
  localparam [WD_W-1:0] ROW_MASK = ROW_TOP[WD_W-1:0];
  localparam [WD_W:0] WIN_WORDS = NLANES[WD_W:0];

  input clk;
  input rst;

  // item from the head
  input i_load;
  output i_free;
  input [WBQ_W-1:0] load_idx;
  input [PREG_W-1:0] load_vd;
  input load_data;
  input load_final;
  input load_ma;
  input load_ta;
  input [POS_W-1:0] load_lo;
  input [POS_W-1:0] load_hi;
  input [POS_W-1:0] load_dlo;
  input [POS_W-1:0] load_dhi;
  input [POS_W-1:0] load_split;
  input [511:0] load_rot_data;
  input [63:0] load_rot_map;

  // descriptor queue
  input [WBQ_DEPTH-1:0] squashed;
  input [WBQ_W-1:0] wbq_rd_reg;
  output rd_pending;

  // lane writes
  output [NLANES-1:0] m_lwr_valid;
  input m_lwr_ready;
  output [NLANES * PREG_W-1:0] m_lwr_preg;
  output [NLANES * ROW_W-1:0] m_lwr_row;
  output [64 * NLANES-1:0] m_lwr_data;
  output [8 * NLANES-1:0] m_lwr_be;

  // write path state
  output lane_idle;

  // word n of the rotated source and its map byte
  function automatic [63:0] source_word;
    input [511:0] all;
    input [2:0] index;
    begin
      source_word = all[64*index+:64];
    end
  endfunction

  function automatic [7:0] source_byte;
    input [63:0] all;
    input [2:0] index;
    begin
      source_byte = all[8*index+:8];
    end
  endfunction

  // stage 2 item register
  reg i_valid_reg;
  reg [WBQ_W-1:0] i_idx_reg;
  reg [PREG_W-1:0] i_vd_reg;
  reg i_data_reg;
  reg i_final_reg;
  reg i_first_reg;
  reg i_ma_reg;
  reg i_ta_reg;
  reg [POS_W-1:0] i_lo_reg;
  reg [POS_W-1:0] i_hi_reg;
  reg [POS_W-1:0] i_dlo_reg;
  reg [POS_W-1:0] i_dhi_reg;
  reg [POS_W-1:0] i_split_reg;
  reg [WD_W-1:0] i_wcur_reg;
  reg [511:0] i_rot_data_reg;
  reg [63:0] i_rot_map_reg;

  // partial lane word carried to the next item of the op
  reg carry_valid_reg;
  reg [WBQ_W-1:0] carry_idx_reg;
  reg [PREG_W-1:0] carry_vd_reg;
  reg [WD_W-1:0] carry_word_reg;
  reg [7:0] carry_be_reg;
  reg [63:0] carry_data_reg;

  // lane write registers
  reg [NLANES-1:0] lwr_valid_reg;
  reg [WBQ_W-1:0] lwr_idx_reg;
  reg [NLANES*PREG_W-1:0] lwr_preg_reg;
  reg [NLANES*ROW_W-1:0] lwr_row_reg;
  reg [64*NLANES-1:0] lwr_data_reg;
  reg [8*NLANES-1:0] lwr_be_reg;

  wire lwr_busy = |lwr_valid_reg;
  wire lwr_free = !lwr_busy || m_lwr_ready;
  wire i_kill = i_valid_reg && squashed[i_idx_reg];
  wire carry_alone = carry_valid_reg && i_first_reg && carry_word_reg != i_wcur_reg;
  wire s2_fire = i_valid_reg && !i_kill && lwr_free;
  wire s2_alone = s2_fire && carry_alone;
  wire s2_window = s2_fire && !carry_alone;
  wire [WD_W-1:0] hi_word = i_hi_reg[POS_W-1:3];
  wire round_up = i_final_reg && i_hi_reg[2:0] != 3'd0;
  wire [WD_W-1:0] i_wlim = hi_word + {{WD_W - 1{1'b0}}, round_up};
  wire [WD_W:0] window_end = {1'b0, i_wcur_reg} + WIN_WORDS;
  wire last_window = window_end >= {1'b0, i_wlim};
  wire i_done = i_kill || (s2_window && last_window);

  assign i_free = !i_valid_reg || i_done;

  // window words, lane l takes the word of the window that maps to it
  wire [WD_W-1:0] start_lane = i_wcur_reg & LANE_MASK;
  wire [WD_W-1:0] row_word = i_wcur_reg & ~LANE_MASK;
  wire [WD_W-1:0] next_row_word = row_word + WIN_WORDS[WD_W-1:0];

  wire [8*NLANES-1:0] lane_be;
  wire [64*NLANES-1:0] lane_data;
  wire [NLANES-1:0] lane_write;
  wire [NLANES-1:0] lane_carry;
  wire [NLANES*PREG_W-1:0] lane_preg;
  wire [NLANES*ROW_W-1:0] lane_row;

  genvar l;
  generate
    for (l = 0; l < NLANES; l = l + 1) begin : g_lane
      localparam [WD_W-1:0] LANE = l;
      wire [WD_W-1:0] word = (LANE < start_lane) ? next_row_word | LANE : row_word | LANE;
      wire [63:0] src_data = source_word(i_rot_data_reg, word[2:0]);
      wire [7:0] src_map = source_byte(i_rot_map_reg, word[2:0]);
      wire [7:0] word_be;
      wire [63:0] word_data;

      dvl_ldal_word #(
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
      ) u_word (
          .word(word),
          .region_lo(i_lo_reg),
          .region_hi(i_hi_reg),
          .data_lo(i_dlo_reg),
          .data_hi(i_dhi_reg),
          .split(i_split_reg),
          .has_data(i_data_reg),
          .fill_below(i_ma_reg),
          .fill_above(i_ta_reg),
          .src_data(src_data),
          .src_map(src_map),
          .be(word_be),
          .data(word_data)
      );

      // merge the carried word into its lane
      wire merge = carry_valid_reg && carry_word_reg == word;
      wire [7:0] be_merged = word_be | (merge ? carry_be_reg : 8'h00);
      reg [63:0] data_merged;
      integer lane_byte;

      always @* begin
        for (lane_byte = 0; lane_byte < 8; lane_byte = lane_byte + 1) begin
          data_merged[8*lane_byte+:8] = (merge && carry_be_reg[lane_byte])
              ? carry_data_reg[8*lane_byte+:8] : word_data[8*lane_byte+:8];
        end
      end

      wire carry_lane = (carry_word_reg & LANE_MASK) == LANE;
      wire [WD_W-1:0] out_word = carry_alone ? carry_word_reg : word;
      wire [WD_W-1:0] reg_offset = out_word >> WPR_LOG;
      wire [WD_W-1:0] row_full = (out_word >> NL_LOG) & ROW_MASK;
      wire [PREG_W-1:0] out_vd = carry_alone ? carry_vd_reg : i_vd_reg;

      wire unused_lane = &{1'b0, reg_offset[WD_W-1:3], row_full[WD_W-1:ROW_W]};

      assign lane_write[l] = carry_alone ? carry_lane : (word < i_wlim && be_merged != 8'h00);
      assign lane_carry[l] = merge;
      assign lane_be[8*l+:8] = carry_alone ? carry_be_reg : be_merged;
      assign lane_data[64*l+:64] = carry_alone ? carry_data_reg : data_merged;
      assign lane_preg[PREG_W*l+:PREG_W] = out_vd + {{PREG_W - 3{1'b0}}, reg_offset[2:0]};
      assign lane_row[ROW_W*l+:ROW_W] = row_full[ROW_W-1:0];
    end
  endgenerate

  // the word at the region end becomes the next carry
  wire [WD_W-1:0] end_word = i_hi_reg[POS_W-1:3];
  wire [63:0] end_src_data = source_word(i_rot_data_reg, end_word[2:0]);
  wire [7:0] end_src_map = source_byte(i_rot_map_reg, end_word[2:0]);
  wire [7:0] end_be;
  wire [63:0] end_data;

  dvl_ldal_word #(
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
  ) u_end_word (
      .word(end_word),
      .region_lo(i_lo_reg),
      .region_hi(i_hi_reg),
      .data_lo(i_dlo_reg),
      .data_hi(i_dhi_reg),
      .split(i_split_reg),
      .has_data(i_data_reg),
      .fill_below(i_ma_reg),
      .fill_above(i_ta_reg),
      .src_data(end_src_data),
      .src_map(end_src_map),
      .be(end_be),
      .data(end_data)
  );

  wire end_merge = carry_valid_reg && carry_word_reg == end_word;
  wire [7:0] end_be_merged = end_be | (end_merge ? carry_be_reg : 8'h00);
  wire keep_carry = !i_final_reg && i_hi_reg[2:0] != 3'd0 && end_be_merged != 8'h00;
  reg [63:0] end_data_merged;
  integer end_byte;

  always @* begin
    for (end_byte = 0; end_byte < 8; end_byte = end_byte + 1) begin
      end_data_merged[8*end_byte+:8] = (end_merge && carry_be_reg[end_byte])
          ? carry_data_reg[8*end_byte+:8] : end_data[8*end_byte+:8];
    end
  end

  // an item of the completing op is still on its way to the lanes
  assign rd_pending = (i_valid_reg && i_idx_reg == wbq_rd_reg) || (lwr_busy && lwr_idx_reg == wbq_rd_reg)
      || (carry_valid_reg && carry_idx_reg == wbq_rd_reg);

  // stage 2 item register
  always @(posedge clk) begin
    if (rst) i_valid_reg <= 1'b0;
    else if (i_free) i_valid_reg <= i_load;
  end

  // the payload loads whenever the register frees, so the load enable does not wait on the item decode
  always @(posedge clk) begin
    if (i_free) begin
      i_idx_reg <= load_idx;
      i_vd_reg <= load_vd;
      i_data_reg <= load_data;
      i_final_reg <= load_final;
      i_first_reg <= 1'b1;
      i_ma_reg <= load_ma;
      i_ta_reg <= load_ta;
      i_lo_reg <= load_lo;
      i_hi_reg <= load_hi;
      i_dlo_reg <= load_dlo;
      i_dhi_reg <= load_dhi;
      i_split_reg <= load_split;
      i_wcur_reg <= load_lo[POS_W-1:3];
      i_rot_data_reg <= load_rot_data;
      i_rot_map_reg <= load_rot_map;
    end else if (s2_window) begin
      i_first_reg <= 1'b0;
      i_wcur_reg  <= window_end[WD_W-1:0];
    end
  end

  // carried word
  always @(posedge clk) begin
    if (rst) begin
      carry_valid_reg <= 1'b0;
    end else if (carry_valid_reg && squashed[carry_idx_reg]) begin
      carry_valid_reg <= 1'b0;
    end else if (s2_alone) begin
      carry_valid_reg <= 1'b0;
    end else if (s2_window && last_window) begin
      carry_valid_reg <= keep_carry;
    end else if (s2_window && |lane_carry) begin
      carry_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s2_window && last_window && keep_carry) begin
      carry_idx_reg  <= i_idx_reg;
      carry_vd_reg   <= i_vd_reg;
      carry_word_reg <= end_word;
      carry_be_reg   <= end_be_merged;
      carry_data_reg <= end_data_merged;
    end
  end

  // lane write registers, a flush withdraws a held write of a squashed op
  always @(posedge clk) begin
    if (rst) begin
      lwr_valid_reg <= {NLANES{1'b0}};
    end else if (lwr_free) begin
      lwr_valid_reg <= (s2_alone || s2_window) ? lane_write : {NLANES{1'b0}};
    end else if (squashed[lwr_idx_reg]) begin
      lwr_valid_reg <= {NLANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (lwr_free) begin
      lwr_idx_reg  <= s2_alone ? carry_idx_reg : i_idx_reg;
      lwr_preg_reg <= lane_preg;
      lwr_row_reg  <= lane_row;
      lwr_data_reg <= lane_data;
      lwr_be_reg   <= lane_be;
    end
  end

  assign m_lwr_valid = lwr_valid_reg;
  assign m_lwr_preg = lwr_preg_reg;
  assign m_lwr_row = lwr_row_reg;
  assign m_lwr_data = lwr_data_reg;
  assign m_lwr_be = lwr_be_reg;

  assign lane_idle = !i_valid_reg && !lwr_busy && !carry_valid_reg;

endmodule
