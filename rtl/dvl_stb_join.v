`include "dvl_defs.vh"

module dvl_stb_join #(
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

    sth_nf,

    gat_valid,
    gat_done,
    gat_age,
    gat_fill,
    gat_line,
    gat_ni,
    gat_emap,
    gat_seg,
    gat_vaddr,
    gat_ent,
    gat_strb,
    gat_ent_valid,
    gat_ent_ofs,
    gat_eew,

    lb_valid,
    lb_live,
    lb_age,
    lb_line,
    lb_ni,
    lb_last,
    lb_two,
    lb_aw_done,
    lb_map,
    lb_map_hi,

    seg_fwd,
    seg_marked,
    seg_fields,

    sp_take,
    seg_pass_load,
    gat_squash,
    cpl_set,
    lb_squash,
    lb_done_live,
    lb_close,
    aw_take,
    w_take,

    gat_move,
    gat_merge,
    gat_leave,
    gat_rest,
    lb_next_known,

    move_two,
    move_map,
    join_all,
    merge_strb,
    merge_hi,

    left_index,
    left_ofs,
    left_count,
    taken_strb,
    taken_ent
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;

  input [2:0] sth_nf;

  // run in the gather slot
  input gat_valid;
  input gat_done;
  input [AGE_W-1:0] gat_age;
  input [`DVL_FILL_W-1:0] gat_fill;
  input [LINE_W-1:0] gat_line;
  input gat_ni;
  input gat_emap;
  input gat_seg;
  input [11:0] gat_vaddr;
  input [2:0] gat_ent;
  input [63:0] gat_strb;
  input [RUN_MAX-1:0] gat_ent_valid;
  input [RUN_MAX*6-1:0] gat_ent_ofs;
  input [1:0] gat_eew;

  // transaction in the line buffer
  input lb_valid;
  input lb_live;
  input [AGE_W-1:0] lb_age;
  input [LINE_W-1:0] lb_line;
  input lb_ni;
  input lb_last;
  input lb_two;
  input lb_aw_done;
  input [MAP_W-1:0] lb_map;
  input [63:0] lb_map_hi;

  // straddle marks and byte fields of a segment line
  input [63:0] seg_fwd;
  input seg_marked;
  input [64*3-1:0] seg_fields;

  // events that make a registered decision stale
  input sp_take;
  input seg_pass_load;
  input gat_squash;
  input cpl_set;
  input lb_squash;
  input lb_done_live;
  input lb_close;
  input aw_take;
  input w_take;

  // where the run goes
  output gat_move;
  output gat_merge;
  output gat_leave;
  output gat_rest;
  output lb_next_known;

  // what the line buffer takes
  output move_two;
  output [63:0] move_map;
  output join_all;
  output [63:0] merge_strb;
  output merge_hi;

  // the part of the run left in the gather slot
  output [2:0] left_index;
  output [5:0] left_ofs;
  output [5:0] left_count;
  output [63:0] taken_strb;
  output [RUN_MAX-1:0] taken_ent;

  integer i;

  // a segment that runs into the next line of its page is written in one burst with that line.
  // such a segment starts its own transaction, so it is cut from the run that brings its first
  // bytes unless the transaction it would join already holds that next line
  wire seg_join_line = gat_seg && gat_fill == `DVL_FILL_LIVE && !gat_ni;
  wire seg_fwd_line = seg_join_line && gat_vaddr[11:6] != 6'h3f;
  wire [63:0] gat_tail = seg_fwd_line ? gat_strb & seg_fwd : 64'd0;
  wire [63:0] gat_head = gat_strb & ~gat_tail;
  wire tail_any = |gat_tail;
  wire head_any = |gat_head;

  // the move into the line buffer takes these flags and the tail start registered, to keep them off
  // sp_ready and the segment split. they lag the run by a cycle, which a segment line never meets
  // because its field passes take longer, and a new line clears the flags
  reg tail_any_reg;
  reg head_any_reg;
  reg [2:0] tail_index_reg;
  reg [5:0] tail_ofs_reg;
  reg [5:0] tail_count_reg;

  // elements of the next run join the transaction while they are on its lines and write none of
  // its bytes, so the transaction waits until the next run is known. a run whose later element
  // repeats a byte leaves that element and the rest of the run for the next transaction
  wire join_same = gat_line == lb_line;
  wire join_next = lb_two && gat_line[LINE_W-1:6] == lb_line[LINE_W-1:6]
      && gat_line[5:0] == lb_line[5:0] + 6'd1;
  wire [63:0] join_map = join_next ? lb_map_hi : lb_map[63:0];
  wire tail_stop = !(join_same && lb_two);

  // a segment joins whole or not at all, so an entry is checked with the bytes of its own and
  // the later fields of its segment. the first field that repeats a byte then stops the run at the
  // first field of that segment, also when the repeating field comes in the next run
  reg [2:0] span_field;
  reg [6:0] span_end;
  reg [RUN_MAX*64-1:0] span_lo;
  reg [RUN_MAX*7-1:0] span_ends;
  reg [RUN_MAX*64-1:0] gat_span_reg;
  reg [RUN_MAX*7-1:0] gat_span_end_reg;
  reg [6:0] span_end_held;
  reg [RUN_MAX*64-1:0] gat_span_hi;

  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      span_field = seg_fields[gat_ent_ofs[i*6+:6]*3+:3];
      span_end = {1'b0, gat_ent_ofs[i*6+:6]} + (({4'd0, sth_nf - span_field} + 7'd1) << gat_eew);
      span_lo[i*64+:64] = ({64{1'b1}} << gat_ent_ofs[i*6+:6]) & ~({64{1'b1}} << span_end);
      span_ends[i*7+:7] = span_end;
    end
  end

  // the part of a span past the line is registered as the span end and decoded after the
  // register, which puts the decode on the check against the second line only
  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      span_end_held = gat_span_end_reg[i*7+:7];
      gat_span_hi[i*64+:64] = span_end_held[6] ? ~({64{1'b1}} << span_end_held[5:0]) : 64'd0;
    end
  end

  reg [7:0] gat_ones;
  reg [RUN_MAX*64-1:0] gat_ent_mask;
  reg [RUN_MAX*64-1:0] gat_ent_check;
  reg [RUN_MAX-1:0] gat_ent_tail;
  reg [RUN_MAX-1:0] gat_ent_hit;

  always @* begin
    case (gat_eew)
      2'd0: gat_ones = 8'h01;
      2'd1: gat_ones = 8'h03;
      2'd2: gat_ones = 8'h0f;
      default: gat_ones = 8'hff;
    endcase
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      gat_ent_mask[i*64+:64] = {56'd0, gat_ones} << gat_ent_ofs[i*6+:6];
      gat_ent_check[i*64+:64] = gat_seg ? gat_span_reg[i*64+:64] : gat_ent_mask[i*64+:64];
      gat_ent_tail[i] = gat_ent_valid[i] && (gat_ent_mask[i*64+:64] & gat_tail) != 64'd0;
      gat_ent_hit[i] = gat_ent_valid[i] && ((gat_ent_check[i*64+:64] & join_map) != 64'd0
          || (gat_seg && !tail_stop && (gat_span_hi[i*64+:64] & lb_map_hi) != 64'd0)
          || (tail_stop && gat_ent_tail[i]));
    end
  end

  // first element of the tail, found by byte group and then by byte to keep the search shallow
  reg [7:0] tail_groups;

  always @* begin
    for (i = 0; i < 8; i = i + 1) begin
      tail_groups[i] = |gat_tail[i*8+:8];
    end
  end

  wire [2:0] tail_group = lowest_of_eight(tail_groups);
  wire [5:0] tail_ofs = {tail_group, lowest_of_eight(gat_tail[tail_group*8+:8])};
  wire [2:0] tail_index = lowest_of_eight(gat_ent_tail);

  wire [5:0] tail_bytes = tail_ofs - gat_vaddr[5:0];
  wire [5:0] tail_count = gat_emap ? {3'd0, tail_index - gat_ent} : tail_bytes >> gat_eew;

  wire [RUN_MAX-1:0] hit_first = gat_ent_hit & (~gat_ent_hit + {{RUN_MAX - 1{1'b0}}, 1'b1});
  wire [RUN_MAX-1:0] join_ent = gat_ent_valid & (hit_first - {{RUN_MAX - 1{1'b0}}, 1'b1})
      & ~gat_ent_hit;
  reg [63:0] join_strb;
  reg [2:0] rest_index;

  always @* begin
    join_strb  = 64'd0;
    rest_index = 3'd0;
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      if (join_ent[i]) join_strb = join_strb | gat_ent_mask[i*64+:64];
      if (hit_first[i]) rest_index = i[2:0];
    end
  end

  wire [5:0] rest_ofs = gat_emap ? gat_ent_ofs[rest_index*6+:6] : tail_ofs;
  wire [5:0] rest_count = gat_emap ? {3'd0, rest_index - gat_ent} : tail_count;
  wire [63:0] join_bytes = tail_stop ? gat_head : gat_strb;

  wire join_open = gat_valid && gat_fill == `DVL_FILL_LIVE && !gat_ni && lb_live && !lb_ni
      && !lb_aw_done && gat_age == lb_age && (join_same || join_next);
  wire join_now = join_open && (gat_emap ? join_ent != {RUN_MAX{1'b0}}
      : join_bytes != 64'd0 && (join_bytes & join_map) == 64'd0);
  wire join_all_now = gat_emap ? gat_ent_hit == {RUN_MAX{1'b0}} : !(tail_stop && tail_any);

  // the decision is registered to keep it off the sp_ready and AW paths, and it is used only when
  // nothing it depends on changed in the cycle before
  reg join_fresh_reg;
  reg join_reg;
  reg join_all_reg;
  reg [RUN_MAX-1:0] join_ent_reg;
  reg [63:0] merge_strb_reg;
  reg merge_hi_reg;
  reg [2:0] rest_index_reg;
  reg [5:0] rest_ofs_reg;
  reg [5:0] rest_count_reg;

  wire gat_join = join_fresh_reg && join_reg;

  // a segment run is known only once its straddle marks and spans are set, because they can stop
  // a join
  wire gat_known = !seg_join_line || seg_marked;

  assign lb_next_known = lb_last || lb_ni || (gat_valid && gat_known && join_fresh_reg && !join_reg);

  assign gat_move = gat_done && !lb_valid;
  assign gat_merge = gat_done && gat_join;
  wire gat_split = gat_merge && !join_all_reg;
  wire gat_cut = gat_move && head_any_reg && tail_any_reg;
  assign gat_leave  = (gat_move && !gat_cut) || (gat_merge && join_all_reg);

  assign move_two   = tail_any_reg && !head_any_reg;
  assign move_map   = gat_cut ? gat_head : gat_strb;
  assign join_all   = join_all_reg;
  assign merge_strb = merge_strb_reg;
  assign merge_hi   = merge_hi_reg;

  // the part of the run left in the gather slot. a cut needs an empty line buffer and a split a
  // full one, so the buffer state picks the source and keeps gat_move off the segment split
  assign gat_rest   = gat_split || gat_cut;
  assign left_index = lb_valid ? rest_index_reg : tail_index_reg;
  assign left_ofs   = lb_valid ? rest_ofs_reg : tail_ofs_reg;
  assign left_count = lb_valid ? rest_count_reg : tail_count_reg;
  assign taken_strb = lb_valid ? merge_strb_reg : gat_head;
  assign taken_ent  = lb_valid ? join_ent_reg : gat_ent_valid & ~gat_ent_tail;

  // control state
  always @(posedge clk) begin
    if (rst) begin
      join_fresh_reg <= 1'b0;
      tail_any_reg   <= 1'b0;
    end else begin
      tail_any_reg <= !sp_take && tail_any;

      join_fresh_reg <= !(sp_take || gat_move || gat_leave || gat_split || gat_squash || cpl_set
          || lb_squash || lb_done_live || lb_close || aw_take || w_take
          || (seg_pass_load && !seg_marked));
    end
  end

  // payload registers
  always @(posedge clk) begin
    head_any_reg <= head_any;
    gat_span_reg <= span_lo;
    gat_span_end_reg <= span_ends;
    tail_index_reg <= tail_index;
    tail_ofs_reg <= tail_ofs;
    tail_count_reg <= tail_count;
    join_reg <= join_now;
    join_all_reg <= join_all_now;
    join_ent_reg <= join_ent;
    merge_strb_reg <= gat_emap ? join_strb : join_bytes;
    merge_hi_reg <= join_next;
    rest_index_reg <= rest_index;
    rest_ofs_reg <= rest_ofs;
    rest_count_reg <= rest_count;
  end

endmodule
