`include "dvl_defs.vh"

module dvl_stb_map #(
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
    emap,
    eew,
    elem,
    ofs,
    map,
    count,
    vaddr,

    strb,
    src,
    src_base,
    src_map,
    ent_valid,
    ent_ofs,
    first_index,
    first_elem,
    first_vaddr
);

  `include "dvl_params.vh"

  localparam GB_W = $clog2(VLEN);
  localparam ENT_W = 7;

  input emap;
  input [1:0] eew;
  input [VL_W-1:0] elem;
  input [5:0] ofs;
  input [MAP_W-1:0] map;
  input [COUNT_W-1:0] count;
  input [63:0] vaddr;

  // line strobes and the source byte of every line byte
  output reg [63:0] strb;
  output reg [64*6-1:0] src;

  // source vector: register group bytes from src_base, those in src_map needed
  output [GB_W-1:0] src_base;
  output reg [63:0] src_map;

  // element entries, for element-by-element writes
  output reg [RUN_MAX-1:0] ent_valid;
  output reg [RUN_MAX*6-1:0] ent_ofs;

  // first active element of the line
  output reg [2:0] first_index;
  output [VL_W-1:0] first_elem;
  output [63:0] first_vaddr;

  integer i;
  integer j;

  wire [5:0] low_mask = (6'd1 << eew) - 6'd1;

  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      ent_valid[i] = emap && map[i*ENT_W+6] && i < count;
      ent_ofs[i*6+:6] = map[i*ENT_W+:6];
    end
  end

  // elements are aligned, so a line byte belongs to the entry whose slot holds it
  function automatic [6:0] entry_source;
    input [RUN_MAX-1:0] valid;
    input [RUN_MAX*6-1:0] offsets;
    input [5:0] low;
    input [1:0] size;
    input [5:0] position;
    integer k;
    reg hit;
    begin
      entry_source = 7'd0;
      for (k = 0; k < RUN_MAX; k = k + 1) begin
        hit = valid[k] && ((offsets[k*6+:6] ^ position) & ~low) == 6'd0;
        entry_source = entry_source | (hit ? {1'b1, (k[5:0] << size) | (position & low)} : 7'd0);
      end
    end
  endfunction

  function automatic source_needed;
    input [RUN_MAX-1:0] valid;
    input [1:0] size;
    input [5:0] position;
    reg [5:0] slot;
    begin
      slot = position >> size;
      source_needed = slot < RUN_MAX && valid[slot[2:0]];
    end
  endfunction

  reg [6:0] picked;

  always @* begin
    for (j = 0; j < 64; j = j + 1) begin
      picked = entry_source(ent_valid, ent_ofs, low_mask, eew, j[5:0]);
      strb[j] = emap ? picked[6] : map[j];
      src[j*6+:6] = emap ? picked[5:0] : j[5:0];
      src_map[j] = emap ? source_needed(ent_valid, eew, j[5:0]) : map[j];
    end
  end

  wire [VL_W+2:0] elem_bytes = {3'b000, elem} << eew;
  assign src_base = emap ? elem_bytes[GB_W-1:0] : elem_bytes[GB_W-1:0] - {{GB_W - 6{1'b0}}, ofs};

  // lowest valid entry
  always @* begin
    first_index = 3'd0;
    for (i = RUN_MAX - 1; i >= 0; i = i - 1) begin
      if (ent_valid[i]) first_index = i[2:0];
    end
  end

  assign first_elem  = emap ? elem + {{VL_W - 3{1'b0}}, first_index} : elem;
  assign first_vaddr = emap ? {vaddr[63:6], ent_ofs[first_index*6+:6]} : vaddr;

  wire unused_bits = &{1'b0, elem_bytes[VL_W+2:GB_W]};

endmodule
