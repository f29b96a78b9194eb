`include "dvl_defs.vh"

module dvl_trk #(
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

    s_flush_valid,
    s_flush_age,
    s_commit_valid,
    s_commit_age,
    cancel_valid,
    cancel_age,
    st_wdone_valid,
    st_wdone_page,
    st_wdone_first,
    st_wdone_last,

    slot_alloc_valid,
    slot_alloc_ready,
    slot_tail,
    slot_head,
    slot_pl_last,
    slot_pl_kind,
    slot_pl_elem,
    slot_pl_ofs,
    slot_pl_map,
    slot_pl_beats,
    slot_pl_count,
    slot_pl_vline,
    slot_pl_eew,
    slot_pl_emap,
    slot_pl_seg,
    slot_pl_field,

    tk_valid,
    tk_ready,
    tk_age,
    tk_slot,
    tk_fill,
    tk_cause,
    tk_line,
    tk_ni,

    ld_ar_valid,
    ld_ar_ready,
    ld_ar_id,
    ld_ar_addr,
    ld_ar_single,
    ld_ar_size,
    ld_r_valid,
    ld_r_ready,
    ld_r_id,
    ld_r_data,
    ld_r_err,
    ld_r_last,

    wb_valid,
    wb_ready,
    wb_fill,
    wb_err,
    wb_cause,
    wb_beat,
    wb_err_ofs,
    wb_err_single,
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

    idle
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam PTR_W = SLOT_W + 1;
  localparam HEAD_PL_W = VL_W + 3 + 1 + `DVL_REQ_W + VL_W + 6 + MAP_W + COUNT_W + 58;
  localparam PL_W = 3 + HEAD_PL_W;
  localparam DADDR_W = (BEATS > 1) ? SLOT_W + BEAT_W : SLOT_W;
  localparam REF_W = SLOT_W + 1;

  input clk;
  input rst;

  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;
  // commit gates non-idempotent requests in the tlb, ahead of this unit
  /* verilator lint_off UNUSEDSIGNAL */
  input s_commit_valid;
  input [AGE_W-1:0] s_commit_age;
  /* verilator lint_on UNUSEDSIGNAL */
  input cancel_valid;
  // a cancellation only marks trackers no-merge, and requests already here are filled live
  /* verilator lint_off UNUSEDSIGNAL */
  input [AGE_W-1:0] cancel_age;
  /* verilator lint_on UNUSEDSIGNAL */
  input st_wdone_valid;
  input [LINE_W-7:0] st_wdone_page;
  input [5:0] st_wdone_first;
  input [5:0] st_wdone_last;

  input slot_alloc_valid;
  output slot_alloc_ready;
  output [SLOT_W-1:0] slot_tail;
  output [SLOT_W-1:0] slot_head;
  input slot_pl_last;
  input [`DVL_REQ_W-1:0] slot_pl_kind;
  input [VL_W-1:0] slot_pl_elem;
  input [5:0] slot_pl_ofs;
  input [MAP_W-1:0] slot_pl_map;
  input [BEATS-1:0] slot_pl_beats;
  input [COUNT_W-1:0] slot_pl_count;
  input [63:6] slot_pl_vline;
  input [1:0] slot_pl_eew;
  input slot_pl_emap;
  input [VL_W-1:0] slot_pl_seg;
  input [2:0] slot_pl_field;

  input tk_valid;
  output tk_ready;
  input [AGE_W-1:0] tk_age;
  input [SLOT_W-1:0] tk_slot;
  input [`DVL_FILL_W-1:0] tk_fill;
  input [`DVL_CAUSE_W-1:0] tk_cause;
  input [LINE_W-1:0] tk_line;
  input tk_ni;

  output ld_ar_valid;
  input ld_ar_ready;
  output [TRK_W-1:0] ld_ar_id;
  output [PA_W-1:0] ld_ar_addr;
  output ld_ar_single;
  output [2:0] ld_ar_size;
  input ld_r_valid;
  output ld_r_ready;
  input [TRK_W-1:0] ld_r_id;
  input [AXI_DATA_W-1:0] ld_r_data;
  input ld_r_err;
  // the tracker's beat count marks the last beat, and the checker compares it with rlast
  /* verilator lint_off UNUSEDSIGNAL */
  input ld_r_last;
  /* verilator lint_on UNUSEDSIGNAL */

  output wb_valid;
  input wb_ready;
  output [`DVL_FILL_W-1:0] wb_fill;
  output wb_err;
  output [`DVL_CAUSE_W-1:0] wb_cause;
  output [BEAT_W-1:0] wb_beat;
  output [5:0] wb_err_ofs;
  output wb_err_single;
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

  output idle;

  // ring
  reg  [           PTR_W-1:0] head_reg;
  reg  [           PTR_W-1:0] tail_reg;
  reg                         ready_reg;
  reg  [             NRP-1:0] slot_filled_reg;
  reg  [ NRP*`DVL_FILL_W-1:0] slot_fill_reg;
  reg  [      NRP*SLOT_W-1:0] slot_buf_reg;
  reg  [NRP*`DVL_CAUSE_W-1:0] slot_cause_reg;
  reg  [       NRP*BEATS-1:0] slot_beats_reg;

  // line buffers
  reg  [             NRP-1:0] buf_busy_reg;
  reg  [             NRP-1:0] buf_done_reg;
  reg  [       NRP*REF_W-1:0] buf_refs_reg;
  reg  [       NRP*BEATS-1:0] buf_arrived_reg;
  reg  [       NRP*BEATS-1:0] buf_err_reg;

  wire [           PTR_W-1:0] occupancy = tail_reg - head_reg;
  wire                        alloc_take = slot_alloc_valid && slot_alloc_ready;

  wire                        fill_valid;
  wire [          SLOT_W-1:0] fill_slot;
  wire [     `DVL_FILL_W-1:0] fill_kind;
  wire [          SLOT_W-1:0] fill_buf;
  wire [    `DVL_CAUSE_W-1:0] fill_cause;
  wire                        fill_alloc;
  wire                        fill_merge;
  wire [          SLOT_W-1:0] merge_buf;
  wire [             NRP-1:0] alloc_onehot_buf;
  wire                        beat_valid;
  wire [          SLOT_W-1:0] beat_buf;
  wire [          BEAT_W-1:0] beat_index;
  wire [      AXI_DATA_W-1:0] beat_data;
  wire                        beat_last;
  wire [           BEATS-1:0] arrive_mask;
  wire [           BEATS-1:0] arrive_err;
  wire                        ni_pl_read;
  wire                        ni_err_valid;
  wire [                 5:0] ni_err_ofs;
  wire [          LINE_W-1:0] ar_line;
  wire [                 5:0] ar_ofs;
  wire                        match_busy;

  // the issue pointer is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           PTR_W-1:0] issue_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        consume_valid;
  wire                        consume_live;
  wire [          SLOT_W-1:0] consume_buf;
  wire                        head_pl_rd_en;
  wire [          SLOT_W-1:0] head_pl_rd_addr;
  wire                        pl_rd_en;
  wire [          SLOT_W-1:0] pl_rd_addr;
  wire [            PL_W-1:0] pl_rd_data;
  wire                        data_rd_en;
  wire [         DADDR_W-1:0] data_rd_addr;
  wire [      AXI_DATA_W-1:0] data_rd_data;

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

  wire [BEATS-1:0] alloc_beats = slot_pl_beats;

  // A line read error covers its whole beat. A non-idempotent element error names its
  // element, which is kept until the buffer is taken again.
  reg ni_err_held_reg;
  reg [SLOT_W-1:0] ni_err_buf_reg;
  reg [5:0] ni_err_ofs_reg;
  wire [5:0] beat_start;
  wire err_same_beat;

  generate
    if (BEATS > 1) begin : g_err_ofs
      assign beat_start = {wb_beat, {(6 - BEAT_W) {1'b0}}};
      assign err_same_beat = (ni_err_ofs_reg[5:AXI_SIZE] == wb_beat);
    end else begin : g_err_ofs_one
      assign beat_start = 6'd0;
      assign err_same_beat = 1'b1;
    end
  endgenerate

  wire ni_err_here = ni_err_held_reg && (consume_buf == ni_err_buf_reg) && err_same_beat;

  assign wb_err_ofs = ni_err_here ? ni_err_ofs_reg : beat_start;
  assign wb_err_single = ni_err_here && wb_err;

  always @(posedge clk) begin
    if (rst) begin
      ni_err_held_reg <= 1'b0;
    end else if (beat_valid && ni_err_valid) begin
      ni_err_held_reg <= 1'b1;
    end else if (fill_alloc && alloc_onehot_buf[ni_err_buf_reg]) begin
      ni_err_held_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_valid && ni_err_valid) begin
      ni_err_buf_reg <= beat_buf;
      ni_err_ofs_reg <= ni_err_ofs;
    end
  end

  assign slot_alloc_ready = ready_reg && !occupancy[SLOT_W];
  assign slot_tail = tail_reg[SLOT_W-1:0];
  assign slot_head = head_reg[SLOT_W-1:0];
  assign ld_r_ready = ready_reg;

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      ready_reg <= 1'b0;
    end else begin
      head_reg  <= head_reg + {{SLOT_W{1'b0}}, consume_valid};
      tail_reg  <= tail_reg + {{SLOT_W{1'b0}}, alloc_take};
      ready_reg <= 1'b1;
    end
  end

  dvl_ram_1r1w #(
      .DEPTH(NRP),
      .WIDTH(PL_W)
  ) u_payload_ram (
      .clk(clk),
      .wr_en(alloc_take),
      .wr_addr(slot_tail),
      .wr_data({
        slot_pl_eew,
        slot_pl_emap,
        slot_pl_seg,
        slot_pl_field,
        slot_pl_last,
        slot_pl_kind,
        slot_pl_elem,
        slot_pl_ofs,
        slot_pl_map,
        slot_pl_count,
        slot_pl_vline
      }),
      .rd_en(pl_rd_en),
      .rd_addr(pl_rd_addr),
      .rd_data(pl_rd_data)
  );

  // per-slot fill state
  genvar n;
  generate
    for (n = 0; n < NRP; n = n + 1) begin : g_slot
      localparam [SLOT_W-1:0] INDEX = n;
      wire fill_here = fill_valid && (fill_slot == INDEX);
      wire consume_here = consume_valid && (head_reg[SLOT_W-1:0] == INDEX);

      always @(posedge clk) begin
        if (rst) begin
          slot_filled_reg[n] <= 1'b0;
        end else if (fill_here) begin
          slot_filled_reg[n] <= 1'b1;
        end else if (consume_here) begin
          slot_filled_reg[n] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (fill_here) begin
          slot_fill_reg[n*`DVL_FILL_W+:`DVL_FILL_W] <= fill_kind;
          slot_buf_reg[n*SLOT_W+:SLOT_W] <= fill_buf;
          slot_cause_reg[n*`DVL_CAUSE_W+:`DVL_CAUSE_W] <= fill_cause;
        end
        if (alloc_take && slot_tail == INDEX) begin
          slot_beats_reg[n*BEATS+:BEATS] <= alloc_beats;
        end
      end
    end
  endgenerate

  // buffer state: references from live slots, read done, beats arrived
  genvar m;
  generate
    for (m = 0; m < NRP; m = m + 1) begin : g_buf
      localparam [SLOT_W-1:0] INDEX = m;
      // the merge and allocation decisions settle late in the cycle, so they only gate
      // decodes of registered indices and never feed the counters' adders
      wire alloc_here = fill_alloc && alloc_onehot_buf[m];
      wire merge_here = fill_merge && (merge_buf == INDEX);
      wire release_here = consume_valid && consume_live && (consume_buf == INDEX);
      wire beat_here = beat_valid && (beat_buf == INDEX);
      wire [REF_W-1:0] refs = buf_refs_reg[m*REF_W+:REF_W];
      wire [REF_W-1:0] refs_up = refs + 1'b1;
      wire [REF_W-1:0] refs_down = refs - 1'b1;
      wire refs_zero = (refs == {REF_W{1'b0}});
      wire refs_one = (refs == {{SLOT_W{1'b0}}, 1'b1});
      wire unreferenced_next = !merge_here && ((refs_zero && !release_here) || (refs_one && release_here));
      wire done_next = !alloc_here && (buf_done_reg[m] || (beat_here && beat_last));
      reg [REF_W-1:0] refs_next;

      always @* begin
        refs_next = refs;
        if (alloc_here) begin
          refs_next = {{SLOT_W{1'b0}}, 1'b1};
        end else if (merge_here && !release_here) begin
          refs_next = refs_up;
        end else if (release_here && !merge_here) begin
          refs_next = refs_down;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          buf_busy_reg[m] <= 1'b0;
          buf_done_reg[m] <= 1'b0;
          buf_refs_reg[m*REF_W+:REF_W] <= {REF_W{1'b0}};
        end else begin
          buf_busy_reg[m] <= alloc_here || (buf_busy_reg[m] && !(done_next && unreferenced_next));
          buf_done_reg[m] <= done_next;
          buf_refs_reg[m*REF_W+:REF_W] <= refs_next;
        end
      end

      genvar j;
      for (j = 0; j < BEATS; j = j + 1) begin : g_beat
        wire arrive_here = beat_here && arrive_mask[j];

        always @(posedge clk) begin
          if (rst || alloc_here) begin
            buf_arrived_reg[m*BEATS+j] <= 1'b0;
          end else if (arrive_here) begin
            buf_arrived_reg[m*BEATS+j] <= 1'b1;
          end
        end

        always @(posedge clk) begin
          if (arrive_here) begin
            buf_err_reg[m*BEATS+j] <= arrive_err[j];
          end
        end
      end
    end
  endgenerate

  dvl_ram_1r1w #(
      .DEPTH(NRP * BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_data_ram (
      .clk(clk),
      .wr_en(beat_valid),
      .wr_addr(beat_addr(beat_buf, beat_index)),
      .wr_data(beat_data),
      .rd_en(data_rd_en),
      .rd_addr(data_rd_addr),
      .rd_data(data_rd_data)
  );

  // match stages and tracker table
  dvl_trk_match #(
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
  ) u_match (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .nomerge_event(s_flush_valid || cancel_valid),
      .st_wdone_valid(st_wdone_valid),
      .st_wdone_page(st_wdone_page),
      .st_wdone_first(st_wdone_first),
      .st_wdone_last(st_wdone_last),
      .tk_valid(tk_valid),
      .tk_ready(tk_ready),
      .tk_age(tk_age),
      .tk_slot(tk_slot),
      .tk_fill(tk_fill),
      .tk_cause(tk_cause),
      .tk_line(tk_line),
      .tk_ni(tk_ni),
      .slot_head(slot_head),
      .buf_free(~buf_busy_reg),
      .fill_valid(fill_valid),
      .fill_slot(fill_slot),
      .fill_kind(fill_kind),
      .fill_buf(fill_buf),
      .fill_cause(fill_cause),
      .fill_alloc(fill_alloc),
      .fill_merge(fill_merge),
      .merge_buf(merge_buf),
      .alloc_onehot_buf(alloc_onehot_buf),
      .ni_pl_read(ni_pl_read),
      .pl_map(pl_rd_data[58+COUNT_W+:MAP_W]),
      .pl_eew(pl_rd_data[PL_W-1:PL_W-2]),
      .pl_emap(pl_rd_data[PL_W-3]),
      .ld_ar_valid(ld_ar_valid),
      .ld_ar_ready(ld_ar_ready),
      .ld_ar_id(ld_ar_id),
      .ld_ar_line(ar_line),
      .ld_ar_single(ld_ar_single),
      .ld_ar_ofs(ar_ofs),
      .ld_ar_size(ld_ar_size),
      .ld_r_valid(ld_r_valid),
      .ld_r_ready(ld_r_ready),
      .ld_r_id(ld_r_id),
      .ld_r_data(ld_r_data),
      .ld_r_err(ld_r_err),
      .beat_valid(beat_valid),
      .beat_buf(beat_buf),
      .beat_index(beat_index),
      .beat_data(beat_data),
      .beat_last(beat_last),
      .arrive_mask(arrive_mask),
      .arrive_err(arrive_err),
      .ni_err_valid(ni_err_valid),
      .ni_err_ofs(ni_err_ofs),
      .busy(match_busy)
  );

  assign ld_ar_addr = {ar_line, ar_ofs};

  // the sequencer borrows the payload port, which the head never reads while its slot is unfilled
  assign pl_rd_en   = head_pl_rd_en || ni_pl_read;
  assign pl_rd_addr = ni_pl_read ? fill_slot : head_pl_rd_addr;

  // write-back head
  dvl_trk_head #(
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
  ) u_head (
      .clk(clk),
      .rst(rst),
      .tail_ptr(tail_reg),
      .slot_filled(slot_filled_reg),
      .slot_fill(slot_fill_reg),
      .slot_buf(slot_buf_reg),
      .slot_cause(slot_cause_reg),
      .slot_beats(slot_beats_reg),
      .buf_arrived(buf_arrived_reg),
      .buf_err(buf_err_reg),
      .pl_rd_en(head_pl_rd_en),
      .pl_rd_addr(head_pl_rd_addr),
      .pl_rd_data(pl_rd_data[HEAD_PL_W-1:0]),
      .data_rd_en(data_rd_en),
      .data_rd_addr(data_rd_addr),
      .data_rd_data(data_rd_data),
      .wb_valid(wb_valid),
      .wb_ready(wb_ready),
      .wb_fill(wb_fill),
      .wb_err(wb_err),
      .wb_cause(wb_cause),
      .wb_beat(wb_beat),
      .wb_beat_last(wb_beat_last),
      .wb_data(wb_data),
      .wb_pl_last(wb_pl_last),
      .wb_pl_kind(wb_pl_kind),
      .wb_pl_elem(wb_pl_elem),
      .wb_pl_ofs(wb_pl_ofs),
      .wb_pl_map(wb_pl_map),
      .wb_pl_count(wb_pl_count),
      .wb_pl_vline(wb_pl_vline),
      .wb_pl_seg(wb_pl_seg),
      .wb_pl_field(wb_pl_field),
      .issue_ptr(issue_ptr),
      .consume_valid(consume_valid),
      .consume_live(consume_live),
      .consume_buf(consume_buf)
  );

  assign idle = (head_reg == tail_reg) && !match_busy;

endmodule
