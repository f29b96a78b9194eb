`include "dvl_defs.vh"

module dvl_trk_checker #(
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
    cancel_valid,
    slot_alloc_valid,
    slot_alloc_ready,
    slot_tail,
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
    head_reg,
    tail_reg,
    issue_ptr,
    slot_filled_reg,
    fill_valid,
    fill_slot,
    fill_kind,
    fill_buf,
    fill_alloc,
    consume_valid,
    consume_live,
    consume_buf,
    beat_valid,
    beat_buf,
    beat_last,
    buf_busy_reg,
    head_pl_rd_en,
    ni_pl_read,
    slot_fill_reg,
    slot_buf_reg,
    slot_cause_reg,
    slot_beats_reg,
    buf_arrived_reg,
    buf_err_reg,
    alloc_take,
    slot_pl_last,
    slot_pl_kind,
    slot_pl_elem,
    slot_pl_ofs,
    slot_pl_map,
    slot_pl_count,
    slot_pl_vline,
    slot_pl_seg,
    slot_pl_field,
    beat_index,
    beat_data
);

  `include "dvl_params.vh"

  localparam PTR_W = SLOT_W + 1;

  input clk;
  input rst;
  input s_flush_valid;
  input cancel_valid;
  input slot_alloc_valid;
  input slot_alloc_ready;
  input [SLOT_W-1:0] slot_tail;
  input tk_valid;
  input tk_ready;
  input [AGE_W-1:0] tk_age;
  input [SLOT_W-1:0] tk_slot;
  input [`DVL_FILL_W-1:0] tk_fill;
  input [`DVL_CAUSE_W-1:0] tk_cause;
  input [LINE_W-1:0] tk_line;
  input tk_ni;
  input ld_ar_valid;
  input ld_ar_ready;
  input [TRK_W-1:0] ld_ar_id;
  input [PA_W-1:0] ld_ar_addr;
  input ld_ar_single;
  input [2:0] ld_ar_size;
  input ld_r_valid;
  input ld_r_ready;
  input [TRK_W-1:0] ld_r_id;
  input [AXI_DATA_W-1:0] ld_r_data;
  input ld_r_err;
  input ld_r_last;
  input wb_valid;
  input wb_ready;
  input [`DVL_FILL_W-1:0] wb_fill;
  input wb_err;
  input [`DVL_CAUSE_W-1:0] wb_cause;
  input [BEAT_W-1:0] wb_beat;
  input wb_beat_last;
  input [AXI_DATA_W-1:0] wb_data;
  input wb_pl_last;
  input [`DVL_REQ_W-1:0] wb_pl_kind;
  input [VL_W-1:0] wb_pl_elem;
  input [5:0] wb_pl_ofs;
  input [MAP_W-1:0] wb_pl_map;
  input [COUNT_W-1:0] wb_pl_count;
  input [63:6] wb_pl_vline;
  input [VL_W-1:0] wb_pl_seg;
  input [2:0] wb_pl_field;
  input [PTR_W-1:0] head_reg;
  input [PTR_W-1:0] tail_reg;
  input [PTR_W-1:0] issue_ptr;
  input [NRP-1:0] slot_filled_reg;
  input fill_valid;
  input [SLOT_W-1:0] fill_slot;
  input [`DVL_FILL_W-1:0] fill_kind;
  input [SLOT_W-1:0] fill_buf;
  input fill_alloc;
  input consume_valid;
  input consume_live;
  input [SLOT_W-1:0] consume_buf;
  input beat_valid;
  input [SLOT_W-1:0] beat_buf;
  input beat_last;
  input [NRP-1:0] buf_busy_reg;
  input head_pl_rd_en;
  input ni_pl_read;
  input [NRP*`DVL_FILL_W-1:0] slot_fill_reg;
  input [NRP*SLOT_W-1:0] slot_buf_reg;
  input [NRP*`DVL_CAUSE_W-1:0] slot_cause_reg;
  input [NRP*BEATS-1:0] slot_beats_reg;
  input [NRP*BEATS-1:0] buf_arrived_reg;
  input [NRP*BEATS-1:0] buf_err_reg;
  input alloc_take;
  input slot_pl_last;
  input [`DVL_REQ_W-1:0] slot_pl_kind;
  input [VL_W-1:0] slot_pl_elem;
  input [5:0] slot_pl_ofs;
  input [MAP_W-1:0] slot_pl_map;
  input [COUNT_W-1:0] slot_pl_count;
  input [63:6] slot_pl_vline;
  input [VL_W-1:0] slot_pl_seg;
  input [2:0] slot_pl_field;
  input [BEAT_W-1:0] beat_index;
  input [AXI_DATA_W-1:0] beat_data;

  // the sequencer takes the payload port only while the head is waiting on its slot
  pl_port_shared: assert property (@(posedge clk) disable iff (rst)
      !(head_pl_rd_en && ni_pl_read));

  // handshake stability, where a flush or cancellation may turn a held request dead
  tk_stable: assert property (@(posedge clk) disable iff (rst)
      tk_valid && !tk_ready && !s_flush_valid && !cancel_valid |=> tk_valid
      && $stable({tk_age, tk_slot, tk_fill, tk_cause, tk_line, tk_ni}));

  ar_stable: assert property (@(posedge clk) disable iff (rst)
      ld_ar_valid && !ld_ar_ready |=> ld_ar_valid
      && $stable({ld_ar_id, ld_ar_addr, ld_ar_single, ld_ar_size}));

  r_stable: assert property (@(posedge clk) disable iff (rst)
      ld_r_valid && !ld_r_ready |=> ld_r_valid && $stable({ld_r_id, ld_r_data, ld_r_err, ld_r_last}));

  wb_stable: assert property (@(posedge clk) disable iff (rst)
      wb_valid && !wb_ready |=> wb_valid && $stable({wb_fill, wb_err, wb_cause, wb_beat, wb_beat_last,
      wb_data, wb_pl_last, wb_pl_kind, wb_pl_elem, wb_pl_ofs, wb_pl_map, wb_pl_count, wb_pl_vline,
      wb_pl_seg, wb_pl_field}));

  // read beats
  // element reads of non-idempotent slots, at most one outstanding
  reg single_out;
  reg [TRK_W-1:0] single_id;

  always @(posedge clk) begin
    if (rst) begin
      single_out <= 1'b0;
    end else if (ld_ar_valid && ld_ar_ready && ld_ar_single) begin
      single_out <= 1'b1;
      single_id  <= ld_ar_id;
    end else if (ld_r_valid && ld_r_ready && single_out && ld_r_id == single_id) begin
      single_out <= 1'b0;
    end
  end

  wire r_single = single_out && ld_r_id == single_id;

  one_single: assert property (@(posedge clk) disable iff (rst)
      ld_ar_valid && ld_ar_single |-> !single_out);

  single_one_beat: assert property (@(posedge clk) disable iff (rst)
      ld_r_valid && r_single |-> ld_r_last);

  r_last_agrees: assert property (@(posedge clk) disable iff (rst)
      beat_valid && !r_single |-> beat_last == ld_r_last);

  ar_line: assert property (@(posedge clk) disable iff (rst)
      ld_ar_valid && !ld_ar_single |-> ld_ar_addr[5:0] == 6'd0);

  // the issue pointer lies between head and tail
  ring_bound: assert property (@(posedge clk) disable iff (rst)
      PTR_W'(tail_reg - head_reg) <= PTR_W'(NRP)
      && PTR_W'(issue_ptr - head_reg) <= PTR_W'(tail_reg - head_reg));

  alloc_not_full: assert property (@(posedge clk) disable iff (rst)
      slot_alloc_ready |-> PTR_W'(tail_reg - head_reg) < PTR_W'(NRP) && slot_tail == tail_reg[SLOT_W-1:0]);

  consume_nonempty: assert property (@(posedge clk) disable iff (rst)
      consume_valid |-> head_reg != tail_reg && slot_filled_reg[head_reg[SLOT_W-1:0]]);

  // slot fills and buffer ownership, tracked apart from the design
  reg [NRP-1:0] allocated;
  reg [NRP-1:0] filled;
  reg [NRP-1:0] inflight;
  integer refs[NRP];

  always @(posedge clk) begin
    if (rst) begin
      allocated <= '0;
      filled <= '0;
      inflight <= '0;
      for (int b = 0; b < NRP; b++) refs[b] <= 0;
    end else begin
      if (fill_valid) begin
        fill_once : assert (allocated[fill_slot] && !filled[fill_slot]);
        filled[fill_slot] <= 1'b1;
      end
      if (consume_valid) begin
        consume_filled : assert (allocated[head_reg[SLOT_W-1:0]] && filled[head_reg[SLOT_W-1:0]]);
        allocated[head_reg[SLOT_W-1:0]] <= 1'b0;
        filled[head_reg[SLOT_W-1:0]] <= 1'b0;
      end
      if (slot_alloc_valid && slot_alloc_ready) begin
        alloc_free_slot : assert (!allocated[slot_tail]);
        allocated[slot_tail] <= 1'b1;
      end

      if (fill_valid && fill_alloc) begin
        buf_free_at_alloc : assert (refs[fill_buf] == 0 && !inflight[fill_buf] && !buf_busy_reg[fill_buf]);
        inflight[fill_buf] <= 1'b1;
      end
      if (beat_valid) begin
        beat_into_read : assert (inflight[beat_buf]);
        if (beat_last) inflight[beat_buf] <= 1'b0;
      end
      if (fill_valid && fill_kind == `DVL_FILL_LIVE) begin
        merge_onto_busy : assert (fill_alloc || inflight[fill_buf]);
      end
      if (consume_valid && consume_live) begin
        release_held : assert (refs[consume_buf] > 0 && buf_busy_reg[consume_buf]);
      end
      for (int b = 0; b < NRP; b++) begin
        refs[b] <= refs[b] + ((fill_valid && fill_kind == `DVL_FILL_LIVE && fill_buf == SLOT_W'(b)) ? 1 : 0)
            - ((consume_valid && consume_live && consume_buf == SLOT_W'(b)) ? 1 : 0);
        if (refs[b] != 0 || inflight[b]) busy_while_held : assert (buf_busy_reg[b]);
      end
    end
  end

  // Twins of the dvl_trk_head formal proof. Every write-back item belongs to the oldest slot,
  // which must be filled. A live slot gives each of its beats once, lowest first, from its own
  // buffer word, and the payload is the one stored at the slot's allocation.
  localparam HEAD_PL_W = VL_W + 3 + 1 + `DVL_REQ_W + VL_W + 6 + MAP_W + COUNT_W + 58;
  localparam STALL_BOUND = 3;

  function automatic int unsigned word_of(logic [SLOT_W-1:0] buffer, logic [BEAT_W-1:0] beat);
    return (BEATS > 1) ? int'(buffer) * BEATS + int'(beat) : int'(buffer);
  endfunction

  logic [HEAD_PL_W-1:0] pl_shadow[NRP];
  logic [AXI_DATA_W-1:0] data_shadow[NRP*BEATS];
  logic [NRP*BEATS-1:0] word_written;
  logic [BEATS-1:0] head_done;
  int unsigned stall;

  wire [SLOT_W-1:0] head_index = head_reg[SLOT_W-1:0];
  wire [`DVL_FILL_W-1:0] head_kind = slot_fill_reg[head_index*`DVL_FILL_W+:`DVL_FILL_W];
  wire [SLOT_W-1:0] head_buf = slot_buf_reg[head_index*SLOT_W+:SLOT_W];
  wire [BEATS-1:0] head_beats = slot_beats_reg[head_index*BEATS+:BEATS];
  wire head_live = head_kind == `DVL_FILL_LIVE;
  wire [BEATS-1:0] head_left = head_beats & ~head_done;
  wire [BEATS-1:0] head_next = head_left & ~(head_left - 1'b1);
  wire [BEATS-1:0] wb_onehot = BEATS'(1) << wb_beat;
  wire [HEAD_PL_W-1:0] wb_pl = {
    wb_pl_seg, wb_pl_field, wb_pl_last, wb_pl_kind, wb_pl_elem, wb_pl_ofs, wb_pl_map, wb_pl_count, wb_pl_vline
  };
  wire head_ready = head_reg != tail_reg && slot_filled_reg[head_index]
      && (!head_live || (head_beats & ~buf_arrived_reg[head_buf*BEATS+:BEATS]) == '0);
  wire wb_take = wb_valid && wb_ready;

  always @(posedge clk) begin
    if (alloc_take) begin
      pl_shadow[slot_tail] <= {slot_pl_seg, slot_pl_field, slot_pl_last, slot_pl_kind, slot_pl_elem, slot_pl_ofs,
                               slot_pl_map, slot_pl_count, slot_pl_vline};
    end
    if (beat_valid) data_shadow[word_of(beat_buf, beat_index)] <= beat_data;
    if (rst) word_written <= '0;
    else begin
      if (fill_valid && fill_alloc)
        for (int b = 0; b < BEATS; b++) word_written[word_of(fill_buf, BEAT_W'(b))] <= 1'b0;
      if (beat_valid) word_written[word_of(beat_buf, beat_index)] <= 1'b1;
    end
    if (rst || consume_valid) head_done <= '0;
    else if (wb_take) head_done <= head_done | wb_onehot;
    if (rst || !head_ready || !wb_ready || wb_take) stall <= 0;
    else stall <= stall + 1;
  end

  wb_from_head: assert property (@(posedge clk) disable iff (rst)
      wb_valid |-> head_reg != tail_reg && slot_filled_reg[head_index]);

  wb_slot: assert property (@(posedge clk) disable iff (rst)
      wb_valid |-> wb_fill == head_kind && wb_cause == slot_cause_reg[head_index*`DVL_CAUSE_W+:`DVL_CAUSE_W]
      && wb_pl == pl_shadow[head_index]);

  wb_last: assert property (@(posedge clk) disable iff (rst)
      wb_valid |-> wb_beat_last == (!head_live || (head_left & ~head_next) == '0));

  // A non-idempotent slot that stops at an error marks its later beats arrived without writing
  // them, so a word not written since its buffer was taken may pass only with its error set.
  wb_beat_order: assert property (@(posedge clk) disable iff (rst)
      wb_valid && head_live |-> wb_onehot == head_next && consume_buf == head_buf
      && buf_arrived_reg[word_of(head_buf, wb_beat)] && wb_err == buf_err_reg[word_of(head_buf, wb_beat)]
      && (word_written[word_of(head_buf, wb_beat)] ? wb_data == data_shadow[word_of(head_buf, wb_beat)] : wb_err));

  wb_not_live: assert property (@(posedge clk) disable iff (rst) wb_valid && !head_live |-> !wb_err);

  wb_progress: assert property (@(posedge clk) disable iff (rst) stall <= STALL_BOUND);

  // The head proof takes an arrived beat as final until its buffer is taken again, because
  // the head may read it at once. An element read that returns to an earlier beat breaks that.
  beat_final_on_arrival: assert property (@(posedge clk) disable iff (rst)
      beat_valid |-> !buf_arrived_reg[word_of(beat_buf, beat_index)]);

endmodule

module dvl_trk_match_checker #(
    parameter NTRK = 64,
    parameter LINE_W = 42,
    parameter TRK_W = 6,
    parameter BEATS = 1
) (
    input clk,
    input rst,
    input [NTRK-1:0] trk_valid_reg,
    input [NTRK*LINE_W-1:0] trk_line_reg,
    input nomerge_event,
    input st_wdone_valid,
    input [LINE_W-7:0] st_wdone_page,
    input [5:0] st_wdone_first,
    input [5:0] st_wdone_last,
    input m2_valid_reg,
    input m2_ni_reg,
    input m2_alloc_ni,
    input [LINE_W-1:0] m2_line_reg,
    input [TRK_W-1:0] m2_trk_reg,
    input m2_merge,
    input m2_alloc,
    input [TRK_W-1:0] alloc_trk,
    input ld_ar_valid,
    input ld_ar_ready,
    input [TRK_W-1:0] ld_ar_id,
    input ld_ar_single,
    input [5:0] ld_ar_ofs,
    input [63:0] pl_map,
    input [1:0] pl_eew,
    input pl_emap,
    input beat_last,
    input ld_r_err,
    input ld_r_valid,
    input ld_r_ready,
    input [TRK_W-1:0] ld_r_id
);

  // a read beat always has its tracker
  r_has_tracker: assert property (@(posedge clk) disable iff (rst)
      ld_r_valid && ld_r_ready |-> trk_valid_reg[ld_r_id]);


  function automatic bit store_wrote(logic [LINE_W-1:0] line);
    return st_wdone_valid && line[LINE_W-1:6] == st_wdone_page && line[5:0] >= st_wdone_first
        && line[5:0] <= st_wdone_last;
  endfunction

  // Trackers in flight at a flush, a cancellation or a store write of their line, kept apart from the
  // design. A tracker allocated in the cycle of such an event counts as in flight at it.
  reg [NTRK-1:0] stale;

  always @(posedge clk) begin
    if (rst) begin
      stale <= '0;
    end else begin
      for (int t = 0; t < NTRK; t++) begin
        if (m2_alloc && alloc_trk == TRK_W'(t)) stale[t] <= nomerge_event || store_wrote(m2_line_reg);
        else if (trk_valid_reg[t] && (nomerge_event || store_wrote(trk_line_reg[t*LINE_W+:LINE_W]))) stale[t] <= 1'b1;
      end
    end
  end

  no_merge_onto_stale: assert property (@(posedge clk) disable iff (rst)
      m2_merge |-> m2_valid_reg && !stale[m2_trk_reg] && !nomerge_event && !store_wrote(m2_line_reg));

  // non-idempotent requests never merge and are never merged onto
  reg [NTRK-1:0] ni_trk;

  always @(posedge clk) begin
    if (rst) ni_trk <= '0;
    else if (m2_alloc) ni_trk[alloc_trk] <= m2_alloc_ni;
  end

  no_merge_ni: assert property (@(posedge clk) disable iff (rst)
      m2_merge |-> !m2_ni_reg && !ni_trk[m2_trk_reg]);

  // Twins of the dvl_trk_match formal proof. No two valid trackers hold one line, a tracker is
  // taken only when free, and a read id is issued only for a valid tracker with no read in flight.
  logic line_clash;

  always_comb begin
    line_clash = 1'b0;
    for (int t = 0; t < NTRK; t++) begin
      for (int u = t + 1; u < NTRK; u++) begin
        if (trk_valid_reg[t] && trk_valid_reg[u] && trk_line_reg[t*LINE_W+:LINE_W] == trk_line_reg[u*LINE_W+:LINE_W])
          line_clash = 1'b1;
      end
    end
  end

  one_tracker_per_line: assert property (@(posedge clk) disable iff (rst) !line_clash);

  alloc_free_tracker: assert property (@(posedge clk) disable iff (rst) m2_alloc |-> !trk_valid_reg[alloc_trk]);

  // reads in flight, from the accepted address to the last beat
  reg [NTRK-1:0] pending;
  reg [NTRK-1:0] pending_single;
  int unsigned pending_beats[NTRK];

  wire r_take = ld_r_valid && ld_r_ready;

  always @(posedge clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      if (r_take) begin
        if (pending_single[ld_r_id] || pending_beats[ld_r_id] == BEATS - 1) pending[ld_r_id] <= 1'b0;
        pending_beats[ld_r_id] <= pending_beats[ld_r_id] + 1;
      end
      if (ld_ar_valid && ld_ar_ready) begin
        pending[ld_ar_id] <= 1'b1;
        pending_single[ld_ar_id] <= ld_ar_single;
        pending_beats[ld_ar_id] <= 0;
      end
    end
  end

  read_id_free: assert property (@(posedge clk) disable iff (rst)
      ld_ar_valid && ld_ar_ready |-> trk_valid_reg[ld_ar_id] && !pending[ld_ar_id]);

  pending_valid: assert property (@(posedge clk) disable iff (rst) (pending & ~trk_valid_reg) == '0);

  // Twins of the dvl_trk_ni formal proof. The element reads of a non-idempotent slot go out in
  // map order, and the slot stops at its first error or after its last element. The payload
  // arrives in the cycle after the sequencer starts.
  localparam RUN_MAX = 8;
  localparam ENTRY_W = 7;

  logic ni_loading;
  logic ni_emap;
  logic [63:0] ni_map;
  logic [63:0] ni_left_bytes;
  logic [RUN_MAX-1:0] ni_left_entries;
  logic [5:0] ni_next_ofs;

  wire [63:0] ni_next_byte = ni_left_bytes & ~(ni_left_bytes - 64'd1);
  wire [RUN_MAX-1:0] ni_next_entry = ni_left_entries & ~(ni_left_entries - 1'b1);
  wire ni_none_left = ni_emap ? (ni_left_entries & ~ni_next_entry) == '0 : (ni_left_bytes & ~ni_next_byte) == '0;
  wire ni_response = r_take && pending[ld_r_id] && pending_single[ld_r_id];

  always_comb begin
    ni_next_ofs = '0;
    for (int k = 0; k < 64; k++) if (!ni_emap && ni_next_byte[k]) ni_next_ofs = 6'(k);
    for (int k = 0; k < RUN_MAX; k++) if (ni_emap && ni_next_entry[k]) ni_next_ofs = ni_map[k*ENTRY_W+:6];
  end

  always @(posedge clk) begin
    if (rst) begin
      ni_loading <= 1'b0;
    end else begin
      ni_loading <= m2_alloc_ni;
      if (ni_loading) begin
        ni_emap <= pl_emap;
        ni_map <= pl_map;
        for (int k = 0; k < 64; k++) ni_left_bytes[k] <= !pl_emap && pl_map[k] && (k % (1 << pl_eew)) == 0;
        for (int k = 0; k < RUN_MAX; k++) ni_left_entries[k] <= pl_emap && pl_map[k*ENTRY_W+6];
      end else if (ni_response) begin
        ni_left_bytes <= ni_left_bytes & ~ni_next_byte;
        ni_left_entries <= ni_left_entries & ~ni_next_entry;
      end
    end
  end

  ni_read_order: assert property (@(posedge clk) disable iff (rst)
      ld_ar_valid && ld_ar_ready && ld_ar_single |-> ld_ar_ofs == ni_next_ofs);

  ni_stop_rule: assert property (@(posedge clk) disable iff (rst)
      ni_response |-> beat_last == (ld_r_err || ni_none_left));

endmodule

bind dvl_trk dvl_trk_checker #(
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
) u_trk_checker (
    .*
);

bind dvl_trk_match dvl_trk_match_checker #(
    .NTRK(NTRK),
    .LINE_W(LINE_W),
    .TRK_W(TRK_W),
    .BEATS(BEATS)
) u_trk_match_checker (
    .*
);
