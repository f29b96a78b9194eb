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
    sp_seg,
    sp_field,
    sp_ofs,
    sp_map,
    sp_count,
    sp_eew,
    sp_emap,
    sp_vaddr,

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

    st_stop_valid,
    st_stop_age,
    st_read_valid,
    st_read_age,

    idle
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam RB_LOG = $clog2(ROW_BYTES);
  localparam GB_W = $clog2(VLEN);
  localparam GROW_W = GB_W - RB_LOG;
  localparam WIN_ROWS = (BEAT_BYTES >= ROW_BYTES) ? BEAT_BYTES / ROW_BYTES + 1 : 2;
  localparam WIN_BYTES = (BEAT_BYTES > ROW_BYTES) ? BEAT_BYTES : ROW_BYTES;
  localparam POP_W = $clog2(WIN_ROWS + 1);
  localparam PAGE_W = LINE_W - 6;
  localparam CNT_W = 4;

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
  input [VL_W-1:0] sp_seg;
  input [2:0] sp_field;
  input [5:0] sp_ofs;
  input [MAP_W-1:0] sp_map;
  input [COUNT_W-1:0] sp_count;
  input [1:0] sp_eew;
  input sp_emap;
  input [63:0] sp_vaddr;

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

  // the page and lines of a write whose response arrived
  output st_wdone_valid;
  output [PA_W-13:0] st_wdone_page;
  output [5:0] st_wdone_first;
  output [5:0] st_wdone_last;

  output st_cpl_valid;
  input st_cpl_ready;
  output [AGE_W-1:0] st_cpl_age;
  output [1:0] st_cpl_status;
  output [`DVL_CAUSE_W-1:0] st_cpl_cause;
  output [VL_W-1:0] st_cpl_vstart;
  output [63:0] st_cpl_tval;

  // early end of the store for agen, and agen's row read still held at port a
  output st_stop_valid;
  output [AGE_W-1:0] st_stop_age;
  input st_read_valid;
  input [AGE_W-1:0] st_read_age;

  output idle;

  integer i;

  // the store in the unit, from its first pass-2 line to its completion
  reg op_valid_reg;
  reg [AGE_W-1:0] op_age_reg;
  reg op_elem_reg;
  reg op_end_reg;
  reg op_fault_reg;
  reg [`DVL_CAUSE_W-1:0] fault_cause_reg;
  reg [VL_W-1:0] fault_vstart_reg;
  reg [63:0] fault_tval_reg;

  // completion
  reg cpl_valid_reg;
  reg [AGE_W-1:0] cpl_age_reg;
  reg [1:0] cpl_status_reg;
  reg [`DVL_CAUSE_W-1:0] cpl_cause_reg;
  reg [VL_W-1:0] cpl_vstart_reg;
  reg [63:0] cpl_tval_reg;

  // the write awaiting its response
  reg txn_valid_reg;
  reg [VL_W-1:0] txn_vstart_reg;
  reg [63:0] txn_tval_reg;
  reg [PAGE_W-1:0] txn_page_reg;
  reg [5:0] txn_first_reg;
  reg [5:0] txn_last_reg;

  // lines of a completed op that reach the unit afterwards are dropped
  reg stop_valid_reg;
  reg [AGE_W-1:0] stop_age_reg;

  // a write error or a pass-2 fault ends the store before agen has sent its last line
  reg gen_stop_valid_reg;
  reg [AGE_W-1:0] gen_stop_age_reg;

  wire cpl_set;
  wire op_squash = s_flush_valid && op_valid_reg && age_younger(op_age_reg, s_flush_age);
  wire purge = cpl_set || op_squash;

  // intake
  wire squash_in = s_flush_valid && age_younger(sp_age, s_flush_age);
  wire stop_in = stop_valid_reg && stop_age_reg == sp_age;
  wire ended_in = op_valid_reg && op_end_reg && op_age_reg == sp_age;
  wire drop_in = !sth_valid || sp_age != sth_age || stop_in || squash_in || ended_in
      || sp_fill == `DVL_FILL_DEAD;
  wire in_live = sp_fill == `DVL_FILL_LIVE;
  wire in_elem = sp_emap || sth_nf != 3'd0;
  wire burst_in_ready;
  wire elem_in_ready;
  wire path_ready = in_elem ? elem_in_ready : burst_in_ready;
  wire in_pass = sp_valid && !drop_in && !purge;

  // a line of the store behind the oldest waits until that store is the oldest
  wire in_younger = age_younger(sp_age, sth_age);
  wire wait_in = sth_valid && in_younger && !squash_in && sp_fill != `DVL_FILL_DEAD;

  // A purge leaves the ready alone, because the completion behind it comes from the commit age
  // through the op queue. A line held in that cycle is dropped in the next by its stop or end.
  assign sp_ready = !wait_in && (drop_in || !in_live || path_ready);
  wire sp_take = in_pass && sp_ready;

  // a pass-2 fault reports the first active element of its request
  wire [62:0] fault_split = step_fields(sp_field, sth_nf);
  wire [RUN_MAX*CNT_W+CNT_W-1:0] fault_step = fault_split[62:27];
  wire unused_fields = &{1'b0, fault_split[26:0]};
  reg [RUN_MAX-1:0] fault_valid;

  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      fault_valid[i] = sp_emap && sp_map[i*7+6] && i < sp_count;
    end
  end

  wire fault_entry = fault_valid != {RUN_MAX{1'b0}};
  wire [2:0] fault_first = lowest_of_eight(fault_valid);
  wire [CNT_W-1:0] fault_steps = fault_entry ? fault_step[fault_first*CNT_W+:CNT_W] : {CNT_W{1'b0}};
  wire [5:0] fault_ofs = fault_entry ? sp_map[fault_first*7+:6] : sp_ofs;

  // completion
  wire burst_idle;
  wire elem_idle;
  wire burst_drained;
  wire elem_drained;
  wire rows_idle;
  wire head_ok = sth_valid && sth_committed && op_valid_reg && sth_age == op_age_reg && !cpl_valid_reg;
  wire b_take = st_b_valid && st_b_ready;
  wire b_fail = b_take && st_b_err;

  // the response to the last transaction completes the store in its own cycle
  wire paths_drained = op_elem_reg ? elem_drained && burst_idle : burst_drained && elem_idle;
  wire paths_done = burst_idle && elem_idle && !txn_valid_reg || b_take && paths_drained;
  wire op_done = op_end_reg && paths_done && head_ok;

  assign cpl_set = b_fail || op_done;
  wire gen_stop = b_fail || (sp_take && sp_fill == `DVL_FILL_FAULT);

  assign st_stop_valid = gen_stop_valid_reg;
  assign st_stop_age   = gen_stop_age_reg;

  wire cpl_handshake = st_cpl_valid && st_cpl_ready;
  wire cpl_take = cpl_valid_reg && cpl_handshake;
  wire cpl_trap = b_fail || op_fault_reg;

  // a completion without a write error is offered in the cycle it is found, and registered only
  // while it waits. An error completion is always registered, so it is taken after its response.
  wire cpl_now = op_done && !b_fail;
  wire [1:0] cpl_status = cpl_trap ? `DVL_CPL_TRAP : `DVL_CPL_OK;
  wire [`DVL_CAUSE_W-1:0] cpl_cause = b_fail ? `DVL_CAUSE_ST_ACCESS : op_fault_reg ? fault_cause_reg
      : {`DVL_CAUSE_W{1'b0}};
  wire [VL_W-1:0] cpl_vstart = b_fail ? txn_vstart_reg : op_fault_reg ? fault_vstart_reg : {VL_W{1'b0}};
  wire [63:0] cpl_tval = b_fail ? txn_tval_reg : op_fault_reg ? fault_tval_reg : 64'd0;

  // the issue logic may reuse the store's registers once it completes, so the completion waits while
  // a row read of the store is still held at a lane port
  assign st_cpl_age = cpl_valid_reg ? cpl_age_reg : op_age_reg;
  wire cpl_wait = m_lrdd_valid || (st_read_valid && st_read_age == st_cpl_age);

  assign st_cpl_valid  = (cpl_valid_reg || cpl_now) && !cpl_wait;
  assign st_cpl_status = cpl_valid_reg ? cpl_status_reg : cpl_status;
  assign st_cpl_cause  = cpl_valid_reg ? cpl_cause_reg : cpl_cause;
  assign st_cpl_vstart = cpl_valid_reg ? cpl_vstart_reg : cpl_vstart;
  assign st_cpl_tval   = cpl_valid_reg ? cpl_tval_reg : cpl_tval;

  // contiguous path
  wire burst_aw_valid;
  wire [PA_W-1:0] burst_aw_addr;
  wire [7:0] burst_aw_len;
  wire burst_aw_single;
  wire [2:0] burst_aw_size;
  wire [VL_W-1:0] burst_aw_vstart;
  wire [63:0] burst_aw_tval;
  wire [PAGE_W-1:0] burst_aw_page;
  wire [5:0] burst_aw_first;
  wire [5:0] burst_aw_last;
  wire burst_w_valid;
  wire [AXI_DATA_W-1:0] burst_w_data;
  wire [BEAT_BYTES-1:0] burst_w_strb;
  wire burst_row_valid;
  wire [GROW_W-1:0] burst_row_index;
  wire burst_row_real;
  wire [POP_W-1:0] burst_row_pop;
  wire [RB_LOG-1:0] burst_rotate;

  // element path
  wire elem_aw_valid;
  wire [PA_W-1:0] elem_aw_addr;
  wire [7:0] elem_aw_len;
  wire elem_aw_single;
  wire [2:0] elem_aw_size;
  wire [VL_W-1:0] elem_aw_vstart;
  wire [63:0] elem_aw_tval;
  wire [PAGE_W-1:0] elem_aw_page;
  wire [5:0] elem_aw_first;
  wire [5:0] elem_aw_last;
  wire elem_w_valid;
  wire [AXI_DATA_W-1:0] elem_w_data;
  wire [BEAT_BYTES-1:0] elem_w_strb;
  wire elem_row_valid;
  wire [GROW_W-1:0] elem_row_index;
  wire elem_row_pop;

  // row stream, shared because an op uses one path
  wire row_ready;
  wire [WIN_ROWS-1:0] row_filled;
  wire [8*WIN_BYTES-1:0] row_window;
  wire row_valid = op_elem_reg ? elem_row_valid : burst_row_valid;
  wire [GROW_W-1:0] row_index = op_elem_reg ? elem_row_index : burst_row_index;
  wire row_real = op_elem_reg || burst_row_real;
  wire [POP_W-1:0] row_pop = op_elem_reg ? {{POP_W - 1{1'b0}}, elem_row_pop} : burst_row_pop;
  wire [RB_LOG-1:0] rotate = op_elem_reg ? {RB_LOG{1'b0}} : burst_rotate;

  // one write transaction outstanding, and its beats after its own aw
  wire aw_cand = op_elem_reg ? elem_aw_valid : burst_aw_valid;

  assign st_aw_valid = aw_cand && head_ok && !txn_valid_reg;
  assign st_aw_addr = op_elem_reg ? elem_aw_addr : burst_aw_addr;
  assign st_aw_len = op_elem_reg ? elem_aw_len : burst_aw_len;
  assign st_aw_single = op_elem_reg ? elem_aw_single : burst_aw_single;
  assign st_aw_size = op_elem_reg ? elem_aw_size : burst_aw_size;

  wire aw_take = st_aw_valid && st_aw_ready;
  wire [63:0] aw_tval = op_elem_reg ? elem_aw_tval : burst_aw_tval;
  wire w_cand = op_elem_reg ? elem_w_valid : burst_w_valid;
  wire w_load = w_cand && st_w_ready;

  // beats go from the row window or transaction buffer to the port's own W register
  assign st_w_valid = w_cand;
  assign st_w_data = op_elem_reg ? elem_w_data : burst_w_data;
  assign st_w_strb = op_elem_reg ? elem_w_strb : burst_w_strb;
  assign st_b_ready = txn_valid_reg && !cpl_valid_reg;

  assign st_wdone_valid = b_take;
  assign st_wdone_page = txn_page_reg;
  assign st_wdone_first = txn_first_reg;
  assign st_wdone_last = txn_last_reg;

  dvl_stb_burst #(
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
  ) u_burst (
      .clk(clk),
      .rst(rst),
      .purge(purge),
      .op_end(op_end_reg),
      .sth_vhi(sth_vhi),
      .in_valid(in_pass && in_live && !in_elem),
      .in_ready(burst_in_ready),
      .in_line(sp_line),
      .in_ni(sp_ni),
      .in_elem(sp_elem),
      .in_ofs(sp_ofs),
      .in_map(sp_map),
      .in_eew(sp_eew),
      .in_vaddr(sp_vaddr),
      .aw_valid(burst_aw_valid),
      .aw_addr(burst_aw_addr),
      .aw_len(burst_aw_len),
      .aw_single(burst_aw_single),
      .aw_size(burst_aw_size),
      .aw_vstart(burst_aw_vstart),
      .aw_tval(burst_aw_tval),
      .aw_page(burst_aw_page),
      .aw_first(burst_aw_first),
      .aw_last(burst_aw_last),
      .aw_take(aw_take && !op_elem_reg),
      .w_valid(burst_w_valid),
      .w_data(burst_w_data),
      .w_strb(burst_w_strb),
      .w_load(w_load && !op_elem_reg),
      .b_take(b_take && !op_elem_reg),
      .row_valid(burst_row_valid),
      .row_ready(row_ready),
      .row_index(burst_row_index),
      .row_real(burst_row_real),
      .row_pop(burst_row_pop),
      .row_filled(row_filled & {WIN_ROWS{!op_elem_reg}}),
      .row_window(row_window),
      .rotate(burst_rotate),
      .idle(burst_idle),
      .drained(burst_drained)
  );

  dvl_stb_elem #(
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
  ) u_elem (
      .clk(clk),
      .rst(rst),
      .purge(purge),
      .op_end(op_end_reg),
      .sth_nf(sth_nf),
      .sth_emul(sth_emul),
      .in_valid(in_pass && in_live && in_elem),
      .in_ready(elem_in_ready),
      .in_line(sp_line),
      .in_ni(sp_ni),
      .in_seg(sp_seg),
      .in_field(sp_field),
      .in_ofs(sp_ofs),
      .in_map(sp_map),
      .in_count(sp_count),
      .in_eew(sp_eew),
      .in_emap(sp_emap),
      .in_vaddr(sp_vaddr),
      .aw_valid(elem_aw_valid),
      .aw_addr(elem_aw_addr),
      .aw_len(elem_aw_len),
      .aw_single(elem_aw_single),
      .aw_size(elem_aw_size),
      .aw_vstart(elem_aw_vstart),
      .aw_tval(elem_aw_tval),
      .aw_page(elem_aw_page),
      .aw_first(elem_aw_first),
      .aw_last(elem_aw_last),
      .aw_take(aw_take && op_elem_reg),
      .w_valid(elem_w_valid),
      .w_data(elem_w_data),
      .w_strb(elem_w_strb),
      .w_load(w_load && op_elem_reg),
      .b_take(b_take && op_elem_reg),
      .row_valid(elem_row_valid),
      .row_ready(row_ready),
      .row_index(elem_row_index),
      .row_pop(elem_row_pop),
      .row_filled(row_filled[0] && op_elem_reg),
      .row_data(row_window[8*ROW_BYTES-1:0]),
      .idle(elem_idle),
      .drained(elem_drained)
  );

  dvl_stb_rows #(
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
  ) u_rows (
      .clk(clk),
      .rst(rst),
      .purge(purge),
      .vs3(sth_vs3),
      .rotate(rotate),
      .push_valid(row_valid),
      .push_ready(row_ready),
      .push_row(row_index),
      .push_real(row_real),
      .pop_count(row_pop),
      .head_filled(row_filled),
      .window(row_window),
      .m_lrdd_valid(m_lrdd_valid),
      .m_lrdd_ready(m_lrdd_ready),
      .m_lrdd_preg(m_lrdd_preg),
      .m_lrdd_row(m_lrdd_row),
      .m_lrdd_rvalid(m_lrdd_rvalid),
      .m_lrdd_rdata(m_lrdd_rdata),
      .idle(rows_idle)
  );

  // control state
  always @(posedge clk) begin
    if (rst) begin
      op_valid_reg <= 1'b0;
      op_end_reg <= 1'b0;
      op_fault_reg <= 1'b0;
      txn_valid_reg <= 1'b0;
      cpl_valid_reg <= 1'b0;
      stop_valid_reg <= 1'b0;
      gen_stop_valid_reg <= 1'b0;
      op_elem_reg <= 1'b0;
    end else begin
      if (sp_take && in_live) op_elem_reg <= in_elem;

      if (purge) begin
        op_valid_reg <= 1'b0;
        op_end_reg   <= 1'b0;
        op_fault_reg <= 1'b0;
      end else if (sp_take) begin
        op_valid_reg <= 1'b1;
        if (!in_live || sp_last) op_end_reg <= 1'b1;
        if (sp_fill == `DVL_FILL_FAULT) op_fault_reg <= 1'b1;
      end

      if (aw_take) txn_valid_reg <= 1'b1;
      else if (b_take) txn_valid_reg <= 1'b0;

      if (cpl_set) cpl_valid_reg <= !(cpl_now && cpl_handshake);
      else if (cpl_take) cpl_valid_reg <= 1'b0;

      if (cpl_set) stop_valid_reg <= 1'b1;
      else if (!cpl_valid_reg && (!sth_valid || sth_age != stop_age_reg)) stop_valid_reg <= 1'b0;

      gen_stop_valid_reg <= gen_stop;
    end
  end

  // payload registers
  always @(posedge clk) begin
    if (sp_take) op_age_reg <= sp_age;
    if (gen_stop) gen_stop_age_reg <= b_fail ? op_age_reg : sp_age;
    if (sp_take && sp_fill == `DVL_FILL_FAULT) begin
      fault_cause_reg  <= sp_cause;
      fault_vstart_reg <= sp_seg + {{VL_W - CNT_W{1'b0}}, fault_steps};
      fault_tval_reg   <= {sp_vaddr[63:6], fault_ofs};
    end

    if (aw_take) begin
      txn_vstart_reg <= op_elem_reg ? elem_aw_vstart : burst_aw_vstart;
      txn_tval_reg   <= aw_tval;
      txn_page_reg   <= op_elem_reg ? elem_aw_page : burst_aw_page;
      txn_first_reg  <= op_elem_reg ? elem_aw_first : burst_aw_first;
      txn_last_reg   <= op_elem_reg ? elem_aw_last : burst_aw_last;
    end

    if (cpl_set) begin
      cpl_age_reg <= op_age_reg;
      cpl_status_reg <= cpl_status;
      cpl_cause_reg <= cpl_cause;
      cpl_vstart_reg <= cpl_vstart;
      cpl_tval_reg <= cpl_tval;
      stop_age_reg <= op_age_reg;
    end
  end

  assign idle = !op_valid_reg && !txn_valid_reg && !cpl_valid_reg && burst_idle
      && elem_idle && rows_idle;

  // the mode, sq index and element width of the oldest store are carried by its lines
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, sth_sq, sth_mode, sth_eew};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
