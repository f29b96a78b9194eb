`include "dvl_defs.vh"

module dvl_stb #(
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

    sth_valid,
    sth_age,
    sth_sq,
    sth_committed,
    sth_mode,
    sth_nf,
    sth_eew,
    sth_emul,
    sth_vs3,
    sth_vhi,

    sp_valid,
    sp_ready,
    sp_age,
    sp_fill,
    sp_cause,
    sp_line,
    sp_ni,
    sp_last,
    sp_elem,
    sp_ofs,
    sp_map,
    sp_count,
    sp_eew,
    sp_emap,
    sp_vaddr,
    sp_seg,
    sp_field,

    m_lrdd_valid,
    m_lrdd_ready,
    m_lrdd_preg,
    m_lrdd_row,
    m_lrdd_rvalid,
    m_lrdd_rdata,

    st_aw_valid,
    st_aw_ready,
    st_aw_addr,
    st_aw_len,
    st_aw_single,
    st_aw_size,
    st_w_valid,
    st_w_ready,
    st_w_data,
    st_w_strb,
    st_b_valid,
    st_b_ready,
    st_b_err,

    st_wdone_valid,
    st_wdone_page,
    st_wdone_first,
    st_wdone_last,

    st_cpl_valid,
    st_cpl_ready,
    st_cpl_age,
    st_cpl_status,
    st_cpl_cause,
    st_cpl_vstart,
    st_cpl_tval,

    idle
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;

  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;

  // oldest store
  input sth_valid;
  input [AGE_W-1:0] sth_age;
  input [SQ_W-1:0] sth_sq;
  input sth_committed;
  input [`DVL_MODE_W-1:0] sth_mode;
  input [2:0] sth_nf;
  input [1:0] sth_eew;
  input [1:0] sth_emul;
  input [PREG_W-1:0] sth_vs3;
  input [63:0] sth_vhi;

  // pass-2 lines
  input sp_valid;
  output sp_ready;
  input [AGE_W-1:0] sp_age;
  input [`DVL_FILL_W-1:0] sp_fill;
  input [`DVL_CAUSE_W-1:0] sp_cause;
  input [LINE_W-1:0] sp_line;
  input sp_ni;
  input sp_last;
  input [VL_W-1:0] sp_elem;
  input [5:0] sp_ofs;
  input [MAP_W-1:0] sp_map;
  input [COUNT_W-1:0] sp_count;
  input [1:0] sp_eew;
  input sp_emap;
  input [63:0] sp_vaddr;
  input [VL_W-1:0] sp_seg;
  input [2:0] sp_field;

  // lane port d
  output m_lrdd_valid;
  input m_lrdd_ready;
  output [PREG_W-1:0] m_lrdd_preg;
  output [ROW_W-1:0] m_lrdd_row;
  input m_lrdd_rvalid;
  input [64*NLANES - 1:0] m_lrdd_rdata;

  // write transactions to axi
  output st_aw_valid;
  input st_aw_ready;
  output [PA_W-1:0] st_aw_addr;
  output [7:0] st_aw_len;
  output st_aw_single;
  output [2:0] st_aw_size;
  output st_w_valid;
  input st_w_ready;
  output [AXI_DATA_W-1:0] st_w_data;
  output [AXI_DATA_W / 8-1:0] st_w_strb;
  input st_b_valid;
  output st_b_ready;
  input st_b_err;

  // completion
  // the lines of a write whose response arrived
  output st_wdone_valid;
  output [LINE_W-7:0] st_wdone_page;
  output [5:0] st_wdone_first;
  output [5:0] st_wdone_last;

  output st_cpl_valid;
  input st_cpl_ready;
  output [AGE_W-1:0] st_cpl_age;
  output [1:0] st_cpl_status;
  output [`DVL_CAUSE_W-1:0] st_cpl_cause;
  output [VL_W-1:0] st_cpl_vstart;
  output [63:0] st_cpl_tval;

  output idle;

  // window of register rows behind one line
  localparam RB_LOG = $clog2(ROW_BYTES);
  localparam ROWS_LOG = $clog2(ROWS);
  localparam NWIN = 64 / ROW_BYTES + 1;
  localparam WIN_W = $clog2(NWIN);
  localparam RD_W = $clog2(NWIN + 1);
  localparam WIN_BYTES = NWIN * ROW_BYTES;
  localparam ROW_BITS = 8 * ROW_BYTES;
  localparam GB_W = $clog2(VLEN);
  localparam GROW_W = GB_W - RB_LOG;
  localparam GREG_W = 3;
  localparam IDX_W = $clog2(WIN_BYTES) + 1;
  localparam [RD_W-1:0] RD_ONE = {{RD_W - 1{1'b0}}, 1'b1};

  // intake
  wire squash_in = s_flush_valid && age_younger(sp_age, s_flush_age);
  reg stop_valid_reg;
  reg [AGE_W-1:0] stop_age_reg;
  wire stop_in = stop_valid_reg && stop_age_reg == sp_age;
  wire drop_in = !sth_valid || sp_age != sth_age || stop_in || squash_in
      || sp_fill == `DVL_FILL_DEAD;

  reg gat_valid_reg;
  wire gat_leave;
  reg [RD_W-1:0] rd_out_reg;
  wire gat_free = (!gat_valid_reg || gat_leave) && rd_out_reg == {RD_W{1'b0}};
  wire sp_take = sp_valid && sp_ready && !drop_in;

  assign sp_ready = drop_in || gat_free;

  // line strobes, byte sources and the register window behind them
  wire [63:0] in_strb;
  wire [64*6-1:0] in_src;
  wire [GB_W-1:0] win_base;
  wire [63:0] src_map;
  wire [RUN_MAX-1:0] in_ent_valid;
  wire [RUN_MAX*6-1:0] in_ent_ofs;
  wire [2:0] in_first_index;
  wire [VL_W-1:0] in_first_elem;
  wire [63:0] in_first_vaddr;

  dvl_stb_map #(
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
  ) u_map (
      .emap(sp_emap),
      .eew(sp_eew),
      .elem(sp_elem),
      .ofs(sp_ofs),
      .map(sp_map),
      .count(sp_count),
      .vaddr(sp_vaddr),
      .strb(in_strb),
      .src(in_src),
      .src_base(win_base),
      .src_map(src_map),
      .ent_valid(in_ent_valid),
      .ent_ofs(in_ent_ofs),
      .first_index(in_first_index),
      .first_elem(in_first_elem),
      .first_vaddr(in_first_vaddr)
  );

  wire [RB_LOG-1:0] win_shift = win_base[RB_LOG-1:0];
  wire [GROW_W-1:0] win_row = win_base[GB_W-1:RB_LOG];
  wire [WIN_BYTES-1:0] win_map = {{ROW_BYTES{1'b0}}, src_map} << win_shift;
  reg [NWIN-1:0] win_need;
  integer i;

  always @* begin
    for (i = 0; i < NWIN; i = i + 1) begin
      win_need[i] = sp_fill == `DVL_FILL_LIVE && |win_map[i*ROW_BYTES+:ROW_BYTES];
    end
  end

  // gather slot
  reg [AGE_W-1:0] gat_age_reg;
  reg [`DVL_FILL_W-1:0] gat_fill_reg;
  reg [`DVL_CAUSE_W-1:0] gat_cause_reg;
  reg [LINE_W-1:0] gat_line_reg;
  reg gat_ni_reg;
  reg gat_last_reg;
  reg gat_emap_reg;
  reg gat_seg_reg;
  reg [5:0] gat_ofs_reg;
  reg [VL_W-1:0] gat_elem_reg;
  reg [63:0] gat_vaddr_reg;
  reg [2:0] gat_ent_reg;
  reg [63:0] gat_strb_reg;
  reg [64*6-1:0] gat_src_reg;
  reg [RUN_MAX-1:0] gat_ent_valid_reg;
  reg [RUN_MAX*6-1:0] gat_ent_ofs_reg;
  reg [1:0] gat_eew_reg;
  reg [PREG_W-1:0] gat_vs3_reg;
  reg [GROW_W-1:0] gat_row_reg;
  reg [RB_LOG-1:0] gat_shift_reg;
  reg [NWIN-1:0] gat_need_reg;
  reg [NWIN-1:0] gat_sent_reg;
  reg [NWIN-1:0] gat_got_reg;
  reg [WIN_BYTES*8-1:0] gat_rows_reg;

  // a fault reports its first element, and the line offset of a run in element form
  wire in_fault = sp_fill == `DVL_FILL_FAULT;
  wire in_bare = sp_emap && !(|in_ent_valid);
  wire [VL_W-1:0] in_elem = (in_fault && in_bare) ? sp_elem : in_first_elem;
  wire [63:0] in_vaddr = (in_fault && in_bare) ? {sp_vaddr[63:6], sp_ofs} : in_first_vaddr;

  // next row to request
  wire [NWIN-1:0] unsent = gat_need_reg & ~gat_sent_reg;
  wire [NWIN-1:0] unsent_first = unsent & (~unsent + {{NWIN - 1{1'b0}}, 1'b1});
  reg [WIN_W-1:0] unsent_index;

  always @* begin
    unsent_index = {WIN_W{1'b0}};
    for (i = NWIN - 1; i >= 0; i = i - 1) begin
      if (unsent[i]) unsent_index = i[WIN_W-1:0];
    end
  end

  wire [GROW_W-1:0] req_grow = gat_row_reg + {{GROW_W - WIN_W{1'b0}}, unsent_index};
  wire [GREG_W-1:0] req_greg = req_grow[GROW_W-1:GROW_W-GREG_W];
  wire [PREG_W-1:0] req_preg = gat_vs3_reg + {{PREG_W - GREG_W{1'b0}}, req_greg};
  wire [ ROW_W-1:0] req_row;

  generate
    if (ROWS > 1) begin : g_rows
      assign req_row = req_grow[ROWS_LOG-1:0];
    end else begin : g_one_row
      assign req_row = 1'b0;
    end
  endgenerate

  // row read request, held in a register until the lanes take it
  reg rq_valid_reg;
  reg [PREG_W-1:0] rq_preg_reg;
  reg [ROW_W-1:0] rq_row_reg;
  wire rq_open = !rq_valid_reg || m_lrdd_ready;
  wire rq_load = gat_valid_reg && |unsent && rq_open;

  assign m_lrdd_valid = rq_valid_reg;
  assign m_lrdd_preg  = rq_preg_reg;
  assign m_lrdd_row   = rq_row_reg;

  // responses fill the oldest requested row; a purged slot drops them
  wire [NWIN-1:0] waiting = gat_sent_reg & ~gat_got_reg;
  wire [NWIN-1:0] waiting_first = waiting & (~waiting + {{NWIN - 1{1'b0}}, 1'b1});
  wire rsp_keep = m_lrdd_rvalid && gat_valid_reg;

  wire rows_done = gat_got_reg == gat_need_reg;
  wire seg_done;
  wire [63:0] seg_fwd;
  wire seg_marked;
  wire [64*3-1:0] seg_fields;
  wire gat_done = gat_valid_reg && rows_done && (!gat_seg_reg || seg_done);

  // line assembly, each line byte taken from its source byte in the window
  wire [64*6-1:0] seg_src;
  wire [64*6-1:0] data_src = gat_seg_reg ? seg_src : gat_src_reg;
  reg [511:0] line_data;
  reg [IDX_W-1:0] line_index;

  always @* begin
    for (i = 0; i < 64; i = i + 1) begin
      line_index = {{IDX_W - RB_LOG{1'b0}}, gat_shift_reg} + {{IDX_W - 6{1'b0}}, data_src[i*6+:6]};
      line_data[i*8+:8] = gat_rows_reg[line_index*8+:8];
    end
  end

  // transaction awaiting its response
  reg txn_valid_reg;
  reg [AGE_W-1:0] txn_age_reg;
  reg [VL_W-1:0] txn_vstart_reg;
  reg [63:0] txn_vaddr_reg;
  reg txn_last_reg;
  reg [LINE_W-1:0] txn_line_reg;
  reg txn_two_reg;

  // completion
  reg cpl_valid_reg;
  reg [AGE_W-1:0] cpl_age_reg;
  reg [1:0] cpl_status_reg;
  reg [`DVL_CAUSE_W-1:0] cpl_cause_reg;
  reg [VL_W-1:0] cpl_vstart_reg;
  reg [63:0] cpl_tval_reg;
  reg cpl_set;

  // squash by flush, an uncommitted op never has a transaction
  wire gat_squash = s_flush_valid && gat_valid_reg && age_younger(gat_age_reg, s_flush_age);

  // segment lines, gathered one field at a time
  wire in_seg = sth_nf != 3'd0;
  wire seg_start = sp_take && !cpl_set && in_seg;
  wire seg_pass_load;
  wire [GROW_W-1:0] seg_pass_row;
  wire [RB_LOG-1:0] seg_pass_shift;
  wire [NWIN-1:0] seg_pass_need;
  wire [511:0] seg_data;
  wire [VL_W-1:0] seg_segment;
  wire [2:0] seg_field;

  // run and line buffer state shared by the join decision and the line buffer
  wire gat_move;
  wire gat_merge;
  wire gat_rest;
  wire lb_next_known;
  wire move_two;
  wire [63:0] move_map;
  wire join_all;
  wire [63:0] merge_strb;
  wire merge_hi;
  wire [2:0] left_index;
  wire [5:0] left_ofs;
  wire [5:0] left_count;
  wire [63:0] taken_strb;
  wire [RUN_MAX-1:0] taken_ent;

  wire aw_take;
  wire aw_two;
  wire w_take;
  wire lb_squash;
  wire lb_done_live;
  wire lb_close;
  wire lb_valid;
  wire lb_live;
  wire [AGE_W-1:0] lb_age;
  wire [`DVL_FILL_W-1:0] lb_fill;
  wire [`DVL_CAUSE_W-1:0] lb_cause;
  wire [LINE_W-1:0] lb_line;
  wire lb_ni;
  wire lb_last;
  wire lb_seg;
  wire [VL_W-1:0] lb_segment;
  wire [VL_W-1:0] lb_elem;
  wire [63:0] lb_vaddr;
  wire lb_two;
  wire lb_aw_done;
  wire [MAP_W-1:0] lb_map;
  wire [63:0] lb_map_hi;
  wire [VL_W-1:0] lb_cur_segment;
  wire [VL_W-1:0] lb_cur_elem;
  wire [63:0] cur_vaddr;
  wire cur_final;

  dvl_stb_join #(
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
  ) u_join (
      .clk(clk),
      .rst(rst),
      .sth_nf(sth_nf),
      .gat_valid(gat_valid_reg),
      .gat_done(gat_done),
      .gat_age(gat_age_reg),
      .gat_fill(gat_fill_reg),
      .gat_line(gat_line_reg),
      .gat_ni(gat_ni_reg),
      .gat_emap(gat_emap_reg),
      .gat_seg(gat_seg_reg),
      .gat_vaddr(gat_vaddr_reg[11:0]),
      .gat_ent(gat_ent_reg),
      .gat_strb(gat_strb_reg),
      .gat_ent_valid(gat_ent_valid_reg),
      .gat_ent_ofs(gat_ent_ofs_reg),
      .gat_eew(gat_eew_reg),
      .lb_valid(lb_valid),
      .lb_live(lb_live),
      .lb_age(lb_age),
      .lb_line(lb_line),
      .lb_ni(lb_ni),
      .lb_last(lb_last),
      .lb_two(lb_two),
      .lb_aw_done(lb_aw_done),
      .lb_map(lb_map),
      .lb_map_hi(lb_map_hi),
      .seg_fwd(seg_fwd),
      .seg_marked(seg_marked),
      .seg_fields(seg_fields),
      .sp_take(sp_take),
      .seg_pass_load(seg_pass_load),
      .gat_squash(gat_squash),
      .cpl_set(cpl_set),
      .lb_squash(lb_squash),
      .lb_done_live(lb_done_live),
      .lb_close(lb_close),
      .aw_take(aw_take),
      .w_take(w_take),
      .gat_move(gat_move),
      .gat_merge(gat_merge),
      .gat_leave(gat_leave),
      .gat_rest(gat_rest),
      .lb_next_known(lb_next_known),
      .move_two(move_two),
      .move_map(move_map),
      .join_all(join_all),
      .merge_strb(merge_strb),
      .merge_hi(merge_hi),
      .left_index(left_index),
      .left_ofs(left_ofs),
      .left_count(left_count),
      .taken_strb(taken_strb),
      .taken_ent(taken_ent)
  );

  wire [511:0] gat_data = gat_seg_reg ? seg_data : line_data;

  dvl_stb_line #(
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
  ) u_line (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .sth_valid(sth_valid),
      .sth_age(sth_age),
      .sth_committed(sth_committed),
      .sth_nf(sth_nf),
      .gat_move(gat_move),
      .gat_merge(gat_merge),
      .gat_squash(gat_squash),
      .gat_age(gat_age_reg),
      .gat_fill(gat_fill_reg),
      .gat_cause(gat_cause_reg),
      .gat_line(gat_line_reg),
      .gat_ni(gat_ni_reg),
      .gat_last(gat_last_reg),
      .gat_emap(gat_emap_reg),
      .gat_seg(gat_seg_reg),
      .gat_elem(gat_elem_reg),
      .gat_vaddr(gat_vaddr_reg),
      .gat_ent(gat_ent_reg),
      .gat_ent_valid(gat_ent_valid_reg),
      .gat_ent_ofs(gat_ent_ofs_reg),
      .gat_eew(gat_eew_reg),
      .gat_data(gat_data),
      .seg_segment(seg_segment),
      .seg_field(seg_field),
      .move_two(move_two),
      .move_map(move_map),
      .join_all(join_all),
      .merge_strb(merge_strb),
      .merge_hi(merge_hi),
      .lb_next_known(lb_next_known),
      .txn_valid(txn_valid_reg),
      .cpl_valid(cpl_valid_reg),
      .cpl_set(cpl_set),
      .st_aw_valid(st_aw_valid),
      .st_aw_ready(st_aw_ready),
      .st_aw_addr(st_aw_addr),
      .st_aw_two(aw_two),
      .st_aw_single(st_aw_single),
      .st_aw_size(st_aw_size),
      .st_w_valid(st_w_valid),
      .st_w_ready(st_w_ready),
      .st_w_data(st_w_data),
      .st_w_strb(st_w_strb),
      .aw_take(aw_take),
      .w_take(w_take),
      .lb_squash(lb_squash),
      .lb_done_live(lb_done_live),
      .lb_close(lb_close),
      .lb_valid(lb_valid),
      .lb_live(lb_live),
      .lb_age(lb_age),
      .lb_fill(lb_fill),
      .lb_cause(lb_cause),
      .lb_line(lb_line),
      .lb_ni(lb_ni),
      .lb_last(lb_last),
      .lb_seg(lb_seg),
      .lb_segment(lb_segment),
      .lb_elem(lb_elem),
      .lb_vaddr(lb_vaddr),
      .lb_two(lb_two),
      .lb_aw_done(lb_aw_done),
      .lb_map(lb_map),
      .lb_map_hi(lb_map_hi),
      .lb_cur_segment(lb_cur_segment),
      .lb_cur_elem(lb_cur_elem),
      .cur_vaddr(cur_vaddr),
      .cur_final(cur_final)
  );

  assign st_b_ready = txn_valid_reg && !cpl_valid_reg;
  wire b_take = st_b_valid && st_b_ready;

  localparam [7:0] LEN_LINE = BEATS[7:0] - 8'd1;
  localparam [7:0] LEN_TWO = {BEATS[6:0], 1'b0} - 8'd1;

  assign st_aw_len = aw_two ? LEN_TWO : LEN_LINE;

  assign st_wdone_valid = b_take;
  assign st_wdone_page = txn_line_reg[LINE_W-1:6];
  assign st_wdone_first = txn_line_reg[5:0];
  assign st_wdone_last = txn_line_reg[5:0] + {5'd0, txn_two_reg};

  reg [1:0] cpl_status_next;
  reg [`DVL_CAUSE_W-1:0] cpl_cause_next;
  reg [VL_W-1:0] cpl_vstart_next;
  reg [63:0] cpl_tval_next;
  reg [AGE_W-1:0] cpl_age_next;

  always @* begin
    cpl_set = 1'b0;
    cpl_status_next = `DVL_CPL_OK;
    cpl_cause_next = {`DVL_CAUSE_W{1'b0}};
    cpl_vstart_next = {VL_W{1'b0}};
    cpl_tval_next = 64'd0;
    cpl_age_next = txn_age_reg;
    if (b_take) begin
      if (st_b_err) begin
        cpl_set = 1'b1;
        cpl_status_next = `DVL_CPL_TRAP;
        cpl_cause_next = `DVL_CAUSE_ST_ACCESS;
        cpl_vstart_next = txn_vstart_reg;
        cpl_tval_next = txn_vaddr_reg;
      end else begin
        cpl_set = txn_last_reg;
      end
    end else if (lb_close) begin
      cpl_age_next = lb_age;
      if (lb_fill == `DVL_FILL_FAULT) begin
        cpl_set = 1'b1;
        cpl_status_next = `DVL_CPL_TRAP;
        cpl_cause_next = lb_cause;
        cpl_vstart_next = lb_seg ? lb_segment : lb_elem;
        cpl_tval_next = lb_vaddr;
      end else begin
        cpl_set = lb_last;
      end
    end
  end

  wire cpl_take = cpl_valid_reg && st_cpl_ready;

  assign st_cpl_valid  = cpl_valid_reg;
  assign st_cpl_age    = cpl_age_reg;
  assign st_cpl_status = cpl_status_reg;
  assign st_cpl_cause  = cpl_cause_reg;
  assign st_cpl_vstart = cpl_vstart_reg;
  assign st_cpl_tval   = cpl_tval_reg;

  dvl_stb_seg #(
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
  ) u_seg (
      .clk(clk),
      .rst(rst),
      .start(seg_start),
      .stop(gat_leave || gat_squash || cpl_set),
      .live(gat_fill_reg == `DVL_FILL_LIVE),
      .nf(sth_nf),
      .emul(sth_emul),
      .eew(gat_eew_reg),
      .emap(gat_emap_reg),
      .elem(gat_elem_reg),
      .first_index(gat_ent_reg),
      .ofs(gat_ofs_reg),
      .strb(gat_strb_reg),
      .src(gat_src_reg),
      .split(gat_rest),
      .split_count(left_count),
      .rows_done(rows_done),
      .line_data(line_data),
      .pass_load(seg_pass_load),
      .pass_row(seg_pass_row),
      .pass_shift(seg_pass_shift),
      .pass_need(seg_pass_need),
      .seg_src(seg_src),
      .seg_data(seg_data),
      .done(seg_done),
      .segment(seg_segment),
      .field(seg_field),
      .fwd(seg_fwd),
      .marked(seg_marked),
      .fields(seg_fields)
  );

  // control state
  always @(posedge clk) begin
    if (rst) begin
      gat_valid_reg <= 1'b0;
      gat_sent_reg <= {NWIN{1'b0}};
      gat_got_reg <= {NWIN{1'b0}};
      rq_valid_reg <= 1'b0;
      rd_out_reg <= {RD_W{1'b0}};
      txn_valid_reg <= 1'b0;
      cpl_valid_reg <= 1'b0;
      stop_valid_reg <= 1'b0;
    end else begin
      // row reads in flight, the held request included
      case ({
        rq_load, m_lrdd_rvalid
      })
        2'b10:   rd_out_reg <= rd_out_reg + RD_ONE;
        2'b01:   rd_out_reg <= rd_out_reg - RD_ONE;
        default: rd_out_reg <= rd_out_reg;
      endcase

      if (rq_open) rq_valid_reg <= rq_load;

      // gather slot, a line taken as its op completes is dropped
      if (sp_take && !cpl_set) begin
        gat_valid_reg <= 1'b1;
        gat_sent_reg  <= {NWIN{1'b0}};
        gat_got_reg   <= {NWIN{1'b0}};
      end else begin
        if (gat_leave || gat_squash || cpl_set) gat_valid_reg <= 1'b0;
        if (seg_pass_load) begin
          gat_sent_reg <= {NWIN{1'b0}};
          gat_got_reg  <= {NWIN{1'b0}};
        end else begin
          if (rq_load) gat_sent_reg <= gat_sent_reg | unsent_first;
          if (rsp_keep) gat_got_reg <= gat_got_reg | waiting_first;
        end
      end

      // one write transaction outstanding
      if (aw_take) txn_valid_reg <= 1'b1;
      else if (b_take) txn_valid_reg <= 1'b0;

      // completion and the stop that discards the rest of the op
      if (cpl_set) cpl_valid_reg <= 1'b1;
      else if (cpl_take) cpl_valid_reg <= 1'b0;

      if (cpl_set) stop_valid_reg <= 1'b1;
      else if (!cpl_valid_reg && (!sth_valid || sth_age != stop_age_reg)) stop_valid_reg <= 1'b0;
    end
  end

  // payload registers
  always @(posedge clk) begin
    if (sp_take) begin
      gat_age_reg <= sp_age;
      gat_fill_reg <= sp_fill;
      gat_cause_reg <= sp_cause;
      gat_line_reg <= sp_line;
      gat_ni_reg <= sp_ni;
      gat_last_reg <= sp_last;
      gat_emap_reg <= sp_emap;
      gat_seg_reg <= in_seg;
      gat_ofs_reg <= sp_ofs;
      gat_elem_reg <= in_elem;
      gat_vaddr_reg <= in_vaddr;
      gat_ent_reg <= in_first_index;
      gat_strb_reg <= in_strb;
      gat_src_reg <= in_src;
      gat_ent_valid_reg <= in_ent_valid;
      gat_ent_ofs_reg <= in_ent_ofs;
      gat_eew_reg <= sp_eew;
      gat_vs3_reg <= sth_vs3;
      gat_row_reg <= win_row;
      gat_shift_reg <= win_shift;
      gat_need_reg <= in_seg ? {NWIN{1'b0}} : win_need;
    end

    if (seg_pass_load) begin
      gat_row_reg   <= seg_pass_row;
      gat_shift_reg <= seg_pass_shift;
      gat_need_reg  <= seg_pass_need;
    end

    // the rest of a split run starts at its first element left behind
    if (gat_rest) begin
      gat_elem_reg <= gat_elem_reg + {{VL_W - 6{1'b0}}, left_count};
      gat_vaddr_reg <= {gat_vaddr_reg[63:6], left_ofs};
      gat_ent_reg <= left_index;
      gat_strb_reg <= gat_strb_reg & ~taken_strb;
      gat_ent_valid_reg <= gat_ent_valid_reg & ~taken_ent;
    end

    if (rq_load) begin
      rq_preg_reg <= req_preg;
      rq_row_reg  <= req_row;
    end

    for (i = 0; i < NWIN; i = i + 1) begin
      if (rsp_keep && waiting_first[i]) gat_rows_reg[i*ROW_BITS+:ROW_BITS] <= m_lrdd_rdata;
    end

    if (aw_take) begin
      txn_age_reg <= lb_age;
      txn_vstart_reg <= lb_seg ? (lb_ni ? lb_cur_segment : lb_segment)
          : (lb_ni ? lb_cur_elem : lb_elem);
      txn_vaddr_reg <= lb_ni ? cur_vaddr : lb_vaddr;
      txn_last_reg <= lb_last && (!lb_ni || cur_final);
      txn_line_reg <= lb_line;
      txn_two_reg <= aw_two;
    end

    if (cpl_set) begin
      cpl_age_reg <= cpl_age_next;
      cpl_status_reg <= cpl_status_next;
      cpl_cause_reg <= cpl_cause_next;
      cpl_vstart_reg <= cpl_vstart_next;
      cpl_tval_reg <= cpl_tval_next;
      stop_age_reg <= cpl_age_next;
    end
  end

  assign idle = !gat_valid_reg && !lb_valid && !txn_valid_reg && !cpl_valid_reg
      && rd_out_reg == {RD_W{1'b0}};

  // mode and segment fields serve the segment payloads
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, sth_sq, sth_mode, sth_eew, sth_vhi, sp_seg, sp_field};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
