`include "dvl_defs.vh"

module dvl_ldal_word #(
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
    word,
    region_lo,
    region_hi,
    data_lo,
    data_hi,
    split,
    has_data,
    fill_below,
    fill_above,
    src_data,
    src_map,
    be,
    data
);

  `include "dvl_params.vh"

  localparam POS_W = $clog2(VLEN) + 1;
  localparam WD_W = POS_W - 3;

  input [WD_W-1:0] word;
  input [POS_W-1:0] region_lo;
  input [POS_W-1:0] region_hi;
  input [POS_W-1:0] data_lo;
  input [POS_W-1:0] data_hi;
  input [POS_W-1:0] split;
  input has_data;
  input fill_below;
  input fill_above;
  input [63:0] src_data;
  input [7:0] src_map;
  output [7:0] be;
  output reg [63:0] data;

  // bytes of the word at or above a group byte position
  function automatic [7:0] from_pos;
    input [WD_W-1:0] w;
    input [POS_W-1:0] pos;
    begin
      if (w > pos[POS_W-1:3]) from_pos = 8'hff;
      else if (w == pos[POS_W-1:3]) from_pos = 8'hff << pos[2:0];
      else from_pos = 8'h00;
    end
  endfunction

  wire [7:0] in_region = from_pos(word, region_lo) & ~from_pos(word, region_hi);
  wire [7:0] in_data = from_pos(word, data_lo) & ~from_pos(word, data_hi);
  wire [7:0] below = ~from_pos(word, split);

  wire [7:0] active = {8{has_data}} & in_data & src_map;
  wire [7:0] fill = in_region & ~active & ((below & {8{fill_below}}) | (~below & {8{fill_above}}));

  assign be = active | fill;

  integer b;

  always @* begin
    for (b = 0; b < 8; b = b + 1) begin
      data[8*b+:8] = active[b] ? src_data[8*b+:8] : 8'hff;
    end
  end

endmodule
