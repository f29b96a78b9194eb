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
    p1_tval,
    p1_va_lo,
    p1_va_hi,
    p1_sig_idx,

    sq_sig_valid,
    sq_sig_age,
    sq_sig,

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
  input [63:0] p1_tval;
  input [63:0] p1_va_lo;
  input [63:0] p1_va_hi;
  input [SIG_IDX_W-1:0] p1_sig_idx;

  // store signatures
  output [SQ_DEPTH-1:0] sq_sig_valid;
  output [SQ_DEPTH * AGE_W-1:0] sq_sig_age;
  output [SQ_DEPTH * SIG_W-1:0] sq_sig;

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
  localparam LQ_CNT_W = LQ_W + 1;
  localparam SQ_CNT_W = SQ_W + 1;
  localparam DIV_CNT_W = $clog2(VL_W + 1);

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

  function automatic [LQ_CNT_W-1:0] count_lq;
    input [LQ_DEPTH-1:0] bits;
    integer i;
    begin
      count_lq = {LQ_CNT_W{1'b0}};
      for (i = 0; i < LQ_DEPTH; i = i + 1) count_lq = count_lq + {{LQ_CNT_W - 1{1'b0}}, bits[i]};
    end
  endfunction

  function automatic [SQ_CNT_W-1:0] count_sq;
    input [SQ_DEPTH-1:0] bits;
    integer i;
    begin
      count_sq = {SQ_CNT_W{1'b0}};
      for (i = 0; i < SQ_DEPTH; i = i + 1) count_sq = count_sq + {{SQ_CNT_W - 1{1'b0}}, bits[i]};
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

  // load queue
  reg [LQ_DEPTH-1:0] lq_valid_reg;
  reg [LQ_DEPTH-1:0] lq_range_reg;
  reg [LQ_W-1:0] lq_head_reg;
  reg [LQ_W-1:0] lq_tail_reg;
  reg [LQ_DEPTH * AGE_W-1:0] lq_age_reg;
  reg [LQ_DEPTH * (`DVL_MODE_W)-1:0] lq_mode_reg;
  reg [LQ_DEPTH * 3-1:0] lq_nf_reg;
  reg [LQ_DEPTH * 2-1:0] lq_eew_reg;
  reg [LQ_DEPTH * 2-1:0] lq_ieew_reg;
  reg [LQ_DEPTH * 2-1:0] lq_emul_reg;
  reg [LQ_DEPTH * 2-1:0] lq_iemul_reg;
  reg [LQ_DEPTH-1:0] lq_vm_reg;
  reg [LQ_DEPTH-1:0] lq_vta_reg;
  reg [LQ_DEPTH-1:0] lq_vma_reg;
  reg [LQ_DEPTH * VL_W-1:0] lq_evl_reg;
  reg [LQ_DEPTH * VL_W-1:0] lq_vstart_reg;
  reg [LQ_DEPTH * 64-1:0] lq_base_reg;
  reg [LQ_DEPTH * 64-1:0] lq_stride_reg;
  reg [LQ_DEPTH * PREG_W-1:0] lq_vd_reg;
  reg [LQ_DEPTH * PREG_W-1:0] lq_vs2_reg;
  reg [LQ_DEPTH * PREG_W-1:0] lq_v0_reg;
  reg [LQ_DEPTH-1:0] lq_known_reg;
  reg [LQ_DEPTH-1:0] lq_empty_reg;
  reg [LQ_DEPTH * OFS_W-1:0] lq_ofs_lo_reg;
  reg [LQ_DEPTH * OFS_W-1:0] lq_ofs_hi_reg;
  reg [LQ_DEPTH * 64-1:0] lq_lo_reg;
  reg [LQ_DEPTH * 64-1:0] lq_hi_reg;

  // store queue
  reg [SQ_DEPTH-1:0] sq_valid_reg;
  reg [SQ_DEPTH-1:0] sq_p1_started_reg;
  reg [SQ_DEPTH-1:0] sq_p1_done_reg;
  reg [SQ_DEPTH-1:0] sq_p2_started_reg;
  reg [SQ_DEPTH-1:0] sq_committed_reg;
  reg [SQ_DEPTH-1:0] sq_fault_reg;
  reg [SQ_DEPTH-1:0] sq_any_reg;
  reg [SQ_DEPTH-1:0] sq_kseg_ok_reg;
  reg [SQ_W-1:0] sq_head_reg;
  reg [SQ_W-1:0] sq_tail_reg;
  reg [SQ_DEPTH * AGE_W-1:0] sq_age_reg;
  reg [SQ_DEPTH * (`DVL_MODE_W)-1:0] sq_mode_reg;
  reg [SQ_DEPTH * 3-1:0] sq_nf_reg;
  reg [SQ_DEPTH * 2-1:0] sq_eew_reg;
  reg [SQ_DEPTH * 2-1:0] sq_ieew_reg;
  reg [SQ_DEPTH * 2-1:0] sq_emul_reg;
  reg [SQ_DEPTH * 2-1:0] sq_iemul_reg;
  reg [SQ_DEPTH-1:0] sq_vm_reg;
  reg [SQ_DEPTH * VL_W-1:0] sq_evl_reg;
  reg [SQ_DEPTH * VL_W-1:0] sq_vstart_reg;
  reg [SQ_DEPTH * 64-1:0] sq_base_reg;
  reg [SQ_DEPTH * 64-1:0] sq_stride_reg;
  reg [SQ_DEPTH * PREG_W-1:0] sq_vs3_reg;
  reg [SQ_DEPTH * PREG_W-1:0] sq_vs2_reg;
  reg [SQ_DEPTH * PREG_W-1:0] sq_v0_reg;
  reg [SQ_DEPTH * FLAT_W-1:0] sq_flat_end_reg;
  reg [SQ_DEPTH * (`DVL_CAUSE_W)-1:0] sq_cause_reg;
  reg [SQ_DEPTH * VL_W-1:0] sq_kelem_reg;
  reg [SQ_DEPTH * VL_W-1:0] sq_kseg_reg;
  reg [SQ_DEPTH * 64-1:0] sq_tval_reg;
  reg [SQ_DEPTH * 64-1:0] sq_lo_reg;
  reg [SQ_DEPTH * 64-1:0] sq_hi_reg;
  reg [SQ_DEPTH * SIG_W-1:0] sq_sig_reg;

  // enqueue
  wire lq_full = lq_valid_reg[lq_tail_reg];
  wire sq_full = sq_valid_reg[sq_tail_reg];
  assign s_uop_ready = !rst && (s_uop_store ? !sq_full : !lq_full);
  wire uop_take = s_uop_valid && s_uop_ready && !uop_squash;
  wire lq_push = uop_take && !s_uop_store;
  wire sq_push = uop_take && s_uop_store;

  // load start gate. the range checks are registered for the head and the entry behind it, so that the
  // next load can start in the cycle after its predecessor. a check made before a store finished pass 1
  // or before the load range was written does not clear the store
  wire [AGE_W-1:0] lq_head_age = lq_age_reg[lq_head_reg*AGE_W+:AGE_W];
  wire lq_head_squash = s_flush_valid && age_younger(lq_head_age, s_flush_age);
  wire [LQ_W-1:0] lq_second = lq_head_reg + {{LQ_W - 1{1'b0}}, 1'b1};

  wire [63:0] first_lo = lq_lo_reg[lq_head_reg*64+:64];
  wire [63:0] first_hi = lq_hi_reg[lq_head_reg*64+:64];
  wire first_check = lq_known_reg[lq_head_reg] && !lq_empty_reg[lq_head_reg];
  wire [63:0] second_lo = lq_lo_reg[lq_second*64+:64];
  wire [63:0] second_hi = lq_hi_reg[lq_second*64+:64];
  wire second_check = lq_known_reg[lq_second] && !lq_empty_reg[lq_second];

  reg [SQ_DEPTH-1:0] first_clear;
  reg [SQ_DEPTH-1:0] second_clear;
  integer g;
  always @* begin
    for (g = 0; g < SQ_DEPTH; g = g + 1) begin
      first_clear[g] = sq_p1_done_reg[g] && (!first_check || !sq_any_reg[g]
          || first_lo > sq_hi_reg[g*64+:64] || sq_lo_reg[g*64+:64] > first_hi);
      second_clear[g] = sq_p1_done_reg[g] && (!second_check || !sq_any_reg[g]
          || second_lo > sq_hi_reg[g*64+:64] || sq_lo_reg[g*64+:64] > second_hi);
    end
  end

  reg [LQ_W-1:0] check_index_reg;
  reg first_ok_reg;
  reg second_ok_reg;
  reg [SQ_DEPTH-1:0] first_clear_reg;
  reg [SQ_DEPTH-1:0] second_clear_reg;

  always @(posedge clk) begin
    if (rst) begin
      first_ok_reg  <= 1'b0;
      second_ok_reg <= 1'b0;
    end else begin
      first_ok_reg  <= lq_valid_reg[lq_head_reg] && lq_range_reg[lq_head_reg];
      second_ok_reg <= lq_valid_reg[lq_second] && lq_range_reg[lq_second];
    end
  end

  always @(posedge clk) begin
    check_index_reg  <= lq_head_reg;
    first_clear_reg  <= first_clear;
    second_clear_reg <= second_clear;
  end

  wire use_second = check_index_reg != lq_head_reg;
  wire head_ok = use_second ? second_ok_reg : first_ok_reg;
  wire [SQ_DEPTH-1:0] head_clear = use_second ? second_clear_reg : first_clear_reg;

  // age relations per entry
  wire [LQ_DEPTH-1:0] lq_squash;
  wire [SQ_DEPTH-1:0] sq_squash;
  wire [SQ_DEPTH-1:0] sq_older;
  wire [SQ_DEPTH-1:0] sq_commit;
  genvar e;
  generate
    for (e = 0; e < LQ_DEPTH; e = e + 1) begin : g_lq_age
      assign lq_squash[e] = s_flush_valid && age_younger(lq_age_reg[e*AGE_W+:AGE_W], s_flush_age);
    end
    for (e = 0; e < SQ_DEPTH; e = e + 1) begin : g_sq_age
      assign sq_squash[e] = s_flush_valid && age_younger(sq_age_reg[e*AGE_W+:AGE_W], s_flush_age);
      assign sq_older[e] = age_younger(lq_head_age, sq_age_reg[e*AGE_W+:AGE_W]);
      assign sq_commit[e] = s_commit_valid && !age_younger(
          sq_age_reg[e*AGE_W+:AGE_W], s_commit_age
      );
    end
  endgenerate

  wire [SQ_DEPTH-1:0] ld_block = sq_valid_reg & sq_older & ~head_clear;

  wire ld_gate = lq_valid_reg[lq_head_reg] && head_ok && !(|ld_block) && !lq_head_squash;
  assign ld_start = ld_gate && agen_ld_ready && wbq_ready;

  assign ld_op_age = lq_head_age;
  assign ld_op_mode = lq_mode_reg[lq_head_reg*`DVL_MODE_W+:`DVL_MODE_W];
  assign ld_op_nf = lq_nf_reg[lq_head_reg*3+:3];
  assign ld_op_eew = lq_eew_reg[lq_head_reg*2+:2];
  assign ld_op_ieew = lq_ieew_reg[lq_head_reg*2+:2];
  assign ld_op_emul = lq_emul_reg[lq_head_reg*2+:2];
  assign ld_op_iemul = lq_iemul_reg[lq_head_reg*2+:2];
  assign ld_op_vm = lq_vm_reg[lq_head_reg];
  assign ld_op_vta = lq_vta_reg[lq_head_reg];
  assign ld_op_vma = lq_vma_reg[lq_head_reg];
  assign ld_op_evl = lq_evl_reg[lq_head_reg*VL_W+:VL_W];
  assign ld_op_vstart = lq_vstart_reg[lq_head_reg*VL_W+:VL_W];
  assign ld_op_base = lq_base_reg[lq_head_reg*64+:64];
  assign ld_op_stride = lq_stride_reg[lq_head_reg*64+:64];
  assign ld_op_vd = lq_vd_reg[lq_head_reg*PREG_W+:PREG_W];
  assign ld_op_vs2 = lq_vs2_reg[lq_head_reg*PREG_W+:PREG_W];
  assign ld_op_v0 = lq_v0_reg[lq_head_reg*PREG_W+:PREG_W];

  // queue occupancy, where a flush squashes only the youngest entries
  reg [LQ_DEPTH-1:0] lq_keep;
  reg [SQ_DEPTH-1:0] sq_keep;
  wire st_cpl_take;
  wire [LQ_DEPTH-1:0] lq_head_hot = {{LQ_DEPTH - 1{1'b0}}, 1'b1} << lq_head_reg;
  wire [SQ_DEPTH-1:0] sq_head_hot = {{SQ_DEPTH - 1{1'b0}}, 1'b1} << sq_head_reg;
  always @* begin
    for (g = 0; g < LQ_DEPTH; g = g + 1) begin
      lq_keep[g] = lq_valid_reg[g] && !lq_squash[g] && !(ld_start && lq_head_hot[g]);
    end
    for (g = 0; g < SQ_DEPTH; g = g + 1) begin
      sq_keep[g] = sq_valid_reg[g] && !sq_squash[g] && !(st_cpl_take && sq_head_hot[g]);
    end
  end

  wire [LQ_W-1:0] lq_head_next = lq_head_reg + {{LQ_W - 1{1'b0}}, ld_start};
  wire [LQ_CNT_W-1:0] lq_kept = count_lq(lq_keep);
  wire [LQ_W-1:0] lq_tail_next = lq_head_next + lq_kept[LQ_W-1:0] + {{LQ_W - 1{1'b0}}, lq_push};
  wire [SQ_W-1:0] sq_head_next = sq_head_reg + {{SQ_W - 1{1'b0}}, st_cpl_take};
  wire [SQ_CNT_W-1:0] sq_kept = count_sq(sq_keep);
  wire [SQ_W-1:0] sq_tail_next = sq_head_next + sq_kept[SQ_W-1:0] + {{SQ_W - 1{1'b0}}, sq_push};

  // range of the last enqueued load, one cycle after enqueue
  reg range_pending_reg;
  reg [LQ_W-1:0] range_index_reg;
  wire [63:0] range_base = lq_base_reg[range_index_reg*64+:64];
  wire [63:0] range_lo = range_base + {{64 - OFS_W{1'b0}}, lq_ofs_lo_reg[range_index_reg*OFS_W+:OFS_W]};
  wire [63:0] range_hi = range_base + {{64 - OFS_W{1'b0}}, lq_ofs_hi_reg[range_index_reg*OFS_W+:OFS_W]} - 64'd1;

  always @(posedge clk) begin
    if (rst) begin
      lq_valid_reg <= {LQ_DEPTH{1'b0}};
      lq_range_reg <= {LQ_DEPTH{1'b0}};
      lq_head_reg <= {LQ_W{1'b0}};
      lq_tail_reg <= {LQ_W{1'b0}};
      range_pending_reg <= 1'b0;
      range_index_reg <= {LQ_W{1'b0}};
    end else begin
      lq_valid_reg <= lq_keep;
      lq_head_reg <= lq_head_next;
      lq_tail_reg <= lq_tail_next;
      range_pending_reg <= lq_push;
      range_index_reg <= lq_tail_reg;
      if (range_pending_reg) lq_range_reg[range_index_reg] <= 1'b1;
      if (lq_push) begin
        lq_valid_reg[lq_tail_reg] <= 1'b1;
        lq_range_reg[lq_tail_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lq_push) begin
      lq_age_reg[lq_tail_reg*AGE_W+:AGE_W] <= s_uop_age;
      lq_mode_reg[lq_tail_reg*`DVL_MODE_W+:`DVL_MODE_W] <= dec_mode;
      lq_nf_reg[lq_tail_reg*3+:3] <= dec_nf;
      lq_eew_reg[lq_tail_reg*2+:2] <= dec_eew;
      lq_ieew_reg[lq_tail_reg*2+:2] <= dec_ieew;
      lq_emul_reg[lq_tail_reg*2+:2] <= dec_emul;
      lq_iemul_reg[lq_tail_reg*2+:2] <= dec_iemul;
      lq_vm_reg[lq_tail_reg] <= dec_vm;
      lq_vta_reg[lq_tail_reg] <= dec_vta;
      lq_vma_reg[lq_tail_reg] <= s_uop_vma;
      lq_evl_reg[lq_tail_reg*VL_W+:VL_W] <= dec_evl;
      lq_vstart_reg[lq_tail_reg*VL_W+:VL_W] <= s_uop_vstart;
      lq_base_reg[lq_tail_reg*64+:64] <= s_uop_rs1;
      lq_stride_reg[lq_tail_reg*64+:64] <= s_uop_rs2;
      lq_vd_reg[lq_tail_reg*PREG_W+:PREG_W] <= s_uop_vd;
      lq_vs2_reg[lq_tail_reg*PREG_W+:PREG_W] <= s_uop_vs2;
      lq_v0_reg[lq_tail_reg*PREG_W+:PREG_W] <= s_uop_v0;
      lq_known_reg[lq_tail_reg] <= dec_known;
      lq_empty_reg[lq_tail_reg] <= dec_empty;
      lq_ofs_lo_reg[lq_tail_reg*OFS_W+:OFS_W] <= dec_ofs_start;
      lq_ofs_hi_reg[lq_tail_reg*OFS_W+:OFS_W] <= dec_ofs_end;
    end
    if (range_pending_reg) begin
      lq_lo_reg[range_index_reg*64+:64] <= range_lo;
      lq_hi_reg[range_index_reg*64+:64] <= range_hi;
    end
  end

  // pass-1 results, registered before the entry update
  reg p1_valid_reg;
  reg [SQ_W-1:0] p1_sq_reg;
  reg p1_last_reg;
  reg p1_fault_reg;
  reg [`DVL_CAUSE_W-1:0] p1_cause_reg;
  reg [VL_W-1:0] p1_elem_reg;
  reg [63:0] p1_tval_reg;
  reg [63:0] p1_lo_reg;
  reg [63:0] p1_hi_reg;
  reg [SIG_IDX_W-1:0] p1_sig_idx_reg;

  wire p1_squash = s_flush_valid && age_younger(sq_age_reg[p1_sq*AGE_W+:AGE_W], s_flush_age);

  always @(posedge clk) begin
    if (rst) p1_valid_reg <= 1'b0;
    else p1_valid_reg <= p1_valid && !p1_squash;
  end

  always @(posedge clk) begin
    p1_sq_reg <= p1_sq;
    p1_last_reg <= p1_last;
    p1_fault_reg <= p1_fault;
    p1_cause_reg <= p1_cause;
    p1_elem_reg <= p1_elem;
    p1_tval_reg <= p1_tval;
    p1_lo_reg <= p1_va_lo;
    p1_hi_reg <= p1_va_hi;
    p1_sig_idx_reg <= p1_sig_idx;
  end

  // an end request reports elem = evl in flat elements and carries no line
  wire p1_live = p1_valid_reg && sq_valid_reg[p1_sq_reg] && !sq_squash[p1_sq_reg] && !sq_p1_done_reg[p1_sq_reg];
  wire p1_first_fault = p1_live && !sq_fault_reg[p1_sq_reg] && p1_fault_reg;
  wire p1_line = p1_live && !sq_fault_reg[p1_sq_reg] && !p1_fault_reg
      && {3'b000, p1_elem_reg} < sq_flat_end_reg[p1_sq_reg*FLAT_W+:FLAT_W];
  wire p1_lower = !sq_any_reg[p1_sq_reg] || p1_lo_reg < sq_lo_reg[p1_sq_reg*64+:64];
  wire p1_higher = !sq_any_reg[p1_sq_reg] || p1_hi_reg > sq_hi_reg[p1_sq_reg*64+:64];
  wire [SIG_W-1:0] p1_sig_bit = {{SIG_W - 1{1'b0}}, 1'b1} << p1_sig_idx_reg;

  // segment index of a pass-1 fault at the head, by serial division
  reg div_busy_reg;
  reg [DIV_CNT_W-1:0] div_count_reg;
  reg [VL_W-1:0] div_num_reg;
  reg [3:0] div_rem_reg;
  reg [VL_W-1:0] div_quo_reg;
  wire [3:0] div_fields = {1'b0, sq_nf_reg[sq_head_reg*3+:3]} + 4'd1;
  wire [4:0] div_trial = {div_rem_reg, div_num_reg[VL_W-1]};
  wire div_fit = div_trial >= {1'b0, div_fields};
  wire [4:0] div_rem_next = div_fit ? div_trial - {1'b0, div_fields} : div_trial;
  wire div_need = sq_valid_reg[sq_head_reg] && sq_p1_done_reg[sq_head_reg] && sq_fault_reg[sq_head_reg]
      && !sq_kseg_ok_reg[sq_head_reg] && !st_cpl_take && !sq_squash[sq_head_reg];
  wire div_finish = div_busy_reg && div_count_reg == {DIV_CNT_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      div_busy_reg <= 1'b0;
    end else if (!div_need) begin
      div_busy_reg <= 1'b0;
    end else if (!div_busy_reg) begin
      div_busy_reg <= 1'b1;
    end else if (div_finish) begin
      div_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!div_busy_reg) begin
      div_count_reg <= VL_W[DIV_CNT_W-1:0];
      div_num_reg   <= sq_kelem_reg[sq_head_reg*VL_W+:VL_W];
      div_rem_reg   <= 4'd0;
      div_quo_reg   <= {VL_W{1'b0}};
    end else if (!div_finish) begin
      div_count_reg <= div_count_reg - 1'b1;
      div_num_reg   <= div_num_reg << 1;
      div_rem_reg   <= div_rem_next[3:0];
      div_quo_reg   <= {div_quo_reg[VL_W-2:0], div_fit};
    end
  end

  // store pass selection, held until taken
  wire [SQ_CNT_W-1:0] p1_started_count = count_sq(sq_valid_reg & sq_p1_started_reg);
  wire [SQ_W-1:0] p1_index = sq_head_reg + p1_started_count[SQ_W-1:0];
  wire p1_candidate = sq_valid_reg[p1_index] && !sq_p1_started_reg[p1_index];
  wire p2_candidate = sq_valid_reg[sq_head_reg] && sq_p1_done_reg[sq_head_reg] && !sq_p2_started_reg[sq_head_reg]
      && (!sq_fault_reg[sq_head_reg] || sq_kseg_ok_reg[sq_head_reg]);
  wire pick_p2 = p2_candidate && (sq_committed_reg[sq_head_reg] || !p1_candidate);

  reg st_op_valid_reg;
  reg st_op_pass2_reg;
  reg [SQ_W-1:0] st_op_index_reg;
  wire st_op_squash = s_flush_valid && age_younger(
      sq_age_reg[st_op_index_reg*AGE_W+:AGE_W], s_flush_age
  );
  wire st_op_take = st_op_valid_reg && st_op_ready;

  always @(posedge clk) begin
    if (rst) begin
      st_op_valid_reg <= 1'b0;
      st_op_pass2_reg <= 1'b0;
      st_op_index_reg <= {SQ_W{1'b0}};
    end else if (st_op_valid_reg) begin
      if (st_op_take || st_op_squash) st_op_valid_reg <= 1'b0;
    end else if (!s_flush_valid && (pick_p2 || p1_candidate)) begin
      st_op_valid_reg <= 1'b1;
      st_op_pass2_reg <= pick_p2;
      st_op_index_reg <= pick_p2 ? sq_head_reg : p1_index;
    end
  end

  assign st_op_valid = st_op_valid_reg;
  assign st_op_pass2 = st_op_pass2_reg;
  assign st_op_sq = st_op_index_reg;
  assign st_op_limit = (st_op_pass2_reg && sq_fault_reg[st_op_index_reg]) ? sq_kseg_reg[st_op_index_reg*VL_W+:VL_W]
                     : sq_evl_reg[st_op_index_reg*VL_W+:VL_W];
  assign st_op_age = sq_age_reg[st_op_index_reg*AGE_W+:AGE_W];
  assign st_op_mode = sq_mode_reg[st_op_index_reg*`DVL_MODE_W+:`DVL_MODE_W];
  assign st_op_nf = sq_nf_reg[st_op_index_reg*3+:3];
  assign st_op_eew = sq_eew_reg[st_op_index_reg*2+:2];
  assign st_op_ieew = sq_ieew_reg[st_op_index_reg*2+:2];
  assign st_op_emul = sq_emul_reg[st_op_index_reg*2+:2];
  assign st_op_iemul = sq_iemul_reg[st_op_index_reg*2+:2];
  assign st_op_vm = sq_vm_reg[st_op_index_reg];
  assign st_op_evl = sq_evl_reg[st_op_index_reg*VL_W+:VL_W];
  assign st_op_vstart = sq_vstart_reg[st_op_index_reg*VL_W+:VL_W];
  assign st_op_base = sq_base_reg[st_op_index_reg*64+:64];
  assign st_op_stride = sq_stride_reg[st_op_index_reg*64+:64];
  assign st_op_vs2 = sq_vs2_reg[st_op_index_reg*PREG_W+:PREG_W];
  assign st_op_v0 = sq_v0_reg[st_op_index_reg*PREG_W+:PREG_W];

  // store queue state
  always @(posedge clk) begin
    if (rst) begin
      sq_valid_reg <= {SQ_DEPTH{1'b0}};
      sq_p1_started_reg <= {SQ_DEPTH{1'b0}};
      sq_p1_done_reg <= {SQ_DEPTH{1'b0}};
      sq_p2_started_reg <= {SQ_DEPTH{1'b0}};
      sq_committed_reg <= {SQ_DEPTH{1'b0}};
      sq_fault_reg <= {SQ_DEPTH{1'b0}};
      sq_any_reg <= {SQ_DEPTH{1'b0}};
      sq_kseg_ok_reg <= {SQ_DEPTH{1'b0}};
      sq_head_reg <= {SQ_W{1'b0}};
      sq_tail_reg <= {SQ_W{1'b0}};
    end else begin
      sq_valid_reg <= sq_keep;
      sq_head_reg <= sq_head_next;
      sq_tail_reg <= sq_tail_next;
      sq_committed_reg <= sq_committed_reg | sq_commit;
      if (st_op_take && !st_op_pass2_reg) sq_p1_started_reg[st_op_index_reg] <= 1'b1;
      if (st_op_take && st_op_pass2_reg) sq_p2_started_reg[st_op_index_reg] <= 1'b1;
      if (p1_live && p1_last_reg) sq_p1_done_reg[p1_sq_reg] <= 1'b1;
      if (p1_first_fault) begin
        sq_fault_reg[p1_sq_reg]   <= 1'b1;
        sq_kseg_ok_reg[p1_sq_reg] <= sq_nf_reg[p1_sq_reg*3+:3] == 3'd0;
      end
      if (p1_line) sq_any_reg[p1_sq_reg] <= 1'b1;
      if (div_finish && div_need) sq_kseg_ok_reg[sq_head_reg] <= 1'b1;
      if (sq_push) begin
        sq_valid_reg[sq_tail_reg] <= 1'b1;
        sq_p1_started_reg[sq_tail_reg] <= 1'b0;
        sq_p1_done_reg[sq_tail_reg] <= 1'b0;
        sq_p2_started_reg[sq_tail_reg] <= 1'b0;
        sq_committed_reg[sq_tail_reg] <= uop_commit;
        sq_fault_reg[sq_tail_reg] <= 1'b0;
        sq_any_reg[sq_tail_reg] <= 1'b0;
        sq_kseg_ok_reg[sq_tail_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sq_push) begin
      sq_age_reg[sq_tail_reg*AGE_W+:AGE_W] <= s_uop_age;
      sq_mode_reg[sq_tail_reg*`DVL_MODE_W+:`DVL_MODE_W] <= dec_mode;
      sq_nf_reg[sq_tail_reg*3+:3] <= dec_nf;
      sq_eew_reg[sq_tail_reg*2+:2] <= dec_eew;
      sq_ieew_reg[sq_tail_reg*2+:2] <= dec_ieew;
      sq_emul_reg[sq_tail_reg*2+:2] <= dec_emul;
      sq_iemul_reg[sq_tail_reg*2+:2] <= dec_iemul;
      sq_vm_reg[sq_tail_reg] <= dec_vm;
      sq_evl_reg[sq_tail_reg*VL_W+:VL_W] <= dec_evl;
      sq_vstart_reg[sq_tail_reg*VL_W+:VL_W] <= s_uop_vstart;
      sq_base_reg[sq_tail_reg*64+:64] <= s_uop_rs1;
      sq_stride_reg[sq_tail_reg*64+:64] <= s_uop_rs2;
      sq_vs3_reg[sq_tail_reg*PREG_W+:PREG_W] <= s_uop_vd;
      sq_vs2_reg[sq_tail_reg*PREG_W+:PREG_W] <= s_uop_vs2;
      sq_v0_reg[sq_tail_reg*PREG_W+:PREG_W] <= s_uop_v0;
      sq_flat_end_reg[sq_tail_reg*FLAT_W+:FLAT_W] <= dec_flat_end;
      sq_sig_reg[sq_tail_reg*SIG_W+:SIG_W] <= {SIG_W{1'b0}};
    end
    if (p1_first_fault) begin
      sq_cause_reg[p1_sq_reg*`DVL_CAUSE_W+:`DVL_CAUSE_W] <= p1_cause_reg;
      sq_kelem_reg[p1_sq_reg*VL_W+:VL_W] <= p1_elem_reg;
      sq_kseg_reg[p1_sq_reg*VL_W+:VL_W] <= p1_elem_reg;
      sq_tval_reg[p1_sq_reg*64+:64] <= p1_tval_reg;
    end
    if (p1_line) begin
      if (p1_lower) sq_lo_reg[p1_sq_reg*64+:64] <= p1_lo_reg;
      if (p1_higher) sq_hi_reg[p1_sq_reg*64+:64] <= p1_hi_reg;
      sq_sig_reg[p1_sq_reg*SIG_W+:SIG_W] <= sq_sig_reg[p1_sq_reg*SIG_W+:SIG_W] | p1_sig_bit;
    end
    if (div_finish && div_need) sq_kseg_reg[sq_head_reg*VL_W+:VL_W] <= div_quo_reg;
  end

  // signatures and oldest store
  genvar s;
  generate
    for (s = 0; s < SQ_DEPTH; s = s + 1) begin : g_sig
      assign sq_sig_valid[s] = sq_valid_reg[s] && sq_p1_done_reg[s];
      assign sq_sig_age[s*AGE_W+:AGE_W] = sq_age_reg[s*AGE_W+:AGE_W];
      assign sq_sig[s*SIG_W+:SIG_W] = sq_sig_reg[s*SIG_W+:SIG_W];
    end
  endgenerate

  assign sth_valid = sq_valid_reg[sq_head_reg];
  assign sth_age = sq_age_reg[sq_head_reg*AGE_W+:AGE_W];
  assign sth_sq = sq_head_reg;
  assign sth_committed = sq_committed_reg[sq_head_reg];
  assign sth_mode = sq_mode_reg[sq_head_reg*`DVL_MODE_W+:`DVL_MODE_W];
  assign sth_nf = sq_nf_reg[sq_head_reg*3+:3];
  assign sth_eew = sq_eew_reg[sq_head_reg*2+:2];
  assign sth_emul = sq_emul_reg[sq_head_reg*2+:2];
  assign sth_vs3 = sq_vs3_reg[sq_head_reg*PREG_W+:PREG_W];

  // completion port
  reg cpl_valid_reg;
  reg [AGE_W-1:0] cpl_age_reg;
  reg cpl_store_reg;
  reg [1:0] cpl_status_reg;
  reg [`DVL_CAUSE_W-1:0] cpl_cause_reg;
  reg [VL_W-1:0] cpl_vstart_reg;
  reg [63:0] cpl_tval_reg;
  reg [VL_W-1:0] cpl_vl_reg;
  reg cpl_store_turn_reg;

  wire cpl_free = !cpl_valid_reg || m_cpl_ready;
  wire pick_store = st_cpl_valid && (cpl_store_turn_reg || !ld_cpl_valid);
  assign st_cpl_ready = !rst && cpl_free && pick_store;
  assign ld_cpl_ready = !rst && cpl_free && !pick_store;
  assign st_cpl_take  = st_cpl_valid && st_cpl_ready;
  wire ld_cpl_take = ld_cpl_valid && ld_cpl_ready;

  wire st_p1_trap = st_cpl_status == `DVL_CPL_OK && sq_fault_reg[sq_head_reg];
  wire [1:0] st_status = st_p1_trap ? `DVL_CPL_TRAP : st_cpl_status;
  wire st_trap = st_status == `DVL_CPL_TRAP;
  wire ld_trap = ld_cpl_status == `DVL_CPL_TRAP;
  wire [AGE_W-1:0] cpl_age_in = st_cpl_take ? st_cpl_age : ld_cpl_age;
  wire cpl_load = (st_cpl_take || ld_cpl_take) && !(s_flush_valid && age_younger(
      cpl_age_in, s_flush_age
  ));
  wire cpl_drop = cpl_valid_reg && s_flush_valid && age_younger(cpl_age_reg, s_flush_age);

  always @(posedge clk) begin
    if (rst) begin
      cpl_valid_reg <= 1'b0;
      cpl_store_turn_reg <= 1'b0;
    end else begin
      if (cpl_load) cpl_valid_reg <= 1'b1;
      else if (m_cpl_ready || cpl_drop) cpl_valid_reg <= 1'b0;
      if (st_cpl_take) cpl_store_turn_reg <= 1'b0;
      else if (ld_cpl_take) cpl_store_turn_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (st_cpl_take) begin
      cpl_age_reg <= st_cpl_age;
      cpl_store_reg <= 1'b1;
      cpl_status_reg <= st_status;
      cpl_cause_reg <= !st_trap ? {`DVL_CAUSE_W{1'b0}} : st_p1_trap ? sq_cause_reg[sq_head_reg*`DVL_CAUSE_W+:`DVL_CAUSE_W] : st_cpl_cause;
      cpl_vstart_reg <= !st_trap ? {VL_W{1'b0}} : st_p1_trap ? sq_kseg_reg[sq_head_reg*VL_W+:VL_W] : st_cpl_vstart;
      cpl_tval_reg <= !st_trap ? 64'd0 : st_p1_trap ? sq_tval_reg[sq_head_reg*64+:64] : st_cpl_tval;
      cpl_vl_reg <= {VL_W{1'b0}};
    end else if (ld_cpl_take) begin
      cpl_age_reg <= ld_cpl_age;
      cpl_store_reg <= 1'b0;
      cpl_status_reg <= ld_cpl_status;
      cpl_cause_reg <= ld_trap ? ld_cpl_cause : {`DVL_CAUSE_W{1'b0}};
      cpl_vstart_reg <= ld_trap ? ld_cpl_vstart : {VL_W{1'b0}};
      cpl_tval_reg <= ld_trap ? ld_cpl_tval : 64'd0;
      cpl_vl_reg <= ld_cpl_status == `DVL_CPL_TRIM ? ld_cpl_vl : {VL_W{1'b0}};
    end
  end

  assign m_cpl_valid = cpl_valid_reg;
  assign m_cpl_age = cpl_age_reg;
  assign m_cpl_store = cpl_store_reg;
  assign m_cpl_status = cpl_status_reg;
  assign m_cpl_cause = cpl_cause_reg;
  assign m_cpl_vstart = cpl_vstart_reg;
  assign m_cpl_tval = cpl_tval_reg;
  assign m_cpl_vl = cpl_vl_reg;

  assign idle = !(|lq_valid_reg) && !(|sq_valid_reg) && !cpl_valid_reg && !p1_valid_reg;

  wire unused_bits = &{1'b0, lq_kept[LQ_W], sq_kept[SQ_W], p1_started_count[SQ_W], s_uop_vsew[2], data_log[3:2], index_log[3:2], mask_round[2:0], div_rem_next[4]};

endmodule
