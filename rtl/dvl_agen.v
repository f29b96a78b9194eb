`include "dvl_defs.vh"

module dvl_agen #(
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

    ld_start,
    agen_ld_ready,
    ld_op_age,
    ld_op_mode,
    ld_op_nf,
    ld_op_eew,
    ld_op_ieew,
    ld_op_emul,
    ld_op_iemul,
    ld_op_vm,
    ld_op_evl,
    ld_op_vstart,
    ld_op_base,
    ld_op_stride,
    ld_op_vs2,
    ld_op_v0,

    st_op_valid,
    st_op_ready,
    st_op_pass2,
    st_op_sq,
    st_op_limit,
    st_op_age,
    st_op_mode,
    st_op_nf,
    st_op_eew,
    st_op_ieew,
    st_op_emul,
    st_op_iemul,
    st_op_vm,
    st_op_evl,
    st_op_vstart,
    st_op_base,
    st_op_stride,
    st_op_vs2,
    st_op_v0,

    slot_alloc_valid,
    slot_alloc_ready,
    slot_tail,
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

    ldreq_valid,
    ldreq_ready,
    ldreq_age,
    ldreq_kind,
    ldreq_dead,
    ldreq_vaddr,
    ldreq_vend_ofs,
    ldreq_slot,
    ld_fault_valid,
    ld_fault_age,
    cancel_valid,
    cancel_age,

    streq_valid,
    streq_ready,
    streq_age,
    streq_sq,
    streq_pass2,
    streq_kind,
    streq_last,
    streq_vaddr,
    streq_vend,
    streq_elem,
    streq_ofs,
    streq_map,
    streq_count,
    streq_eew,
    streq_emap,
    streq_seg,
    streq_field,
    st_stop_valid,
    st_stop_age,
    st_read_valid,
    st_read_age,

    m_lrda_valid,
    m_lrda_ready,
    m_lrda_preg,
    m_lrda_row,
    m_lrda_rvalid,
    m_lrda_rdata,

    idle
);

  `include "dvl_params.vh"

  input clk;
  input rst;

  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;

  // load op
  input ld_start;
  output agen_ld_ready;
  input [AGE_W-1:0] ld_op_age;
  input [`DVL_MODE_W-1:0] ld_op_mode;
  input [2:0] ld_op_nf;
  input [1:0] ld_op_eew;
  input [1:0] ld_op_ieew;
  input [1:0] ld_op_emul;
  input [1:0] ld_op_iemul;
  input ld_op_vm;
  input [VL_W-1:0] ld_op_evl;
  input [VL_W-1:0] ld_op_vstart;
  input [63:0] ld_op_base;
  input [63:0] ld_op_stride;
  input [PREG_W-1:0] ld_op_vs2;
  input [PREG_W-1:0] ld_op_v0;

  // store op
  input st_op_valid;
  output st_op_ready;
  input st_op_pass2;
  input [SQ_W-1:0] st_op_sq;
  input [VL_W-1:0] st_op_limit;
  input [AGE_W-1:0] st_op_age;
  input [`DVL_MODE_W-1:0] st_op_mode;
  input [2:0] st_op_nf;
  input [1:0] st_op_eew;
  input [1:0] st_op_ieew;
  input [1:0] st_op_emul;
  input [1:0] st_op_iemul;
  input st_op_vm;
  input [VL_W-1:0] st_op_evl;
  input [VL_W-1:0] st_op_vstart;
  input [63:0] st_op_base;
  input [63:0] st_op_stride;
  input [PREG_W-1:0] st_op_vs2;
  input [PREG_W-1:0] st_op_v0;

  // replay slot reservation
  output slot_alloc_valid;
  input slot_alloc_ready;
  input [SLOT_W-1:0] slot_tail;
  output slot_pl_last;
  output [`DVL_REQ_W-1:0] slot_pl_kind;
  output [VL_W-1:0] slot_pl_elem;
  output [5:0] slot_pl_ofs;
  output [MAP_W-1:0] slot_pl_map;
  output [BEATS-1:0] slot_pl_beats;
  output [COUNT_W-1:0] slot_pl_count;
  output [63:6] slot_pl_vline;
  output [1:0] slot_pl_eew;
  output slot_pl_emap;
  output [VL_W-1:0] slot_pl_seg;
  output [2:0] slot_pl_field;

  // load requests
  output ldreq_valid;
  input ldreq_ready;
  output [AGE_W-1:0] ldreq_age;
  output [`DVL_REQ_W-1:0] ldreq_kind;
  output ldreq_dead;
  output [63:0] ldreq_vaddr;
  output [5:0] ldreq_vend_ofs;
  output [SLOT_W-1:0] ldreq_slot;
  input ld_fault_valid;
  input [AGE_W-1:0] ld_fault_age;
  input cancel_valid;
  input [AGE_W-1:0] cancel_age;

  // store requests
  output streq_valid;
  input streq_ready;
  output [AGE_W-1:0] streq_age;
  output [SQ_W-1:0] streq_sq;
  output streq_pass2;
  output [`DVL_REQ_W-1:0] streq_kind;
  output streq_last;
  output [63:0] streq_vaddr;
  output [63:0] streq_vend;
  output [VL_W-1:0] streq_elem;
  output [5:0] streq_ofs;
  output [MAP_W-1:0] streq_map;
  output [COUNT_W-1:0] streq_count;
  output [1:0] streq_eew;
  output streq_emap;
  output [VL_W-1:0] streq_seg;
  output [2:0] streq_field;

  // early end of a store, and its row read still held at port a
  input st_stop_valid;
  input [AGE_W-1:0] st_stop_age;
  output st_read_valid;
  output [AGE_W-1:0] st_read_age;

  // lane port a
  output m_lrda_valid;
  input m_lrda_ready;
  output [PREG_W-1:0] m_lrda_preg;
  output [ROW_W-1:0] m_lrda_row;
  input m_lrda_rvalid;
  input [64 * NLANES - 1:0] m_lrda_rdata;

  output idle;

  // the line walker buffers the whole of v0 when it spans at most two rows, because an op never needs more
  localparam MROWS = (ROWS > 2) ? 4 : 2;
  localparam MCNT_W = 3;
  localparam MASK_ROWS = 2;
  localparam INDEX_ROWS = 4;
  localparam DIR_ROWS = (MASK_ROWS + INDEX_ROWS > MROWS) ? MASK_ROWS + INDEX_ROWS : MROWS;
  localparam ORDER_W = $clog2(2 * DIR_ROWS);
  localparam ORDER_DEPTH = 1 << ORDER_W;
  localparam ST_TAG_W = SQ_W + 1;
  localparam ENTRY_W = 7;
  localparam BEAT_LOG = $clog2(BEAT_BYTES);

  // contiguous ops go to the line walker, the rest to the element generator, one kind in flight at a time
  wire ld_contig = (ld_op_mode == `DVL_MODE_UNIT || ld_op_mode ==
  `DVL_MODE_WHOLE
  || ld_op_mode == `DVL_MODE_MASK || ld_op_mode == `DVL_MODE_FF) && (ld_op_vm || ld_op_nf == 3'd0);
  wire st_contig = (st_op_mode == `DVL_MODE_UNIT || st_op_mode ==
  `DVL_MODE_WHOLE
  || st_op_mode == `DVL_MODE_MASK) && (st_op_vm || st_op_nf == 3'd0);

  // load generator
  wire ld_mrd_valid;
  wire ld_mrd_ready;
  wire [PREG_W-1:0] ld_mrd_preg;
  wire [ROW_W-1:0] ld_mrd_row;
  wire [AGE_W-1:0] ld_mrd_age;
  wire ld_mrsp_valid;
  wire [MCNT_W-1:0] ld_mask_held;
  wire ld_line_op_ready;
  wire ld_req_valid;
  wire ld_req_ready;
  wire [AGE_W-1:0] ld_req_age;
  wire ld_req_tag;
  wire [`DVL_REQ_W-1:0] ld_req_kind;
  wire ld_req_last;
  wire ld_req_dead;
  wire [63:0] ld_req_vaddr;
  wire [5:0] ld_req_vend_ofs;
  wire [VL_W-1:0] ld_req_elem;
  wire [VL_W-1:0] ld_req_seg;
  wire [2:0] ld_req_field;
  wire [5:0] ld_req_ofs;
  wire [MAP_W-1:0] ld_req_map;
  wire [COUNT_W-1:0] ld_req_count;
  wire ld_req_page_enter;
  wire [1:0] ld_req_eew;
  wire ld_busy;
  wire ld_line_valid;
  wire [AGE_W-1:0] ld_line_age;
  wire [`DVL_REQ_W-1:0] ld_line_kind;
  wire ld_line_last;
  wire ld_line_dead;
  wire [63:0] ld_line_vaddr;
  wire [5:0] ld_line_vend_ofs;
  wire [VL_W-1:0] ld_line_elem;
  wire [VL_W-1:0] ld_line_seg;
  wire [2:0] ld_line_field;
  wire [5:0] ld_line_ofs;
  wire [MAP_W-1:0] ld_line_map;
  wire [COUNT_W-1:0] ld_line_count;
  wire [1:0] ld_line_eew;

  dvl_agen_gen #(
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
      .SIG_W(SIG_W),
      .STORE(0),
      .TAG_W(1),
      .MROWS(MROWS),
      .MCNT_W(MCNT_W)
  ) u_ld (
      .clk(clk),
      .rst(rst),
      .flush_valid(s_flush_valid),
      .flush_age(s_flush_age),
      .stop_valid(ld_fault_valid),
      .stop_age(ld_fault_age),
      .stop2_valid(cancel_valid),
      .stop2_age(cancel_age),
      .op_valid(ld_start && ld_contig),
      .op_ready(ld_line_op_ready),
      .op_age(ld_op_age),
      .op_tag(1'b0),
      .op_mode(ld_op_mode),
      .op_nf(ld_op_nf),
      .op_eew(ld_op_eew),
      .op_vm(ld_op_vm),
      .op_evl(ld_op_evl),
      .op_vstart(ld_op_vstart),
      .op_base(ld_op_base),
      .op_v0(ld_op_v0),
      .mrd_valid(ld_mrd_valid),
      .mrd_ready(ld_mrd_ready),
      .mrd_preg(ld_mrd_preg),
      .mrd_row(ld_mrd_row),
      .mrd_age(ld_mrd_age),
      .mrsp_valid(ld_mrsp_valid),
      .mrsp_data(m_lrda_rdata),
      .mask_held(ld_mask_held),
      .req_valid(ld_line_valid),
      .req_ready(ld_req_ready),
      .req_age(ld_line_age),
      .req_tag(ld_req_tag),
      .req_kind(ld_line_kind),
      .req_last(ld_line_last),
      .req_dead(ld_line_dead),
      .req_vaddr(ld_line_vaddr),
      .req_vend_ofs(ld_line_vend_ofs),
      .req_elem(ld_line_elem),
      .req_seg(ld_line_seg),
      .req_field(ld_line_field),
      .req_ofs(ld_line_ofs),
      .req_map(ld_line_map),
      .req_count(ld_line_count),
      .req_eew(ld_line_eew),
      .req_page_enter(ld_req_page_enter),
      .busy(ld_busy)
  );

  // load element generator
  wire                  ld_elem_op_ready;
  wire                  ld_elem_rd_valid;
  wire                  ld_elem_rd_ready;
  wire [    PREG_W-1:0] ld_elem_rd_preg;
  wire [     ROW_W-1:0] ld_elem_rd_row;
  wire [     AGE_W-1:0] ld_elem_rd_age;
  wire                  ld_elem_rsp_valid;
  wire                  ld_elem_valid;
  wire [     AGE_W-1:0] ld_elem_age;
  wire                  ld_elem_tag;
  wire [`DVL_REQ_W-1:0] ld_elem_kind;
  wire                  ld_elem_last;
  wire                  ld_elem_dead;
  wire [          63:0] ld_elem_vaddr;
  wire [           5:0] ld_elem_vend_ofs;
  wire [      VL_W-1:0] ld_elem_elem;
  wire [      VL_W-1:0] ld_elem_seg;
  wire [           2:0] ld_elem_field;
  wire [           5:0] ld_elem_ofs;
  wire [     MAP_W-1:0] ld_elem_map;
  wire [   COUNT_W-1:0] ld_elem_count;
  wire [           1:0] ld_elem_eew;
  wire                  ld_elem_busy;

  dvl_agen_elem #(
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
      .SIG_W(SIG_W),
      .STORE(0),
      .TAG_W(1),
      .MASK_ROWS(MASK_ROWS),
      .INDEX_ROWS(INDEX_ROWS)
  ) u_ld_elem (
      .clk(clk),
      .rst(rst),
      .flush_valid(s_flush_valid),
      .flush_age(s_flush_age),
      .stop_valid(ld_fault_valid),
      .stop_age(ld_fault_age),
      .stop2_valid(cancel_valid),
      .stop2_age(cancel_age),
      .op_valid(ld_start && !ld_contig),
      .op_ready(ld_elem_op_ready),
      .op_age(ld_op_age),
      .op_tag(1'b0),
      .op_mode(ld_op_mode),
      .op_nf(ld_op_nf),
      .op_eew(ld_op_eew),
      .op_ieew(ld_op_ieew),
      .op_vm(ld_op_vm),
      .op_evl(ld_op_evl),
      .op_vstart(ld_op_vstart),
      .op_base(ld_op_base),
      .op_stride(ld_op_stride),
      .op_vs2(ld_op_vs2),
      .op_v0(ld_op_v0),
      .rd_valid(ld_elem_rd_valid),
      .rd_ready(ld_elem_rd_ready),
      .rd_preg(ld_elem_rd_preg),
      .rd_row(ld_elem_rd_row),
      .rd_age(ld_elem_rd_age),
      .rsp_valid(ld_elem_rsp_valid),
      .rsp_data(m_lrda_rdata),
      .req_valid(ld_elem_valid),
      .req_ready(ld_req_ready),
      .req_age(ld_elem_age),
      .req_tag(ld_elem_tag),
      .req_kind(ld_elem_kind),
      .req_last(ld_elem_last),
      .req_dead(ld_elem_dead),
      .req_vaddr(ld_elem_vaddr),
      .req_vend_ofs(ld_elem_vend_ofs),
      .req_elem(ld_elem_elem),
      .req_seg(ld_elem_seg),
      .req_field(ld_elem_field),
      .req_ofs(ld_elem_ofs),
      .req_map(ld_elem_map),
      .req_count(ld_elem_count),
      .req_eew(ld_elem_eew),
      .busy(ld_elem_busy)
  );

  assign agen_ld_ready = ld_contig ? ld_line_op_ready && !ld_elem_busy : ld_elem_op_ready && !ld_busy;

  // load requests of whichever generator holds the op
  assign ld_req_valid = ld_line_valid || ld_elem_valid;
  assign ld_req_age = ld_elem_valid ? ld_elem_age : ld_line_age;
  assign ld_req_kind = ld_elem_valid ? ld_elem_kind : ld_line_kind;
  assign ld_req_last = ld_elem_valid ? ld_elem_last : ld_line_last;
  assign ld_req_dead = ld_elem_valid ? ld_elem_dead : ld_line_dead;
  assign ld_req_vaddr = ld_elem_valid ? ld_elem_vaddr : ld_line_vaddr;
  assign ld_req_vend_ofs = ld_elem_valid ? ld_elem_vend_ofs : ld_line_vend_ofs;
  assign ld_req_elem = ld_elem_valid ? ld_elem_elem : ld_line_elem;
  assign ld_req_seg = ld_elem_valid ? ld_elem_seg : ld_line_seg;
  assign ld_req_field = ld_elem_valid ? ld_elem_field : ld_line_field;
  assign ld_req_ofs = ld_elem_valid ? ld_elem_ofs : ld_line_ofs;
  assign ld_req_map = ld_elem_valid ? ld_elem_map : ld_line_map;
  assign ld_req_count = ld_elem_valid ? ld_elem_count : ld_line_count;
  assign ld_req_eew = ld_elem_valid ? ld_elem_eew : ld_line_eew;

  // translation prefetch ahead of the first line in a page, skipped when that page was the last prefetched
  reg pf_sent_reg;
  reg pf_last_valid_reg;
  reg [51:0] pf_last_page_reg;
  wire [51:0] pf_page = ld_req_vaddr[63:12] + 52'd1;

  // the page that triggered the last prefetch is compared, so the add stays off the ready path
  wire pf_want = ld_line_valid && ld_req_page_enter && !pf_sent_reg
      && !(pf_last_valid_reg && pf_last_page_reg == ld_req_vaddr[63:12]);
  wire pf_take = pf_want && ldreq_ready;
  assign ld_req_ready = !pf_want && ldreq_ready && slot_alloc_ready;

  always @(posedge clk) begin
    if (rst) begin
      pf_sent_reg <= 1'b0;
      pf_last_valid_reg <= 1'b0;
    end else begin
      if (pf_take) begin
        pf_sent_reg <= 1'b1;
        pf_last_valid_reg <= 1'b1;
      end
      if (ld_req_valid && ld_req_ready) pf_sent_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pf_take) pf_last_page_reg <= ld_req_vaddr[63:12];
  end

  assign ldreq_valid = ld_req_valid && (pf_want || slot_alloc_ready);
  assign ldreq_age = ld_req_age;
  assign ldreq_kind = pf_want ? `DVL_REQ_PREFETCH : ld_req_kind;
  assign ldreq_dead = ld_req_dead;
  assign ldreq_vaddr = pf_want ? {pf_page, 12'd0} : ld_req_vaddr;
  assign ldreq_vend_ofs = pf_want ? 6'd0 : ld_req_vend_ofs;
  assign ldreq_slot = slot_tail;

  assign slot_alloc_valid = ld_req_valid && ld_req_ready;
  assign slot_pl_last = ld_req_last;
  assign slot_pl_kind = ld_req_kind;
  assign slot_pl_elem = ld_req_elem;
  assign slot_pl_seg = ld_req_seg;
  assign slot_pl_field = ld_req_field;
  assign slot_pl_ofs = ld_req_ofs;
  assign slot_pl_map = ld_req_map;
  assign slot_pl_eew = ld_req_eew;
  assign slot_pl_emap = ld_elem_valid;

  // beats with an active byte or element, where an empty map still gives beat 0 so the head closes the slot
  reg [BEATS-1:0] byte_beats;
  reg [BEATS-1:0] elem_beats;
  reg [BEATS-1:0] map_beats;
  reg [ENTRY_W-1:0] map_entry;
  reg [6:0] entry_beat;
  integer beat_index;
  integer entry;

  always @* begin
    for (beat_index = 0; beat_index < BEATS; beat_index = beat_index + 1) begin
      byte_beats[beat_index] = |ld_req_map[beat_index*BEAT_BYTES+:BEAT_BYTES];
    end
    elem_beats = {BEATS{1'b0}};
    map_entry  = {ENTRY_W{1'b0}};
    entry_beat = 7'd0;
    for (entry = 0; entry < RUN_MAX; entry = entry + 1) begin
      map_entry  = ld_req_map[entry*ENTRY_W+:ENTRY_W];
      entry_beat = {1'b0, map_entry[5:0]} >> BEAT_LOG;
      if (map_entry[6]) elem_beats[entry_beat[BEAT_W-1:0]] = 1'b1;
    end
    map_beats = ld_elem_valid ? elem_beats : byte_beats;
    if (map_beats == {BEATS{1'b0}}) begin
      map_beats[0] = 1'b1;
    end
  end

  assign slot_pl_beats = map_beats;
  assign slot_pl_count = ld_req_count;
  assign slot_pl_vline = ld_req_vaddr[63:6];

  // store generator, pass 2 ending below the first pass-1 fault or cut short by a stop
  wire st_mrd_valid;
  wire st_mrd_ready;
  wire [PREG_W-1:0] st_mrd_preg;
  wire [ROW_W-1:0] st_mrd_row;
  wire [AGE_W-1:0] st_mrd_age;
  wire st_mrsp_valid;
  wire [MCNT_W-1:0] st_mask_held;
  wire [ST_TAG_W-1:0] st_req_tag;
  wire st_req_page_enter;
  wire st_req_dead;
  wire st_busy;
  wire st_elem_busy;
  wire st_line_op_ready;
  wire st_line_valid;
  wire [AGE_W-1:0] st_line_age;
  wire [ST_TAG_W-1:0] st_line_tag;
  wire [`DVL_REQ_W-1:0] st_line_kind;
  wire st_line_last;
  wire [63:0] st_line_vaddr;
  wire [5:0] st_line_vend_ofs;
  wire [VL_W-1:0] st_line_elem;
  wire [VL_W-1:0] st_line_seg;
  wire [2:0] st_line_field;
  wire [5:0] st_line_ofs;
  wire [MAP_W-1:0] st_line_map;
  wire [COUNT_W-1:0] st_line_count;
  wire [1:0] st_line_eew;
  wire [VL_W-1:0] st_op_end = (st_op_pass2 && st_op_limit < st_op_evl) ? st_op_limit : st_op_evl;

  dvl_agen_gen #(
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
      .SIG_W(SIG_W),
      .STORE(1),
      .TAG_W(ST_TAG_W),
      .MROWS(MROWS),
      .MCNT_W(MCNT_W)
  ) u_st (
      .clk(clk),
      .rst(rst),
      .flush_valid(s_flush_valid),
      .flush_age(s_flush_age),
      .stop_valid(st_stop_valid),
      .stop_age(st_stop_age),
      .stop2_valid(1'b0),
      .stop2_age({AGE_W{1'b0}}),
      .op_valid(st_op_valid && st_contig && !st_elem_busy),
      .op_ready(st_line_op_ready),
      .op_age(st_op_age),
      .op_tag({st_op_pass2, st_op_sq}),
      .op_mode(st_op_mode),
      .op_nf(st_op_nf),
      .op_eew(st_op_eew),
      .op_vm(st_op_vm),
      .op_evl(st_op_end),
      .op_vstart(st_op_vstart),
      .op_base(st_op_base),
      .op_v0(st_op_v0),
      .mrd_valid(st_mrd_valid),
      .mrd_ready(st_mrd_ready),
      .mrd_preg(st_mrd_preg),
      .mrd_row(st_mrd_row),
      .mrd_age(st_mrd_age),
      .mrsp_valid(st_mrsp_valid),
      .mrsp_data(m_lrda_rdata),
      .mask_held(st_mask_held),
      .req_valid(st_line_valid),
      .req_ready(streq_ready),
      .req_age(st_line_age),
      .req_tag(st_line_tag),
      .req_kind(st_line_kind),
      .req_last(st_line_last),
      .req_dead(st_req_dead),
      .req_vaddr(st_line_vaddr),
      .req_vend_ofs(st_line_vend_ofs),
      .req_elem(st_line_elem),
      .req_seg(st_line_seg),
      .req_field(st_line_field),
      .req_ofs(st_line_ofs),
      .req_map(st_line_map),
      .req_count(st_line_count),
      .req_eew(st_line_eew),
      .req_page_enter(st_req_page_enter),
      .busy(st_busy)
  );

  // store element generator
  wire st_elem_op_ready;
  wire st_elem_rd_valid;
  wire st_elem_rd_ready;
  wire [PREG_W-1:0] st_elem_rd_preg;
  wire [ROW_W-1:0] st_elem_rd_row;
  wire [AGE_W-1:0] st_elem_rd_age;
  wire st_elem_rsp_valid;
  wire st_elem_valid;
  wire [AGE_W-1:0] st_elem_age;
  wire [ST_TAG_W-1:0] st_elem_tag;
  wire [`DVL_REQ_W-1:0] st_elem_kind;
  wire st_elem_last;
  wire st_elem_dead;
  wire [63:0] st_elem_vaddr;
  wire [5:0] st_elem_vend_ofs;
  wire [VL_W-1:0] st_elem_elem;
  wire [VL_W-1:0] st_elem_seg;
  wire [2:0] st_elem_field;
  wire [5:0] st_elem_ofs;
  wire [MAP_W-1:0] st_elem_map;
  wire [COUNT_W-1:0] st_elem_count;
  wire [1:0] st_elem_eew;

  dvl_agen_elem #(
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
      .SIG_W(SIG_W),
      .STORE(1),
      .TAG_W(ST_TAG_W),
      .MASK_ROWS(MASK_ROWS),
      .INDEX_ROWS(INDEX_ROWS)
  ) u_st_elem (
      .clk(clk),
      .rst(rst),
      .flush_valid(s_flush_valid),
      .flush_age(s_flush_age),
      .stop_valid(st_stop_valid),
      .stop_age(st_stop_age),
      .stop2_valid(1'b0),
      .stop2_age({AGE_W{1'b0}}),
      .op_valid(st_op_valid && !st_contig && !st_busy),
      .op_ready(st_elem_op_ready),
      .op_age(st_op_age),
      .op_tag({st_op_pass2, st_op_sq}),
      .op_mode(st_op_mode),
      .op_nf(st_op_nf),
      .op_eew(st_op_eew),
      .op_ieew(st_op_ieew),
      .op_vm(st_op_vm),
      .op_evl(st_op_end),
      .op_vstart(st_op_vstart),
      .op_base(st_op_base),
      .op_stride(st_op_stride),
      .op_vs2(st_op_vs2),
      .op_v0(st_op_v0),
      .rd_valid(st_elem_rd_valid),
      .rd_ready(st_elem_rd_ready),
      .rd_preg(st_elem_rd_preg),
      .rd_row(st_elem_rd_row),
      .rd_age(st_elem_rd_age),
      .rsp_valid(st_elem_rsp_valid),
      .rsp_data(m_lrda_rdata),
      .req_valid(st_elem_valid),
      .req_ready(streq_ready),
      .req_age(st_elem_age),
      .req_tag(st_elem_tag),
      .req_kind(st_elem_kind),
      .req_last(st_elem_last),
      .req_dead(st_elem_dead),
      .req_vaddr(st_elem_vaddr),
      .req_vend_ofs(st_elem_vend_ofs),
      .req_elem(st_elem_elem),
      .req_seg(st_elem_seg),
      .req_field(st_elem_field),
      .req_ofs(st_elem_ofs),
      .req_map(st_elem_map),
      .req_count(st_elem_count),
      .req_eew(st_elem_eew),
      .busy(st_elem_busy)
  );

  assign st_op_ready = st_contig ? st_line_op_ready && !st_elem_busy : st_elem_op_ready && !st_busy;

  // store requests of whichever generator holds the op
  assign streq_valid = st_line_valid || st_elem_valid;
  assign streq_age = st_elem_valid ? st_elem_age : st_line_age;
  assign st_req_tag = st_elem_valid ? st_elem_tag : st_line_tag;
  assign streq_kind = st_elem_valid ? st_elem_kind : st_line_kind;
  assign streq_last = st_elem_valid ? st_elem_last : st_line_last;
  assign streq_vaddr = st_elem_valid ? st_elem_vaddr : st_line_vaddr;
  // a store request ends in the line it starts in
  assign streq_vend = {streq_vaddr[63:6], st_elem_valid ? st_elem_vend_ofs : st_line_vend_ofs};
  assign streq_elem = st_elem_valid ? st_elem_elem : st_line_elem;
  assign streq_seg = st_elem_valid ? st_elem_seg : st_line_seg;
  assign streq_field = st_elem_valid ? st_elem_field : st_line_field;
  assign streq_ofs = st_elem_valid ? st_elem_ofs : st_line_ofs;
  assign streq_map = st_elem_valid ? st_elem_map : st_line_map;
  assign streq_count = st_elem_valid ? st_elem_count : st_line_count;
  assign streq_eew = st_elem_valid ? st_elem_eew : st_line_eew;
  assign streq_emap = st_elem_valid;

  assign streq_sq = st_req_tag[SQ_W-1:0];
  assign streq_pass2 = st_req_tag[SQ_W];

  // lane port a, held grant while a request waits
  reg grant_hold_reg;
  reg grant_store_reg;
  reg turn_store_reg;
  wire ld_rd_valid = ld_mrd_valid || ld_elem_rd_valid;
  wire st_rd_valid = st_mrd_valid || st_elem_rd_valid;
  wire grant_store = grant_hold_reg ? grant_store_reg : st_rd_valid && (turn_store_reg || !ld_rd_valid);
  wire grant_elem = grant_store ? st_elem_rd_valid : ld_elem_rd_valid;
  wire port_take = m_lrda_valid && m_lrda_ready;

  assign m_lrda_valid = ld_rd_valid || st_rd_valid;
  assign m_lrda_preg = grant_store ? (st_elem_rd_valid ? st_elem_rd_preg : st_mrd_preg)
      : (ld_elem_rd_valid ? ld_elem_rd_preg : ld_mrd_preg);
  assign m_lrda_row = grant_store ? (st_elem_rd_valid ? st_elem_rd_row : st_mrd_row)
      : (ld_elem_rd_valid ? ld_elem_rd_row : ld_mrd_row);
  assign ld_mrd_ready = m_lrda_ready && !grant_store;
  assign st_mrd_ready = m_lrda_ready && grant_store;
  assign ld_elem_rd_ready = m_lrda_ready && !grant_store;
  assign st_elem_rd_ready = m_lrda_ready && grant_store;

  // only one store generator holds an op at a time
  assign st_read_valid = st_rd_valid;
  assign st_read_age = st_elem_rd_valid ? st_elem_rd_age : st_mrd_age;

  always @(posedge clk) begin
    if (rst) begin
      grant_hold_reg  <= 1'b0;
      grant_store_reg <= 1'b0;
      turn_store_reg  <= 1'b0;
    end else begin
      grant_hold_reg  <= m_lrda_valid && !m_lrda_ready;
      grant_store_reg <= grant_store;
      if (port_take) turn_store_reg <= !grant_store;
    end
  end

  // response owner in request order: generator side and line or element generator
  reg [ORDER_DEPTH-1:0] order_store_reg;
  reg [ORDER_DEPTH-1:0] order_elem_reg;
  reg [ORDER_W-1:0] order_head_reg;
  reg [ORDER_W-1:0] order_tail_reg;
  reg [ORDER_W:0] order_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      order_head_reg  <= {ORDER_W{1'b0}};
      order_tail_reg  <= {ORDER_W{1'b0}};
      order_count_reg <= {ORDER_W + 1{1'b0}};
    end else begin
      if (port_take) order_tail_reg <= order_tail_reg + 1'b1;
      if (m_lrda_rvalid) order_head_reg <= order_head_reg + 1'b1;
      order_count_reg <= order_count_reg + {{ORDER_W{1'b0}}, port_take} - {{ORDER_W{1'b0}}, m_lrda_rvalid};
    end
  end

  always @(posedge clk) begin
    if (port_take) begin
      order_store_reg[order_tail_reg] <= grant_store;
      order_elem_reg[order_tail_reg]  <= grant_elem;
    end
  end

  wire rsp_store = order_store_reg[order_head_reg];
  wire rsp_elem = order_elem_reg[order_head_reg];
  assign st_mrsp_valid = m_lrda_rvalid && rsp_store && !rsp_elem;
  assign ld_mrsp_valid = m_lrda_rvalid && !rsp_store && !rsp_elem;
  assign st_elem_rsp_valid = m_lrda_rvalid && rsp_store && rsp_elem;
  assign ld_elem_rsp_valid = m_lrda_rvalid && !rsp_store && rsp_elem;

  assign idle = !ld_busy && !st_busy && !ld_elem_busy && !st_elem_busy && order_count_reg == {ORDER_W + 1{1'b0}};

  wire unused_inputs = &{1'b0, ld_op_emul, ld_op_iemul, ld_req_tag, ld_elem_tag,
                         st_op_emul, st_op_iemul, st_req_page_enter, st_elem_dead,
                         ld_mask_held, st_mask_held, st_req_dead, entry_beat,
                         ld_mrd_age, ld_elem_rd_age};

endmodule
