`include "dvl_defs.vh"

module dvl_trk_head_formal (
    input                    clk,
    input                    rst,
    input                    alloc_valid,
    input [             3:0] alloc_beats,
    input                    fill_valid,
    input [             2:0] fill_slot,
    input [ `DVL_FILL_W-1:0] fill_kind,
    input [             2:0] fill_buf,
    input [`DVL_CAUSE_W-1:0] fill_cause,
    input                    arrive_valid,
    input [             2:0] arrive_buf,
    input [             3:0] arrive_mask,
    input [             3:0] arrive_err,
    input                    clear_valid,
    input [             2:0] clear_buf,
    input                    wb_ready
);

  localparam NRP = 8;
  localparam SLOT_W = 3;
  localparam PTR_W = SLOT_W + 1;
  localparam BEATS = 4;
  localparam BEAT_W = 2;
  localparam DATA_W = 128;
  localparam VL_W = 8;
  localparam MAP_W = 64;
  localparam COUNT_W = 7;
  localparam PL_W = VL_W + 3 + 1 + `DVL_REQ_W + VL_W + 6 + MAP_W + COUNT_W + 58;
  localparam DADDR_W = SLOT_W + BEAT_W;
  localparam STALL_BOUND = 3;

  // slot ring and line buffers, kept as the tracker keeps them
  reg  [           PTR_W-1:0] head;
  reg  [           PTR_W-1:0] tail;
  reg  [             NRP-1:0] filled;
  reg  [ NRP*`DVL_FILL_W-1:0] kinds;
  reg  [      NRP*SLOT_W-1:0] bufs;
  reg  [NRP*`DVL_CAUSE_W-1:0] causes;
  reg  [       NRP*BEATS-1:0] beats;
  reg  [       NRP*BEATS-1:0] arrived;
  reg  [       NRP*BEATS-1:0] errs;
  reg  [         DADDR_W-1:0] data_addr;
  reg  [          SLOT_W-1:0] pl_addr;

  wire                        pl_rd_en;
  wire [          SLOT_W-1:0] pl_rd_addr;
  wire                        data_rd_en;
  wire [         DADDR_W-1:0] data_rd_addr;
  wire                        wb_valid;
  wire [     `DVL_FILL_W-1:0] wb_fill;
  wire                        wb_err;
  wire [    `DVL_CAUSE_W-1:0] wb_cause;
  wire [          BEAT_W-1:0] wb_beat;
  wire                        wb_beat_last;
  wire [          DATA_W-1:0] wb_data;
  wire                        wb_pl_last;
  wire [      `DVL_REQ_W-1:0] wb_pl_kind;
  wire [            VL_W-1:0] wb_pl_elem;
  wire [                 5:0] wb_pl_ofs;
  wire [           MAP_W-1:0] wb_pl_map;
  wire [         COUNT_W-1:0] wb_pl_count;
  wire [                63:6] wb_pl_vline;
  wire [            VL_W-1:0] wb_pl_seg;
  wire [                 2:0] wb_pl_field;
  wire [           PTR_W-1:0] issue_ptr;
  wire                        consume_valid;
  wire                        consume_live;
  wire [          SLOT_W-1:0] consume_buf;

  // the rams return the address they were read at, so each output names its source word
  dvl_trk_head #(
      .VLEN(128),
      .NLANES(1),
      .AXI_DATA_W(DATA_W),
      .NTRK(4),
      .LQ_DEPTH(2),
      .SQ_DEPTH(2),
      .WBQ_DEPTH(2),
      .NRP(NRP),
      .TLB_SETS(2),
      .TLB_WAYS(2),
      .TLB_SP(2),
      .NWALK(1),
      .NADDR(1),
      .NPARK(2),
      .PA_W(12)
  ) dut (
      .clk(clk),
      .rst(rst),
      .tail_ptr(tail),
      .slot_filled(filled),
      .slot_fill(kinds),
      .slot_buf(bufs),
      .slot_cause(causes),
      .slot_beats(beats),
      .buf_arrived(arrived),
      .buf_err(errs),
      .pl_rd_en(pl_rd_en),
      .pl_rd_addr(pl_rd_addr),
      .pl_rd_data({{(PL_W - SLOT_W) {1'b0}}, pl_addr}),
      .data_rd_en(data_rd_en),
      .data_rd_addr(data_rd_addr),
      .data_rd_data({{(DATA_W - DADDR_W) {1'b0}}, data_addr}),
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

  // reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire check = started && !rst;

  always @* begin
    if (!started) assume (rst);
  end

  // slot state at the head
  wire    [     SLOT_W-1:0] head_index = head[SLOT_W-1:0];
  wire    [      PTR_W-1:0] occupancy = tail - head;
  wire    [      PTR_W-1:0] fill_offset = {1'b0, fill_slot - head_index};
  wire    [`DVL_FILL_W-1:0] head_kind = kinds[head_index*`DVL_FILL_W+:`DVL_FILL_W];
  wire    [     SLOT_W-1:0] head_buf = bufs[head_index*SLOT_W+:SLOT_W];
  wire    [      BEATS-1:0] head_beats = beats[head_index*BEATS+:BEATS];
  wire    [      BEATS-1:0] head_arrived = arrived[head_buf*BEATS+:BEATS];
  wire                      head_live = head_kind == `DVL_FILL_LIVE;
  wire                      wb_take = wb_valid && wb_ready;

  // neighbour rules: allocation into a free slot, one fill of an allocated slot,
  // arrivals fixed until the buffer is taken again, which needs no live slot on it
  reg                       clear_held;
  integer                   n;

  always @* begin
    clear_held = 1'b0;
    for (n = 0; n < NRP; n = n + 1) begin
      if (filled[n] && kinds[n*`DVL_FILL_W+:`DVL_FILL_W] == `DVL_FILL_LIVE && bufs[n*SLOT_W+:SLOT_W] == clear_buf)
        clear_held = 1'b1;
    end
    if (check) begin
      if (alloc_valid) assume (occupancy < NRP && alloc_beats != {BEATS{1'b0}});
      if (fill_valid) assume (fill_offset < occupancy && !filled[fill_slot]);
      if (clear_valid) assume (!clear_held);
    end
  end

  // done beats of the head slot, in the reference order: lowest first
  reg  [BEATS-1:0] head_done;
  wire [BEATS-1:0] head_left = head_beats & ~head_done;
  wire [BEATS-1:0] head_next = head_left & ~(head_left - 1'b1);
  wire [BEATS-1:0] wb_onehot = {{(BEATS - 1) {1'b0}}, 1'b1} << wb_beat;
  wire             expect_last = !head_live || (head_left & ~head_next) == {BEATS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      head <= {PTR_W{1'b0}};
      tail <= {PTR_W{1'b0}};
      filled <= {NRP{1'b0}};
      arrived <= {NRP * BEATS{1'b0}};
      head_done <= {BEATS{1'b0}};
    end else begin
      if (alloc_valid) begin
        tail <= tail + 1'b1;
        beats[tail[SLOT_W-1:0]*BEATS+:BEATS] <= alloc_beats;
      end
      if (fill_valid) begin
        filled[fill_slot] <= 1'b1;
        kinds[fill_slot*`DVL_FILL_W+:`DVL_FILL_W] <= fill_kind;
        bufs[fill_slot*SLOT_W+:SLOT_W] <= fill_buf;
        causes[fill_slot*`DVL_CAUSE_W+:`DVL_CAUSE_W] <= fill_cause;
      end
      if (consume_valid) begin
        head <= head + 1'b1;
        filled[head_index] <= 1'b0;
        head_done <= {BEATS{1'b0}};
      end else if (wb_take) begin
        head_done <= head_done | wb_onehot;
      end
      if (clear_valid) arrived[clear_buf*BEATS+:BEATS] <= {BEATS{1'b0}};
      if (arrive_valid) begin
        arrived[arrive_buf*BEATS+:BEATS] <= arrived[arrive_buf*BEATS+:BEATS] | arrive_mask;
        for (n = 0; n < BEATS; n = n + 1) begin
          if (arrive_mask[n] && !arrived[arrive_buf*BEATS+n])
            errs[arrive_buf*BEATS+n] <= arrive_err[n];
        end
      end
    end
    if (data_rd_en) data_addr <= data_rd_addr;
    if (pl_rd_en) pl_addr <= pl_rd_addr;
  end

  // progress: a head slot that is ready waits only on wb_ready
  reg [3:0] stall;
  wire head_ready = occupancy != {PTR_W{1'b0}} && filled[head_index]
      && (!head_live || (head_beats & ~head_arrived) == {BEATS{1'b0}});

  always @(posedge clk) begin
    if (rst || !head_ready || !wb_ready || wb_take) stall <= 4'd0;
    else if (stall != 4'hf) stall <= stall + 1'b1;
  end

  // Strengthening: the items in the output skid and in h1, oldest first, are the next ones of
  // the ring from the head, and the issue pointer and done beats continue from the youngest.
  localparam FILL_W = `DVL_FILL_W;
  localparam CAUSE_W = `DVL_CAUSE_W;
  localparam SIDE_W = FILL_W + CAUSE_W + BEAT_W + 2 + SLOT_W;
  localparam ITEM_W = SIDE_W + SLOT_W + DADDR_W;

  // an item: side fields, then the payload slot and the data word it was read with
  function automatic [ITEM_W-1:0] skid_item;
    input [SIDE_W+PL_W+DATA_W-1:0] entry;
    begin
      skid_item = {entry[SIDE_W+PL_W+DATA_W-1-:SIDE_W], entry[DATA_W+:SLOT_W], entry[DADDR_W-1:0]};
    end
  endfunction

  wire [ITEM_W-1:0] item_main = skid_item(dut.u_wb_skid.main_data_reg);
  wire [ITEM_W-1:0] item_second = skid_item(dut.u_wb_skid.skid_data_reg);
  wire [ITEM_W-1:0] item_h1 = {
    dut.h1_fill_reg,
    dut.h1_cause_reg,
    dut.h1_beat_reg,
    dut.h1_last_reg,
    dut.h1_err_reg,
    dut.h1_buf_reg,
    pl_addr,
    data_addr
  };

  // whether an item is the next one after ptr and done
  function automatic item_fits;
    input [ITEM_W-1:0] item;
    input [PTR_W-1:0] ptr;
    input [BEATS-1:0] done;
    reg [SLOT_W-1:0] index;
    reg live;
    reg [BEATS-1:0] left;
    reg [BEATS-1:0] next;
    reg [FILL_W-1:0] fill;
    reg [CAUSE_W-1:0] cause;
    reg [BEAT_W-1:0] beat;
    reg last;
    reg err;
    reg [SLOT_W-1:0] buffer;
    reg [SLOT_W-1:0] slot;
    reg [DADDR_W-1:0] word;
    begin
      {fill, cause, beat, last, err, buffer, slot, word} = item;
      index = ptr[SLOT_W-1:0];
      live = kinds[index*FILL_W+:FILL_W] == `DVL_FILL_LIVE;
      left = beats[index*BEATS+:BEATS] & ~done;
      next = left & ~(left - 1'b1);
      item_fits = ptr - head < occupancy && filled[index] && fill == kinds[index*FILL_W+:FILL_W]
          && cause == causes[index*CAUSE_W+:CAUSE_W] && slot == index
          && last == (!live || (left & ~next) == {BEATS{1'b0}});
      if (live) begin
        item_fits = item_fits && next != {BEATS{1'b0}} && next == ({{(BEATS - 1) {1'b0}}, 1'b1} << beat)
            && buffer == bufs[index*SLOT_W+:SLOT_W] && word == {buffer, beat}
            && arrived[word] && err == errs[word];
      end else begin
        item_fits = item_fits && beat == {BEAT_W{1'b0}} && !err;
      end
    end
  endfunction

  // ptr and done after an item
  function automatic [PTR_W+BEATS-1:0] after_item;
    input [ITEM_W-1:0] item;
    input [PTR_W-1:0] ptr;
    input [BEATS-1:0] done;
    reg [BEAT_W-1:0] beat;
    reg last;
    begin
      beat = item[ITEM_W-FILL_W-CAUSE_W-1-:BEAT_W];
      last = item[ITEM_W-FILL_W-CAUSE_W-BEAT_W-1];
      after_item = last ? {ptr + 1'b1, {BEATS{1'b0}}} : {ptr, done | ({{(BEATS - 1) {1'b0}}, 1'b1} << beat)};
    end
  endfunction

  wire main_held = dut.u_wb_skid.main_valid_reg;
  wire second_held = dut.u_wb_skid.skid_valid_reg;
  wire h1_held = dut.h1_valid_reg;
  wire [PTR_W+BEATS-1:0] state0 = {head, head_done};
  wire [PTR_W+BEATS-1:0] state1 = main_held ? after_item(
      item_main, state0[PTR_W+BEATS-1-:PTR_W], state0[BEATS-1:0]
  ) : state0;
  wire [PTR_W+BEATS-1:0] state2 = second_held ? after_item(
      item_second, state1[PTR_W+BEATS-1-:PTR_W], state1[BEATS-1:0]
  ) : state1;
  wire [PTR_W+BEATS-1:0] state3 = h1_held ? after_item(
      item_h1, state2[PTR_W+BEATS-1-:PTR_W], state2[BEATS-1:0]
  ) : state2;
  wire [SLOT_W-1:0] issue_index = dut.issue_ptr_reg[SLOT_W-1:0];

  always @(posedge clk) begin
    if (check) begin
      ring_bound : assert (occupancy <= NRP);
      for (n = 0; n < NRP; n = n + 1) begin
        if (filled[n]) assert ({1'b0, n[SLOT_W-1:0] - head_index} < occupancy);
      end
      head_done_open :
      assert (head_done == {BEATS{1'b0}} || (occupancy != {PTR_W{1'b0}} && filled[head_index]
                               && head_live && (head_done & ~head_beats) == {BEATS{1'b0}}
                               && head_left != {BEATS{1'b0}}));
      for (n = 0; n < NRP; n = n + 1) begin
        if ({1'b0, n[SLOT_W-1:0] - head_index} < occupancy)
          assert (beats[n*BEATS+:BEATS] != {BEATS{1'b0}});
      end
      skid_prefix : assert (!second_held || main_held);
      if (main_held)
        main_fits : assert (item_fits(item_main, state0[PTR_W+BEATS-1-:PTR_W], state0[BEATS-1:0]));
      if (second_held)
        second_fits :
        assert (item_fits(item_second, state1[PTR_W+BEATS-1-:PTR_W], state1[BEATS-1:0]));
      if (h1_held)
        h1_fits : assert (item_fits(item_h1, state2[PTR_W+BEATS-1-:PTR_W], state2[BEATS-1:0]));
      issue_follows : assert ({dut.issue_ptr_reg, dut.done_reg} == state3);
      if (dut.issue_ptr_reg != tail && dut.cur_filled_reg) begin
        cur_slot :
        assert (filled[issue_index] && dut.cur_fill_reg == kinds[issue_index*FILL_W+:FILL_W]
                           && dut.cur_buf_reg == bufs[issue_index*SLOT_W+:SLOT_W]
                           && dut.cur_cause_reg == causes[issue_index*CAUSE_W+:CAUSE_W]
                           && dut.cur_beats_reg == beats[issue_index*BEATS+:BEATS]);
      end
    end
  end

  always @(posedge clk) begin
    if (check) begin
      // in-order write-back: every item belongs to the head slot, which must be filled
      if (wb_valid) wb_from_head : assert (occupancy != {PTR_W{1'b0}} && filled[head_index]);
      if (wb_take) begin
        wb_slot :
        assert (wb_fill == head_kind && wb_cause == causes[head_index*`DVL_CAUSE_W+:`DVL_CAUSE_W]
                          && wb_pl_vline[6+:SLOT_W] == head_index);
        wb_last : assert (wb_beat_last == expect_last);
        if (head_live) begin
          // each beat of a live slot once, lowest first, from its own buffer word
          wb_beat_order : assert (wb_onehot == head_next);
          wb_beat_arrived : assert ((head_arrived & wb_onehot) != {BEATS{1'b0}});
          wb_buffer :
          assert (consume_buf == head_buf && wb_data[DADDR_W-1:0] == {head_buf, wb_beat});
          wb_error : assert (wb_err == errs[head_buf*BEATS+wb_beat]);
        end else begin
          wb_not_live : assert (!wb_err);
        end
      end
      if (consume_valid) consume_head : assert (wb_take && wb_beat_last);
      issue_in_ring : assert (issue_ptr - head <= occupancy);
      progress : assert (stall <= STALL_BOUND);
    end
  end

endmodule
