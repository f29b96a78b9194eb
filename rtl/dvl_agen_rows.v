module dvl_agen_rows #(
    parameter DATA_W = 512,
    parameter PREG_W = 6,
    parameter GROW_W = 8,
    parameter ROW_W = 1,
    parameter ROWS_LOG = 1,
    parameter DEPTH = 4
) (
    clk,
    rst,

    next_load,
    next_need,
    next_preg,
    next_first,
    next_last,
    op_take,
    op_done,
    op_stop,

    rd_valid,
    rd_ready,
    rd_preg,
    rd_row,
    rd_next,
    rsp_valid,
    rsp_data,

    head_valid,
    head_data,
    pop,

    held
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH) + 2;

  input clk;
  input rst;

  // rows of the next op, and the op handoff in the sequencer
  input next_load;
  input next_need;
  input [PREG_W-1:0] next_preg;
  input [GROW_W-1:0] next_first;
  input [GROW_W-1:0] next_last;
  input op_take;
  input op_done;
  input op_stop;

  // row reads
  output rd_valid;
  input rd_ready;
  output [PREG_W-1:0] rd_preg;
  output [ROW_W-1:0] rd_row;
  output rd_next;
  input rsp_valid;
  input [DATA_W-1:0] rsp_data;

  // oldest row of the current op
  output head_valid;
  output [DATA_W-1:0] head_data;
  input pop;

  output [CNT_W-1:0] held;

  // row reader, the current op first and then the next one
  reg cur_on_reg;
  reg [PREG_W-1:0] cur_preg_reg;
  reg [GROW_W-1:0] cur_row_reg;
  reg [GROW_W-1:0] cur_last_reg;
  reg next_on_reg;
  reg next_started_reg;
  reg [PREG_W-1:0] next_preg_reg;
  reg [GROW_W-1:0] next_row_reg;
  reg [GROW_W-1:0] next_last_reg;
  reg [CNT_W-1:0] next_mark_reg;

  // rows requested, rows popped, and the first row of the current op
  reg [CNT_W-1:0] req_count_reg;
  reg [CNT_W-1:0] pop_count_reg;
  reg [CNT_W-1:0] target_reg;
  reg skip_reg;

  reg [DEPTH*DATA_W-1:0] buf_reg;
  reg [PTR_W-1:0] buf_head_reg;
  reg [PTR_W-1:0] buf_tail_reg;
  reg [CNT_W-1:0] buf_count_reg;
  reg [CNT_W-1:0] flight_reg;

  wire [CNT_W-1:0] space_used = buf_count_reg + flight_reg;
  wire room = space_used < DEPTH[CNT_W-1:0];
  // a stopped op reads no further rows, even while the sequencer still holds it
  wire read_cur = cur_on_reg && !op_done && !op_stop;
  wire read_next = !cur_on_reg && next_on_reg && !op_take;
  wire [GROW_W-1:0] read_row = read_cur ? cur_row_reg : next_row_reg;
  wire [PREG_W-1:0] read_base = read_cur ? cur_preg_reg : next_preg_reg;
  wire [PREG_W+GROW_W-1:0] read_reg_index = {{PREG_W{1'b0}}, read_row} >> ROWS_LOG;
  wire [GROW_W-1:0] read_row_index = read_row & ~({GROW_W{1'b1}} << ROWS_LOG);

  assign rd_valid = !rst && room && (read_cur || read_next);
  assign rd_preg  = read_base + read_reg_index[PREG_W-1:0];
  assign rd_row   = read_row_index[ROW_W-1:0];
  assign rd_next  = !read_cur;

  wire rd_take = rd_valid && rd_ready;
  wire take_cur = rd_take && read_cur;
  wire take_next = rd_take && read_next;

  // rows of ended ops are dropped ahead of the current op's first row
  wire skip_on = skip_reg && pop_count_reg != target_reg;
  wire discard = skip_on && buf_count_reg != {CNT_W{1'b0}};
  wire buf_pop = discard || pop;
  wire [CNT_W-1:0] done_target = next_started_reg ? next_mark_reg : req_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      cur_on_reg <= 1'b0;
      next_on_reg <= 1'b0;
      next_started_reg <= 1'b0;
      req_count_reg <= {CNT_W{1'b0}};
      pop_count_reg <= {CNT_W{1'b0}};
      target_reg <= {CNT_W{1'b0}};
      skip_reg <= 1'b0;
      buf_head_reg <= {PTR_W{1'b0}};
      buf_tail_reg <= {PTR_W{1'b0}};
      buf_count_reg <= {CNT_W{1'b0}};
      flight_reg <= {CNT_W{1'b0}};
    end else begin
      req_count_reg <= req_count_reg + {{CNT_W - 1{1'b0}}, rd_take};
      pop_count_reg <= pop_count_reg + {{CNT_W - 1{1'b0}}, buf_pop};
      flight_reg <= flight_reg + {{CNT_W - 1{1'b0}}, rd_take} - {{CNT_W - 1{1'b0}}, rsp_valid};
      buf_count_reg <= buf_count_reg + {{CNT_W - 1{1'b0}}, rsp_valid} - {{CNT_W - 1{1'b0}}, buf_pop};
      if (rsp_valid) buf_tail_reg <= buf_tail_reg + 1'b1;
      if (buf_pop) buf_head_reg <= buf_head_reg + 1'b1;

      if (take_cur && cur_row_reg == cur_last_reg) cur_on_reg <= 1'b0;
      if (take_next) begin
        next_started_reg <= 1'b1;
        if (next_row_reg == next_last_reg) next_on_reg <= 1'b0;
      end
      if (take_next && !next_started_reg) next_mark_reg <= req_count_reg;

      if (!skip_on) skip_reg <= 1'b0;
      if (op_done) begin
        cur_on_reg <= 1'b0;
        target_reg <= done_target;
        skip_reg   <= 1'b1;
      end
      if (op_take) begin
        cur_on_reg <= next_on_reg;
        next_on_reg <= 1'b0;
        next_started_reg <= 1'b0;
      end
      if (next_load) begin
        next_on_reg <= next_need;
        next_started_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_valid) buf_reg[buf_tail_reg*DATA_W+:DATA_W] <= rsp_data;
    if (take_cur) cur_row_reg <= cur_row_reg + 1'b1;
    if (take_next) next_row_reg <= next_row_reg + 1'b1;
    if (op_take) begin
      cur_preg_reg <= next_preg_reg;
      cur_row_reg  <= next_row_reg;
      cur_last_reg <= next_last_reg;
    end
    if (next_load) begin
      next_preg_reg <= next_preg;
      next_row_reg  <= next_first;
      next_last_reg <= next_last;
    end
  end

  assign head_valid = buf_count_reg != {CNT_W{1'b0}} && !skip_on;
  assign head_data = buf_reg[buf_head_reg*DATA_W+:DATA_W];
  assign held = space_used;

  wire unused_bits = &{1'b0, read_reg_index[PREG_W+GROW_W-1:PREG_W], read_row_index};

endmodule
