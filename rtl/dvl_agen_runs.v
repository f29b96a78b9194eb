`include "dvl_defs.vh"

module dvl_agen_runs #(
    parameter NADDR = 4,
    parameter VL_W = 11,
    parameter AGE_W = 8,
    parameter TAG_W = 1,
    parameter STORE = 0,
    parameter RUN_MAX = 8,
    parameter MAP_W = 64,
    parameter COUNT_W = 7
) (
    clk,
    rst,

    flush_valid,
    flush_age,
    stop_valid,
    stop_age,
    stop2_valid,
    stop2_age,

    in_valid,
    in_room,
    in_first,
    in_last,
    in_kill,
    in_dead,
    in_age,
    in_tag,
    in_eew,
    in_flat,
    in_flat_end,
    in_segment,
    in_seg,
    in_field,
    in_evl,
    in_active,
    in_link,
    in_misalign,
    in_addr,

    req_valid,
    req_ready,
    req_age,
    req_tag,
    req_kind,
    req_last,
    req_dead,
    req_vaddr,
    req_vend_ofs,
    req_elem,
    req_seg,
    req_field,
    req_ofs,
    req_map,
    req_count,
    req_eew,

    busy
);

  `include "dvl_func.vh"

  localparam N = NADDR;
  localparam P_W = 4;
  localparam ENTRY_W = 7;
  localparam RMAP_W = RUN_MAX * ENTRY_W;
  localparam RIDX_W = $clog2(RUN_MAX);

  input clk;
  input rst;

  input flush_valid;
  input [AGE_W-1:0] flush_age;
  input stop_valid;
  input [AGE_W-1:0] stop_age;
  input stop2_valid;
  input [AGE_W-1:0] stop2_age;

  // groups from the address stages
  input in_valid;
  output in_room;
  input in_first;
  input in_last;
  input in_kill;
  input in_dead;
  input [AGE_W-1:0] in_age;
  input [TAG_W-1:0] in_tag;
  input [1:0] in_eew;
  input [VL_W-1:0] in_flat;
  input [VL_W-1:0] in_flat_end;
  input in_segment;
  input [VL_W-1:0] in_seg;
  input [2:0] in_field;
  input [VL_W-1:0] in_evl;
  input [N-1:0] in_active;
  input [N-1:0] in_link;
  input [N-1:0] in_misalign;
  input [N*64-1:0] in_addr;

  // requests
  output req_valid;
  input req_ready;
  output [AGE_W-1:0] req_age;
  output [TAG_W-1:0] req_tag;
  output [`DVL_REQ_W-1:0] req_kind;
  output req_last;
  output req_dead;
  output [63:0] req_vaddr;
  output [5:0] req_vend_ofs;
  output [VL_W-1:0] req_elem;
  output [VL_W-1:0] req_seg;
  output [2:0] req_field;
  output [5:0] req_ofs;
  output [MAP_W-1:0] req_map;
  output [COUNT_W-1:0] req_count;
  output [1:0] req_eew;

  output busy;

  integer i;

  // the second stop, a load's cancellation, never reaches a store generator
  wire stop2_on = STORE == 0 && stop2_valid;

  // a stop also ends the op's queued groups, and a load's held request turns dead
  function automatic op_stop;
    input [AGE_W-1:0] age;
    begin
      op_stop = (stop_valid && stop_age == age) || (stop2_on && stop2_age == age);
    end
  endfunction

  // group queue ahead of the run builder, two entries so the ready path stays registered
  reg [1:0] q_first_reg;
  reg [1:0] q_last_reg;
  reg [1:0] q_kill_reg;
  reg [1:0] q_dead_reg;
  reg [2*AGE_W-1:0] q_age_reg;
  reg [2*TAG_W-1:0] q_tag_reg;
  reg [3:0] q_eew_reg;
  reg [2*VL_W-1:0] q_flat_reg;
  reg [2*VL_W-1:0] q_flat_end_reg;
  reg [1:0] q_segment_reg;
  reg [2*VL_W-1:0] q_seg_reg;
  reg [5:0] q_field_reg;
  reg [2*VL_W-1:0] q_evl_reg;
  reg [2*N-1:0] q_active_reg;
  reg [2*N-1:0] q_link_reg;
  reg [2*N-1:0] q_misalign_reg;
  reg [2*N*64-1:0] q_addr_reg;
  reg q_head_reg;
  reg q_tail_reg;
  reg [1:0] q_count_reg;
  wire q_pop;
  assign in_room = q_count_reg != 2'd2;

  always @(posedge clk) begin
    if (rst) begin
      q_head_reg  <= 1'b0;
      q_tail_reg  <= 1'b0;
      q_count_reg <= 2'd0;
    end else begin
      if (in_valid) q_tail_reg <= !q_tail_reg;
      if (q_pop) q_head_reg <= !q_head_reg;
      q_count_reg <= q_count_reg + {1'b0, in_valid} - {1'b0, q_pop};
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      q_first_reg[q_tail_reg] <= in_first;
      q_last_reg[q_tail_reg] <= in_last;
      q_age_reg[q_tail_reg*AGE_W+:AGE_W] <= in_age;
      q_tag_reg[q_tail_reg*TAG_W+:TAG_W] <= in_tag;
      q_eew_reg[q_tail_reg*2+:2] <= in_eew;
      q_flat_reg[q_tail_reg*VL_W+:VL_W] <= in_flat;
      q_flat_end_reg[q_tail_reg*VL_W+:VL_W] <= in_flat_end;
      q_segment_reg[q_tail_reg] <= in_segment;
      q_seg_reg[q_tail_reg*VL_W+:VL_W] <= in_seg;
      q_field_reg[q_tail_reg*3+:3] <= in_field;
      q_evl_reg[q_tail_reg*VL_W+:VL_W] <= in_evl;
      q_active_reg[q_tail_reg*N+:N] <= in_active;
      q_link_reg[q_tail_reg*N+:N] <= in_link;
      q_misalign_reg[q_tail_reg*N+:N] <= in_misalign;
      q_addr_reg[q_tail_reg*N*64+:N*64] <= in_addr;
    end
  end

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      if (in_valid && q_tail_reg == k[0]) begin
        q_dead_reg[k] <= in_dead;
        q_kill_reg[k] <= in_kill;
      end else begin
        if (flush_valid && age_younger(q_age_reg[k*AGE_W+:AGE_W], flush_age)) q_dead_reg[k] <= 1'b1;
        if (op_stop(q_age_reg[k*AGE_W+:AGE_W])) q_kill_reg[k] <= 1'b1;
      end
    end
  end

  wire g_valid = q_count_reg != 2'd0;
  wire g_first = q_first_reg[q_head_reg];
  wire g_last = q_last_reg[q_head_reg];
  wire g_kill = q_kill_reg[q_head_reg];
  wire g_dead = q_dead_reg[q_head_reg];
  wire [AGE_W-1:0] g_age = q_age_reg[q_head_reg*AGE_W+:AGE_W];
  wire [TAG_W-1:0] g_tag = q_tag_reg[q_head_reg*TAG_W+:TAG_W];
  wire [1:0] g_eew = q_eew_reg[q_head_reg*2+:2];
  wire [VL_W-1:0] g_flat = q_flat_reg[q_head_reg*VL_W+:VL_W];
  wire [VL_W-1:0] g_flat_end = q_flat_end_reg[q_head_reg*VL_W+:VL_W];
  wire g_segment = q_segment_reg[q_head_reg];
  wire [VL_W-1:0] g_seg = q_seg_reg[q_head_reg*VL_W+:VL_W];
  wire [2:0] g_field = q_field_reg[q_head_reg*3+:3];
  wire [VL_W-1:0] g_evl = q_evl_reg[q_head_reg*VL_W+:VL_W];
  wire [N-1:0] g_active = q_active_reg[q_head_reg*N+:N];
  wire [N-1:0] g_link = q_link_reg[q_head_reg*N+:N];
  wire [N-1:0] g_misalign = q_misalign_reg[q_head_reg*N+:N];
  wire [N*64-1:0] g_addr = q_addr_reg[q_head_reg*N*64+:N*64];

  // run builder
  reg cur_done_reg;
  reg cur_stop_reg;
  reg cur_dead_reg;
  reg [AGE_W-1:0] cur_age_reg;
  reg [TAG_W-1:0] cur_tag_reg;
  reg [1:0] cur_eew_reg;
  reg [VL_W-1:0] cur_flat_end_reg;
  reg cur_segment_reg;
  reg [VL_W-1:0] cur_evl_reg;
  reg [P_W-1:0] ptr_reg;

  reg run_valid_reg;
  reg run_misalign_reg;
  reg [VL_W-1:0] run_elem_reg;
  reg [VL_W-1:0] run_seg_reg;
  reg [2:0] run_field_reg;
  reg [57:0] run_line_reg;
  reg [5:0] run_ofs_reg;
  reg [RMAP_W-1:0] run_map_reg;
  reg [RIDX_W-1:0] run_top_reg;
  reg [5:0] run_top_ofs_reg;
  reg [5:0] run_low_reg;
  reg [5:0] run_high_reg;

  // op state moves to the head group when it is an op's first
  // a pending misalign still belongs to the current op, so the next op's first group waits behind it
  reg head_started_reg;
  wire g_start = g_valid && g_first && !head_started_reg && !run_misalign_reg;
  wire [AGE_W-1:0] op_age_now = g_start ? g_age : cur_age_reg;
  wire [1:0] op_eew_now = g_start ? g_eew : cur_eew_reg;
  wire op_live = !cur_done_reg || g_start;
  wire b_stop_hit = (stop_valid && stop_age == op_age_now) || (stop2_on && stop2_age == op_age_now);
  wire b_flushed = flush_valid && age_younger(op_age_now, flush_age);
  wire g_mine = g_valid && (g_start || (!cur_done_reg && (!g_first || head_started_reg)));
  wire b_squash = (cur_dead_reg && !cur_done_reg) || b_flushed || (g_mine && g_dead);
  wire b_stop = op_live && ((cur_stop_reg && !cur_done_reg) || b_squash || b_stop_hit || (g_mine && g_kill));

  wire c_free;

  // break search from the pointer
  reg [N-1:0] cand;
  reg [P_W-1:0] first_active;
  reg any_active;
  reg [63:0] first_addr;
  reg first_addr_misalign;
  reg [VL_W:0] base_elem;
  reg [N-1:0] brk;
  reg [P_W-1:0] cut1;
  reg cut1_found;
  reg [63:0] cut1_addr;
  reg cut1_misalign;
  reg [N-1:0] brk2;
  reg [P_W-1:0] cut2;
  reg cut2_found;
  reg [N*RIDX_W-1:0] entry_index;
  reg [N-1:0] entry_fits;

  always @* begin
    for (i = 0; i < N; i = i + 1) cand[i] = g_active[i] && i >= ptr_reg;
    first_active = N[P_W-1:0];
    any_active = 1'b0;
    first_addr = g_addr[63:0];
    first_addr_misalign = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (cand[i]) begin
        first_active = i[P_W-1:0];
        any_active = 1'b1;
        first_addr = g_addr[i*64+:64];
        first_addr_misalign = g_misalign[i];
      end
    end
    base_elem = run_valid_reg ? {1'b0, run_elem_reg} : {1'b0, g_flat} + {{VL_W + 1 - P_W{1'b0}}, first_active};
    for (i = 0; i < N; i = i + 1) begin : fit_build
      reg [VL_W:0] distance;
      distance = {1'b0, g_flat} + i[VL_W:0] - base_elem;
      entry_index[i*RIDX_W+:RIDX_W] = distance[RIDX_W-1:0];
      entry_fits[i] = distance[VL_W:RIDX_W] == {VL_W + 1 - RIDX_W{1'b0}};
      brk[i] = cand[i] && (run_valid_reg || i[P_W-1:0] != first_active)
          && !(g_link[i] && !g_misalign[i] && entry_fits[i]);
    end
    cut1 = N[P_W-1:0];
    cut1_found = 1'b0;
    cut1_addr = g_addr[63:0];
    cut1_misalign = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (brk[i]) begin
        cut1 = i[P_W-1:0];
        cut1_found = 1'b1;
        cut1_addr = g_addr[i*64+:64];
        cut1_misalign = g_misalign[i];
      end
    end
    for (i = 0; i < N; i = i + 1) brk2[i] = cand[i] && i > cut1 && !(g_link[i] && !g_misalign[i]);
    cut2 = N[P_W-1:0];
    cut2_found = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (brk2[i]) begin
        cut2 = i[P_W-1:0];
        cut2_found = 1'b1;
      end
    end
  end

  // lowest and highest element offset of a load run. a load run's elements may descend within a beat, so
  // its first and top elements need not bound it. the minima and maxima over every possible close and open
  // are formed from the registers, beside the break search, and cut1 only selects among them
  reg [6*(N+1)-1:0] close_low_upto;
  reg [6*(N+1)-1:0] close_high_upto;
  reg [6*(N+1)-1:0] open_low_from;
  reg [6*(N+1)-1:0] open_high_from;
  reg [N:0] open_end;

  always @* begin
    close_low_upto[5:0] = run_valid_reg ? run_low_reg : 6'd63;
    close_high_upto[5:0] = run_valid_reg ? run_high_reg : 6'd0;
    for (i = 0; i < N; i = i + 1) begin : close_span
      reg [5:0] ofs;
      ofs = g_addr[i*64+:6];
      close_low_upto[(i+1)*6+:6] = (cand[i] && ofs < close_low_upto[i*6+:6]) ? ofs : close_low_upto[i*6+:6];
      close_high_upto[(i+1)*6+:6] = (cand[i] && ofs > close_high_upto[i*6+:6]) ? ofs : close_high_upto[i*6+:6];
    end
    for (i = 0; i < N; i = i + 1) open_end[i] = cand[i] && !(g_link[i] && !g_misalign[i]);
    open_end[N] = 1'b1;
    open_low_from[N*6+:6] = 6'd63;
    open_high_from[N*6+:6] = 6'd0;
    for (i = N - 1; i >= 0; i = i - 1) begin : open_span
      reg [5:0] ofs;
      reg [5:0] low_rest;
      reg [5:0] high_rest;
      ofs = g_addr[i*64+:6];
      low_rest = open_end[i+1] ? 6'd63 : open_low_from[(i+1)*6+:6];
      high_rest = open_end[i+1] ? 6'd0 : open_high_from[(i+1)*6+:6];
      open_low_from[i*6+:6] = (cand[i] && ofs < low_rest) ? ofs : low_rest;
      open_high_from[i*6+:6] = (cand[i] && ofs > high_rest) ? ofs : high_rest;
    end
  end

  wire [5:0] close_low = close_low_upto[cut1*6+:6];
  wire [5:0] close_high = close_high_upto[cut1*6+:6];
  wire [5:0] open_low = open_low_from[cut1*6+:6];
  wire [5:0] open_high = open_high_from[cut1*6+:6];

  // segment and field of a run of a segment op, whose groups are fields of one segment. for other ops the
  // segment is the element and the field is 0
  wire [VL_W-1:0] close_seg = run_valid_reg ? run_seg_reg : g_seg;
  wire [2:0] close_field = run_valid_reg ? run_field_reg : g_field + first_active[2:0];
  wire [2:0] open_field = g_field + cut1[2:0];

  // the run closed at the first break, and the run opened from it
  reg [RMAP_W-1:0] close_map;
  reg [RIDX_W-1:0] close_top;
  reg [5:0] close_top_ofs;
  reg [VL_W-1:0] close_elem;
  reg [57:0] close_line;
  reg [5:0] close_ofs;
  reg [RMAP_W-1:0] open_map;
  reg [RIDX_W-1:0] open_top;
  reg [5:0] open_top_ofs;
  reg [VL_W-1:0] open_elem;

  always @* begin
    close_map = run_valid_reg ? run_map_reg : {RMAP_W{1'b0}};
    close_top = run_valid_reg ? run_top_reg : {RIDX_W{1'b0}};
    close_top_ofs = run_top_ofs_reg;
    close_elem = base_elem[VL_W-1:0];
    close_line = run_valid_reg ? run_line_reg : first_addr[63:6];
    close_ofs = run_valid_reg ? run_ofs_reg : first_addr[5:0];
    for (i = 0; i < N; i = i + 1) begin
      if (cand[i] && i < cut1) begin
        close_map[entry_index[i*RIDX_W+:RIDX_W]*ENTRY_W+:ENTRY_W] = {1'b1, g_addr[i*64+:6]};
        close_top = entry_index[i*RIDX_W+:RIDX_W];
        close_top_ofs = g_addr[i*64+:6];
      end
    end
    open_elem = g_flat + {{VL_W - P_W{1'b0}}, cut1};
    open_map = {RMAP_W{1'b0}};
    open_top = {RIDX_W{1'b0}};
    open_top_ofs = cut1_addr[5:0];
    for (i = 0; i < N; i = i + 1) begin : open_build
      reg [RIDX_W-1:0] slot;
      slot = i[RIDX_W-1:0] - cut1[RIDX_W-1:0];
      if (cand[i] && i >= cut1 && i < cut2) begin
        open_map[slot[RIDX_W-1:0]*ENTRY_W+:ENTRY_W] = {1'b1, g_addr[i*64+:6]};
        open_top = slot[RIDX_W-1:0];
        open_top_ofs = g_addr[i*64+:6];
      end
    end
  end

  // actions of the run builder
  wire open_misalign = cut1_found && cut1_misalign;
  wire start_misalign = !run_valid_reg && any_active && first_addr_misalign;
  wire close_any = run_valid_reg || any_active;
  wire normal = g_mine && !b_stop && !run_misalign_reg;

  // emit: a closed run, the op's final run or end marker, a pending misalign, or the end of a stopped op
  // unless the op is a squashed store
  wire emit_stop = b_stop && !(STORE != 0 && b_squash);
  wire emit_misalign = op_live && !b_stop && (run_misalign_reg || (normal && start_misalign));
  wire emit_cut = normal && !start_misalign && cut1_found && close_any;
  wire emit_final = normal && !start_misalign && !cut1_found && g_last;
  wire emit = emit_stop || emit_misalign || emit_cut || emit_final;
  wire b_go = !emit || c_free;

  // the group leaves when the search reaches its end with nothing left to emit, or the op is over
  wire g_drop = g_valid && !g_mine && !run_misalign_reg;
  wire g_retire_normal = normal && !start_misalign && (cut1_found ? (!cut2_found && !g_last) : 1'b1);
  wire g_retire_misalign = g_mine && (start_misalign || open_misalign) && !b_stop;
  assign q_pop = b_go && (g_drop || (g_mine && b_stop) || g_retire_normal || g_retire_misalign);

  always @(posedge clk) begin
    if (rst) begin
      cur_done_reg <= 1'b1;
      cur_stop_reg <= 1'b0;
      cur_dead_reg <= 1'b0;
      run_valid_reg <= 1'b0;
      run_misalign_reg <= 1'b0;
      ptr_reg <= {P_W{1'b0}};
      head_started_reg <= 1'b0;
    end else begin
      if (b_go && g_start) head_started_reg <= 1'b1;
      if (q_pop) head_started_reg <= 1'b0;
      if (b_go && g_start) begin
        cur_done_reg <= 1'b0;
        cur_stop_reg <= 1'b0;
        cur_dead_reg <= 1'b0;
      end
      if (op_live && b_flushed) cur_dead_reg <= 1'b1;
      if (op_live && b_stop_hit) cur_stop_reg <= 1'b1;
      if (b_go) begin
        if (b_stop || emit_misalign || (normal && !cut1_found && g_last)) begin
          cur_done_reg <= 1'b1;
          run_valid_reg <= 1'b0;
          run_misalign_reg <= 1'b0;
        end else if (normal && !start_misalign) begin
          run_valid_reg <= cut1_found ? !open_misalign : close_any;
          run_misalign_reg <= open_misalign;
        end
        if (q_pop) ptr_reg <= {P_W{1'b0}};
        else if (normal && cut1_found) ptr_reg <= cut2;
      end
    end
  end

  always @(posedge clk) begin
    if (b_go && g_start) begin
      cur_age_reg <= g_age;
      cur_tag_reg <= g_tag;
      cur_eew_reg <= g_eew;
      cur_flat_end_reg <= g_flat_end;
      cur_segment_reg <= g_segment;
      cur_evl_reg <= g_evl;
    end
    if (b_go && normal) begin
      if (cut1_found) begin
        run_elem_reg <= open_elem;
        run_seg_reg <= g_seg;
        run_field_reg <= open_field;
        run_line_reg <= cut1_addr[63:6];
        run_ofs_reg <= cut1_addr[5:0];
        run_map_reg <= open_map;
        run_top_reg <= open_top;
        run_top_ofs_reg <= open_top_ofs;
        run_low_reg <= open_low;
        run_high_reg <= open_high;
      end else if (!g_last) begin
        run_elem_reg <= close_elem;
        run_seg_reg <= close_seg;
        run_field_reg <= close_field;
        run_line_reg <= close_line;
        run_ofs_reg <= close_ofs;
        run_map_reg <= close_map;
        run_top_reg <= close_top;
        run_top_ofs_reg <= close_top_ofs;
        run_low_reg <= close_low;
        run_high_reg <= close_high;
      end
    end
  end

  // request register
  reg c_valid_reg;
  reg c_dead_reg;
  reg [AGE_W-1:0] c_age_reg;
  reg [TAG_W-1:0] c_tag_reg;
  reg [`DVL_REQ_W-1:0] c_kind_reg;
  reg c_last_reg;
  reg [63:0] c_vaddr_reg;
  reg [5:0] c_low_ofs_reg;
  reg [5:0] c_vend_ofs_reg;
  reg [VL_W-1:0] c_elem_reg;
  reg c_segment_reg;
  reg [VL_W-1:0] c_seg_reg;
  reg [2:0] c_field_reg;
  reg [RMAP_W-1:0] c_map_reg;
  reg [COUNT_W-1:0] c_count_reg;
  reg [1:0] c_eew_reg;

  wire c_flushed = flush_valid && age_younger(c_age_reg, flush_age);
  wire c_leave = c_valid_reg && req_ready;
  assign c_free = !c_valid_reg || c_leave;
  wire emit_go = emit && c_free;
  wire emit_live = !(STORE != 0 && b_squash);
  wire [2:0] eew_bytes_less = (3'b001 << op_eew_now) - 3'b001;

  // a store run rises, so its first and top elements bound it
  wire [5:0] line_high_ofs = STORE != 0 ? close_top_ofs : close_high;

  always @(posedge clk) begin
    if (rst) c_valid_reg <= 1'b0;
    else if (emit_go) c_valid_reg <= emit_live;
    else if (c_leave || (STORE != 0 && c_flushed)) c_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (emit_go) begin
      c_dead_reg <= b_squash;
      c_age_reg <= op_age_now;
      c_tag_reg <= g_start ? g_tag : cur_tag_reg;
      c_eew_reg <= op_eew_now;
      c_segment_reg <= g_start ? g_segment : cur_segment_reg;
      if (emit_stop || (emit_final && !close_any)) begin
        c_kind_reg <= `DVL_REQ_END;
        c_last_reg <= 1'b1;
        c_vaddr_reg <= 64'd0;
        c_low_ofs_reg <= 6'd0;
        c_vend_ofs_reg <= 6'd0;
        c_elem_reg <= g_start ? g_flat_end : cur_flat_end_reg;
        c_seg_reg <= g_start ? g_evl : cur_evl_reg;
        c_field_reg <= 3'd0;
        c_map_reg <= {RMAP_W{1'b0}};
        c_count_reg <= {COUNT_W{1'b0}};
      end else if (emit_misalign) begin
        c_kind_reg <= `DVL_REQ_MISALIGN;
        c_last_reg <= 1'b1;
        c_vaddr_reg <= run_misalign_reg ? {run_line_reg, run_ofs_reg} : {close_line, close_ofs};
        c_low_ofs_reg <= run_misalign_reg ? run_ofs_reg : close_ofs;
        c_vend_ofs_reg <= run_misalign_reg ? run_ofs_reg : close_ofs;
        c_elem_reg <= run_misalign_reg ? run_elem_reg : close_elem;
        c_seg_reg <= run_misalign_reg ? run_seg_reg : close_seg;
        c_field_reg <= run_misalign_reg ? run_field_reg : close_field;
        c_map_reg <= {RMAP_W{1'b0}};
        c_count_reg <= {{COUNT_W - 1{1'b0}}, 1'b1};
      end else begin
        c_kind_reg <= `DVL_REQ_LINE;
        c_last_reg <= emit_final;
        c_vaddr_reg <= {close_line, close_ofs};
        c_low_ofs_reg <= close_low;
        c_vend_ofs_reg <= line_high_ofs | {3'b000, eew_bytes_less};
        c_elem_reg <= close_elem;
        c_seg_reg <= close_seg;
        c_field_reg <= close_field;
        c_map_reg <= close_map;
        c_count_reg <= {{COUNT_W - RIDX_W - 1{1'b0}}, {1'b0, close_top} + 1'b1};
      end
    end else if (c_flushed || op_stop(c_age_reg)) begin
      c_dead_reg <= 1'b1;
    end
  end

  assign req_valid = c_valid_reg;
  assign req_age = c_age_reg;
  assign req_tag = c_tag_reg;
  assign req_kind = c_kind_reg;
  assign req_last = c_last_reg;
  // a squashed store request is dropped, so only loads send dead ones
  assign req_dead = STORE == 0 && (c_dead_reg || c_flushed || op_stop(c_age_reg));
  // a load line gives its lowest byte here and keeps its first element's offset in req_ofs
  assign req_vaddr = {c_vaddr_reg[63:6], STORE != 0 ? c_vaddr_reg[5:0] : c_low_ofs_reg};
  assign req_vend_ofs = c_vend_ofs_reg;
  assign req_elem = c_elem_reg;
  assign req_seg = c_segment_reg ? c_seg_reg : c_elem_reg;
  assign req_field = c_segment_reg ? c_field_reg : 3'd0;
  assign req_ofs = c_vaddr_reg[5:0];
  assign req_map = {{MAP_W - RMAP_W{1'b0}}, c_map_reg};
  assign req_count = c_count_reg;
  assign req_eew = c_eew_reg;

  assign busy = g_valid || run_valid_reg || run_misalign_reg || c_valid_reg;

  wire unused_bits = &{1'b0, base_elem[VL_W]};

endmodule
