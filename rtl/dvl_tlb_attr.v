`include "dvl_defs.vh"

module dvl_tlb_attr #(
    parameter PA_W = 48
) (
    input clk,
    input rst,

    // apb
    input                        s_apb_psel,
    input                        s_apb_penable,
    input                        s_apb_pwrite,
    input  [`DVL_APB_ADDR_W-1:0] s_apb_paddr,
    input  [               31:0] s_apb_pwdata,
    output [               31:0] s_apb_prdata,
    output                       s_apb_pready,
    output                       s_apb_pslverr,
    output                       table_write,

    // direct lookups, page numbers
    input  [2*(PA_W-12)-1:0] direct_pn,
    output [        2*3-1:0] direct_attr,

    // fill lookup
    input  [PA_W-13:0] fill_pn,
    input  [PA_W-13:0] fill_base_pn,
    input  [      1:0] fill_level,
    output [      2:0] fill_attr,
    output             fill_uniform
);

  localparam NATTR = `DVL_NATTR;
  localparam PN_W = PA_W - 12;
  localparam BASE_W = 36;
  localparam CMP_W = (PN_W > BASE_W) ? PN_W : BASE_W;
  localparam SIZE_W = `DVL_ATTR_CTRL_SIZE_W;
  localparam ATTR_NI = 0;
  localparam ATTR_NOLOAD = 1;
  localparam ATTR_NOSTORE = 2;

  // region registers
  reg [NATTR-1:0] enable_reg;
  reg [NATTR*3-1:0] bits_reg;
  reg [NATTR*SIZE_W-1:0] size_reg;
  reg [NATTR*BASE_W-1:0] base_reg;
  reg [NATTR*CMP_W-1:0] mask_reg;

  wire [`DVL_APB_ADDR_W-1:0] offset = {8'd0, s_apb_paddr[3:0]};
  wire [7:0] region_sel = s_apb_paddr[11:4];
  wire region_ok = (region_sel < NATTR);
  wire [2:0] region = region_sel[2:0];
  wire access = s_apb_psel && s_apb_penable && !rst;
  wire write_ctrl = access && s_apb_pwrite && region_ok && (offset == `DVL_ATTR_CTRL);
  wire write_lo = access && s_apb_pwrite && region_ok && (offset == `DVL_ATTR_BASE_LO);
  wire write_hi = access && s_apb_pwrite && region_ok && (offset == `DVL_ATTR_BASE_HI);

  assign table_write   = write_ctrl || write_lo || write_hi;
  assign s_apb_pready  = !rst;
  assign s_apb_pslverr = 1'b0;

  // size to compare mask, clamped to the legal range
  function automatic [CMP_W-1:0] size_mask;
    input [SIZE_W-1:0] size;
    reg [SIZE_W-1:0] clamped;
    integer i;
    begin
      size_mask = {CMP_W{1'b0}};
      clamped   = size;
      if (size < 6'd12) clamped = 6'd12;
      if (size > 6'd47) clamped = 6'd47;
      for (i = 0; i < CMP_W; i = i + 1) size_mask[i] = (i + 12 >= clamped);
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      enable_reg <= {NATTR{1'b0}};
      bits_reg   <= {NATTR * 3{1'b0}};
      size_reg   <= {NATTR * SIZE_W{1'b0}};
      base_reg   <= {NATTR * BASE_W{1'b0}};
      mask_reg   <= {NATTR{size_mask(6'd0)}};
    end else begin
      if (write_ctrl) begin
        enable_reg[region] <= s_apb_pwdata[`DVL_ATTR_CTRL_EN];
        bits_reg[region*3+ATTR_NI] <= s_apb_pwdata[`DVL_ATTR_CTRL_NI];
        bits_reg[region*3+ATTR_NOLOAD] <= s_apb_pwdata[`DVL_ATTR_CTRL_NOLOAD];
        bits_reg[region*3+ATTR_NOSTORE] <= s_apb_pwdata[`DVL_ATTR_CTRL_NOSTORE];
        size_reg[region*SIZE_W+:SIZE_W] <= s_apb_pwdata[`DVL_ATTR_CTRL_SIZE_LSB+:SIZE_W];
        mask_reg[region*CMP_W+:CMP_W] <= size_mask(s_apb_pwdata[`DVL_ATTR_CTRL_SIZE_LSB+:SIZE_W]);
      end
      if (write_lo) base_reg[region*BASE_W+:20] <= s_apb_pwdata[31:12];
      if (write_hi) base_reg[region*BASE_W+20+:16] <= s_apb_pwdata[15:0];
    end
  end

  // register read
  reg [31:0] read_data;
  always @* begin
    read_data = 32'd0;
    if (region_ok) begin
      case (offset)
        `DVL_ATTR_CTRL: begin
          read_data[`DVL_ATTR_CTRL_EN] = enable_reg[region];
          read_data[`DVL_ATTR_CTRL_NI] = bits_reg[region*3+ATTR_NI];
          read_data[`DVL_ATTR_CTRL_NOLOAD] = bits_reg[region*3+ATTR_NOLOAD];
          read_data[`DVL_ATTR_CTRL_NOSTORE] = bits_reg[region*3+ATTR_NOSTORE];
          read_data[`DVL_ATTR_CTRL_SIZE_LSB+:SIZE_W] = size_reg[region*SIZE_W+:SIZE_W];
        end
        `DVL_ATTR_BASE_LO: read_data[31:12] = base_reg[region*BASE_W+:20];
        `DVL_ATTR_BASE_HI: read_data[15:0] = base_reg[region*BASE_W+20+:16];
        default: read_data = 32'd0;
      endcase
    end
  end
  assign s_apb_prdata = read_data;

  // region match on a page number
  function automatic [NATTR-1:0] region_hits;
    input [CMP_W-1:0] pn;
    input [NATTR-1:0] enable;
    input [NATTR*BASE_W-1:0] base;
    input [NATTR*CMP_W-1:0] mask;
    reg [CMP_W-1:0] base_wide;
    integer idx;
    begin
      region_hits = {NATTR{1'b0}};
      for (idx = 0; idx < NATTR; idx = idx + 1) begin
        base_wide = {CMP_W{1'b0}};
        base_wide[BASE_W-1:0] = base[idx*BASE_W+:BASE_W];
        region_hits[idx] = enable[idx] && (((pn ^ base_wide) & mask[idx*CMP_W+:CMP_W]) == {CMP_W{1'b0}});
      end
    end
  endfunction

  function automatic [2:0] region_bits;
    input [NATTR-1:0] hits;
    input [NATTR*3-1:0] bits;
    integer idx;
    begin
      region_bits = 3'd0;
      for (idx = 0; idx < NATTR; idx = idx + 1)
      region_bits = region_bits | ({3{hits[idx]}} & bits[idx*3+:3]);
    end
  endfunction

  // direct lookups
  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_direct
      wire [CMP_W-1:0] pn = {{(CMP_W - PN_W) {1'b0}}, direct_pn[port*PN_W+:PN_W]};
      assign direct_attr[port*3+:3] = region_bits(
          region_hits(pn, enable_reg, base_reg, mask_reg), bits_reg
      );
    end
  endgenerate

  // fill lookup and superpage uniformity
  wire [CMP_W-1:0] fill_pn_ext = {{(CMP_W - PN_W) {1'b0}}, fill_pn};
  wire [CMP_W-1:0] fill_base_ext = {{(CMP_W - PN_W) {1'b0}}, fill_base_pn};
  reg [CMP_W-1:0] leaf_mask;
  reg [NATTR-1:0] partial;
  reg [CMP_W-1:0] base_ext;
  integer n;

  always @* begin
    leaf_mask = {CMP_W{1'b1}};
    case (fill_level)
      2'd1: leaf_mask[8:0] = 9'd0;
      2'd2: leaf_mask[17:0] = 18'd0;
      2'd3: leaf_mask[26:0] = 27'd0;
      default: leaf_mask = {CMP_W{1'b1}};
    endcase
    for (n = 0; n < NATTR; n = n + 1) begin
      base_ext = {CMP_W{1'b0}};
      base_ext[BASE_W-1:0] = base_reg[n*BASE_W+:BASE_W];
      partial[n] = enable_reg[n] && (bits_reg[n*3+:3] != 3'd0)
          && ((mask_reg[n*CMP_W+:CMP_W] & ~leaf_mask) != {CMP_W{1'b0}})
          && (((base_ext ^ fill_base_ext) & leaf_mask) == {CMP_W{1'b0}});
    end
  end

  assign fill_attr = region_bits(
      region_hits(fill_pn_ext, enable_reg, base_reg, mask_reg), bits_reg
  );
  assign fill_uniform = (partial == {NATTR{1'b0}});

endmodule
