`include "dvl_defs.vh"

module dvl_agen_elem_addr #(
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
    parameter SIG_W = 32,
    parameter STORE = 0,
    parameter TAG_W = 1
) (
    clk,
    rst,

    flush_valid,
    flush_age,
    stop_valid,
    stop_age,
    stop2_valid,
    stop2_age,

    grp_valid,
    grp_ready,
    grp_first,
    grp_last,
    grp_kill,
    grp_dead,
    grp_age,
    grp_tag,
    grp_eew,
    grp_flat,
    grp_flat_end,
    grp_segment,
    grp_seg,
    grp_field,
    grp_evl,
    grp_active,
    grp_p,
    grp_q,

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

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam N = NADDR;
  localparam BEAT_LOG = $clog2(BEAT_BYTES);

  input clk;
  input rst;

  input flush_valid;
  input [AGE_W-1:0] flush_age;
  input stop_valid;
  input [AGE_W-1:0] stop_age;
  input stop2_valid;
  input [AGE_W-1:0] stop2_age;

  // element group from the sequencer
  input grp_valid;
  output grp_ready;
  input grp_first;
  input grp_last;
  input grp_kill;
  input grp_dead;
  input [AGE_W-1:0] grp_age;
  input [TAG_W-1:0] grp_tag;
  input [1:0] grp_eew;
  input [VL_W-1:0] grp_flat;
  input [VL_W-1:0] grp_flat_end;
  input grp_segment;
  input [VL_W-1:0] grp_seg;
  input [2:0] grp_field;
  input [VL_W-1:0] grp_evl;
  input [N-1:0] grp_active;
  input [N*64-1:0] grp_p;
  input [N*64-1:0] grp_q;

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

  // stage a1: address operands
  reg a1_valid_reg;
  reg a1_first_reg;
  reg a1_last_reg;
  reg a1_kill_reg;
  reg a1_dead_reg;
  reg [AGE_W-1:0] a1_age_reg;
  reg [TAG_W-1:0] a1_tag_reg;
  reg [1:0] a1_eew_reg;
  reg [VL_W-1:0] a1_flat_reg;
  reg [VL_W-1:0] a1_flat_end_reg;
  reg a1_segment_reg;
  reg [VL_W-1:0] a1_seg_reg;
  reg [2:0] a1_field_reg;
  reg [VL_W-1:0] a1_evl_reg;
  reg [N-1:0] a1_active_reg;
  reg [N*64-1:0] a1_p_reg;
  reg [N*64-1:0] a1_q_reg;

  wire a2_accept;
  wire a1_flushed = flush_valid && age_younger(a1_age_reg, flush_age);
  wire a1_stopped = (stop_valid && stop_age == a1_age_reg) || (stop2_on && stop2_age == a1_age_reg);
  wire a1_accept = !a1_valid_reg || a2_accept;
  assign grp_ready = a1_accept;

  always @(posedge clk) begin
    if (rst) a1_valid_reg <= 1'b0;
    else if (a1_accept) a1_valid_reg <= grp_valid;
  end

  always @(posedge clk) begin
    if (a1_accept && grp_valid) begin
      a1_first_reg <= grp_first;
      a1_last_reg <= grp_last;
      a1_kill_reg <= grp_kill;
      a1_dead_reg <= grp_dead;
      a1_age_reg <= grp_age;
      a1_tag_reg <= grp_tag;
      a1_eew_reg <= grp_eew;
      a1_flat_reg <= grp_flat;
      a1_flat_end_reg <= grp_flat_end;
      a1_segment_reg <= grp_segment;
      a1_seg_reg <= grp_seg;
      a1_field_reg <= grp_field;
      a1_evl_reg <= grp_evl;
      a1_active_reg <= grp_active;
      a1_p_reg <= grp_p;
      a1_q_reg <= grp_q;
    end else begin
      if (a1_flushed) a1_dead_reg <= 1'b1;
      if (a1_stopped) a1_kill_reg <= 1'b1;
    end
  end

  // stage a2: element addresses
  reg a2_valid_reg;
  reg a2_first_reg;
  reg a2_last_reg;
  reg a2_kill_reg;
  reg a2_dead_reg;
  reg [AGE_W-1:0] a2_age_reg;
  reg [TAG_W-1:0] a2_tag_reg;
  reg [1:0] a2_eew_reg;
  reg [VL_W-1:0] a2_flat_reg;
  reg [VL_W-1:0] a2_flat_end_reg;
  reg a2_segment_reg;
  reg [VL_W-1:0] a2_seg_reg;
  reg [2:0] a2_field_reg;
  reg [VL_W-1:0] a2_evl_reg;
  reg [N-1:0] a2_active_reg;
  reg [N*64-1:0] a2_addr_reg;

  reg [N*64-1:0] a1_addr;
  always @* begin
    for (i = 0; i < N; i = i + 1)
    a1_addr[i*64+:64] = add_split(a1_p_reg[i*64+:64], a1_q_reg[i*64+:64]);
  end

  wire q_room;
  wire a2_flushed = flush_valid && age_younger(a2_age_reg, flush_age);
  wire a2_stopped = (stop_valid && stop_age == a2_age_reg) || (stop2_on && stop2_age == a2_age_reg);
  wire a2_go = a2_valid_reg && q_room;
  assign a2_accept = !a2_valid_reg || a2_go;

  always @(posedge clk) begin
    if (rst) a2_valid_reg <= 1'b0;
    else if (a2_accept) a2_valid_reg <= a1_valid_reg;
  end

  always @(posedge clk) begin
    if (a2_accept && a1_valid_reg) begin
      a2_first_reg <= a1_first_reg;
      a2_last_reg <= a1_last_reg;
      a2_kill_reg <= a1_kill_reg || a1_stopped;
      a2_dead_reg <= a1_dead_reg || a1_flushed;
      a2_age_reg <= a1_age_reg;
      a2_tag_reg <= a1_tag_reg;
      a2_eew_reg <= a1_eew_reg;
      a2_flat_reg <= a1_flat_reg;
      a2_flat_end_reg <= a1_flat_end_reg;
      a2_segment_reg <= a1_segment_reg;
      a2_seg_reg <= a1_seg_reg;
      a2_field_reg <= a1_field_reg;
      a2_evl_reg <= a1_evl_reg;
      a2_active_reg <= a1_active_reg;
      a2_addr_reg <= a1_addr;
    end else begin
      if (a2_flushed) a2_dead_reg <= 1'b1;
      if (a2_stopped) a2_kill_reg <= 1'b1;
    end
  end

  // links: an element may follow the previous active element of its op in one run
  reg carry_valid_reg;
  reg [57:0] carry_line_reg;
  reg [5:0] carry_ofs_reg;
  reg [63:0] carry_seen_reg;

  reg [N-1:0] a2_near;
  reg [N-1:0] a2_link;
  reg [N-1:0] a2_misalign;
  reg prev_valid;
  reg [57:0] prev_line;
  reg [5:0] prev_ofs;
  reg [63:0] prev_seen;
  wire [6:0] a2_bytes = 7'd1 << a2_eew_reg;
  wire [2:0] a2_low_mask = (3'b001 << a2_eew_reg) - 3'b001;

  always @* begin
    prev_valid = carry_valid_reg && !a2_first_reg;
    prev_line  = carry_line_reg;
    prev_ofs   = carry_ofs_reg;
    for (i = 0; i < N; i = i + 1) begin : near_build
      reg [63:0] addr;
      reg [6:0] prev_end;
      reg order_ok;
      addr = a2_addr_reg[i*64+:64];
      prev_end = {1'b0, prev_ofs} + a2_bytes;
      if (STORE != 0) order_ok = {1'b0, addr[5:0]} >= prev_end;
      else order_ok = ({1'b0, addr[5:0]} >> BEAT_LOG) >= ({1'b0, prev_ofs} >> BEAT_LOG);
      a2_near[i] = prev_valid && addr[63:6] == prev_line && order_ok;
      a2_misalign[i] = (addr[2:0] & a2_low_mask) != 3'd0;
      if (a2_active_reg[i]) begin
        prev_valid = 1'b1;
        prev_line  = addr[63:6];
        prev_ofs   = addr[5:0];
      end
    end
  end

  // a load run holds one copy per line offset, so a repeated offset starts a new run
  integer j;
  always @* begin
    for (i = 0; i < N; i = i + 1) begin : repeat_build
      reg repeated;
      reg in_run;
      repeated = 1'b0;
      in_run   = 1'b1;
      for (j = N - 1; j >= 0; j = j - 1) begin
        if (j < i) begin
          if (in_run && a2_active_reg[j] && a2_addr_reg[j*64+:6] == a2_addr_reg[i*64+:6])
            repeated = 1'b1;
          if (a2_active_reg[j] && !a2_link[j]) in_run = 1'b0;
        end
      end
      if (in_run && carry_seen_reg[a2_addr_reg[i*64+:6]]) repeated = 1'b1;
      a2_link[i] = a2_near[i] && (STORE != 0 || !repeated);
    end
  end

  always @* begin
    prev_seen = carry_seen_reg;
    for (i = 0; i < N; i = i + 1) begin
      if (a2_active_reg[i]) begin
        if (!a2_link[i]) prev_seen = 64'd0;
        prev_seen[a2_addr_reg[i*64+:6]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      carry_valid_reg <= 1'b0;
    end else if (a2_go) begin
      carry_valid_reg <= prev_valid;
    end
  end

  always @(posedge clk) begin
    if (a2_go) begin
      carry_line_reg <= prev_line;
      carry_ofs_reg  <= prev_ofs;
      carry_seen_reg <= prev_seen;
    end
  end

  // group queue, run builder and request register
  wire runs_busy;

  dvl_agen_runs #(
      .NADDR(NADDR),
      .VL_W(VL_W),
      .AGE_W(AGE_W),
      .TAG_W(TAG_W),
      .STORE(STORE),
      .RUN_MAX(RUN_MAX),
      .MAP_W(MAP_W),
      .COUNT_W(COUNT_W)
  ) u_runs (
      .clk(clk),
      .rst(rst),
      .flush_valid(flush_valid),
      .flush_age(flush_age),
      .stop_valid(stop_valid),
      .stop_age(stop_age),
      .stop2_valid(stop2_valid),
      .stop2_age(stop2_age),
      .in_valid(a2_go),
      .in_room(q_room),
      .in_first(a2_first_reg),
      .in_last(a2_last_reg),
      .in_kill(a2_kill_reg || a2_stopped),
      .in_dead(a2_dead_reg || a2_flushed),
      .in_age(a2_age_reg),
      .in_tag(a2_tag_reg),
      .in_eew(a2_eew_reg),
      .in_flat(a2_flat_reg),
      .in_flat_end(a2_flat_end_reg),
      .in_segment(a2_segment_reg),
      .in_seg(a2_seg_reg),
      .in_field(a2_field_reg),
      .in_evl(a2_evl_reg),
      .in_active(a2_active_reg),
      .in_link(a2_link),
      .in_misalign(a2_misalign),
      .in_addr(a2_addr_reg),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_age(req_age),
      .req_tag(req_tag),
      .req_kind(req_kind),
      .req_last(req_last),
      .req_dead(req_dead),
      .req_vaddr(req_vaddr),
      .req_vend_ofs(req_vend_ofs),
      .req_elem(req_elem),
      .req_seg(req_seg),
      .req_field(req_field),
      .req_ofs(req_ofs),
      .req_map(req_map),
      .req_count(req_count),
      .req_eew(req_eew),
      .busy(runs_busy)
  );

  assign busy = a1_valid_reg || a2_valid_reg || runs_busy;

endmodule
