`include "dvl_defs.vh"

module dvl_stb_seg #(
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

    start,
    stop,
    live,
    nf,
    emul,
    eew,
    emap,
    elem,
    first_index,
    ofs,
    strb,
    src,

    split,
    split_count,

    rows_done,
    line_data,

    pass_load,
    pass_row,
    pass_shift,
    pass_need,
    seg_src,
    seg_data,
    done,
    segment,
    field,
    fwd,
    marked,
    fields
);

  `include "dvl_params.vh"

  localparam RB_LOG = $clog2(ROW_BYTES);
  localparam NWIN = 64 / ROW_BYTES + 1;
  localparam GB_W = $clog2(VLEN);
  localparam GROW_W = GB_W - RB_LOG;
  localparam VLENB_LOG = $clog2(VLENB);
  localparam SHIFT = VL_W + 3;
  localparam ONE_SHIFT = 1 << SHIFT;
  localparam SMALL_SHIFT = 14;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIVIDE = 3'd1;
  localparam [2:0] ST_MAP = 3'd2;
  localparam [2:0] ST_PASS = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  input clk;
  input rst;

  // line of a segment op entering the gather slot, its payload registered; a start wins over the
  // stop of the line leaving in the same cycle
  input start;
  input stop;
  input live;
  input [2:0] nf;
  input [1:0] emul;
  input [1:0] eew;
  input emap;
  input [VL_W-1:0] elem;
  input [2:0] first_index;
  input [5:0] ofs;
  input [63:0] strb;
  input [64*6-1:0] src;

  // the rest of a split run starts split_count elements after the first
  input split;
  input [5:0] split_count;

  // rows of the pass received, and the line bytes they give
  input rows_done;
  input [511:0] line_data;

  // one field a pass, read from the field's register group
  output pass_load;
  output [GROW_W-1:0] pass_row;
  output [RB_LOG-1:0] pass_shift;
  output reg [NWIN-1:0] pass_need;
  output [64*6-1:0] seg_src;
  output [511:0] seg_data;
  output done;

  // segment and field of the first active element
  output [VL_W-1:0] segment;
  output [2:0] field;

  // line bytes whose segment runs on past the line end, valid once marked
  output [63:0] fwd;
  output marked;

  // field of every line byte, valid from the first pass
  output [64*3-1:0] fields;

  integer i;

  /* verilator lint_off UNUSEDSIGNAL */

  // quotient by the field count as a product with its reciprocal, exact below 2**VL_W
  function automatic [SHIFT:0] reciprocal;
    input [2:0] fields_minus_one;
    begin
      case (fields_minus_one)
        3'd0: reciprocal = ONE_SHIFT;
        3'd1: reciprocal = (ONE_SHIFT + 1) / 2;
        3'd2: reciprocal = (ONE_SHIFT + 2) / 3;
        3'd3: reciprocal = (ONE_SHIFT + 3) / 4;
        3'd4: reciprocal = (ONE_SHIFT + 4) / 5;
        3'd5: reciprocal = (ONE_SHIFT + 5) / 6;
        3'd6: reciprocal = (ONE_SHIFT + 6) / 7;
        default: reciprocal = (ONE_SHIFT + 7) / 8;
      endcase
    end
  endfunction

  // the same for the small sums of a field and an element step, below 128
  function automatic [5:0] small_quotient;
    input [6:0] value;
    input [2:0] fields_minus_one;
    reg [SMALL_SHIFT+6:0] product;
    reg [SMALL_SHIFT-1:0] factor;
    begin
      case (fields_minus_one)
        3'd0: factor = 14'd0;
        3'd1: factor = 14'd8192;
        3'd2: factor = 14'd5462;
        3'd3: factor = 14'd4096;
        3'd4: factor = 14'd3277;
        3'd5: factor = 14'd2731;
        3'd6: factor = 14'd2341;
        default: factor = 14'd2048;
      endcase
      product = {{SMALL_SHIFT{1'b0}}, value} * {7'd0, factor};
      small_quotient = (fields_minus_one == 3'd0) ? value[5:0] : product[SMALL_SHIFT+5:SMALL_SHIFT];
    end
  endfunction

  // field of a value from its quotient, in the low three bits only
  function automatic [2:0] field_of;
    input [2:0] value;
    input [2:0] whole;
    input [2:0] fields_minus_one;
    reg [3:0] count;
    begin
      count = {1'b0, fields_minus_one} + 4'd1;
      field_of = value - ((count[0] ? whole : 3'd0) + (count[1] ? whole << 1 : 3'd0)
          + (count[2] ? whole << 2 : 3'd0));
    end
  endfunction

  reg [2:0] state_reg;
  reg [2:0] pass_reg;
  reg pass_wait_reg;
  reg [VL_W-1:0] segment_reg;
  reg [2:0] field_reg;
  reg [64*6-1:0] src_reg;
  reg [64*3-1:0] byte_field_reg;
  reg [511:0] data_reg;
  reg [63:0] fwd_reg;
  reg marked_reg;

  // segment of the first active element
  wire [VL_W+SHIFT:0] elem_product = {{SHIFT + 1{1'b0}}, elem} * {{VL_W{1'b0}}, reciprocal(nf)};
  wire [VL_W-1:0] elem_segment = elem_product[VL_W+SHIFT-1:SHIFT];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] elem_field = field_of(elem[2:0], elem_segment[2:0], nf);

  // every line byte as field and byte of its field window, which starts at the first segment
  wire [5:0] low_mask = (6'd1 << eew) - 6'd1;
  wire [5:0] first_bytes = {3'b000, first_index} << eew;
  reg [5:0] delta;
  reg [6:0] step;
  reg [5:0] quotient;
  reg [64*6-1:0] map_src;
  reg [64*3-1:0] map_field;

  always @* begin
    for (i = 0; i < 64; i = i + 1) begin
      delta = emap ? src[i*6+:6] - first_bytes : i[5:0] - ofs;
      step = {4'd0, field_reg} + ({1'b0, delta} >> eew);
      quotient = small_quotient(step, nf);
      map_src[i*6+:6] = (quotient << eew) | (delta & low_mask);
      map_field[i*3+:3] = field_of(step[2:0], quotient[2:0], nf);
    end
  end

  // field window of the pass and the rows behind its bytes
  wire [VL_W+2:0] segment_bytes = {3'b000, segment_reg} << eew;
  wire [GB_W-1:0] field_start = (({{GB_W - 3{1'b0}}, pass_reg} << emul) << VLENB_LOG)
      + segment_bytes[GB_W-1:0];
  reg [63:0] pass_bytes;
  reg [RB_LOG+6:0] position;

  assign pass_row   = field_start[GB_W-1:RB_LOG];
  assign pass_shift = field_start[RB_LOG-1:0];

  wire unused_bits = &{1'b0, segment_bytes[VL_W+2:GB_W]};

  always @* begin
    pass_need = {NWIN{1'b0}};
    for (i = 0; i < 64; i = i + 1) begin
      pass_bytes[i] = strb[i] && byte_field_reg[i*3+:3] == pass_reg;
      position = {7'd0, pass_shift} + {{RB_LOG + 1{1'b0}}, src_reg[i*6+:6]};
      if (pass_bytes[i]) pass_need = pass_need | ({{NWIN - 1{1'b0}}, 1'b1} << (position >> RB_LOG));
    end
  end

  wire in_pass = state_reg == ST_PASS;
  wire pass_end = in_pass && pass_wait_reg && rows_done;

  assign pass_load = in_pass && !pass_wait_reg;
  assign seg_src = src_reg;
  assign seg_data = data_reg;
  assign done = state_reg == ST_DONE;
  assign segment = segment_reg;
  assign field = field_reg;

  // segment end of every byte, from its element start and the fields left after it
  reg [ 6:0] reach;
  reg [63:0] reach_over;

  always @* begin
    for (i = 0; i < 64; i = i + 1) begin
      reach = {1'b0, i[5:0] & ~low_mask} + ({4'd0, nf - byte_field_reg[i*3+:3]} << eew);
      reach_over[i] = reach >= 7'd64;
    end
  end

  assign fwd = fwd_reg;
  assign marked = marked_reg;
  assign fields = byte_field_reg;

  // a split run moves the first element forward within the run
  wire [6:0] split_step = {4'd0, field_reg} + {1'b0, split_count};
  wire [5:0] split_quotient = small_quotient(split_step, nf);

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      pass_wait_reg <= 1'b0;
      marked_reg <= 1'b0;
    end else if (start) begin
      state_reg <= ST_DIVIDE;
      pass_wait_reg <= 1'b0;
      marked_reg <= 1'b0;
    end else if (stop) begin
      state_reg <= ST_IDLE;
      pass_wait_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_DIVIDE: state_reg <= live ? ST_MAP : ST_DONE;
        ST_MAP: state_reg <= ST_PASS;
        ST_PASS: begin
          if (pass_load) pass_wait_reg <= 1'b1;
          if (pass_load && pass_reg == 3'd0) marked_reg <= 1'b1;
          if (pass_end) begin
            pass_wait_reg <= 1'b0;
            if (pass_reg == nf) state_reg <= ST_DONE;
          end
        end
        default: state_reg <= state_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_DIVIDE) begin
      segment_reg <= elem_segment;
      field_reg <= elem_field;
      pass_reg <= 3'd0;
    end
    if (state_reg == ST_MAP) begin
      src_reg <= map_src;
      byte_field_reg <= map_field;
    end
    if (pass_load && pass_reg == 3'd0) fwd_reg <= reach_over;
    if (pass_end) begin
      pass_reg <= pass_reg + 3'd1;
      for (i = 0; i < 64; i = i + 1) begin
        if (pass_bytes[i]) data_reg[i*8+:8] <= line_data[i*8+:8];
      end
    end
    if (split) begin
      segment_reg <= segment_reg + {{VL_W - 6{1'b0}}, split_quotient};
      field_reg   <= field_of(split_step[2:0], split_quotient[2:0], nf);
    end
  end

endmodule
