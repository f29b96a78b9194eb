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

    idle,
    drained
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
  output drained;

  integer i;
  integer j;

  reg [1:0] eew_reg;
  reg [2:0] nf_reg;
  reg [1:0] emul_reg;

  // intake, where a byte-map line of a segment op is cut into runs of eight elements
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
      part_pos  = {4'd0, ir_ofs_reg} + ({4'd0, part_elem} << eew_reg);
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
  wire [62:0] run_split = step_fields(ir_field_reg, nf_reg);
  wire [RUN_MAX*3+2:0] run_field = run_split[26:0];
  wire [RUN_MAX*CNT_W+CNT_W-1:0] run_step = run_split[62:27];

  // decide register, the run whose entries are being placed in transactions
  reg dr_valid_reg;
  reg [LINE_W-1:0] dr_line_reg;
  reg dr_ni_reg;
  reg [57:0] dr_vline_reg;
  reg [VL_W-1:0] dr_seg_reg;
  reg [RUN_MAX-1:0] dr_left_reg;
  reg [RUN_MAX*6-1:0] dr_ofs_reg;
  reg [RUN_MAX*3-1:0] dr_field_reg;
  reg [RUN_MAX*CNT_W-1:0] dr_step_reg;

  // group byte of every entry, field x FGB + segment x EEW, for the assembler
  reg [VL_W-1:0] entry_seg;
  reg [VL_W+2:0] entry_seg_bytes;
  reg [5:0] field_regs;
  reg [RUN_MAX*GB_W-1:0] dr_group;

  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      entry_seg = dr_seg_reg + {{VL_W - CNT_W{1'b0}}, dr_step_reg[i*CNT_W+:CNT_W]};
      entry_seg_bytes = {3'b000, entry_seg} << eew_reg;
      field_regs = {3'b000, dr_field_reg[i*3+:3]} << emul_reg;
      dr_group[i*GB_W+:GB_W] = {field_regs[2:0], {VLENB_LOG{1'b0}}} + entry_seg_bytes[GB_W-1:0];
    end
  end

  wire dr_done;
  // a run is loaded only into an empty decide register, so that the placement of the run there
  // stays off the load path. Two cycles a run of eight still give the generator's element rate.
  wire dr_load = ir_valid_reg && !dr_valid_reg;
  wire ir_leave = dr_load && part_last;

  assign in_ready = !ir_valid_reg || ir_leave;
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
  wire load_same = open_any && ir_line_reg == open_line;
  wire load_next = open_any && t_two_reg[open_buf] && ir_line_reg == open_line + LINE_ONE;

  // where the run in decide meets the open transaction, found as the run is loaded and updated when a
  // decide opens or closes a transaction, to keep the line compares off the decide path
  reg open_same_reg;
  reg open_next_reg;
  wire open_same = open_same_reg;
  wire open_next = open_next_reg;
  wire page_last = dr_vline_reg[5:0] == 6'h3f;

  // claims hold the first byte of every element in a transaction. the elements of an op share one
  // width and alignment, so an element meets a transaction exactly where its first byte is claimed
  wire [63:0] open_claims = open_next ? open_hi : open_lo;
  reg [RUN_MAX-1:0] elem_hit;
  reg [63:0] run_starts;

  always @* begin
    run_starts = 64'd0;
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      elem_hit[i] = open_claims[dr_ofs_reg[i*6+:6]];
      if (dr_left_reg[i]) run_starts = run_starts | (64'd1 << dr_ofs_reg[i*6+:6]);
    end
  end

  // the last segment of the run may go on into the next run or the next line
  wire [2:0] last = highest_of_eight(dr_left_reg);
  wire [5:0] last_ofs = dr_ofs_reg[last*6+:6];
  wire [CNT_W-1:0] last_step = dr_step_reg[last*CNT_W+:CNT_W];
  wire [7:0] last_next = {2'b00, last_ofs} + (8'd1 << eew_reg);
  wire [7:0] last_end = {2'b00, last_ofs}
      + (({5'd0, nf_reg - dr_field_reg[last*3+:3]} + 8'd1) << eew_reg);
  wire last_over = last_end > 8'd64;
  wire straddle = last_over && !page_last;
  wire [63:0] tail_from = last_next[7:6] != 2'b00 ? 64'd0 : {64{1'b1}} << last_next[5:0];
  wire [63:0] tail_to = last_end[7:6] != 2'b00 ? {64{1'b1}} : ~({64{1'b1}} << last_end[5:0]);
  wire [63:0] spill = last_over ? ~({64{1'b1}} << last_end[5:0]) : 64'd0;
  wire tail_hit = (tail_from & tail_to & open_claims) != 64'd0;
  wire spill_hit = (spill & open_hi) != 64'd0;
  wire last_fail = tail_hit || (straddle && (open_next || !t_two_reg[open_buf] || spill_hit));

  // a segment joins whole, so an element of it that cannot join holds back the whole segment
  reg [RUN_MAX-1:0] in_last;
  reg [RUN_MAX-1:0] seg_fail;

  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      in_last[i]  = dr_step_reg[i*CNT_W+:CNT_W] == last_step;
      seg_fail[i] = dr_ni_reg || !(open_same || open_next) || (last_fail && in_last[i]);
      for (j = 0; j < RUN_MAX; j = j + 1) begin
        if (dr_left_reg[j] && elem_hit[j]
            && dr_step_reg[j*CNT_W+:CNT_W] == dr_step_reg[i*CNT_W+:CNT_W])
          seg_fail[i] = 1'b1;
      end
    end
  end

  // entries before the first that cannot join go to the open transaction, the rest start the
  // next one, which the last segment cuts again when it starts into the next line
  wire [RUN_MAX-1:0] one = {{RUN_MAX - 1{1'b0}}, 1'b1};
  wire [RUN_MAX-1:0] fail = dr_left_reg & seg_fail;
  wire [RUN_MAX-1:0] fail_first = fail & (~fail + one);
  wire has_fail = fail != {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] below_fail = fail_first - one;
  wire [RUN_MAX-1:0] joined = has_fail ? dr_left_reg & below_fail : dr_left_reg;
  wire first_in_last = (fail_first & in_last) != {RUN_MAX{1'b0}};
  wire new_two = straddle && first_in_last;
  wire has_cut = straddle && !first_in_last;
  wire [RUN_MAX-1:0] cut = dr_left_reg & in_last;
  wire [RUN_MAX-1:0] cut_first = cut & (~cut + one);
  wire [RUN_MAX-1:0] started = dr_left_reg & ~joined & (has_cut ? cut_first - one : {RUN_MAX{1'b1}});
  wire [5:0] fail_ofs = dr_ofs_reg[lowest_of_eight(fail)*6+:6];
  wire [5:0] cut_ofs = dr_ofs_reg[lowest_of_eight(cut)*6+:6];

  wire can_alloc = !t_used_reg[alloc_ptr_reg];
  wire v_ready;
  wire decide = dr_valid_reg && v_ready;
  wire ni_alloc = decide && dr_ni_reg && can_alloc && dr_left_reg != {RUN_MAX{1'b0}};
  wire seg_alloc = decide && !dr_ni_reg && has_fail && can_alloc;
  wire alloc = ni_alloc || seg_alloc;
  wire close_open = (decide && (dr_ni_reg || has_fail)) || (op_end && !ir_valid_reg && !dr_valid_reg);

  wire [RUN_MAX-1:0] take_join = decide && !dr_ni_reg ? joined : {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] take_new = ni_alloc ? dr_left_reg : seg_alloc ? started : {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] left_next = dr_left_reg & ~take_join & ~take_new;

  assign dr_done = decide && left_next == {RUN_MAX{1'b0}};

  // entries rise in address, so the starts of a run split at the offsets of its cut entries
  wire [63:0] below_fail_ofs = has_fail ? ~({64{1'b1}} << fail_ofs) : {64{1'b1}};
  wire [63:0] below_cut_ofs = has_cut ? ~({64{1'b1}} << cut_ofs) : {64{1'b1}};
  wire [63:0] join_starts = run_starts & below_fail_ofs;
  wire [63:0] new_starts = ni_alloc ? run_starts : run_starts & ~below_fail_ofs & below_cut_ofs;

  // the visit of this decision
  wire [RUN_MAX-1:0] visit = take_join | take_new;
  wire v_valid = visit != {RUN_MAX{1'b0}};
  wire [RUN_MAX-1:0] v_buf = (take_join & {RUN_MAX{open_buf}}) | (take_new & {RUN_MAX{alloc_ptr_reg}});
  wire [RUN_MAX-1:0] v_half = take_join & {RUN_MAX{open_next}};

  // transaction at the issue pointer
  wire issue = issue_ptr_reg;
  wire [1:0] busy;
  wire [RUN_MAX-1:0] issue_rep = t_rep_reg[issue*RUN_MAX+:RUN_MAX];
  wire [2:0] issue_cur = lowest_of_eight(issue_rep);
  wire [RUN_MAX-1:0] issue_cur_hot = issue_rep & (~issue_rep + one);
  wire [5:0] issue_ofs = t_ofs_reg[(issue*RUN_MAX+issue_cur)*6+:6];
  wire [CNT_W-1:0] issue_step = t_step_reg[(issue*RUN_MAX+issue_cur)*CNT_W+:CNT_W];
  wire [LINE_W-1:0] issue_line = t_line_reg[issue*LINE_W+:LINE_W];
  wire issue_ni = t_ni_reg[issue];
  wire issue_two = t_two_reg[issue];

  assign aw_valid = t_used_reg[issue] && !t_open_reg[issue] && !busy[issue] && !t_aw_done_reg[issue];
  assign aw_addr = {issue_line, issue_ni ? issue_ofs : 6'd0};
  assign aw_len = issue_ni ? 8'd0 : issue_two ? LEN_TWO : LEN_ONE;
  assign aw_single = issue_ni;
  assign aw_size = issue_ni ? {1'b0, eew_reg} : SIZE_PORT;
  assign aw_vstart = t_seg_reg[issue*VL_W+:VL_W] + {{VL_W - CNT_W{1'b0}}, issue_step};
  assign aw_tval = {t_vline_reg[issue*58+:58], issue_ofs};
  assign aw_page = issue_line[LINE_W-1:6];
  assign aw_first = issue_line[5:0];
  assign aw_last = issue_line[5:0] + {5'd0, issue_two};

  // strobes, the element starts of the beat spread over their elements
  wire [127:0] issue_claims = {t_claim_hi_reg[issue*64+:64], t_claim_lo_reg[issue*64+:64]};
  wire [127:0] issue_elem = {64'd0, 64'd1 << issue_ofs};
  wire [127:0] issue_starts = (issue_ni ? issue_elem : issue_claims) >> (w_beat_reg * BEAT_BYTES);
  wire w_end = issue_ni || w_beat_reg == (issue_two ? LAST_TWO : LAST_ONE);
  wire [11:0] issue_ofs_beat = {6'd0, issue_ofs} >> PB_LOG;
  reg [BEAT_BYTES-1:0] beat_strb;
  reg [5:0] strb_from;

  always @* begin
    for (i = 0; i < BEAT_BYTES; i = i + 1) begin
      strb_from = i[5:0] & ~((6'd1 << eew_reg) - 6'd1);
      beat_strb[i] = issue_starts[{1'b0, strb_from}];
    end
  end

  assign w_valid = t_used_reg[issue] && t_aw_done_reg[issue] && !t_w_done_reg[issue];
  assign w_strb  = beat_strb;

  wire ni_more = issue_ni && (issue_rep & ~issue_cur_hot) != {RUN_MAX{1'b0}};
  wire issue_free = b_take && !ni_more;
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
      .v_group(dr_group),
      .v_buf(v_buf),
      .v_half(v_half),
      .row_valid(row_valid),
      .row_ready(row_ready),
      .row_index(row_index),
      .row_pop(row_pop),
      .row_filled(row_filled),
      .row_data(row_data),
      .rd_buf(issue),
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
      open_same_reg <= 1'b0;
      open_next_reg <= 1'b0;
    end else begin
      if (in_take) ir_valid_reg <= 1'b1;
      else if (ir_leave) ir_valid_reg <= 1'b0;

      if (dr_load) dr_valid_reg <= 1'b1;
      else if (dr_done) dr_valid_reg <= 1'b0;

      // a transaction opened by a decide holds the line of the run in decide
      if (dr_load) begin
        open_same_reg <= load_same;
        open_next_reg <= load_next;
      end else if (alloc || close_open) begin
        open_same_reg <= seg_alloc && !has_cut;
        open_next_reg <= 1'b0;
      end

      if (close_open) t_open_reg <= 2'b00;
      if (alloc) begin
        t_used_reg[alloc_ptr_reg] <= 1'b1;
        t_open_reg[alloc_ptr_reg] <= seg_alloc && !has_cut;
        alloc_ptr_reg <= !alloc_ptr_reg;
      end
      if (issue_free) begin
        t_used_reg[issue] <= 1'b0;
        issue_ptr_reg <= !issue_ptr_reg;
      end
    end
  end

  // payload registers. A line is taken only while its op is the oldest store, so the op's field
  // count and register group size are captured with it, off the op queue's head select
  always @(posedge clk) begin
    if (in_take) begin
      eew_reg <= in_eew;
      nf_reg <= sth_nf;
      emul_reg <= sth_emul;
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
    end else if (decide) begin
      dr_left_reg <= left_next;
    end

    if (decide && !dr_ni_reg && open_any) begin
      if (open_next) t_claim_hi_reg[open_buf*64+:64] <= open_hi | join_starts;
      else t_claim_lo_reg[open_buf*64+:64] <= open_lo | join_starts;
    end
    if (alloc) begin
      t_ni_reg[alloc_ptr_reg] <= ni_alloc;
      t_two_reg[alloc_ptr_reg] <= seg_alloc && new_two;
      t_aw_done_reg[alloc_ptr_reg] <= 1'b0;
      t_w_done_reg[alloc_ptr_reg] <= 1'b0;
      t_line_reg[alloc_ptr_reg*LINE_W+:LINE_W] <= dr_line_reg;
      t_claim_lo_reg[alloc_ptr_reg*64+:64] <= new_starts;
      t_claim_hi_reg[alloc_ptr_reg*64+:64] <= 64'd0;
      t_vline_reg[alloc_ptr_reg*58+:58] <= dr_vline_reg;
      t_seg_reg[alloc_ptr_reg*VL_W+:VL_W] <= dr_seg_reg;
      t_ofs_reg[alloc_ptr_reg*RUN_MAX*6+:RUN_MAX*6] <= dr_ofs_reg;
      t_step_reg[alloc_ptr_reg*RUN_MAX*CNT_W+:RUN_MAX*CNT_W] <= dr_step_reg;
      t_rep_reg[alloc_ptr_reg*RUN_MAX+:RUN_MAX] <= ni_alloc ? dr_left_reg : fail_first;
    end

    if (aw_take) begin
      t_aw_done_reg[issue] <= 1'b1;
      w_beat_reg <= issue_ni ? issue_ofs_beat[TB_W-1:0] : {TB_W{1'b0}};
    end
    if (w_load) begin
      w_beat_reg <= w_beat_reg + TB_ONE;
      if (w_end) t_w_done_reg[issue] <= 1'b1;
    end
    if (b_take && ni_more) begin
      t_rep_reg[issue*RUN_MAX+:RUN_MAX] <= issue_rep & ~issue_cur_hot;
      t_aw_done_reg[issue] <= 1'b0;
      t_w_done_reg[issue] <= 1'b0;
    end
  end

  assign idle = !ir_valid_reg && !dr_valid_reg && t_used_reg == 2'b00 && asm_idle;
  assign drained = !ir_valid_reg && !dr_valid_reg && t_used_reg == (2'b01 << issue) && asm_idle
      && !ni_more;

  wire unused_bits = &{1'b0, in_vaddr[5:0], entry_seg_bytes, field_regs, issue_starts, issue_ofs_beat};

endmodule
