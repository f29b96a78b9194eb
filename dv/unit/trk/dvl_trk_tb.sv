`include "dvl_defs.vh"

module dvl_trk_tb #(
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
);

  `include "dvl_params.vh"

  localparam int CHUNKS = AXI_DATA_W / 64;
  localparam int NPOOL = 6;
  localparam int OP_WINDOW = 96;
  localparam int STALL_LIMIT = 4000;

  // dut ports
  logic                    clk = 1'b0;
  logic                    rst;
  logic                    s_flush_valid;
  logic [       AGE_W-1:0] s_flush_age;
  logic                    s_commit_valid;
  logic [       AGE_W-1:0] s_commit_age;
  logic                    cancel_valid;
  logic [       AGE_W-1:0] cancel_age;
  logic                    st_wdone_valid;
  logic [      LINE_W-7:0] st_wdone_page;
  logic [             5:0] st_wdone_first;
  logic [             5:0] st_wdone_last;
  logic                    slot_alloc_valid;
  logic                    slot_alloc_ready;
  logic [      SLOT_W-1:0] slot_tail;
  logic [      SLOT_W-1:0] slot_head;
  logic [             1:0] slot_pl_eew;
  logic                    slot_pl_emap;
  logic                    slot_pl_last;
  logic [  `DVL_REQ_W-1:0] slot_pl_kind;
  logic [        VL_W-1:0] slot_pl_elem;
  logic [             5:0] slot_pl_ofs;
  logic [       MAP_W-1:0] slot_pl_map;
  logic [       BEATS-1:0] slot_pl_beats;
  logic [     COUNT_W-1:0] slot_pl_count;
  logic [            63:6] slot_pl_vline;
  logic                    tk_valid;
  logic                    tk_ready;
  logic [       AGE_W-1:0] tk_age;
  logic [      SLOT_W-1:0] tk_slot;
  logic [ `DVL_FILL_W-1:0] tk_fill;
  logic [`DVL_CAUSE_W-1:0] tk_cause;
  logic [      LINE_W-1:0] tk_line;
  logic                    tk_ni;
  logic                    ld_ar_valid;
  logic                    ld_ar_ready;
  logic [       TRK_W-1:0] ld_ar_id;
  logic [        PA_W-1:0] ld_ar_addr;
  logic                    ld_ar_single;
  logic [             2:0] ld_ar_size;
  logic                    ld_r_valid;
  logic                    ld_r_ready;
  logic [       TRK_W-1:0] ld_r_id;
  logic [  AXI_DATA_W-1:0] ld_r_data;
  logic                    ld_r_err;
  logic                    ld_r_last;
  logic                    wb_valid;
  logic                    wb_ready;
  logic [ `DVL_FILL_W-1:0] wb_fill;
  logic                    wb_err;
  logic [`DVL_CAUSE_W-1:0] wb_cause;
  logic [      BEAT_W-1:0] wb_beat;
  logic [             5:0] wb_err_ofs;
  logic                    wb_err_single;
  logic                    wb_beat_last;
  logic [  AXI_DATA_W-1:0] wb_data;
  logic                    wb_pl_last;
  logic [  `DVL_REQ_W-1:0] wb_pl_kind;
  logic [        VL_W-1:0] wb_pl_elem;
  logic [             5:0] wb_pl_ofs;
  logic [       MAP_W-1:0] wb_pl_map;
  logic [     COUNT_W-1:0] wb_pl_count;
  logic [            63:6] wb_pl_vline;
  logic                    idle;

  dvl_trk #(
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
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .s_commit_valid(s_commit_valid),
      .s_commit_age(s_commit_age),
      .cancel_valid(cancel_valid),
      .cancel_age(cancel_age),
      .st_wdone_valid(st_wdone_valid),
      .st_wdone_page(st_wdone_page),
      .st_wdone_first(st_wdone_first),
      .st_wdone_last(st_wdone_last),
      .slot_alloc_valid(slot_alloc_valid),
      .slot_alloc_ready(slot_alloc_ready),
      .slot_tail(slot_tail),
      .slot_head(slot_head),
      .slot_pl_last(slot_pl_last),
      .slot_pl_kind(slot_pl_kind),
      .slot_pl_elem(slot_pl_elem),
      .slot_pl_ofs(slot_pl_ofs),
      .slot_pl_map(slot_pl_map),
      .slot_pl_beats(slot_pl_beats),
      .slot_pl_count(slot_pl_count),
      .slot_pl_vline(slot_pl_vline),
      .slot_pl_eew(slot_pl_eew),
      .slot_pl_emap(slot_pl_emap),
      .tk_valid(tk_valid),
      .tk_ready(tk_ready),
      .tk_age(tk_age),
      .tk_slot(tk_slot),
      .tk_fill(tk_fill),
      .tk_cause(tk_cause),
      .tk_line(tk_line),
      .tk_ni(tk_ni),
      .ld_ar_valid(ld_ar_valid),
      .ld_ar_ready(ld_ar_ready),
      .ld_ar_id(ld_ar_id),
      .ld_ar_addr(ld_ar_addr),
      .ld_ar_single(ld_ar_single),
      .ld_ar_size(ld_ar_size),
      .ld_r_valid(ld_r_valid),
      .ld_r_ready(ld_r_ready),
      .ld_r_id(ld_r_id),
      .ld_r_data(ld_r_data),
      .ld_r_err(ld_r_err),
      .ld_r_last(ld_r_last),
      .wb_valid(wb_valid),
      .wb_ready(wb_ready),
      .wb_fill(wb_fill),
      .wb_err(wb_err),
      .wb_cause(wb_cause),
      .wb_beat(wb_beat),
      .wb_err_ofs(wb_err_ofs),
      .wb_err_single(wb_err_single),
      .wb_beat_last(wb_beat_last),
      .wb_data(wb_data),
      .wb_pl_last(wb_pl_last),
      .wb_pl_kind(wb_pl_kind),
      .wb_pl_elem(wb_pl_elem),
      .wb_pl_ofs(wb_pl_ofs),
      .wb_pl_map(wb_pl_map),
      .wb_pl_count(wb_pl_count),
      .wb_pl_vline(wb_pl_vline),
      .idle(idle)
  );

  // model records

  typedef struct {
    int op;
    logic [AGE_W-1:0] age;
    logic last;
    logic [`DVL_REQ_W-1:0] kind;
    logic [VL_W-1:0] elem;
    logic [5:0] ofs;
    logic [MAP_W-1:0] map;
    logic [COUNT_W-1:0] count;
    logic [63:6] vline;
    logic [`DVL_FILL_W-1:0] fill;
    logic [`DVL_CAUSE_W-1:0] cause;
    logic [LINE_W-1:0] line;
    bit tk_sent;
    longint tk_time;
    logic [`DVL_FILL_W-1:0] tk_fill_sent;
    int items;
    int serial;
    // non-idempotent slots: element offsets in element order, the read of each, the first error
    bit ni;
    int eew;
    bit emap;
    int elem_ofs[$];
    int elem_serial[$];
    int err_elem;
  } slot_rec_t;

  typedef struct {
    logic [AGE_W-1:0] age;
    bit killed;
    longint kill_time;
    bit flushed;
    longint flush_time;
  } op_rec_t;

  typedef struct {
    logic [LINE_W-1:0] line;
    int id;
    longint ar_time;
    longint ready_time;
    longint arrive_time[8];
    bit err[8];
    int sent;
    bit done;
    longint last_time;
    bit single;
    int beat0;
  } read_rec_t;

  typedef struct {
    logic [LINE_W-1:0] line;
    logic [`DVL_FILL_W-1:0] fill;
    bit new_op;
    int map_kind;
    bit ni;
  } dir_rec_t;

  // a flush or cancellation covers every line, a store write a range of lines in one page
  typedef struct {
    longint cycle;
    bit every_line;
    logic [LINE_W-1:0] line;
    logic [5:0] last;
  } nomerge_rec_t;

  slot_rec_t slots[int];
  op_rec_t ops[int];
  read_rec_t reads[int];
  int id_serial[NTRK];
  int pending_tk[$];
  dir_rec_t dir_q[$];
  nomerge_rec_t nomerge_events[$];
  logic [LINE_W-1:0] pool[NPOOL];

  longint cyc = 0;
  int errors = 0;
  int seq_alloc = 0;
  int seq_head = 0;
  int op_next = 0;
  int op_cur = 0;
  int op_slots_left = 0;
  int serial_next = 0;
  int merges = 0;
  int reads_total = 0;
  int faults_seen = 0;
  int deads_seen = 0;
  int ends_seen = 0;
  int err_items = 0;
  longint last_progress = 0;

  // drive state of the neighbours
  bit alloc_held;
  int alloc_seq_held;
  bit tk_held;
  int tk_seq_held;
  bit r_held;
  int r_serial_held;
  int tk_pick;

  // knobs set by the phases
  bit gen_random = 0;
  bit events_random = 0;
  bit resp_pause = 0;
  bit tk_in_order = 1;
  int limit_slots = 0;
  int wb_ready_pct = 100;
  int ar_ready_pct = 100;
  int r_pct = 100;
  int lat_min = 20;
  int lat_max = 40;
  int err_per_mille = 0;
  int tk_pct = 90;
  bit r_in_order = 0;
  int r_hold_serial = -1;
  bit ni_repeat = 0;
  int ni_reads = 0;
  int ni_errors = 0;
  int ni_slots_done = 0;
  int ni_q[$];
  int wb_items = 0;
  longint wb_first = -1;
  longint wb_last = -1;
  int ar_count_line[logic [LINE_W-1:0]];
  int phase_id = 0;
  int phase_seen = 0;
  int write_req = 0;
  int write_ack = 0;
  logic [LINE_W-1:0] write_req_line = '0;
  bit write_req_two = 0;
  int flush_req = 0;
  int flush_ack = 0;
  logic [AGE_W-1:0] flush_req_age = '0;
  int cancel_req = 0;
  int cancel_ack = 0;
  logic [AGE_W-1:0] cancel_req_age = '0;

  function automatic bit younger(logic [AGE_W-1:0] a, logic [AGE_W-1:0] b);
    logic [AGE_W-1:0] diff;
    diff = a - b;
    return diff != 0 && diff < (1 << (AGE_W - 1));
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(int serial, int beat, logic [LINE_W-1:0] line);
    logic [63:0] word;
    logic [AXI_DATA_W-1:0] data;
    word = {serial[23:0], beat[7:0], line[31:0]};
    for (int k = 0; k < CHUNKS; k++) data[k*64+:64] = word ^ (64'(k) << 56);
    return data;
  endfunction

  function automatic void active_beats(logic [MAP_W-1:0] map, ref int list[$]);
    list.delete();
    for (int b = 0; b < BEATS; b++) begin
      if (((map >> (b * BEAT_BYTES)) & MAP_W'((65'd1 << BEAT_BYTES) - 1)) != 0) list.push_back(b);
    end
  endfunction

  // the agen's beat mask of a byte map, beat 0 for an empty one
  function automatic logic [BEATS-1:0] beat_mask(logic [MAP_W-1:0] map);
    int list[$];
    logic [BEATS-1:0] mask = '0;
    active_beats(map, list);
    foreach (list[n]) mask[list[n]] = 1'b1;
    if (mask == '0) mask[0] = 1'b1;
    return mask;
  endfunction

  function automatic int beat_of(int ofs);
    return ofs / BEAT_BYTES;
  endfunction

  // bytes the elements of a non-idempotent slot cover
  function automatic logic [MAP_W-1:0] ni_bytes(slot_rec_t s);
    logic [MAP_W-1:0] bytes = '0;
    foreach (s.elem_ofs[e]) for (int b = 0; b < (1 << s.eew); b++) bytes[s.elem_ofs[e] + b] = 1'b1;
    return bytes;
  endfunction

  // A non-idempotent slot: a byte mask of aligned elements, or run entries of valid bits over
  // aligned offsets in non-decreasing order, repeated only when asked for.
  function automatic slot_rec_t make_ni(slot_rec_t base, bit repeat_offsets);
    slot_rec_t s;
    int size;
    s = base;
    s.ni = 1;
    s.eew = $urandom_range(0, 3);
    s.emap = $urandom_range(0, 1);
    s.elem_ofs.delete();
    s.elem_serial.delete();
    s.err_elem = -1;
    size = 1 << s.eew;
    s.map = '0;
    if (!s.emap) begin
      for (int o = 0; o < 64; o += size) if ($urandom_range(0, 3) == 0) s.elem_ofs.push_back(o);
      if (s.elem_ofs.size() == 0) s.elem_ofs.push_back(size * $urandom_range(0, 64 / size - 1));
      foreach (s.elem_ofs[e]) for (int b = 0; b < size; b++) s.map[s.elem_ofs[e] + b] = 1'b1;
    end else begin
      int ofs[$];
      int n;
      n = $urandom_range(1, RUN_MAX);
      for (int i = 0; i < n; i++) begin
        if (repeat_offsets && i > 0 && $urandom_range(0, 2) == 0) ofs.push_back(ofs[i-1]);
        else ofs.push_back(size * $urandom_range(0, 64 / size - 1));
      end
      ofs.sort();
      if (!repeat_offsets) begin
        int uniq[$];
        foreach (ofs[i]) if (i == 0 || ofs[i] != ofs[i-1]) uniq.push_back(ofs[i]);
        ofs = uniq;
      end
      // masked-off entries sit between the valid ones
      begin
        int entry = 0;
        foreach (ofs[i]) begin
          if (entry < RUN_MAX - (ofs.size() - i) && $urandom_range(0, 3) == 0) begin
            s.map[entry*7+:7] = {1'b0, 6'($urandom)};
            entry++;
          end
          s.map[entry*7+:7] = {1'b1, 6'(ofs[i])};
          s.elem_ofs.push_back(ofs[i]);
          entry++;
        end
      end
    end
    return s;
  endfunction

  function automatic logic [MAP_W-1:0] random_map();
    logic [MAP_W-1:0] map;
    int lo;
    int hi;
    if ($urandom_range(0, 1) != 0) begin
      lo = $urandom_range(0, 63);
      hi = $urandom_range(lo, 63);
      map = 0;
      for (int i = lo; i <= hi; i++) map[i] = 1'b1;
    end else begin
      map = {$urandom, $urandom};
      if ($urandom_range(0, 1) != 0) map = map & {$urandom, $urandom};
      if (map == 0) map[$urandom_range(0, 63)] = 1'b1;
    end
    return map;
  endfunction

  function automatic bit covers(nomerge_rec_t event_rec, logic [LINE_W-1:0] line);
    return event_rec.every_line || (line[LINE_W-1:6] == event_rec.line[LINE_W-1:6]
        && line[5:0] >= event_rec.line[5:0] && line[5:0] <= event_rec.last);
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, text);
  endtask

  // reset of every model record, for the first reset and a reset in traffic
  task automatic model_reset();
    slots.delete();
    ops.delete();
    reads.delete();
    pending_tk.delete();
    ni_q.delete();
    nomerge_events.delete();
    for (int t = 0; t < NTRK; t++) id_serial[t] = -1;
    seq_alloc = 0;
    seq_head = 0;
    op_slots_left = 0;
    alloc_held = 0;
    tk_held = 0;
    r_held = 0;
    last_progress = cyc;
    s_flush_valid <= 1'b0;
    s_flush_age <= '0;
    s_commit_valid <= 1'b0;
    s_commit_age <= '0;
    cancel_valid <= 1'b0;
    cancel_age <= '0;
    st_wdone_valid <= 1'b0;
    st_wdone_page <= '0;
    st_wdone_first <= '0;
    st_wdone_last <= '0;
    slot_alloc_valid <= 1'b0;
    slot_pl_last <= 1'b0;
    slot_pl_kind <= '0;
    slot_pl_elem <= '0;
    slot_pl_ofs <= '0;
    slot_pl_map <= '0;
    slot_pl_beats <= '0;
    slot_pl_count <= '0;
    slot_pl_vline <= '0;
    slot_pl_eew <= '0;
    slot_pl_emap <= 1'b0;
    tk_valid <= 1'b0;
    tk_age <= '0;
    tk_slot <= '0;
    tk_fill <= '0;
    tk_cause <= '0;
    tk_line <= '0;
    tk_ni <= 1'b0;
    ld_ar_ready <= 1'b0;
    ld_r_valid <= 1'b0;
    ld_r_id <= '0;
    ld_r_data <= '0;
    ld_r_err <= 1'b0;
    ld_r_last <= 1'b0;
    wb_ready <= 1'b0;
  endtask

  function automatic int op_of_head();
    if (seq_head != seq_alloc) return slots[seq_head].op;
    return op_next;
  endfunction

  // kills every live op younger than age, or the op of exactly that age
  task automatic kill_ops(logic [AGE_W-1:0] age, bit flush);
    for (int o = op_of_head(); o < op_next; o++) begin
      if (!ops.exists(o)) continue;
      if (!ops[o].killed && (flush ? younger(ops[o].age, age) : ops[o].age == age)) begin
        ops[o].killed = 1;
        ops[o].kill_time = cyc;
      end
      if (flush && younger(ops[o].age, age) && !ops[o].flushed) begin
        ops[o].flushed = 1;
        ops[o].flush_time = cyc;
      end
    end
    if (op_slots_left > 0 && ops[op_cur].killed) op_slots_left = 0;
  endtask

  // Items of a non-idempotent slot: each element below the first error holds the data of its
  // own read, the beat of the error and every later beat carry the error bit, and the error
  // offset names the failing element.
  task automatic check_ni_item(slot_rec_t s);
    int list[$];
    int k;
    int beat;
    int err_beat;
    logic [AXI_DATA_W-1:0] expect_data;
    active_beats(ni_bytes(s), list);
    k = s.items;
    if (k >= list.size()) begin
      fail($sformatf("slot %0d: more items than active beats", seq_head));
      return;
    end
    beat = list[k];
    if (int'(wb_beat) != beat) fail($sformatf("slot %0d item %0d beat %0d, expected %0d", seq_head, k, wb_beat, beat));
    if (wb_beat_last !== (k == list.size() - 1)) fail($sformatf("slot %0d item %0d beat_last %0d", seq_head, k, wb_beat_last));
    err_beat = (s.err_elem >= 0) ? beat_of(s.elem_ofs[s.err_elem]) : BEATS;
    if (wb_err !== (beat >= err_beat)) fail($sformatf("slot %0d beat %0d error bit %0d, first error in beat %0d", seq_head, beat, wb_err, err_beat));
    if (beat == err_beat && int'(wb_err_ofs) != s.elem_ofs[s.err_elem])
      fail($sformatf("slot %0d error offset %0d, expected %0d", seq_head, wb_err_ofs, s.elem_ofs[s.err_elem]));
    if (wb_err_single !== (beat == err_beat))
      fail($sformatf("slot %0d beat %0d single-element error %0d, first error in beat %0d", seq_head, beat,
                     wb_err_single, err_beat));
    foreach (s.elem_ofs[e]) begin
      if (beat_of(s.elem_ofs[e]) != beat || (s.err_elem >= 0 && e >= s.err_elem)) continue;
      if (e >= s.elem_serial.size()) begin
        fail($sformatf("slot %0d element %0d written back but never read", seq_head, e));
        continue;
      end
      expect_data = beat_data(s.elem_serial[e], beat, s.line);
      for (int b = 0; b < (1 << s.eew); b++) begin
        int lane;
        lane = (s.elem_ofs[e] % BEAT_BYTES) + b;
        if (wb_data[lane*8+:8] !== expect_data[lane*8+:8])
          fail($sformatf("slot %0d element %0d at offset %0d: byte %0d is not from its own read", seq_head, e,
                         s.elem_ofs[e], b));
      end
    end
    if (s.err_elem >= 0 && s.elem_serial.size() != s.err_elem + 1)
      fail($sformatf("slot %0d: %0d elements read past the error", seq_head, s.elem_serial.size() - s.err_elem - 1));
    slots[seq_head].items = k + 1;
    if (wb_beat_last) begin
      ni_slots_done++;
      seq_head++;
    end
  endtask

  // write-back item check
  task automatic check_item();
    slot_rec_t s;
    int list[$];
    int k;
    int serial;
    int beat;
    logic [AXI_DATA_W-1:0] expect_data;
    bit killed;
    longint kill_time;
    if (seq_head == seq_alloc) begin
      fail("write-back item with an empty ring");
      return;
    end
    s = slots[seq_head];
    if (!s.tk_sent) fail($sformatf("slot %0d written back before its request", seq_head));
    if (wb_pl_last !== s.last || wb_pl_kind !== s.kind || wb_pl_elem !== s.elem || wb_pl_ofs !== s.ofs
        || wb_pl_map !== s.map || wb_pl_count !== s.count || wb_pl_vline !== s.vline)
      fail($sformatf("slot %0d payload mismatch", seq_head));
    killed = ops[s.op].flushed;
    kill_time = ops[s.op].flush_time;

    // The fill is exact, except that a flush after the request was taken may give a dead fill.
    // A flush within two cycles of the handshake meets the request in M1 or M2, which must fill it dead.
    // A cancellation turns dead only the requests not yet taken.
    if (s.tk_fill_sent == `DVL_FILL_DEAD) begin
      if (wb_fill !== `DVL_FILL_DEAD) fail($sformatf("slot %0d sent dead, filled %0d", seq_head, wb_fill));
    end else if (killed && kill_time >= s.tk_time && kill_time <= s.tk_time + 2) begin
      if (wb_fill !== `DVL_FILL_DEAD) fail($sformatf("slot %0d flushed in m1 or m2 but filled %0d", seq_head, wb_fill));
    end else if (wb_fill == `DVL_FILL_DEAD) begin
      if (!killed || kill_time < s.tk_time)
        fail($sformatf("slot %0d filled dead without a flush in flight", seq_head));
    end else if (wb_fill !== s.tk_fill_sent) begin
      fail($sformatf("slot %0d fill %0d, sent %0d", seq_head, wb_fill, s.tk_fill_sent));
    end

    if (wb_fill != `DVL_FILL_LIVE) begin
      if (!wb_beat_last) fail($sformatf("slot %0d dead, fault or end item without beat_last", seq_head));
      if (wb_err_single !== 1'b0) fail($sformatf("slot %0d dead, fault or end item marked single-element error", seq_head));
      if (wb_fill == `DVL_FILL_FAULT && wb_cause !== s.cause)
        fail($sformatf("slot %0d cause %0d, sent %0d", seq_head, wb_cause, s.cause));
      if (wb_fill == `DVL_FILL_FAULT) faults_seen++;
      if (wb_fill == `DVL_FILL_DEAD) deads_seen++;
      if (wb_fill == `DVL_FILL_END) ends_seen++;
      slots[seq_head].items = 1;
      seq_head++;
      return;
    end

    if (s.ni) begin
      check_ni_item(s);
      return;
    end

    active_beats(s.map, list);
    k = s.items;
    if (k >= list.size()) begin
      fail($sformatf("slot %0d: more items than active beats", seq_head));
      return;
    end
    if (int'(wb_beat) != list[k]) fail($sformatf("slot %0d item %0d beat %0d, expected %0d", seq_head, k, wb_beat, list[k]));
    if (wb_beat_last !== (k == list.size() - 1)) fail($sformatf("slot %0d item %0d beat_last %0d", seq_head, k, wb_beat_last));

    serial = int'(wb_data[63:40]);
    beat = int'(wb_data[39:32]);
    if (!reads.exists(serial)) begin
      fail($sformatf("slot %0d data from no read (serial %0d)", seq_head, serial));
    end else if (reads[serial].single) begin
      fail($sformatf("slot %0d took data of an element read (serial %0d)", seq_head, serial));
    end else begin
      expect_data = beat_data(serial, list[k], reads[serial].line);
      if (wb_data !== expect_data || beat != list[k]) fail($sformatf("slot %0d beat %0d data corrupt", seq_head, list[k]));
      if (reads[serial].line !== s.line)
        fail($sformatf("slot %0d line %0h took data of line %0h", seq_head, s.line, reads[serial].line));
      if (reads[serial].arrive_time[list[k]] < 0 || reads[serial].arrive_time[list[k]] >= cyc)
        fail($sformatf("slot %0d beat %0d written back before it arrived", seq_head, list[k]));
      if (wb_err !== reads[serial].err[list[k]]) fail($sformatf("slot %0d beat %0d error bit %0d", seq_head, list[k], wb_err));
      if (wb_err_single !== 1'b0) fail($sformatf("slot %0d beat %0d of a line read marked single-element error", seq_head, list[k]));
      if (wb_err) err_items++;
      if (k > 0 && serial != s.serial) fail($sformatf("slot %0d beats from two reads", seq_head));
      if (k == 0) begin
        slots[seq_head].serial = serial;
        // a read older than the request was merged onto, so it was in flight with no no-merge event since its AR
        if (reads[serial].ar_time < s.tk_time) begin
          merges++;
          if (reads[serial].done && reads[serial].last_time < s.tk_time)
            fail($sformatf("slot %0d merged onto a read already complete", seq_head));
          foreach (nomerge_events[i]) begin
            if (nomerge_events[i].cycle >= reads[serial].ar_time && nomerge_events[i].cycle <= s.tk_time
                && covers(nomerge_events[i], s.line))
              fail($sformatf("slot %0d merged onto a read after a no-merge event at %0d", seq_head, nomerge_events[i].cycle));
          end
        end
      end
    end
    slots[seq_head].items = k + 1;
    if (wb_beat_last) seq_head++;
  endtask

  // one cycle of every neighbour model
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst) begin
      model_reset();
    end else begin
      if (phase_seen != phase_id) begin
        ar_count_line.delete();
        phase_seen = phase_id;
      end

      // port checks on the values of the cycle that ends
      if (slot_alloc_ready && seq_alloc - seq_head >= NRP) fail("slot_alloc_ready with a full ring");
      if (idle && (seq_head != seq_alloc)) fail("idle with slots in the ring");
      if (idle) begin
        for (int t = 0; t < NTRK; t++) if (id_serial[t] >= 0) fail("idle with a read outstanding");
      end

      // allocation handshake
      if (slot_alloc_valid && slot_alloc_ready) begin
        if (int'(slot_tail) != seq_alloc % NRP) fail($sformatf("slot_tail %0d, expected %0d", slot_tail, seq_alloc % NRP));
        pending_tk.push_back(seq_alloc);
        seq_alloc++;
        alloc_held = 0;
        last_progress = cyc;
      end

      // request handshake
      if (tk_valid && tk_ready) begin
        slots[tk_seq_held].tk_sent = 1;
        slots[tk_seq_held].tk_time = cyc;
        slots[tk_seq_held].tk_fill_sent = tk_fill;
        if (tk_ni) begin
          if (tk_seq_held != seq_head) fail($sformatf("test bug: slot %0d sent non-idempotent off the head", tk_seq_held));
          if (tk_fill == `DVL_FILL_LIVE) ni_q.push_back(tk_seq_held);
        end
        tk_held = 0;
        last_progress = cyc;
      end

      // read request
      if (ld_ar_valid && ld_ar_ready) begin
        int id;
        int beat0;
        id = int'(ld_ar_id);
        beat0 = 0;
        if (ld_ar_single) begin
          // element reads: the next element of the oldest non-idempotent slot, one at a time
          for (int t = 0; t < NTRK; t++)
            if (id_serial[t] >= 0 && reads[id_serial[t]].single) fail("second element read outstanding");
          if (ni_q.size() == 0) begin
            fail("element read with no non-idempotent slot in flight");
          end else begin
            int e;
            e = slots[ni_q[0]].elem_serial.size();
            if (e >= slots[ni_q[0]].elem_ofs.size()) begin
              fail($sformatf("slot %0d: element read past its last element", ni_q[0]));
            end else if (ld_ar_addr !== {slots[ni_q[0]].line, 6'(slots[ni_q[0]].elem_ofs[e])}
                         || int'(ld_ar_size) != slots[ni_q[0]].eew) begin
              fail($sformatf("slot %0d element %0d: read of %h size %0d, expected offset %0d size %0d", ni_q[0], e,
                             ld_ar_addr, ld_ar_size, slots[ni_q[0]].elem_ofs[e], slots[ni_q[0]].eew));
            end
            slots[ni_q[0]].elem_serial.push_back(serial_next);
            beat0 = beat_of(int'(ld_ar_addr[5:0]));
          end
          ni_reads++;
        end else if (ld_ar_addr[5:0] != 0) begin
          fail("line read address not line aligned");
        end
        if (id_serial[id] >= 0) fail($sformatf("read id %0d reused while outstanding", id));
        for (int t = 0; t < NTRK; t++) begin
          if (id_serial[t] >= 0 && reads[id_serial[t]].line == ld_ar_addr[PA_W-1:6])
            fail($sformatf("second outstanding read of line %0h", ld_ar_addr[PA_W-1:6]));
        end
        reads[serial_next] = '{line: ld_ar_addr[PA_W-1:6], id: id, ar_time: cyc,
                               ready_time: cyc + longint'($urandom_range(lat_min, lat_max)),
                               arrive_time: '{default: -1}, err: '{default: 0}, sent: 0, done: 0,
                               last_time: -1, single: ld_ar_single, beat0: beat0};
        for (int b = 0; b < BEATS; b++) reads[serial_next].err[b] = ($urandom_range(0, 999) < err_per_mille);
        id_serial[id] = serial_next;
        if (ar_count_line.exists(ld_ar_addr[PA_W-1:6])) ar_count_line[ld_ar_addr[PA_W-1:6]]++;
        else ar_count_line[ld_ar_addr[PA_W-1:6]] = 1;
        serial_next++;
        reads_total++;
        last_progress = cyc;
      end

      // read beat
      if (ld_r_valid && ld_r_ready) begin
        int b;
        b = reads[r_serial_held].beat0 + reads[r_serial_held].sent;
        reads[r_serial_held].arrive_time[b] = cyc;
        reads[r_serial_held].sent++;
        if (reads[r_serial_held].sent == (reads[r_serial_held].single ? 1 : BEATS)) begin
          reads[r_serial_held].done = 1;
          reads[r_serial_held].last_time = cyc;
          id_serial[reads[r_serial_held].id] = -1;
        end
        // the slot stops at its first error or after its last element
        if (reads[r_serial_held].single && ni_q.size() != 0) begin
          int e;
          e = slots[ni_q[0]].elem_serial.size() - 1;
          if (reads[r_serial_held].err[b]) begin
            slots[ni_q[0]].err_elem = e;
            ni_errors++;
          end
          if (reads[r_serial_held].err[b] || e + 1 == slots[ni_q[0]].elem_ofs.size()) void'(ni_q.pop_front());
        end
        r_held = 0;
        last_progress = cyc;
      end

      // write-back item
      if (wb_valid && wb_ready) begin
        check_item();
        wb_items++;
        if (wb_first < 0) wb_first = cyc;
        wb_last = cyc;
        last_progress = cyc;
      end

      // events of the cycle that ends
      if (s_flush_valid) begin
        nomerge_events.push_back('{cycle: cyc, every_line: 1, line: '0, last: '0});
        kill_ops(s_flush_age, 1);
      end
      if (cancel_valid) begin
        nomerge_events.push_back('{cycle: cyc, every_line: 1, line: '0, last: '0});
        kill_ops(cancel_age, 0);
      end
      if (st_wdone_valid)
        nomerge_events.push_back('{cycle: cyc, every_line: 0, line: {st_wdone_page, st_wdone_first}, last: st_wdone_last});

      // events of the next cycle
      s_flush_valid <= 1'b0;
      cancel_valid <= 1'b0;
      st_wdone_valid <= 1'b0;
      if (flush_req != flush_ack || (events_random && $urandom_range(0, 599) == 0 && op_next > op_of_head())) begin
        logic [AGE_W-1:0] age;
        age = (flush_req != flush_ack) ? flush_req_age : ops[$urandom_range(op_of_head(), op_next - 1)].age;
        s_flush_valid <= 1'b1;
        s_flush_age <= age;
        flush_ack = flush_req;
      end
      if (cancel_req != cancel_ack || (events_random && $urandom_range(0, 599) == 0 && op_next > op_of_head())) begin
        logic [AGE_W-1:0] age;
        age = (cancel_req != cancel_ack) ? cancel_req_age : ops[$urandom_range(op_of_head(), op_next - 1)].age;
        cancel_valid <= 1'b1;
        cancel_age <= age;
        cancel_ack = cancel_req;
      end
      // store writes, mostly to lines in use and some covering the line below a pool line too
      if (write_req != write_ack) begin
        st_wdone_valid <= 1'b1;
        st_wdone_page <= write_req_line[LINE_W-1:6];
        st_wdone_first <= write_req_line[5:0];
        st_wdone_last <= write_req_line[5:0] + 6'((write_req_two && write_req_line[5:0] != 6'h3f) ? 1 : 0);
        write_ack = write_req;
      end else if (events_random && $urandom_range(0, 99) == 0) begin
        int roll;
        int span;
        logic [LINE_W-1:0] first_line;
        roll = $urandom_range(0, 9);
        if (roll < 6) first_line = pool[$urandom_range(0, NPOOL - 1)];
        else if (roll < 8) first_line = pool[$urandom_range(0, NPOOL - 1)] - 1'b1;
        else first_line = LINE_W'({$urandom, $urandom});
        roll = $urandom_range(0, 7);
        if (roll < 4) span = 0;
        else if (roll < 6) span = 1;
        else span = $urandom_range(0, 63);
        if (span > 63 - int'(first_line[5:0])) span = 63 - int'(first_line[5:0]);
        st_wdone_valid <= 1'b1;
        st_wdone_page <= first_line[LINE_W-1:6];
        st_wdone_first <= first_line[5:0];
        st_wdone_last <= first_line[5:0] + 6'(span);
      end
      s_commit_valid <= ($urandom_range(0, 3) == 0);
      s_commit_age <= AGE_W'($urandom);

      // slot generation, one op at a time in age order
      if (!alloc_held) begin
        slot_alloc_valid <= 1'b0;
        if (op_slots_left == 0 && dir_q.size() == 0 && gen_random && seq_alloc < limit_slots
            && op_next - op_of_head() < OP_WINDOW && $urandom_range(0, 3) != 0) begin
          op_cur = op_next;
          op_next++;
          ops[op_cur] = '{age: AGE_W'(op_cur), killed: 0, kill_time: 0, flushed: 0, flush_time: 0};
          op_slots_left = $urandom_range(1, 5);
        end
        if (dir_q.size() != 0 && (op_slots_left == 0 || dir_q[0].new_op == 0)) begin
          dir_rec_t d;
          d = dir_q.pop_front();
          if (d.new_op) begin
            op_cur = op_next;
            op_next++;
            ops[op_cur] = '{age: AGE_W'(op_cur), killed: 0, kill_time: 0, flushed: 0, flush_time: 0};
          end
          begin
            slot_rec_t n;
            n.op = op_cur;
            n.age = ops[op_cur].age;
            n.last = 1'b1;
            n.kind = `DVL_REQ_LINE;
            n.elem = VL_W'($urandom);
            n.ofs = 6'($urandom);
            n.map = (d.map_kind == 1) ? '1 : (d.map_kind == 2) ? MAP_W'((65'd1 << BEAT_BYTES) - 1) : random_map();
            n.count = COUNT_W'($urandom);
            n.vline = 58'({$urandom, $urandom});
            n.fill = d.fill;
            n.cause = `DVL_CAUSE_LD_PAGE;
            n.line = d.line;
            n.tk_sent = 0;
            n.tk_time = 0;
            n.tk_fill_sent = 0;
            n.items = 0;
            n.serial = -1;
            n.ni = 0;
            n.eew = 0;
            n.emap = 0;
            n.err_elem = -1;
            slots[seq_alloc] = n;
          end
          if (d.ni) slots[seq_alloc] = make_ni(slots[seq_alloc], ni_repeat);
          alloc_seq_held = seq_alloc;
          alloc_held = 1;
        end else if (op_slots_left > 0 && $urandom_range(0, 7) != 0) begin
          slot_rec_t s;
          int roll;
          s.op = op_cur;
          s.age = ops[op_cur].age;
          s.last = (op_slots_left == 1);
          roll = $urandom_range(0, 99);
          if (s.last && roll < 25) begin
            s.kind = `DVL_REQ_END;
            s.fill = `DVL_FILL_END;
          end else if (roll < 30) begin
            s.kind = `DVL_REQ_LINE;
            s.fill = `DVL_FILL_FAULT;
          end else begin
            s.kind = `DVL_REQ_LINE;
            s.fill = `DVL_FILL_LIVE;
          end
          s.elem = VL_W'($urandom);
          s.ofs = 6'($urandom);
          s.map = random_map();
          s.count = COUNT_W'($urandom);
          s.vline = 58'({$urandom, $urandom});
          s.cause = ($urandom_range(0, 1) != 0) ? `DVL_CAUSE_LD_PAGE : `DVL_CAUSE_LD_ACCESS;
          s.line = ($urandom_range(0, 4) == 0) ? LINE_W'({$urandom, $urandom}) : pool[$urandom_range(0, NPOOL - 1)];
          s.tk_sent = 0;
          s.tk_time = 0;
          s.tk_fill_sent = 0;
          s.items = 0;
          s.serial = -1;
          s.ni = 0;
          s.eew = 0;
          s.emap = 0;
          s.err_elem = -1;
          slots[seq_alloc] = s;
          alloc_seq_held = seq_alloc;
          alloc_held = 1;
          op_slots_left--;
        end
        if (alloc_held) begin
          slot_rec_t s;
          s = slots[alloc_seq_held];
          slot_alloc_valid <= 1'b1;
          slot_pl_last <= s.last;
          slot_pl_kind <= s.kind;
          slot_pl_elem <= s.elem;
          slot_pl_ofs <= s.ofs;
          slot_pl_map <= s.map;
          slot_pl_beats <= beat_mask(s.ni ? ni_bytes(s) : s.map);
          slot_pl_eew <= 2'(s.eew);
          slot_pl_emap <= s.emap;
          slot_pl_count <= s.count;
          slot_pl_vline <= s.vline;
        end
      end

      // requests in any order, where a killed request still held turns dead
      if (tk_held) begin
        if (ops[slots[tk_seq_held].op].killed) tk_fill <= `DVL_FILL_DEAD;
      end else begin
        tk_valid <= 1'b0;
        tk_pick = -1;
        if (pending_tk.size() != 0 && $urandom_range(0, 99) < tk_pct) begin
          tk_pick = tk_in_order ? 0 : $urandom_range(0, pending_tk.size() < 8 ? pending_tk.size() - 1 : 7);
          // as the tlb does, a non-idempotent request goes only from the head slot
          if (slots[pending_tk[tk_pick]].ni && pending_tk[tk_pick] != seq_head) begin
            tk_pick = -1;
            foreach (pending_tk[i]) if (pending_tk[i] == seq_head) tk_pick = i;
          end
        end
        if (tk_pick >= 0) begin
          slot_rec_t s;
          tk_seq_held = pending_tk[tk_pick];
          pending_tk.delete(tk_pick);
          tk_held = 1;
          s = slots[tk_seq_held];
          tk_valid <= 1'b1;
          tk_age <= s.age;
          tk_slot <= SLOT_W'(tk_seq_held % NRP);
          tk_fill <= ops[s.op].killed ? `DVL_FILL_DEAD : s.fill;
          tk_cause <= (s.fill == `DVL_FILL_FAULT) ? s.cause : '0;
          tk_line <= s.line;
          tk_ni <= s.ni;
        end
      end

      // memory: reorders across ids, interleaves beats, stalls, injects errors
      ld_ar_ready <= ($urandom_range(0, 99) < ar_ready_pct);
      if (!r_held) begin
        int ids[$];
        ids.delete();
        ld_r_valid <= 1'b0;
        if (!resp_pause && $urandom_range(0, 99) < r_pct) begin
          for (int t = 0; t < NTRK; t++) begin
            if (id_serial[t] >= 0 && reads[id_serial[t]].ready_time <= cyc
                && !(id_serial[t] == r_hold_serial && reads[id_serial[t]].sent > 0)) ids.push_back(t);
          end
          if (ids.size() != 0) begin
            int t;
            int b;
            t = ids[$urandom_range(0, ids.size() - 1)];
            // a fixed-latency memory: the oldest read first, its beats back to back
            if (r_in_order) begin
              foreach (ids[i]) if (id_serial[ids[i]] < id_serial[t]) t = ids[i];
            end
            r_serial_held = id_serial[t];
            b = reads[r_serial_held].beat0 + reads[r_serial_held].sent;
            r_held = 1;
            ld_r_valid <= 1'b1;
            ld_r_id <= TRK_W'(t);
            ld_r_data <= beat_data(r_serial_held, b, reads[r_serial_held].line);
            ld_r_err <= reads[r_serial_held].err[b];
            ld_r_last <= reads[r_serial_held].single || (b == BEATS - 1);
          end
        end
      end

      wb_ready <= ($urandom_range(0, 99) < wb_ready_pct);

      if (cyc - last_progress > longint'(STALL_LIMIT)) begin
        fail($sformatf("no progress for %0d cycles (head %0d, allocated %0d)", STALL_LIMIT, seq_head, seq_alloc));
        $display("TEST FAILED (%0d errors)", errors);
        $fatal(1);
      end
    end
  end

  always #5 clk = ~clk;

  // phases

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string name);
    longint start;
    gen_random = 0;
    events_random = 0;
    resp_pause = 0;
    start = cyc;
    while (!(seq_head == seq_alloc && pending_tk.size() == 0 && !alloc_held && !tk_held && dir_q.size() == 0
             && idle)) begin
      @(posedge clk);
      if (cyc - start > 200000) begin
        fail($sformatf("%s: drain timed out (head %0d, allocated %0d)", name, seq_head, seq_alloc));
        return;
      end
    end
    wait_cycles(4);
    if (!idle) fail($sformatf("%s: not idle after drain", name));
  endtask

  task automatic push_dir(logic [LINE_W-1:0] line, bit new_op);
    dir_q.push_back('{line: line, fill: `DVL_FILL_LIVE, new_op: new_op, map_kind: 0, ni: 0});
  endtask

  task automatic wait_tk_done();
    while (dir_q.size() != 0 || alloc_held || pending_tk.size() != 0 || tk_held) @(posedge clk);
  endtask

  task automatic knobs_fast();
    wb_ready_pct = 100;
    ar_ready_pct = 100;
    r_pct = 100;
    lat_min = 20;
    lat_max = 40;
    err_per_mille = 0;
    tk_in_order = 1;
    tk_pct = 100;
  endtask

  // merge: every request to a line in flight joins its read, also right behind an allocation
  task automatic phase_merge();
    int first;
    int per_a;
    int per_b;
    per_a = (NRP >= 16) ? 12 : 6;
    per_b = (NRP >= 16) ? 3 : 2;
    phase_id++;
    @(posedge clk);
    knobs_fast();
    resp_pause = 1;
    first = seq_alloc;
    for (int i = 0; i < per_a; i++) push_dir(pool[i%3], 1);
    for (int i = 0; i < per_b; i++) push_dir(pool[3], 1);
    wait_tk_done();
    wait_cycles(30);
    for (int i = 0; i < 4; i++) begin
      if (!ar_count_line.exists(pool[i]) || ar_count_line[pool[i]] != 1)
        fail($sformatf("merge phase: line %0d read %0d times, expected once", i,
                       ar_count_line.exists(pool[i]) ? ar_count_line[pool[i]] : 0));
    end
    if (ar_count_line.size() != 4) fail("merge phase: read of a line never requested");
    drain("merge");
    for (int s = first; s < first + per_a + per_b; s++) begin
      if (slots[s].serial != slots[first + (s - first < per_a ? (s - first) % 3 : per_a)].serial)
        fail($sformatf("merge phase: slot %0d did not share its line's read", s));
    end
  endtask

  // no-merge: after the event a request to the line in flight waits, then reads again,
  // and a request right behind it merges onto the new read; a write of other lines changes nothing
  task automatic phase_nomerge(int event_kind);
    bit other_line;
    int first;
    phase_id++;
    @(posedge clk);
    knobs_fast();
    resp_pause = 1;
    first = seq_alloc;
    push_dir(pool[0], 1);
    wait_tk_done();
    while (!ar_count_line.exists(pool[0])) @(posedge clk);
    wait_cycles(2);
    other_line = 0;
    case (event_kind)
      0: begin
        write_req_line = pool[0];
        write_req_two = 0;
        write_req++;
      end
      3: begin
        write_req_line = pool[0] - 1'b1;
        write_req_two = 1;
        write_req++;
      end
      4: begin
        write_req_line = pool[0] + 1'b1;
        write_req_two = 1;
        write_req++;
        other_line = 1;
      end
      5: begin
        write_req_line = pool[0] - 1'b1;
        write_req_two = 0;
        write_req++;
        other_line = 1;
      end
      1: begin
        flush_req_age = ops[op_next-1].age;
        flush_req++;
      end
      default: begin
        cancel_req_age = ops[op_next-1].age;
        cancel_req++;
      end
    endcase
    wait_cycles(3);
    push_dir(pool[0], 1);
    push_dir(pool[0], 1);
    wait_tk_done();
    wait_cycles(30);
    if (ar_count_line[pool[0]] != 1) fail($sformatf("no-merge phase %0d: read issued while the old read was in flight", event_kind));
    drain($sformatf("no-merge %0d", event_kind));
    if (other_line) begin
      if (ar_count_line[pool[0]] != 1) fail($sformatf("no-merge phase %0d: line read %0d times after a write of other lines", event_kind, ar_count_line[pool[0]]));
      if (slots[first+1].serial != slots[first].serial || slots[first+2].serial != slots[first].serial)
        fail($sformatf("no-merge phase %0d: no merge after a write of other lines", event_kind));
    end else begin
      if (ar_count_line[pool[0]] != 2) fail($sformatf("no-merge phase %0d: line read %0d times, expected twice", event_kind, ar_count_line[pool[0]]));
      if (slots[first+1].serial == slots[first].serial) fail($sformatf("no-merge phase %0d: merged after the event", event_kind));
      if (slots[first+2].serial != slots[first+1].serial) fail($sformatf("no-merge phase %0d: no merge behind the new read", event_kind));
    end
  endtask

  // Every buffer busy while a tracker is free. One read stays in flight after its slot is consumed,
  // and every other buffer is referenced by a slot held at the head. The next line must wait.
  task automatic phase_no_buffer();
    int first;
    int outstanding;
    logic [LINE_W-1:0] line_z;
    phase_id++;
    @(posedge clk);
    knobs_fast();
    first = seq_alloc;
    r_hold_serial = serial_next;
    dir_q.push_back('{line: LINE_W'(32'h9000), fill: `DVL_FILL_LIVE, new_op: 1, map_kind: 2, ni: 0});
    while (seq_head != first + 1) @(posedge clk);
    wb_ready_pct = 0;
    for (int i = 0; i < NRP - 1; i++) push_dir(LINE_W'(32'h9100 + i), 1);
    wait_tk_done();
    do begin
      @(posedge clk);
      outstanding = 0;
      for (int t = 0; t < NTRK; t++) if (id_serial[t] >= 0) outstanding++;
    end while (outstanding != 1 || ar_count_line.size() != NRP);
    line_z = LINE_W'(32'h9f00);
    push_dir(line_z, 1);
    wait_tk_done();
    wait_cycles(30);
    if (ar_count_line.exists(line_z)) fail("no-buffer phase: read issued with every buffer busy");
    r_hold_serial = -1;
    wb_ready_pct = 100;
    drain("no-buffer");
    if (!ar_count_line.exists(line_z)) fail("no-buffer phase: held request never read");
  endtask

  // non-idempotent slots among line slots, on few lines, with element read errors
  task automatic phase_ni(bit repeat_offsets);
    phase_id++;
    @(posedge clk);
    knobs_fast();
    tk_in_order = 0;
    tk_pct = 90;
    wb_ready_pct = 80;
    ar_ready_pct = 70;
    r_pct = 70;
    lat_min = 1;
    lat_max = 40;
    err_per_mille = 60;
    ni_repeat = repeat_offsets;
    for (int i = 0; i < 400; i++) begin
      logic [LINE_W-1:0] line;
      line = ($urandom_range(0, 4) == 0) ? LINE_W'({$urandom, $urandom}) : pool[$urandom_range(0, NPOOL - 1)];
      dir_q.push_back('{line: line, fill: `DVL_FILL_LIVE, new_op: (i % 4 == 0), map_kind: 0,
                        ni: ($urandom_range(0, 2) == 0)});
    end
    drain("non-idempotent");
    ni_repeat = 0;
    err_per_mille = 0;
  endtask

  task automatic phase_random(int slots_more, int wbp, int arp, int rp, int lmin, int lmax, int errs);
    wb_ready_pct = wbp;
    ar_ready_pct = arp;
    r_pct = rp;
    lat_min = lmin;
    lat_max = lmax;
    err_per_mille = errs;
    tk_in_order = 0;
    tk_pct = 90;
    limit_slots = seq_alloc + slots_more;
    gen_random = 1;
    events_random = 1;
    while (seq_alloc < limit_slots && errors == 0) @(posedge clk);
  endtask

  // full-rate stream at a fixed latency, items per cycle against the bound of the trackers
  task automatic phase_stream();
    int first;
    int items;
    longint first_item;
    real rate;
    real bound;
    knobs_fast();
    lat_min = 60;
    lat_max = 60;
    r_in_order = 1;
    first = seq_alloc;
    items = wb_items;
    wb_first = -1;
    for (int i = 0; i < 4 * NRP; i++) begin
      dir_q.push_back('{line: LINE_W'(32'h4000 + i), fill: `DVL_FILL_LIVE, new_op: (i % 16 == 0), map_kind: 1, ni: 0});
    end
    drain("stream");
    first_item = wb_first;
    items = wb_items - items;
    rate = real'(items) / real'(wb_last - first_item + 1);
    bound = real'(NTRK * BEATS) / real'(64 + BEATS);
    if (bound > 1.0) bound = 1.0;
    $display("stream: %0d slots, %0d items in %0d cycles, %0.3f items per cycle, tracker bound %0.3f",
             seq_alloc - first, items, wb_last - first_item + 1, rate, bound);
    r_in_order = 0;
    if (rate < 0.9 * bound) fail($sformatf("stream: %0.3f items per cycle, below 0.9 of %0.3f", rate, bound));
  endtask

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    rst = 1;
    knobs_fast();

    // line pool, where two lines differ only in the top bit
    pool[0] = LINE_W'({$urandom, $urandom});
    pool[1] = pool[0] ^ (LINE_W'(1) << (LINE_W - 1));
    for (int i = 2; i < NPOOL; i++) pool[i] = LINE_W'({$urandom, $urandom}) ^ LINE_W'(i);

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 0;

    phase_merge();
    phase_nomerge(0);
    phase_nomerge(1);
    phase_nomerge(2);
    phase_nomerge(3);
    phase_nomerge(4);
    phase_nomerge(5);
    phase_stream();
    if (BEATS > 1) phase_no_buffer();
    phase_ni($test$plusargs("NI_REPEAT"));
    phase_random(3000, 80, 70, 60, 1, 80, 20);
    phase_random(2000, 30, 40, 30, 1, 20, 50);
    phase_random(2000, 100, 100, 100, 1, 120, 10);

    // reset in traffic, then traffic from the first cycle after it
    phase_random(500, 70, 70, 70, 1, 60, 20);
    @(negedge clk);
    rst = 1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 0;
    phase_random(1500, 70, 70, 70, 1, 60, 20);
    drain("random");

    $display("slots %0d, reads %0d, merges %0d, faults %0d, dead %0d, end %0d, error beats %0d",
             seq_alloc, reads_total, merges, faults_seen, deads_seen, ends_seen, err_items);
    if (merges == 0) fail("no merge seen");
    if (deads_seen == 0) fail("no dead fill seen");
    if (err_items == 0) fail("no error beat seen");
    $display("non-idempotent: %0d slots, %0d element reads, %0d element errors", ni_slots_done, ni_reads, ni_errors);
    if (ni_slots_done == 0 || ni_reads == 0 || ni_errors == 0) fail("non-idempotent slots, reads or errors not seen");
    if (errors != 0) begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
