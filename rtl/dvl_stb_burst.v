`include "dvl_defs.vh"

module dvl_stb_burst #(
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
    sth_vhi,

    in_valid,
    in_ready,
    in_line,
    in_ni,
    in_elem,
    in_ofs,
    in_map,
    in_eew,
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
    row_real,
    row_pop,
    row_filled,
    row_window,
    rotate,

    idle,
    drained
);

  `include "dvl_params.vh"

  localparam PB_LOG = $clog2(BEAT_BYTES);
  localparam RB_LOG = $clog2(ROW_BYTES);
  localparam GB_W = $clog2(VLEN);
  localparam GROW_W = GB_W - RB_LOG;
  localparam SPAN_W = GB_W + 2;
  localparam TROW_W = SPAN_W - RB_LOG;
  localparam WIN_ROWS = (BEAT_BYTES >= ROW_BYTES) ? BEAT_BYTES / ROW_BYTES + 1 : 2;
  localparam WIN_BYTES = (BEAT_BYTES > ROW_BYTES) ? BEAT_BYTES : ROW_BYTES;
  localparam POP_W = $clog2(WIN_ROWS + 1);
  localparam BI_W = 12 - PB_LOG;
  localparam LINE_SHIFT = 6 - PB_LOG;
  localparam MQ_DEPTH = 4;
  localparam MQ_W = 2;
  localparam PAGE_W = LINE_W - 6;
  localparam BEAT_ROWS = (BEAT_BYTES >= ROW_BYTES) ? BEAT_BYTES / ROW_BYTES : 1;
  localparam WIN_TAIL = WIN_ROWS - 1;
  localparam [BI_W-1:0] BEAT_MASK = BEATS[BI_W-1:0] - 1'b1;
  localparam [BI_W-1:0] BI_ONE = {{BI_W - 1{1'b0}}, 1'b1};
  localparam [POP_W-1:0] POP_LAST = WIN_ROWS[POP_W-1:0];
  localparam [POP_W-1:0] POP_BEAT = BEAT_ROWS[POP_W-1:0];
  localparam [TROW_W-1:0] ROW_TAIL = WIN_TAIL[TROW_W-1:0];
  localparam [TROW_W-1:0] TROW_ONE = {{TROW_W - 1{1'b0}}, 1'b1};
  localparam [MQ_W-1:0] MQ_ONE = {{MQ_W - 1{1'b0}}, 1'b1};
  localparam [MQ_W:0] MQ_FULL = MQ_DEPTH[MQ_W:0];
  localparam [2:0] SIZE_PORT = AXI_SIZE[2:0];

  input clk;
  input rst;

  input purge;
  input op_end;
  input [63:0] sth_vhi;

  // live lines of a contiguous op
  input in_valid;
  output in_ready;
  input [LINE_W-1:0] in_line;
  input in_ni;
  input [VL_W-1:0] in_elem;
  input [5:0] in_ofs;
  input [63:0] in_map;
  input [1:0] in_eew;
  input [63:0] in_vaddr;

  // next transaction and its fault and response report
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

  // row stream
  output row_valid;
  input row_ready;
  output [GROW_W-1:0] row_index;
  output row_real;
  output [POP_W-1:0] row_pop;
  input [WIN_ROWS-1:0] row_filled;
  input [8*WIN_BYTES-1:0] row_window;
  output [RB_LOG-1:0] rotate;

  output idle;
  output drained;

  integer i;

  // op constants (memory byte a is group byte a + delta)
  reg op_on_reg;
  reg [1:0] eew_reg;
  reg [TROW_W-1:0] shift_reg;
  reg [RB_LOG-1:0] rotate_reg;
  reg [TROW_W-1:0] lo_row_reg;
  reg [TROW_W-1:0] span_reg;

  wire [VL_W+2:0] first_bytes = {3'b000, in_elem} << in_eew;
  wire [SPAN_W-1:0] delta = first_bytes[SPAN_W-1:0] - in_vaddr[SPAN_W-1:0];
  wire [SPAN_W-1:0] hi_bytes = sth_vhi[SPAN_W-1:0] + delta;

  // line register
  reg lr_valid_reg;
  reg [LINE_W-1:0] lr_line_reg;
  reg lr_ni_reg;
  reg [VL_W-1:0] lr_elem_reg;
  reg [5:0] lr_ofs_reg;
  reg [63:0] lr_map_reg;
  reg [63:0] lr_vaddr_reg;
  reg lr_vhi_page_reg;
  reg [6:0] lr_cursor_reg;

  // transactions, two in flight or prepared
  reg [1:0] d_valid_reg;
  reg [1:0] d_single_reg;
  reg [1:0] d_closed_reg;
  reg [1:0] d_aw_done_reg;
  reg [1:0] d_w_done_reg;
  reg [1:0] d_req_done_reg;
  reg [2*PAGE_W-1:0] d_page_reg;
  reg [2*12-1:0] d_ofs_reg;
  reg [2*8-1:0] d_len_reg;
  reg [2*6-1:0] d_end_line_reg;
  reg [2*52-1:0] d_vpage_reg;
  reg [2*VL_W-1:0] d_vstart_reg;
  reg [2*BEAT_BYTES-1:0] d_strb_reg;
  reg [2*TROW_W-1:0] d_row_first_reg;
  reg [2*TROW_W-1:0] d_row_last_reg;
  reg d_head_reg;
  reg d_tail_reg;
  reg [1:0] d_count_reg;

  // line strobes of the bursts, in line order
  reg [MQ_DEPTH-1:0] mq_slot_reg;
  reg [MQ_DEPTH*6-1:0] mq_line_reg;
  reg [MQ_DEPTH*64-1:0] mq_map_reg;
  reg [MQ_W-1:0] mq_head_reg;
  reg [MQ_W-1:0] mq_tail_reg;
  reg [MQ_W:0] mq_count_reg;

  wire d_last = !d_tail_reg;
  wire d_any = d_count_reg != 2'd0;
  wire slot_free = d_count_reg != 2'd2;
  wire mq_space = mq_count_reg != MQ_FULL;

  // a live line joins the open burst of its page or starts the next one
  wire cont = !lr_ni_reg && d_any && !d_single_reg[d_last] && !d_closed_reg[d_last]
      && d_vpage_reg[d_last*52+:52] == lr_vaddr_reg[63:12]
      && lr_vaddr_reg[11:6] <= d_end_line_reg[d_last*6+:6];
  wire take_cont = lr_valid_reg && !lr_ni_reg && cont && mq_space;
  wire take_new = lr_valid_reg && !lr_ni_reg && !cont && slot_free && mq_space;

  // burst end at the lowest of the store's last byte, the page end and the next 256-beat boundary
  wire [BI_W-1:0] start_beat = lr_vaddr_reg[11:PB_LOG];
  wire [BI_W-1:0] vhi_beat = lr_vhi_page_reg ? sth_vhi[11:PB_LOG] : {BI_W{1'b1}};
  wire [BI_W-1:0] chunk_end;

  generate
    if (BI_W > 8) begin : g_chunks
      assign chunk_end = {start_beat[BI_W-1:8], 8'hff};
    end else begin : g_page
      assign chunk_end = {BI_W{1'b1}};
    end
  endgenerate

  wire [BI_W-1:0] end_beat = vhi_beat < chunk_end ? vhi_beat : chunk_end;
  wire [BI_W-1:0] beats_less = end_beat - start_beat;
  wire [BI_W+7:0] beats_wide = {8'd0, beats_less};
  wire [7:0] burst_len = beats_wide[7:0];
  wire [BI_W-1:0] end_line_wide = end_beat >> LINE_SHIFT;
  wire [SPAN_W-1:0] burst_start = {lr_vaddr_reg[SPAN_W-1:PB_LOG], {PB_LOG{1'b0}}};
  wire [SPAN_W-1:0] burst_stop = burst_start + ({{SPAN_W - 8{1'b0}}, burst_len} << PB_LOG);
  wire [TROW_W-1:0] burst_row_first = burst_start[SPAN_W-1:RB_LOG] + shift_reg;
  wire [TROW_W-1:0] burst_row_last = burst_stop[SPAN_W-1:RB_LOG] + shift_reg + ROW_TAIL;

  // non-idempotent lines, one single-beat transaction per active element in address order
  wire [63:0] ni_rest = lr_cursor_reg[6] ? 64'd0 : lr_map_reg & ({64{1'b1}} << lr_cursor_reg[5:0]);
  wire ni_found = ni_rest != 64'd0;
  reg [5:0] ni_ofs;

  always @* begin
    ni_ofs = 6'd0;
    for (i = 63; i >= 0; i = i - 1) begin
      if (ni_rest[i]) ni_ofs = i[5:0];
    end
  end

  wire ni_alloc = lr_valid_reg && lr_ni_reg && ni_found && slot_free;
  wire [6:0] ni_next = {1'b0, ni_ofs} + ({6'd0, 1'b1} << eew_reg);
  wire [5:0] ni_steps = ni_ofs - lr_ofs_reg;
  wire [VL_W-1:0] ni_elem = lr_elem_reg + {{VL_W - 6{1'b0}}, ni_steps >> eew_reg};
  wire [SPAN_W-1:0] ni_byte = {lr_vaddr_reg[SPAN_W-1:6], ni_ofs};
  wire [SPAN_W-1:0] ni_start = {ni_byte[SPAN_W-1:PB_LOG], {PB_LOG{1'b0}}};
  wire [TROW_W-1:0] ni_row_first = ni_start[SPAN_W-1:RB_LOG] + shift_reg;
  reg [7:0] eew_ones;

  always @* begin
    case (eew_reg)
      2'd0: eew_ones = 8'h01;
      2'd1: eew_ones = 8'h03;
      2'd2: eew_ones = 8'h0f;
      default: eew_ones = 8'hff;
    endcase
  end

  wire [BEAT_BYTES+7:0] ni_strb_wide = {{BEAT_BYTES{1'b0}}, eew_ones} << ni_ofs[PB_LOG-1:0];

  wire lr_done = take_cont || take_new || (lr_valid_reg && lr_ni_reg && !ni_found);
  wire alloc = take_new || ni_alloc;
  wire in_take = in_valid && in_ready;

  assign in_ready = !lr_valid_reg || lr_done;

  // row requests, every transaction's rows in order
  reg rq_ptr_reg;
  reg rq_on_reg;
  reg [TROW_W-1:0] rq_row_reg;

  // a transaction requests its first row in the cycle it takes its slot
  wire [TROW_W-1:0] new_row_first = ni_alloc ? ni_row_first : burst_row_first;
  wire [TROW_W-1:0] new_row_last = ni_alloc ? ni_row_first + ROW_TAIL : burst_row_last;
  wire rq_slot = d_valid_reg[rq_ptr_reg];
  wire rq_fresh = alloc && !rq_slot && d_tail_reg == rq_ptr_reg;
  wire rq_have = rq_slot && !d_req_done_reg[rq_ptr_reg] || rq_fresh;
  wire [TROW_W-1:0] rq_first = rq_slot ? d_row_first_reg[rq_ptr_reg*TROW_W+:TROW_W] : new_row_first;
  wire [TROW_W-1:0] rq_last = rq_slot ? d_row_last_reg[rq_ptr_reg*TROW_W+:TROW_W] : new_row_last;
  wire [TROW_W-1:0] rq_row = rq_on_reg ? rq_row_reg : rq_first;
  wire rq_end = rq_row == rq_last;
  wire [TROW_W-1:0] rq_offset = rq_row - lo_row_reg;
  wire rq_take = row_valid && row_ready;

  assign row_valid = rq_have && !purge;
  assign row_index = rq_row[GROW_W-1:0];
  assign row_real  = rq_offset <= span_reg;
  assign rotate    = rotate_reg;

  // beats of the head transaction
  reg [BI_W-1:0] w_beat_reg;
  reg [7:0] w_left_reg;

  wire d_head = d_head_reg;
  wire w_active = d_valid_reg[d_head] && d_aw_done_reg[d_head] && !d_w_done_reg[d_head];
  wire [BI_W-1:0] beat_line_wide = w_beat_reg >> LINE_SHIFT;
  wire [5:0] beat_line = beat_line_wide[5:0];
  wire [BI_W-1:0] beat_in_line = w_beat_reg & BEAT_MASK;
  wire beat_line_end = beat_in_line == BEAT_MASK;
  wire w_end = w_left_reg == 8'd0;

  wire mq_any = mq_count_reg != {MQ_W + 1{1'b0}};
  wire [63:0] mq_map = mq_map_reg[mq_head_reg*64+:64];
  wire mq_match = mq_any && mq_slot_reg[mq_head_reg] == d_head
      && mq_line_reg[mq_head_reg*6+:6] == beat_line;
  wire [63:0] mq_beat = mq_map >> (beat_in_line * BEAT_BYTES);

  // a line with no request has no active byte, which is known once a later line or the op end is seen
  wire closed = d_closed_reg[d_head] || (op_end && !lr_valid_reg);
  wire strb_known = d_single_reg[d_head] || mq_any || closed;

  // with no rotation the last row of the window holds no byte of the beat, and only the last beat
  // pops it
  wire [WIN_ROWS-1:0] row_needed = {rotate_reg != {RB_LOG{1'b0}} || w_end, {WIN_ROWS - 1{1'b1}}};
  wire window_filled = (row_filled & row_needed) == row_needed;

  assign w_valid = w_active && window_filled && strb_known;
  assign w_strb = d_single_reg[d_head] ? d_strb_reg[d_head*BEAT_BYTES+:BEAT_BYTES]
      : mq_match ? mq_beat[BEAT_BYTES-1:0] : {BEAT_BYTES{1'b0}};

  wire sub_end;

  generate
    if (BEAT_BYTES >= ROW_BYTES) begin : g_wide_beat
      assign w_data  = row_window[AXI_DATA_W-1:0];
      assign sub_end = 1'b1;
    end else begin : g_narrow_beat
      wire [RB_LOG-PB_LOG-1:0] sub = w_beat_reg[RB_LOG-PB_LOG-1:0];
      assign w_data  = row_window[sub*AXI_DATA_W+:AXI_DATA_W];
      assign sub_end = &sub;
    end
  endgenerate

  wire [POP_W-1:0] beat_pop = (BEAT_BYTES >= ROW_BYTES || sub_end) ? POP_BEAT : {POP_W{1'b0}};

  assign row_pop = !w_load ? {POP_W{1'b0}} : w_end ? POP_LAST : beat_pop;
  wire mq_pop = w_load && mq_match && (w_end || beat_line_end);
  wire mq_push = take_cont || take_new;

  // next transaction
  wire [11:0] head_ofs = d_ofs_reg[d_head*12+:12];
  wire [PAGE_W-1:0] head_page = d_page_reg[d_head*PAGE_W+:PAGE_W];
  wire [11:0] head_beat_addr = {head_ofs[11:PB_LOG], {PB_LOG{1'b0}}};

  assign aw_valid = d_valid_reg[d_head] && !d_aw_done_reg[d_head];
  assign aw_single = d_single_reg[d_head];
  assign aw_addr = {head_page, aw_single ? head_ofs : head_beat_addr};
  assign aw_len = aw_single ? 8'd0 : d_len_reg[d_head*8+:8];
  assign aw_size = aw_single ? {1'b0, eew_reg} : SIZE_PORT;
  assign aw_vstart = d_vstart_reg[d_head*VL_W+:VL_W];
  assign aw_tval = {d_vpage_reg[d_head*52+:52], head_ofs};
  assign aw_page = head_page;
  assign aw_first = head_ofs[11:6];
  assign aw_last = aw_single ? head_ofs[11:6] : d_end_line_reg[d_head*6+:6];

  // control state
  always @(posedge clk) begin
    if (rst || purge) begin
      op_on_reg <= 1'b0;
      lr_valid_reg <= 1'b0;
      d_valid_reg <= 2'b00;
      d_head_reg <= 1'b0;
      d_tail_reg <= 1'b0;
      d_count_reg <= 2'd0;
      mq_head_reg <= {MQ_W{1'b0}};
      mq_tail_reg <= {MQ_W{1'b0}};
      mq_count_reg <= {MQ_W + 1{1'b0}};
      rq_ptr_reg <= 1'b0;
      rq_on_reg <= 1'b0;
    end else begin
      if (in_take) begin
        op_on_reg <= 1'b1;
        lr_valid_reg <= 1'b1;
      end else if (lr_done) begin
        lr_valid_reg <= 1'b0;
      end

      if (alloc) begin
        d_valid_reg[d_tail_reg] <= 1'b1;
        d_tail_reg <= !d_tail_reg;
      end
      if (b_take) begin
        d_valid_reg[d_head_reg] <= 1'b0;
        d_head_reg <= !d_head_reg;
      end
      d_count_reg <= d_count_reg + {1'b0, alloc} - {1'b0, b_take};

      if (mq_push) mq_tail_reg <= mq_tail_reg + MQ_ONE;
      if (mq_pop) mq_head_reg <= mq_head_reg + MQ_ONE;
      mq_count_reg <= mq_count_reg + {{MQ_W{1'b0}}, mq_push} - {{MQ_W{1'b0}}, mq_pop};

      if (rq_take) begin
        rq_on_reg <= !rq_end;
        if (rq_end) rq_ptr_reg <= !rq_ptr_reg;
      end
    end
  end

  // payload and per-transaction flags, each used only under the valid bits above
  always @(posedge clk) begin
    if (in_take && !op_on_reg) begin
      eew_reg <= in_eew;
      shift_reg <= delta[SPAN_W-1:RB_LOG];
      rotate_reg <= delta[RB_LOG-1:0];
      lo_row_reg <= first_bytes[SPAN_W-1:RB_LOG];
      span_reg <= hi_bytes[SPAN_W-1:RB_LOG] - first_bytes[SPAN_W-1:RB_LOG];
    end

    if (in_take) begin
      lr_line_reg <= in_line;
      lr_ni_reg <= in_ni;
      lr_elem_reg <= in_elem;
      lr_ofs_reg <= in_ofs;
      lr_map_reg <= in_map;
      lr_vaddr_reg <= in_vaddr;
      lr_vhi_page_reg <= in_vaddr[63:12] == sth_vhi[63:12];
      lr_cursor_reg <= {1'b0, in_ofs};
    end else if (ni_alloc) begin
      lr_cursor_reg <= ni_next;
    end

    if (alloc) begin
      if (d_any) d_closed_reg[d_last] <= 1'b1;
      d_closed_reg[d_tail_reg] <= 1'b0;
      d_aw_done_reg[d_tail_reg] <= 1'b0;
      d_w_done_reg[d_tail_reg] <= 1'b0;
      d_req_done_reg[d_tail_reg] <= 1'b0;
      d_single_reg[d_tail_reg] <= ni_alloc;
      d_page_reg[d_tail_reg*PAGE_W+:PAGE_W] <= lr_line_reg[LINE_W-1:6];
      d_vpage_reg[d_tail_reg*52+:52] <= lr_vaddr_reg[63:12];
      if (ni_alloc) begin
        d_ofs_reg[d_tail_reg*12+:12] <= {lr_vaddr_reg[11:6], ni_ofs};
        d_len_reg[d_tail_reg*8+:8] <= 8'd0;
        d_end_line_reg[d_tail_reg*6+:6] <= lr_vaddr_reg[11:6];
        d_vstart_reg[d_tail_reg*VL_W+:VL_W] <= ni_elem;
        d_strb_reg[d_tail_reg*BEAT_BYTES+:BEAT_BYTES] <= ni_strb_wide[BEAT_BYTES-1:0];
        d_row_first_reg[d_tail_reg*TROW_W+:TROW_W] <= ni_row_first;
        d_row_last_reg[d_tail_reg*TROW_W+:TROW_W] <= new_row_last;
      end else begin
        d_ofs_reg[d_tail_reg*12+:12] <= lr_vaddr_reg[11:0];
        d_len_reg[d_tail_reg*8+:8] <= burst_len;
        d_end_line_reg[d_tail_reg*6+:6] <= end_line_wide[5:0];
        d_vstart_reg[d_tail_reg*VL_W+:VL_W] <= lr_elem_reg;
        d_row_first_reg[d_tail_reg*TROW_W+:TROW_W] <= burst_row_first;
        d_row_last_reg[d_tail_reg*TROW_W+:TROW_W] <= burst_row_last;
      end
    end
    if (op_end && !lr_valid_reg && d_any) d_closed_reg[d_last] <= 1'b1;

    if (aw_take) begin
      d_aw_done_reg[d_head_reg] <= 1'b1;
      w_beat_reg <= head_ofs[11:PB_LOG];
      w_left_reg <= aw_len;
    end
    if (w_load) begin
      w_beat_reg <= w_beat_reg + BI_ONE;
      w_left_reg <= w_left_reg - 8'd1;
      if (w_end) d_w_done_reg[d_head_reg] <= 1'b1;
    end

    if (rq_take) begin
      rq_row_reg <= rq_row + TROW_ONE;
      if (rq_end) d_req_done_reg[rq_ptr_reg] <= 1'b1;
    end

    if (mq_push) begin
      mq_slot_reg[mq_tail_reg] <= take_cont ? d_last : d_tail_reg;
      mq_line_reg[mq_tail_reg*6+:6] <= lr_vaddr_reg[11:6];
      mq_map_reg[mq_tail_reg*64+:64] <= lr_map_reg;
    end
  end

  assign idle = !lr_valid_reg && d_count_reg == 2'd0 && mq_count_reg == {MQ_W + 1{1'b0}};
  assign drained = !lr_valid_reg && d_count_reg == 2'd1 && mq_count_reg == {MQ_W + 1{1'b0}};

  wire unused_bits = &{
    1'b0,
    first_bytes,
    hi_bytes,
    lr_line_reg[5:0],
    beats_wide,
    end_line_wide,
    burst_stop,
    ni_byte,
    ni_start,
    mq_beat,
    ni_strb_wide,
    beat_line_wide
  };

endmodule
