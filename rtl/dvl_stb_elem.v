`include "dvl_defs.vh"

module dvl_stb_elem #(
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

    purge,
    op_end,
    sth_nf,
    sth_emul,

    in_valid,
    in_ready,
    in_line,
    in_ni,
    in_seg,
    in_field,
    in_ofs,
    in_map,
    in_count,
    in_eew,
    in_emap,
    in_vaddr,

    aw_valid,
    aw_addr,
    aw_len,
    aw_single,
    aw_size,
    aw_vstart,
    aw_tval,
    aw_page,
    aw_first,
    aw_last,
    aw_take,

    w_valid,
    w_data,
    w_strb,
    w_load,
    b_take,

    row_valid,
    row_ready,
    row_index,
    row_pop,
    row_filled,
    row_data,

    idle
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam PB_LOG = $clog2(BEAT_BYTES);
  localparam RB_LOG = $clog2(ROW_BYTES);
  localparam GB_W = $clog2(VLEN);
  localparam GROW_W = GB_W - RB_LOG;
  localparam VLENB_LOG = $clog2(VLENB);
  localparam TB_W = $clog2(2 * BEATS);
  localparam PAGE_W = LINE_W - 6;
  localparam CNT_W = 4;
  localparam TWO_BEATS = 2 * BEATS;
  localparam [TB_W-1:0] TB_ONE = {{TB_W - 1{1'b0}}, 1'b1};
  localparam [TB_W-1:0] LAST_ONE = BEATS[TB_W-1:0] - 1'b1;
  localparam [TB_W-1:0] LAST_TWO = TWO_BEATS[TB_W-1:0] - 1'b1;
  localparam [7:0] LEN_ONE = BEATS[7:0] - 1'b1;
  localparam [7:0] LEN_TWO = TWO_BEATS[7:0] - 1'b1;
  localparam [2:0] SIZE_PORT = AXI_SIZE[2:0];
  localparam [LINE_W-1:0] LINE_ONE = {{LINE_W - 1{1'b0}}, 1'b1};

  input clk;
  input rst;

  input purge;
  input op_end;
  input [2:0] sth_nf;
  input [1:0] sth_emul;

  // live lines of strided, indexed and segment ops
  input in_valid;
  output in_ready;
  input [LINE_W-1:0] in_line;
  input in_ni;
  input [VL_W-1:0] in_seg;
  input [2:0] in_field;
  input [5:0] in_ofs;
  input [MAP_W-1:0] in_map;
  input [COUNT_W-1:0] in_count;
  input [1:0] in_eew;
  input in_emap;
  input [63:0] in_vaddr;

  output aw_valid;
  output [PA_W-1:0] aw_addr;
  output [7:0] aw_len;
  output aw_single;
  output [2:0] aw_size;
  output [VL_W-1:0] aw_vstart;
  output [63:0] aw_tval;
  output [PAGE_W-1:0] aw_page;
  output [5:0] aw_first;
  output [5:0] aw_last;
  input aw_take;

  output w_valid;
  output [AXI_DATA_W-1:0] w_data;
  output [BEAT_BYTES-1:0] w_strb;
  input w_load;
  input b_take;

  output row_valid;
  input row_ready;
  output [GROW_W-1:0] row_index;
  output row_pop;
  input row_filled;
  input [8*ROW_BYTES-1:0] row_data;

  output idle;

  integer i;

  reg [1:0] eew_reg;
  reg [7:0] eew_ones;

  always @* begin
    case (eew_reg)
      2'd0: eew_ones = 8'h01;
      2'd1: eew_ones = 8'h03;
      2'd2: eew_ones = 8'h0f;
      default: eew_ones = 8'hff;
    endcase
  end

  // intake; a byte-map line of a segment op is cut into runs of eight elements
  reg ir_valid_reg;
  reg [LINE_W-1:0] ir_line_reg;
  reg ir_ni_reg;
  reg ir_emap_reg;
  reg [5:0] ir_ofs_reg;
  reg [MAP_W-1:0] ir_map_reg;
  reg [COUNT_W-1:0] ir_count_reg;
  reg [57:0] ir_vline_reg;
  reg [VL_W-1:0] ir_seg_reg;
  reg [2:0] ir_field_reg;
  reg [2:0] ir_part_reg;

  reg [RUN_MAX-1:0] run_valid;
  reg [RUN_MAX*6-1:0] run_ofs;
  reg [5:0] part_elem;
  reg [9:0] part_pos;

  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      part_elem = {ir_part_reg, i[2:0]};
      part_pos = {4'd0, ir_ofs_reg} + ({4'd0, part_elem} << eew_reg);
      if (ir_emap_reg) begin
        run_valid[i] = ir_map_reg[i*7+6] && i < ir_count_reg;
        run_ofs[i*6+:6] = ir_map_reg[i*7+:6];
      end else begin
        run_valid[i] = {1'b0, part_elem} < ir_count_reg && part_pos < 10'd64
            && ir_map_reg[part_pos[5:0]];
        run_ofs[i*6+:6] = part_pos[5:0];
      end
    end
  end

  wire [3:0] part_next = {1'b0, ir_part_reg} + 4'd1;
  wire part_last = ir_emap_reg || {part_next, 3'b000} >= ir_count_reg;

  // segment and field of every entry, stepped from those of the first
  reg [RUN_MAX*3+2:0] run_field;
  reg [RUN_MAX*CNT_W+CNT_W-1:0] run_step;
  reg [VL_W-1:0] run_seg;
  reg [VL_W+2:0] run_seg_bytes;
  reg [5:0] field_regs;
  reg [RUN_MAX*GB_W-1:0] run_group;

  always @* begin
    run_field[2:0] = ir_field_reg;
    run_step[CNT_W-1:0] = {CNT_W{1'b0}};
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      if (run_field[i*3+:3] == sth_nf) begin
        run_field[(i+1)*3+:3] = 3'd0;
        run_step[(i+1)*CNT_W+:CNT_W] = run_step[i*CNT_W+:CNT_W] + 4'd1;
      end else begin
        run_field[(i+1)*3+:3] = run_field[i*3+:3] + 3'd1;
        run_step[(i+1)*CNT_W+:CNT_W] = run_step[i*CNT_W+:CNT_W];
      end
    end
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      run_seg = ir_seg_reg + {{VL_W - CNT_W{1'b0}}, run_step[i*CNT_W+:CNT_W]};
      run_seg_bytes = {3'b000, run_seg} << eew_reg;
      field_regs = {3'b000, run_field[i*3+:3]} << sth_emul;
      run_group[i*GB_W+:GB_W] = {field_regs[2:0], {VLENB_LOG{1'b0}}} + run_seg_bytes[GB_W-1:0];
    end
  end

  // decide register: the run whose entries are being placed in transactions
  reg dr_valid_reg;
  reg [LINE_W-1:0] dr_line_reg;
  reg dr_ni_reg;
  reg [57:0] dr_vline_reg;
  reg [VL_W-1:0] dr_seg_reg;
  reg [RUN_MAX-1:0] dr_left_reg;
  reg [RUN_MAX*6-1:0] dr_ofs_reg;
  reg [RUN_MAX*3-1:0] dr_field_reg;
  reg [RUN_MAX*CNT_W-1:0] dr_step_reg;
  reg [RUN_MAX*GB_W-1:0] dr_group_reg;

  wire dr_done;
  wire dr_load = ir_valid_reg && (!dr_valid_reg || dr_done);
  wire ir_leave = dr_load && part_last;

  assign in_ready = !purge && (!ir_valid_reg || ir_leave);
  wire in_take = in_valid && in_ready;

  // transaction buffers
  reg [1:0] t_used_reg;
  reg [1:0] t_open_reg;
  reg [1:0] t_ni_reg;
  reg [1:0] t_two_reg;
  reg [1:0] t_aw_done_reg;
  reg [1:0] t_w_done_reg;
  reg [2*LINE_W-1:0] t_line_reg;
  reg [2*64-1:0] t_claim_lo_reg;
  reg [2*64-1:0] t_claim_hi_reg;
  reg [2*58-1:0] t_vline_reg;
  reg [2*VL_W-1:0] t_seg_reg;
  reg [2*RUN_MAX*6-1:0] t_ofs_reg;
  reg [2*RUN_MAX*CNT_W-1:0] t_step_reg;
  reg [2*RUN_MAX-1:0] t_rep_reg;
  reg alloc_ptr_reg;
  reg issue_ptr_reg;
  reg [TB_W-1:0] w_beat_reg;

  wire open_any = t_open_reg != 2'b00;
  wire open_buf = t_open_reg[1];
  wire [LINE_W-1:0] open_line = t_line_reg[open_buf*LINE_W+:LINE_W];
  wire [63:0] open_lo = t_claim_lo_reg[open_buf*64+:64];
  wire [63:0] open_hi = t_claim_hi_reg[open_buf*64+:64];
  wire open_same = open_any && dr_line_reg == open_line;
  wire open_next = open_any && t_two_reg[open_buf] && dr_line_reg == open_line + LINE_ONE;
  wire page_last = dr_vline_reg[5:0] == 6'h3f;

  // a segment joins whole or not at all, so each entry is checked with its own and later fields
  reg [7:0] span_end;
  reg span_over;
  reg [63:0] span_lo;
  reg [63:0] span_hi;
  reg [RUN_MAX-1:0] straddle;
  reg [RUN_MAX-1:0] join_ok;
  reg [RUN_MAX*64-1:0] elem_mask;

  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      span_end = {2'b00, dr_ofs_reg[i*6+:6]}
          + (({5'd0, sth_nf - dr_field_reg[i*3+:3]} + 8'd1) << eew_reg);
      span_over = span_end > 8'd64;
      span_lo = ({64{1'b1}} << dr_ofs_reg[i*6+:6])
          & (span_end[7:6] != 2'b00 ? {64{1'b1}} : ~({64{1'b1}} << span_end[5:0]));
      span_hi = span_over ? ~({64{1'b1}} << span_end[5:0]) : 64'd0;
      straddle[i] = span_over && !page_last;
      elem_mask[i*64+:64] = {56'd0, eew_ones} << dr_ofs_reg[i*6+:6];
      if (dr_ni_reg) join_ok[i] = 1'b0;
      else if (open_same)
        join_ok[i] = (span_lo & open_lo) == 64'd0
            && (!straddle[i] || (t_two_reg[open_buf] && (span_hi & open_hi) == 64'd0));
      else if (open_next) join_ok[i] = (span_lo & open_hi) == 64'd0 && !straddle[i];
      else join_ok[i] = 1'b0;
    end
  end

  // entries before the first that cannot join go to the open transaction, the rest start the
  // next one, which a later entry starting into the next line cuts again
  wire [RUN_MAX-1:0] one = {{RUN_MAX - 1{1'b0}}, 1'b1};
  wire [RUN_MAX-1:0] fail = dr_left_reg & ~join_ok;
  wire [RUN_MAX-1:0] fail_first = fail & (~fail + one);
  wire has_fail = fail != {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] below_fail = fail_first - one;
  wire [RUN_MAX-1:0] alpha = has_fail ? dr_left_reg & below_fail : dr_left_reg;
  wire new_two = (fail_first & straddle) != {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] after_fail = dr_left_reg & ~below_fail & ~fail_first;
  wire [RUN_MAX-1:0] cut = new_two ? {RUN_MAX{1'b0}} : after_fail & straddle;
  wire [RUN_MAX-1:0] cut_first = cut & (~cut + one);
  wire has_cut = cut != {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] beta = dr_left_reg & ~alpha & (has_cut ? cut_first - one : {RUN_MAX{1'b1}});

  wire can_alloc = !t_used_reg[alloc_ptr_reg];
  wire v_ready;
  wire decide = dr_valid_reg && v_ready;
  wire ni_alloc = decide && dr_ni_reg && can_alloc && dr_left_reg != {RUN_MAX{1'b0}};
  wire seg_alloc = decide && !dr_ni_reg && has_fail && can_alloc;
  wire alloc = ni_alloc || seg_alloc;
  wire close_open = (decide && (dr_ni_reg || has_fail)) || (op_end && !ir_valid_reg && !dr_valid_reg);

  wire [RUN_MAX-1:0] take_alpha = decide && !dr_ni_reg ? alpha : {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] take_new = ni_alloc ? dr_left_reg : seg_alloc ? beta : {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] left_next = dr_left_reg & ~take_alpha & ~take_new;

  assign dr_done = decide && left_next == {RUN_MAX{1'b0}};

  reg [63:0] alpha_bytes;
  reg [63:0] new_bytes;

  always @* begin
    alpha_bytes = 64'd0;
    new_bytes   = 64'd0;
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      if (take_alpha[i]) alpha_bytes = alpha_bytes | elem_mask[i*64+:64];
      if (take_new[i]) new_bytes = new_bytes | elem_mask[i*64+:64];
    end
  end

  // the visit of this decision
  wire [RUN_MAX-1:0] visit = take_alpha | take_new;
  wire v_valid = visit != {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] v_buf = (take_alpha & {RUN_MAX{open_buf}}) | (take_new & {RUN_MAX{alloc_ptr_reg}});
  wire [RUN_MAX-1:0] v_half = take_alpha & {RUN_MAX{open_next}};

  // transaction at the issue pointer
  wire b = issue_ptr_reg;
  wire [1:0] busy;
  wire [RUN_MAX-1:0] b_rep = t_rep_reg[b*RUN_MAX+:RUN_MAX];
  wire [2:0] b_cur = lowest_of_eight(b_rep);
  wire [RUN_MAX-1:0] b_cur_hot = b_rep & (~b_rep + one);
  wire [5:0] b_ofs = t_ofs_reg[(b*RUN_MAX+b_cur)*6+:6];
  wire [CNT_W-1:0] b_step = t_step_reg[(b*RUN_MAX+b_cur)*CNT_W+:CNT_W];
  wire [LINE_W-1:0] b_line = t_line_reg[b*LINE_W+:LINE_W];
  wire b_ni = t_ni_reg[b];
  wire b_two = t_two_reg[b];

  assign aw_valid = t_used_reg[b] && !t_open_reg[b] && !busy[b] && !t_aw_done_reg[b];
  assign aw_addr = {b_line, b_ni ? b_ofs : 6'd0};
  assign aw_len = b_ni ? 8'd0 : b_two ? LEN_TWO : LEN_ONE;
  assign aw_single = b_ni;
  assign aw_size = b_ni ? {1'b0, eew_reg} : SIZE_PORT;
  assign aw_vstart = t_seg_reg[b*VL_W+:VL_W] + {{VL_W - CNT_W{1'b0}}, b_step};
  assign aw_tval = {t_vline_reg[b*58+:58], b_ofs};
  assign aw_page = b_line[LINE_W-1:6];
  assign aw_first = b_line[5:0];
  assign aw_last = b_line[5:0] + {5'd0, b_two};

  wire [127:0] b_claims = {t_claim_hi_reg[b*64+:64], t_claim_lo_reg[b*64+:64]};
  wire [127:0] b_elem = {64'd0, {56'd0, eew_ones} << b_ofs};
  wire [127:0] b_strb = (b_ni ? b_elem : b_claims) >> (w_beat_reg * BEAT_BYTES);
  wire w_end = b_ni || w_beat_reg == (b_two ? LAST_TWO : LAST_ONE);
  wire [BEAT_BYTES-1:0] beat_strb = b_strb[BEAT_BYTES-1:0];
  wire [5:0] b_ofs_beat = b_ofs >> PB_LOG;

  assign w_valid = t_used_reg[b] && t_aw_done_reg[b] && !t_w_done_reg[b];
  assign w_strb  = beat_strb;

  wire ni_more = b_ni && (b_rep & ~b_cur_hot) != {RUN_MAX{1'b0}};
  wire b_free = b_take && !ni_more;
  wire asm_idle;

  dvl_stb_asm #(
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
  ) u_asm (
      .clk(clk),
      .rst(rst),
      .purge(purge),
      .eew(eew_reg),
      .v_valid(v_valid),
      .v_ready(v_ready),
      .v_mask(visit),
      .v_ofs(dr_ofs_reg),
      .v_field(dr_field_reg),
      .v_group(dr_group_reg),
      .v_buf(v_buf),
      .v_half(v_half),
      .row_valid(row_valid),
      .row_ready(row_ready),
      .row_index(row_index),
      .row_pop(row_pop),
      .row_filled(row_filled),
      .row_data(row_data),
      .rd_buf(b),
      .rd_beat(w_beat_reg),
      .rd_data(w_data),
      .busy(busy),
      .idle(asm_idle)
  );

  // control state
  always @(posedge clk) begin
    if (rst || purge) begin
      ir_valid_reg <= 1'b0;
      dr_valid_reg <= 1'b0;
      t_used_reg <= 2'b00;
      t_open_reg <= 2'b00;
      alloc_ptr_reg <= 1'b0;
      issue_ptr_reg <= 1'b0;
    end else begin
      if (in_take) ir_valid_reg <= 1'b1;
      else if (ir_leave) ir_valid_reg <= 1'b0;

      if (dr_load) dr_valid_reg <= 1'b1;
      else if (dr_done) dr_valid_reg <= 1'b0;

      if (close_open) t_open_reg <= 2'b00;
      if (alloc) begin
        t_used_reg[alloc_ptr_reg] <= 1'b1;
        t_open_reg[alloc_ptr_reg] <= seg_alloc && !has_cut;
        alloc_ptr_reg <= !alloc_ptr_reg;
      end
      if (b_free) begin
        t_used_reg[b] <= 1'b0;
        issue_ptr_reg <= !issue_ptr_reg;
      end
    end
  end

  // payload registers
  always @(posedge clk) begin
    if (in_take) begin
      eew_reg <= in_eew;
      ir_line_reg <= in_line;
      ir_ni_reg <= in_ni;
      ir_emap_reg <= in_emap;
      ir_ofs_reg <= in_ofs;
      ir_map_reg <= in_map;
      ir_count_reg <= in_count;
      ir_vline_reg <= in_vaddr[63:6];
      ir_seg_reg <= in_seg;
      ir_field_reg <= in_field;
      ir_part_reg <= 3'd0;
    end else if (dr_load && !part_last) begin
      ir_part_reg  <= part_next[2:0];
      ir_seg_reg   <= ir_seg_reg + {{VL_W - CNT_W{1'b0}}, run_step[RUN_MAX*CNT_W+:CNT_W]};
      ir_field_reg <= run_field[RUN_MAX*3+:3];
    end

    if (dr_load) begin
      dr_line_reg  <= ir_line_reg;
      dr_ni_reg    <= ir_ni_reg;
      dr_vline_reg <= ir_vline_reg;
      dr_seg_reg   <= ir_seg_reg;
      dr_left_reg  <= run_valid;
      dr_ofs_reg   <= run_ofs;
      dr_field_reg <= run_field[RUN_MAX*3-1:0];
      dr_step_reg  <= run_step[RUN_MAX*CNT_W-1:0];
      dr_group_reg <= run_group;
    end else if (decide) begin
      dr_left_reg <= left_next;
    end

    if (decide && !dr_ni_reg && open_any) begin
      if (open_next) t_claim_hi_reg[open_buf*64+:64] <= open_hi | alpha_bytes;
      else t_claim_lo_reg[open_buf*64+:64] <= open_lo | alpha_bytes;
    end
    if (alloc) begin
      t_ni_reg[alloc_ptr_reg] <= ni_alloc;
      t_two_reg[alloc_ptr_reg] <= seg_alloc && new_two;
      t_aw_done_reg[alloc_ptr_reg] <= 1'b0;
      t_w_done_reg[alloc_ptr_reg] <= 1'b0;
      t_line_reg[alloc_ptr_reg*LINE_W+:LINE_W] <= dr_line_reg;
      t_claim_lo_reg[alloc_ptr_reg*64+:64] <= new_bytes;
      t_claim_hi_reg[alloc_ptr_reg*64+:64] <= 64'd0;
      t_vline_reg[alloc_ptr_reg*58+:58] <= dr_vline_reg;
      t_seg_reg[alloc_ptr_reg*VL_W+:VL_W] <= dr_seg_reg;
      t_ofs_reg[alloc_ptr_reg*RUN_MAX*6+:RUN_MAX*6] <= dr_ofs_reg;
      t_step_reg[alloc_ptr_reg*RUN_MAX*CNT_W+:RUN_MAX*CNT_W] <= dr_step_reg;
      t_rep_reg[alloc_ptr_reg*RUN_MAX+:RUN_MAX] <= ni_alloc ? dr_left_reg : fail_first;
    end

    if (aw_take) begin
      t_aw_done_reg[b] <= 1'b1;
      w_beat_reg <= b_ni ? b_ofs_beat[TB_W-1:0] : {TB_W{1'b0}};
    end
    if (w_load) begin
      w_beat_reg <= w_beat_reg + TB_ONE;
      if (w_end) t_w_done_reg[b] <= 1'b1;
    end
    if (b_take && ni_more) begin
      t_rep_reg[b*RUN_MAX+:RUN_MAX] <= b_rep & ~b_cur_hot;
      t_aw_done_reg[b] <= 1'b0;
      t_w_done_reg[b] <= 1'b0;
    end
  end

  assign idle = !ir_valid_reg && !dr_valid_reg && t_used_reg == 2'b00 && asm_idle;

  wire unused_bits = &{1'b0, in_vaddr[5:0], run_seg_bytes, field_regs, b_strb, b_ofs_beat};

endmodule
