`include "dvl_defs.vh"

module dvl_opq #(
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

    s_uop_valid,
    s_uop_ready,
    s_uop_age,
    s_uop_store,
    s_uop_mop,
    s_uop_umop,
    s_uop_nf,
    s_uop_width,
    s_uop_vm,
    s_uop_vsew,
    s_uop_vlmul,
    s_uop_vta,
    s_uop_vma,
    s_uop_vl,
    s_uop_vstart,
    s_uop_rs1,
    s_uop_rs2,
    s_uop_vd,
    s_uop_vs2,
    s_uop_v0,

    s_commit_valid,
    s_commit_age,
    s_flush_valid,
    s_flush_age,

    m_cpl_valid,
    m_cpl_ready,
    m_cpl_age,
    m_cpl_store,
    m_cpl_status,
    m_cpl_cause,
    m_cpl_vstart,
    m_cpl_tval,
    m_cpl_vl,

    agen_ld_ready,
    wbq_ready,
    ld_start,
    ld_op_age,
    ld_op_mode,
    ld_op_nf,
    ld_op_eew,
    ld_op_ieew,
    ld_op_emul,
    ld_op_iemul,
    ld_op_vm,
    ld_op_vta,
    ld_op_vma,
    ld_op_evl,
    ld_op_vstart,
    ld_op_base,
    ld_op_stride,
    ld_op_vd,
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

    p1_valid,
    p1_sq,
    p1_last,
    p1_fault,
    p1_cause,
    p1_elem,
    p1_seg,
    p1_tval,
    p1_va_lo,
    p1_va_hi,
    p1_sig_idx,
    p1_pa_line,

    sq_sig_valid,
    sq_sig_age,
    sq_sig,
    sq_page_valid,
    sq_page,
    sq_page_lo,
    sq_page_hi,
    sq_many,

    ld_cpl_valid,
    ld_cpl_ready,
    ld_cpl_age,
    ld_cpl_status,
    ld_cpl_cause,
    ld_cpl_vstart,
    ld_cpl_tval,
    ld_cpl_vl,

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

  // micro-ops
  input s_uop_valid;
  output s_uop_ready;
  input [AGE_W-1:0] s_uop_age;
  input s_uop_store;
  input [1:0] s_uop_mop;
  input [4:0] s_uop_umop;
  input [2:0] s_uop_nf;
  input [2:0] s_uop_width;
  input s_uop_vm;
  input [2:0] s_uop_vsew;
  input [2:0] s_uop_vlmul;
  input s_uop_vta;
  input s_uop_vma;
  input [VL_W-1:0] s_uop_vl;
  input [VL_W-1:0] s_uop_vstart;
  input [63:0] s_uop_rs1;
  input [63:0] s_uop_rs2;
  input [PREG_W-1:0] s_uop_vd;
  input [PREG_W-1:0] s_uop_vs2;
  input [PREG_W-1:0] s_uop_v0;

  // commit and flush
  input s_commit_valid;
  input [AGE_W-1:0] s_commit_age;
  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;

  // completion
  output m_cpl_valid;
  input m_cpl_ready;
  output [AGE_W-1:0] m_cpl_age;
  output m_cpl_store;
  output [1:0] m_cpl_status;
  output [`DVL_CAUSE_W-1:0] m_cpl_cause;
  output [VL_W-1:0] m_cpl_vstart;
  output [63:0] m_cpl_tval;
  output [VL_W-1:0] m_cpl_vl;

  // load start
  input agen_ld_ready;
  input wbq_ready;
  output ld_start;
  output [AGE_W-1:0] ld_op_age;
  output [`DVL_MODE_W-1:0] ld_op_mode;
  output [2:0] ld_op_nf;
  output [1:0] ld_op_eew;
  output [1:0] ld_op_ieew;
  output [1:0] ld_op_emul;
  output [1:0] ld_op_iemul;
  output ld_op_vm;
  output ld_op_vta;
  output ld_op_vma;
  output [VL_W-1:0] ld_op_evl;
  output [VL_W-1:0] ld_op_vstart;
  output [63:0] ld_op_base;
  output [63:0] ld_op_stride;
  output [PREG_W-1:0] ld_op_vd;
  output [PREG_W-1:0] ld_op_vs2;
  output [PREG_W-1:0] ld_op_v0;

  // store passes
  output st_op_valid;
  input st_op_ready;
  output st_op_pass2;
  output [SQ_W-1:0] st_op_sq;
  output [VL_W-1:0] st_op_limit;
  output [AGE_W-1:0] st_op_age;
  output [`DVL_MODE_W-1:0] st_op_mode;
  output [2:0] st_op_nf;
  output [1:0] st_op_eew;
  output [1:0] st_op_ieew;
  output [1:0] st_op_emul;
  output [1:0] st_op_iemul;
  output st_op_vm;
  output [VL_W-1:0] st_op_evl;
  output [VL_W-1:0] st_op_vstart;
  output [63:0] st_op_base;
  output [63:0] st_op_stride;
  output [PREG_W-1:0] st_op_vs2;
  output [PREG_W-1:0] st_op_v0;

  // pass-1 results
  input p1_valid;
  input [SQ_W-1:0] p1_sq;
  input p1_last;
  input p1_fault;
  input [`DVL_CAUSE_W-1:0] p1_cause;
  input [VL_W-1:0] p1_elem;
  input [VL_W-1:0] p1_seg;
  input [63:0] p1_tval;
  input [63:0] p1_va_lo;
  input [63:0] p1_va_hi;
  input [SIG_IDX_W-1:0] p1_sig_idx;
  input [LINE_W-1:0] p1_pa_line;

  // store signatures and page records
  output [SQ_DEPTH-1:0] sq_sig_valid;
  output [SQ_DEPTH * AGE_W-1:0] sq_sig_age;
  output [SQ_DEPTH * SIG_W-1:0] sq_sig;
  output [SQ_DEPTH * SQ_PAGES-1:0] sq_page_valid;
  output [SQ_DEPTH * SQ_PAGES * (PA_W - 12)-1:0] sq_page;
  output [SQ_DEPTH * SQ_PAGES * 12-1:0] sq_page_lo;
  output [SQ_DEPTH * SQ_PAGES * 12-1:0] sq_page_hi;
  output [SQ_DEPTH-1:0] sq_many;

  // load completion
  input ld_cpl_valid;
  output ld_cpl_ready;
  input [AGE_W-1:0] ld_cpl_age;
  input [1:0] ld_cpl_status;
  input [`DVL_CAUSE_W-1:0] ld_cpl_cause;
  input [VL_W-1:0] ld_cpl_vstart;
  input [63:0] ld_cpl_tval;
  input [VL_W-1:0] ld_cpl_vl;

  // oldest store
  output sth_valid;
  output [AGE_W-1:0] sth_age;
  output [SQ_W-1:0] sth_sq;
  output sth_committed;
  output [`DVL_MODE_W-1:0] sth_mode;
  output [2:0] sth_nf;
  output [1:0] sth_eew;
  output [1:0] sth_emul;
  output [PREG_W-1:0] sth_vs3;
  output [63:0] sth_vhi;

  // store completion
  input st_cpl_valid;
  output st_cpl_ready;
  input [AGE_W-1:0] st_cpl_age;
  input [1:0] st_cpl_status;
  input [`DVL_CAUSE_W-1:0] st_cpl_cause;
  input [VL_W-1:0] st_cpl_vstart;
  input [63:0] st_cpl_tval;

  output idle;

  localparam FLAT_W = VL_W + 3;
  localparam OFS_W = VL_W + 6;

  // flat count of nf + 1 fields, as a shift-add
  function automatic [FLAT_W-1:0] times_fields;
    input [VL_W-1:0] count;
    input [2:0] nf;
    reg [FLAT_W-1:0] wide;
    begin
      wide = {3'b000, count};
      times_fields = wide + (nf[0] ? wide : {FLAT_W{1'b0}})
          + (nf[1] ? (wide << 1) : {FLAT_W{1'b0}})
          + (nf[2] ? (wide << 2) : {FLAT_W{1'b0}});
    end
  endfunction

  // micro-op decode
  wire dec_indexed = s_uop_mop[0];
  wire dec_strided = s_uop_mop == `DVL_MOP_STRIDE;
  wire dec_unit = s_uop_mop == `DVL_MOP_UNIT;
  wire dec_whole = dec_unit && s_uop_umop == `DVL_UMOP_WHOLE;
  wire dec_mask = dec_unit && s_uop_umop == `DVL_UMOP_MASK;
  wire dec_ff = dec_unit && s_uop_umop == `DVL_UMOP_FF && !s_uop_store;

  reg [`DVL_MODE_W-1:0] dec_mode;
  always @* begin
    if (dec_strided) dec_mode = `DVL_MODE_STRIDE;
    else if (s_uop_mop == `DVL_MOP_IDXU) dec_mode = `DVL_MODE_IDXU;
    else if (s_uop_mop == `DVL_MOP_IDXO) dec_mode = `DVL_MODE_IDXO;
    else if (dec_whole) dec_mode = `DVL_MODE_WHOLE;
    else if (dec_mask) dec_mode = `DVL_MODE_MASK;
    else if (dec_ff) dec_mode = `DVL_MODE_FF;
    else dec_mode = `DVL_MODE_UNIT;
  end

  reg [1:0] width_eew;
  always @* begin
    case (s_uop_width)
      `DVL_WIDTH_E16: width_eew = 2'd1;
      `DVL_WIDTH_E32: width_eew = 2'd2;
      `DVL_WIDTH_E64: width_eew = 2'd3;
      default: width_eew = 2'd0;
    endcase
  end

  wire [1:0] dec_eew = (dec_mask || (dec_whole && s_uop_store)) ? 2'd0
                     : dec_indexed ? s_uop_vsew[1:0] : width_eew;
  wire [1:0] dec_ieew = dec_indexed ? width_eew : 2'd0;
  wire [1:0] whole_log = s_uop_nf[2] ? 2'd3 : s_uop_nf[1] ? 2'd2 : s_uop_nf[0] ? 2'd1 : 2'd0;

  // emul as signed log2, clamped at one register
  wire [4:0] lmul_log = {{2{s_uop_vlmul[2]}}, s_uop_vlmul};
  wire [4:0] data_log = {3'b000, dec_eew} - {3'b000, s_uop_vsew[1:0]} + lmul_log;
  wire [4:0] index_log = {3'b000, width_eew} - {3'b000, s_uop_vsew[1:0]} + lmul_log;
  wire [1:0] data_emul = data_log[4] ? 2'd0 : data_log[1:0];
  wire [1:0] lmul_emul = lmul_log[4] ? 2'd0 : lmul_log[1:0];
  wire [1:0] dec_emul = dec_whole ? whole_log : dec_mask ? 2'd0 : dec_indexed ? lmul_emul : data_emul;
  wire [1:0] dec_iemul = !dec_indexed ? 2'd0 : index_log[4] ? 2'd0 : index_log[1:0];
  wire [2:0] dec_nf = (dec_whole || dec_mask) ? 3'd0 : s_uop_nf;

  wire [VL_W-1:0] whole_bytes = VLENB[VL_W-1:0] << whole_log;
  wire [VL_W:0] mask_round = {1'b0, s_uop_vl} + {{VL_W - 2{1'b0}}, 3'd7};
  wire [VL_W-1:0] dec_evl = dec_whole ? (whole_bytes >> dec_eew)
                          : dec_mask ? {2'b00, mask_round[VL_W:3]} : s_uop_vl;
  wire dec_vm = s_uop_vm || dec_whole || dec_mask;
  wire dec_vta = s_uop_vta || (dec_mask && !s_uop_store);
  wire dec_known = !dec_indexed && !dec_strided;
  wire dec_empty = s_uop_vstart >= dec_evl;

  // byte range of a contiguous op, relative to the base
  wire [FLAT_W-1:0] dec_flat_start = times_fields(s_uop_vstart, dec_nf);
  wire [FLAT_W-1:0] dec_flat_end = times_fields(dec_evl, dec_nf);
  wire [OFS_W-1:0] dec_ofs_start = {3'b000, dec_flat_start} << dec_eew;
  wire [OFS_W-1:0] dec_ofs_end = {3'b000, dec_flat_end} << dec_eew;

  wire uop_squash = s_flush_valid && age_younger(s_uop_age, s_flush_age);
  wire uop_commit = s_commit_valid && !age_younger(s_uop_age, s_commit_age);

  // queue state
  wire lq_full;
  wire [LQ_DEPTH-1:0] lq_valid_reg;
  wire sq_full;
  wire [SQ_DEPTH-1:0] sq_valid_reg;
  wire [SQ_DEPTH-1:0] sq_p1_done_reg;
  wire [SQ_DEPTH-1:0] sq_any_reg;
  wire [SQ_DEPTH * AGE_W-1:0] sq_age_reg;
  wire [SQ_DEPTH * 64-1:0] sq_lo_reg;
  wire [SQ_DEPTH * 64-1:0] sq_hi_reg;
  wire sq_idle;

  // oldest store at completion
  wire st_cpl_take;
  wire sq_head_fault;
  wire [`DVL_CAUSE_W-1:0] sq_head_cause;
  wire [VL_W-1:0] sq_head_kseg;
  wire [63:0] sq_head_tval;

  // enqueue
  assign s_uop_ready = !rst && (s_uop_store ? !sq_full : !lq_full);
  wire uop_take = s_uop_valid && s_uop_ready && !uop_squash;
  wire lq_push = uop_take && !s_uop_store;
  wire sq_push = uop_take && s_uop_store;

  dvl_opq_lq #(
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
  ) u_lq (
      .clk(clk),
      .rst(rst),
      .lq_push(lq_push),
      .s_uop_age(s_uop_age),
      .s_uop_vma(s_uop_vma),
      .s_uop_vstart(s_uop_vstart),
      .s_uop_rs1(s_uop_rs1),
      .s_uop_rs2(s_uop_rs2),
      .s_uop_vd(s_uop_vd),
      .s_uop_vs2(s_uop_vs2),
      .s_uop_v0(s_uop_v0),
      .dec_mode(dec_mode),
      .dec_nf(dec_nf),
      .dec_eew(dec_eew),
      .dec_ieew(dec_ieew),
      .dec_emul(dec_emul),
      .dec_iemul(dec_iemul),
      .dec_vm(dec_vm),
      .dec_vta(dec_vta),
      .dec_evl(dec_evl),
      .dec_known(dec_known),
      .dec_empty(dec_empty),
      .dec_ofs_start(dec_ofs_start),
      .dec_ofs_end(dec_ofs_end),
      .lq_full(lq_full),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .sq_valid_reg(sq_valid_reg),
      .sq_p1_done_reg(sq_p1_done_reg),
      .sq_any_reg(sq_any_reg),
      .sq_age_reg(sq_age_reg),
      .sq_lo_reg(sq_lo_reg),
      .sq_hi_reg(sq_hi_reg),
      .agen_ld_ready(agen_ld_ready),
      .wbq_ready(wbq_ready),
      .ld_start(ld_start),
      .ld_op_age(ld_op_age),
      .ld_op_mode(ld_op_mode),
      .ld_op_nf(ld_op_nf),
      .ld_op_eew(ld_op_eew),
      .ld_op_ieew(ld_op_ieew),
      .ld_op_emul(ld_op_emul),
      .ld_op_iemul(ld_op_iemul),
      .ld_op_vm(ld_op_vm),
      .ld_op_vta(ld_op_vta),
      .ld_op_vma(ld_op_vma),
      .ld_op_evl(ld_op_evl),
      .ld_op_vstart(ld_op_vstart),
      .ld_op_base(ld_op_base),
      .ld_op_stride(ld_op_stride),
      .ld_op_vd(ld_op_vd),
      .ld_op_vs2(ld_op_vs2),
      .ld_op_v0(ld_op_v0),
      .lq_valid_reg(lq_valid_reg)
  );

  dvl_opq_sq #(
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
  ) u_sq (
      .clk(clk),
      .rst(rst),
      .sq_push(sq_push),
      .uop_commit(uop_commit),
      .s_uop_age(s_uop_age),
      .s_uop_vstart(s_uop_vstart),
      .s_uop_rs1(s_uop_rs1),
      .s_uop_rs2(s_uop_rs2),
      .s_uop_vd(s_uop_vd),
      .s_uop_vs2(s_uop_vs2),
      .s_uop_v0(s_uop_v0),
      .dec_mode(dec_mode),
      .dec_nf(dec_nf),
      .dec_eew(dec_eew),
      .dec_ieew(dec_ieew),
      .dec_emul(dec_emul),
      .dec_iemul(dec_iemul),
      .dec_vm(dec_vm),
      .dec_evl(dec_evl),
      .sq_full(sq_full),
      .s_commit_valid(s_commit_valid),
      .s_commit_age(s_commit_age),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .st_op_valid(st_op_valid),
      .st_op_ready(st_op_ready),
      .st_op_pass2(st_op_pass2),
      .st_op_sq(st_op_sq),
      .st_op_limit(st_op_limit),
      .st_op_age(st_op_age),
      .st_op_mode(st_op_mode),
      .st_op_nf(st_op_nf),
      .st_op_eew(st_op_eew),
      .st_op_ieew(st_op_ieew),
      .st_op_emul(st_op_emul),
      .st_op_iemul(st_op_iemul),
      .st_op_vm(st_op_vm),
      .st_op_evl(st_op_evl),
      .st_op_vstart(st_op_vstart),
      .st_op_base(st_op_base),
      .st_op_stride(st_op_stride),
      .st_op_vs2(st_op_vs2),
      .st_op_v0(st_op_v0),
      .p1_valid(p1_valid),
      .p1_sq(p1_sq),
      .p1_last(p1_last),
      .p1_fault(p1_fault),
      .p1_cause(p1_cause),
      .p1_seg(p1_seg),
      .p1_tval(p1_tval),
      .p1_va_lo(p1_va_lo),
      .p1_va_hi(p1_va_hi),
      .p1_sig_idx(p1_sig_idx),
      .p1_pa_line(p1_pa_line),
      .sq_sig_valid(sq_sig_valid),
      .sq_sig_age(sq_sig_age),
      .sq_sig(sq_sig),
      .sq_page_valid(sq_page_valid),
      .sq_page(sq_page),
      .sq_page_lo(sq_page_lo),
      .sq_page_hi(sq_page_hi),
      .sq_many(sq_many),
      .sth_valid(sth_valid),
      .sth_age(sth_age),
      .sth_sq(sth_sq),
      .sth_committed(sth_committed),
      .sth_mode(sth_mode),
      .sth_nf(sth_nf),
      .sth_eew(sth_eew),
      .sth_emul(sth_emul),
      .sth_vs3(sth_vs3),
      .sth_vhi(sth_vhi),
      .st_cpl_take(st_cpl_take),
      .sq_head_fault(sq_head_fault),
      .sq_head_cause(sq_head_cause),
      .sq_head_kseg(sq_head_kseg),
      .sq_head_tval(sq_head_tval),
      .sq_valid_reg(sq_valid_reg),
      .sq_p1_done_reg(sq_p1_done_reg),
      .sq_any_reg(sq_any_reg),
      .sq_age_reg(sq_age_reg),
      .sq_lo_reg(sq_lo_reg),
      .sq_hi_reg(sq_hi_reg),
      .sq_idle(sq_idle)
  );

  dvl_opq_cpl #(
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
  ) u_cpl (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .m_cpl_valid(m_cpl_valid),
      .m_cpl_ready(m_cpl_ready),
      .m_cpl_age(m_cpl_age),
      .m_cpl_store(m_cpl_store),
      .m_cpl_status(m_cpl_status),
      .m_cpl_cause(m_cpl_cause),
      .m_cpl_vstart(m_cpl_vstart),
      .m_cpl_tval(m_cpl_tval),
      .m_cpl_vl(m_cpl_vl),
      .ld_cpl_valid(ld_cpl_valid),
      .ld_cpl_ready(ld_cpl_ready),
      .ld_cpl_age(ld_cpl_age),
      .ld_cpl_status(ld_cpl_status),
      .ld_cpl_cause(ld_cpl_cause),
      .ld_cpl_vstart(ld_cpl_vstart),
      .ld_cpl_tval(ld_cpl_tval),
      .ld_cpl_vl(ld_cpl_vl),
      .st_cpl_valid(st_cpl_valid),
      .st_cpl_ready(st_cpl_ready),
      .st_cpl_age(st_cpl_age),
      .st_cpl_status(st_cpl_status),
      .st_cpl_cause(st_cpl_cause),
      .st_cpl_vstart(st_cpl_vstart),
      .st_cpl_tval(st_cpl_tval),
      .st_cpl_take(st_cpl_take),
      .sq_head_fault(sq_head_fault),
      .sq_head_cause(sq_head_cause),
      .sq_head_kseg(sq_head_kseg),
      .sq_head_tval(sq_head_tval)
  );

  assign idle = !(|lq_valid_reg) && sq_idle && !m_cpl_valid;

  wire unused_bits = &{1'b0, s_uop_vsew[2], data_log[3:2], index_log[3:2], mask_round[2:0], p1_elem};

endmodule
