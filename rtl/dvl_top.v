`include "dvl_defs.vh"

module dvl_top #(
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
    // port widths, fixed by the parameters above
    parameter VL_W = $clog2(VLEN) + 1,
    parameter ROW_W = (VLEN / (64 * NLANES) > 1) ? $clog2(VLEN / (64 * NLANES)) : 1,
    parameter AXI_ID_W = (NTRK > 1) ? $clog2(NTRK) : 1,
    parameter WALK_ID_W = (NWALK > 1) ? $clog2(NWALK) : 1
) (
    input clk,
    input rst,

    // micro-ops
    input               s_uop_valid,
    output              s_uop_ready,
    input  [ AGE_W-1:0] s_uop_age,
    input               s_uop_store,
    input  [       1:0] s_uop_mop,
    input  [       4:0] s_uop_umop,
    input  [       2:0] s_uop_nf,
    input  [       2:0] s_uop_width,
    input               s_uop_vm,
    input  [       2:0] s_uop_vsew,
    input  [       2:0] s_uop_vlmul,
    input               s_uop_vta,
    input               s_uop_vma,
    input  [  VL_W-1:0] s_uop_vl,
    input  [  VL_W-1:0] s_uop_vstart,
    input  [      63:0] s_uop_rs1,
    input  [      63:0] s_uop_rs2,
    input  [PREG_W-1:0] s_uop_vd,
    input  [PREG_W-1:0] s_uop_vs2,
    input  [PREG_W-1:0] s_uop_v0,

    // commit and flush
    input             s_commit_valid,
    input [AGE_W-1:0] s_commit_age,
    input             s_flush_valid,
    input [AGE_W-1:0] s_flush_age,

    // completion
    output                    m_cpl_valid,
    input                     m_cpl_ready,
    output [       AGE_W-1:0] m_cpl_age,
    output                    m_cpl_store,
    output [             1:0] m_cpl_status,
    output [`DVL_CAUSE_W-1:0] m_cpl_cause,
    output [        VL_W-1:0] m_cpl_vstart,
    output [            63:0] m_cpl_tval,
    output [        VL_W-1:0] m_cpl_vl,

    // sfence.vma
    input                    s_sfence_valid,
    output                   s_sfence_ready,
    input                    s_sfence_rs1_valid,
    input  [           63:0] s_sfence_vaddr,
    input                    s_sfence_rs2_valid,
    input  [`DVL_ASID_W-1:0] s_sfence_asid,

    // translation control
    input  [            3:0] csr_satp_mode,
    input  [`DVL_ASID_W-1:0] csr_asid,
    input  [            1:0] csr_priv,
    input                    csr_sum,
    input                    csr_mxr,
    output                   idle,

    // lane port a, index and mask rows
    output                     m_lrda_valid,
    input                      m_lrda_ready,
    output [       PREG_W-1:0] m_lrda_preg,
    output [        ROW_W-1:0] m_lrda_row,
    input                      m_lrda_rvalid,
    input  [64 * NLANES - 1:0] m_lrda_rdata,

    // lane port d, store data rows
    output                     m_lrdd_valid,
    input                      m_lrdd_ready,
    output [       PREG_W-1:0] m_lrdd_preg,
    output [        ROW_W-1:0] m_lrdd_row,
    input                      m_lrdd_rvalid,
    input  [64 * NLANES - 1:0] m_lrdd_rdata,

    // lane writes
    output [         NLANES-1:0] m_lwr_valid,
    input                        m_lwr_ready,
    output [NLANES * PREG_W-1:0] m_lwr_preg,
    output [ NLANES * ROW_W-1:0] m_lwr_row,
    output [    64 * NLANES-1:0] m_lwr_data,
    output [     8 * NLANES-1:0] m_lwr_be,

    // page-table walker
    output                  m_ptw_req_valid,
    input                   m_ptw_req_ready,
    output [ WALK_ID_W-1:0] m_ptw_req_id,
    output [`DVL_VPN_W-1:0] m_ptw_req_vpn,
    input                   m_ptw_rsp_valid,
    input  [ WALK_ID_W-1:0] m_ptw_rsp_id,
    input  [           1:0] m_ptw_rsp_status,
    input  [          63:0] m_ptw_rsp_pte,
    input  [           1:0] m_ptw_rsp_level,

    // axi4 master
    output                      m_axi_awvalid,
    input                       m_axi_awready,
    output [      AXI_ID_W-1:0] m_axi_awid,
    output [          PA_W-1:0] m_axi_awaddr,
    output [               7:0] m_axi_awlen,
    output [               2:0] m_axi_awsize,
    output [               1:0] m_axi_awburst,
    output                      m_axi_awlock,
    output [               3:0] m_axi_awcache,
    output [               2:0] m_axi_awprot,
    output [               3:0] m_axi_awqos,
    output                      m_axi_wvalid,
    input                       m_axi_wready,
    output [    AXI_DATA_W-1:0] m_axi_wdata,
    output [AXI_DATA_W / 8-1:0] m_axi_wstrb,
    output                      m_axi_wlast,
    input                       m_axi_bvalid,
    output                      m_axi_bready,
    input  [      AXI_ID_W-1:0] m_axi_bid,
    input  [               1:0] m_axi_bresp,
    output                      m_axi_arvalid,
    input                       m_axi_arready,
    output [      AXI_ID_W-1:0] m_axi_arid,
    output [          PA_W-1:0] m_axi_araddr,
    output [               7:0] m_axi_arlen,
    output [               2:0] m_axi_arsize,
    output [               1:0] m_axi_arburst,
    output                      m_axi_arlock,
    output [               3:0] m_axi_arcache,
    output [               2:0] m_axi_arprot,
    output [               3:0] m_axi_arqos,
    input                       m_axi_rvalid,
    output                      m_axi_rready,
    input  [      AXI_ID_W-1:0] m_axi_rid,
    input  [    AXI_DATA_W-1:0] m_axi_rdata,
    input  [               1:0] m_axi_rresp,
    input                       m_axi_rlast,

    // apb, attribute table
    input                        s_apb_psel,
    input                        s_apb_penable,
    input                        s_apb_pwrite,
    input  [`DVL_APB_ADDR_W-1:0] s_apb_paddr,
    input  [               31:0] s_apb_pwdata,
    output [               31:0] s_apb_prdata,
    output                       s_apb_pready,
    output                       s_apb_pslverr
);

  // channel widths, as derived in dvl_params.vh
  localparam SLOT_W = $clog2(NRP);
  localparam TRK_W = AXI_ID_W;
  localparam SQ_W = (SQ_DEPTH > 1) ? $clog2(SQ_DEPTH) : 1;
  localparam BEATS = 512 / AXI_DATA_W;
  localparam BEAT_W = (AXI_DATA_W < 512) ? $clog2(512 / AXI_DATA_W) : 1;
  localparam LINE_W = PA_W - 6;
  localparam SIG_IDX_W = $clog2(SIG_W);
  localparam SQ_PAGES = 2;
  localparam RECORDS = SQ_DEPTH * SQ_PAGES;
  localparam PPN_W = PA_W - 12;
  localparam MAP_W = 64;
  localparam COUNT_W = 7;

  // load op start
  wire                        agen_ld_ready;
  wire                        wbq_ready;
  wire                        ld_start;
  wire [           AGE_W-1:0] ld_op_age;
  wire [     `DVL_MODE_W-1:0] ld_op_mode;
  wire [                 2:0] ld_op_nf;
  wire [                 1:0] ld_op_eew;
  wire [                 1:0] ld_op_ieew;
  wire [                 1:0] ld_op_emul;
  wire [                 1:0] ld_op_iemul;
  wire                        ld_op_vm;
  wire                        ld_op_vta;
  wire                        ld_op_vma;
  wire [            VL_W-1:0] ld_op_evl;
  wire [            VL_W-1:0] ld_op_vstart;
  wire [                63:0] ld_op_base;
  wire [                63:0] ld_op_stride;
  wire [          PREG_W-1:0] ld_op_vd;
  wire [          PREG_W-1:0] ld_op_vs2;
  wire [          PREG_W-1:0] ld_op_v0;

  // store op, pass 1 or pass 2
  wire                        st_op_valid;
  wire                        st_op_ready;
  wire                        st_op_pass2;
  wire [            SQ_W-1:0] st_op_sq;
  wire [            VL_W-1:0] st_op_limit;
  wire [           AGE_W-1:0] st_op_age;
  wire [     `DVL_MODE_W-1:0] st_op_mode;
  wire [                 2:0] st_op_nf;
  wire [                 1:0] st_op_eew;
  wire [                 1:0] st_op_ieew;
  wire [                 1:0] st_op_emul;
  wire [                 1:0] st_op_iemul;
  wire                        st_op_vm;
  wire [            VL_W-1:0] st_op_evl;
  wire [            VL_W-1:0] st_op_vstart;
  wire [                63:0] st_op_base;
  wire [                63:0] st_op_stride;
  wire [          PREG_W-1:0] st_op_vs2;
  wire [          PREG_W-1:0] st_op_v0;

  // replay slot reservation and payload
  wire                        slot_alloc_valid;
  wire                        slot_alloc_ready;
  wire [          SLOT_W-1:0] slot_tail;
  wire [          SLOT_W-1:0] slot_head;
  wire                        slot_pl_last;
  wire [      `DVL_REQ_W-1:0] slot_pl_kind;
  wire [            VL_W-1:0] slot_pl_elem;
  wire [                 5:0] slot_pl_ofs;
  wire [           MAP_W-1:0] slot_pl_map;
  wire [           BEATS-1:0] slot_pl_beats;
  wire [         COUNT_W-1:0] slot_pl_count;
  wire [                63:6] slot_pl_vline;
  wire [                 1:0] slot_pl_eew;
  wire                        slot_pl_emap;
  wire [            VL_W-1:0] slot_pl_seg;
  wire [                 2:0] slot_pl_field;

  // load port requests
  wire                        ldreq_valid;
  wire                        ldreq_ready;
  wire [           AGE_W-1:0] ldreq_age;
  wire [      `DVL_REQ_W-1:0] ldreq_kind;
  wire                        ldreq_dead;
  wire [                63:0] ldreq_vaddr;
  wire [                 5:0] ldreq_vend_ofs;
  wire [          SLOT_W-1:0] ldreq_slot;
  wire                        ld_fault_valid;
  wire [           AGE_W-1:0] ld_fault_age;

  // store port requests
  wire                        streq_valid;
  wire                        streq_ready;
  wire [           AGE_W-1:0] streq_age;
  wire [            SQ_W-1:0] streq_sq;
  wire                        streq_pass2;
  wire [      `DVL_REQ_W-1:0] streq_kind;
  wire                        streq_last;
  wire [                63:0] streq_vaddr;
  wire [                63:0] streq_vend;
  wire [            VL_W-1:0] streq_elem;
  wire [                 5:0] streq_ofs;
  wire [           MAP_W-1:0] streq_map;
  wire [         COUNT_W-1:0] streq_count;
  wire [                 1:0] streq_eew;
  wire                        streq_emap;
  wire [            VL_W-1:0] streq_seg;
  wire [                 2:0] streq_field;

  // store pass 1 results
  wire                        p1_valid;
  wire [            SQ_W-1:0] p1_sq;
  wire                        p1_last;
  wire                        p1_fault;
  wire [    `DVL_CAUSE_W-1:0] p1_cause;
  wire [            VL_W-1:0] p1_elem;
  wire [            VL_W-1:0] p1_seg;
  wire [                63:0] p1_tval;
  wire [                63:0] p1_va_lo;
  wire [                63:0] p1_va_hi;
  wire [       SIG_IDX_W-1:0] p1_sig_idx;
  wire [          LINE_W-1:0] p1_pa_line;

  // store pass 2 lines
  wire                        sp_valid;
  wire                        sp_ready;
  wire [           AGE_W-1:0] sp_age;
  wire [     `DVL_FILL_W-1:0] sp_fill;
  wire [    `DVL_CAUSE_W-1:0] sp_cause;
  wire [          LINE_W-1:0] sp_line;
  wire                        sp_ni;
  wire                        sp_last;
  wire [            VL_W-1:0] sp_elem;
  wire [                 5:0] sp_ofs;
  wire [           MAP_W-1:0] sp_map;
  wire [         COUNT_W-1:0] sp_count;
  wire [                 1:0] sp_eew;
  wire                        sp_emap;
  wire [                63:0] sp_vaddr;
  wire [            VL_W-1:0] sp_seg;
  wire [                 2:0] sp_field;

  // store signatures and page records
  wire [        SQ_DEPTH-1:0] sq_sig_valid;
  wire [SQ_DEPTH * AGE_W-1:0] sq_sig_age;
  wire [SQ_DEPTH * SIG_W-1:0] sq_sig;
  wire [         RECORDS-1:0] sq_page_valid;
  wire [ RECORDS * PPN_W-1:0] sq_page;
  wire [    RECORDS * 12-1:0] sq_page_lo;
  wire [    RECORDS * 12-1:0] sq_page_hi;
  wire [        SQ_DEPTH-1:0] sq_many;

  // translated load lines
  wire                        tk_valid;
  wire                        tk_ready;
  wire [           AGE_W-1:0] tk_age;
  wire [          SLOT_W-1:0] tk_slot;
  wire [     `DVL_FILL_W-1:0] tk_fill;
  wire [    `DVL_CAUSE_W-1:0] tk_cause;
  wire [          LINE_W-1:0] tk_line;
  wire                        tk_ni;

  // read channel between trk and axi
  wire                        ld_ar_valid;
  wire                        ld_ar_ready;
  wire [           TRK_W-1:0] ld_ar_id;
  wire [            PA_W-1:0] ld_ar_addr;
  wire                        ld_ar_single;
  wire [                 2:0] ld_ar_size;
  wire                        ld_r_valid;
  wire                        ld_r_ready;
  wire [           TRK_W-1:0] ld_r_id;
  wire [      AXI_DATA_W-1:0] ld_r_data;
  wire                        ld_r_err;
  wire                        ld_r_last;

  // write-back beats
  wire                        wb_valid;
  wire                        wb_ready;
  wire [     `DVL_FILL_W-1:0] wb_fill;
  wire                        wb_err;
  wire [    `DVL_CAUSE_W-1:0] wb_cause;
  wire [          BEAT_W-1:0] wb_beat;
  wire [                 5:0] wb_err_ofs;
  wire                        wb_err_single;
  wire                        wb_beat_last;
  wire [      AXI_DATA_W-1:0] wb_data;
  wire                        wb_pl_last;
  wire [      `DVL_REQ_W-1:0] wb_pl_kind;
  wire [            VL_W-1:0] wb_pl_elem;
  wire [                 5:0] wb_pl_ofs;
  wire [           MAP_W-1:0] wb_pl_map;
  wire [         COUNT_W-1:0] wb_pl_count;
  wire [                63:6] wb_pl_vline;
  wire [            VL_W-1:0] wb_pl_seg;
  wire [                 2:0] wb_pl_field;

  // fault cancellation
  wire                        cancel_valid;
  wire [           AGE_W-1:0] cancel_age;

  // load completion
  wire                        ld_cpl_valid;
  wire                        ld_cpl_ready;
  wire [           AGE_W-1:0] ld_cpl_age;
  wire [                 1:0] ld_cpl_status;
  wire [    `DVL_CAUSE_W-1:0] ld_cpl_cause;
  wire [            VL_W-1:0] ld_cpl_vstart;
  wire [                63:0] ld_cpl_tval;
  wire [            VL_W-1:0] ld_cpl_vl;

  // oldest store
  wire                        sth_valid;
  wire [           AGE_W-1:0] sth_age;
  wire [            SQ_W-1:0] sth_sq;
  wire                        sth_committed;
  wire [     `DVL_MODE_W-1:0] sth_mode;
  wire [                 2:0] sth_nf;
  wire [                 1:0] sth_eew;
  wire [                 1:0] sth_emul;
  wire [          PREG_W-1:0] sth_vs3;
  wire [                63:0] sth_vhi;

  // store completion
  wire                        st_cpl_valid;
  wire                        st_cpl_ready;
  wire [           AGE_W-1:0] st_cpl_age;
  wire [                 1:0] st_cpl_status;
  wire [    `DVL_CAUSE_W-1:0] st_cpl_cause;
  wire [            VL_W-1:0] st_cpl_vstart;
  wire [                63:0] st_cpl_tval;
  wire                        st_wdone_valid;
  wire [          LINE_W-7:0] st_wdone_page;
  wire [                 5:0] st_wdone_first;
  wire [                 5:0] st_wdone_last;

  // early end of a store, and its row read held at port a
  wire                        st_stop_valid;
  wire [           AGE_W-1:0] st_stop_age;
  wire                        st_read_valid;
  wire [           AGE_W-1:0] st_read_age;

  // write channel between stb and axi
  wire                        st_aw_valid;
  wire                        st_aw_ready;
  wire [            PA_W-1:0] st_aw_addr;
  wire [                 7:0] st_aw_len;
  wire                        st_aw_single;
  wire [                 2:0] st_aw_size;
  wire                        st_w_valid;
  wire                        st_w_ready;
  wire [      AXI_DATA_W-1:0] st_w_data;
  wire [    AXI_DATA_W/8-1:0] st_w_strb;
  wire                        st_b_valid;
  wire                        st_b_ready;
  wire                        st_b_err;

  // idle
  wire                        opq_idle;
  wire                        agen_idle;
  wire                        tlb_idle;
  wire                        trk_idle;
  wire                        ldal_idle;
  wire                        stb_idle;
  wire                        axi_idle;

  assign idle = opq_idle && agen_idle && tlb_idle && trk_idle && ldal_idle && stb_idle && axi_idle;

  dvl_opq #(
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
  ) u_opq (
      .clk(clk),
      .rst(rst),
      .s_uop_valid(s_uop_valid),
      .s_uop_ready(s_uop_ready),
      .s_uop_age(s_uop_age),
      .s_uop_store(s_uop_store),
      .s_uop_mop(s_uop_mop),
      .s_uop_umop(s_uop_umop),
      .s_uop_nf(s_uop_nf),
      .s_uop_width(s_uop_width),
      .s_uop_vm(s_uop_vm),
      .s_uop_vsew(s_uop_vsew),
      .s_uop_vlmul(s_uop_vlmul),
      .s_uop_vta(s_uop_vta),
      .s_uop_vma(s_uop_vma),
      .s_uop_vl(s_uop_vl),
      .s_uop_vstart(s_uop_vstart),
      .s_uop_rs1(s_uop_rs1),
      .s_uop_rs2(s_uop_rs2),
      .s_uop_vd(s_uop_vd),
      .s_uop_vs2(s_uop_vs2),
      .s_uop_v0(s_uop_v0),
      .s_commit_valid(s_commit_valid),
      .s_commit_age(s_commit_age),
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
      .p1_elem(p1_elem),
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
      .ld_cpl_valid(ld_cpl_valid),
      .ld_cpl_ready(ld_cpl_ready),
      .ld_cpl_age(ld_cpl_age),
      .ld_cpl_status(ld_cpl_status),
      .ld_cpl_cause(ld_cpl_cause),
      .ld_cpl_vstart(ld_cpl_vstart),
      .ld_cpl_tval(ld_cpl_tval),
      .ld_cpl_vl(ld_cpl_vl),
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
      .st_cpl_valid(st_cpl_valid),
      .st_cpl_ready(st_cpl_ready),
      .st_cpl_age(st_cpl_age),
      .st_cpl_status(st_cpl_status),
      .st_cpl_cause(st_cpl_cause),
      .st_cpl_vstart(st_cpl_vstart),
      .st_cpl_tval(st_cpl_tval),
      .idle(opq_idle)
  );

  dvl_agen #(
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
  ) u_agen (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .ld_start(ld_start),
      .agen_ld_ready(agen_ld_ready),
      .ld_op_age(ld_op_age),
      .ld_op_mode(ld_op_mode),
      .ld_op_nf(ld_op_nf),
      .ld_op_eew(ld_op_eew),
      .ld_op_ieew(ld_op_ieew),
      .ld_op_emul(ld_op_emul),
      .ld_op_iemul(ld_op_iemul),
      .ld_op_vm(ld_op_vm),
      .ld_op_evl(ld_op_evl),
      .ld_op_vstart(ld_op_vstart),
      .ld_op_base(ld_op_base),
      .ld_op_stride(ld_op_stride),
      .ld_op_vs2(ld_op_vs2),
      .ld_op_v0(ld_op_v0),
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
      .slot_alloc_valid(slot_alloc_valid),
      .slot_alloc_ready(slot_alloc_ready),
      .slot_tail(slot_tail),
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
      .slot_pl_seg(slot_pl_seg),
      .slot_pl_field(slot_pl_field),
      .ldreq_valid(ldreq_valid),
      .ldreq_ready(ldreq_ready),
      .ldreq_age(ldreq_age),
      .ldreq_kind(ldreq_kind),
      .ldreq_dead(ldreq_dead),
      .ldreq_vaddr(ldreq_vaddr),
      .ldreq_vend_ofs(ldreq_vend_ofs),
      .ldreq_slot(ldreq_slot),
      .ld_fault_valid(ld_fault_valid),
      .ld_fault_age(ld_fault_age),
      .cancel_valid(cancel_valid),
      .cancel_age(cancel_age),
      .streq_valid(streq_valid),
      .streq_ready(streq_ready),
      .streq_age(streq_age),
      .streq_sq(streq_sq),
      .streq_pass2(streq_pass2),
      .streq_kind(streq_kind),
      .streq_last(streq_last),
      .streq_vaddr(streq_vaddr),
      .streq_vend(streq_vend),
      .streq_elem(streq_elem),
      .streq_ofs(streq_ofs),
      .streq_map(streq_map),
      .streq_count(streq_count),
      .streq_eew(streq_eew),
      .streq_emap(streq_emap),
      .streq_seg(streq_seg),
      .streq_field(streq_field),
      .st_stop_valid(st_stop_valid),
      .st_stop_age(st_stop_age),
      .st_read_valid(st_read_valid),
      .st_read_age(st_read_age),
      .m_lrda_valid(m_lrda_valid),
      .m_lrda_ready(m_lrda_ready),
      .m_lrda_preg(m_lrda_preg),
      .m_lrda_row(m_lrda_row),
      .m_lrda_rvalid(m_lrda_rvalid),
      .m_lrda_rdata(m_lrda_rdata),
      .idle(agen_idle)
  );

  dvl_tlb #(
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
  ) u_tlb (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .s_commit_valid(s_commit_valid),
      .s_commit_age(s_commit_age),
      .slot_head(slot_head),
      .cancel_valid(cancel_valid),
      .cancel_age(cancel_age),
      .ldreq_valid(ldreq_valid),
      .ldreq_ready(ldreq_ready),
      .ldreq_age(ldreq_age),
      .ldreq_kind(ldreq_kind),
      .ldreq_dead(ldreq_dead),
      .ldreq_vaddr(ldreq_vaddr),
      .ldreq_vend_ofs(ldreq_vend_ofs),
      .ldreq_slot(ldreq_slot),
      .ld_fault_valid(ld_fault_valid),
      .ld_fault_age(ld_fault_age),
      .tk_valid(tk_valid),
      .tk_ready(tk_ready),
      .tk_age(tk_age),
      .tk_slot(tk_slot),
      .tk_fill(tk_fill),
      .tk_cause(tk_cause),
      .tk_line(tk_line),
      .tk_ni(tk_ni),
      .sq_sig_valid(sq_sig_valid),
      .sq_sig_age(sq_sig_age),
      .sq_sig(sq_sig),
      .sq_page_valid(sq_page_valid),
      .sq_page(sq_page),
      .sq_page_lo(sq_page_lo),
      .sq_page_hi(sq_page_hi),
      .sq_many(sq_many),
      .streq_valid(streq_valid),
      .streq_ready(streq_ready),
      .streq_age(streq_age),
      .streq_sq(streq_sq),
      .streq_pass2(streq_pass2),
      .streq_kind(streq_kind),
      .streq_last(streq_last),
      .streq_vaddr(streq_vaddr),
      .streq_vend(streq_vend),
      .streq_elem(streq_elem),
      .streq_ofs(streq_ofs),
      .streq_map(streq_map),
      .streq_count(streq_count),
      .streq_eew(streq_eew),
      .streq_emap(streq_emap),
      .streq_seg(streq_seg),
      .streq_field(streq_field),
      .p1_valid(p1_valid),
      .p1_sq(p1_sq),
      .p1_last(p1_last),
      .p1_fault(p1_fault),
      .p1_cause(p1_cause),
      .p1_elem(p1_elem),
      .p1_seg(p1_seg),
      .p1_tval(p1_tval),
      .p1_va_lo(p1_va_lo),
      .p1_va_hi(p1_va_hi),
      .p1_sig_idx(p1_sig_idx),
      .p1_pa_line(p1_pa_line),
      .sp_valid(sp_valid),
      .sp_ready(sp_ready),
      .sp_age(sp_age),
      .sp_fill(sp_fill),
      .sp_cause(sp_cause),
      .sp_line(sp_line),
      .sp_ni(sp_ni),
      .sp_last(sp_last),
      .sp_elem(sp_elem),
      .sp_ofs(sp_ofs),
      .sp_map(sp_map),
      .sp_count(sp_count),
      .sp_eew(sp_eew),
      .sp_emap(sp_emap),
      .sp_vaddr(sp_vaddr),
      .sp_seg(sp_seg),
      .sp_field(sp_field),
      .s_sfence_valid(s_sfence_valid),
      .s_sfence_ready(s_sfence_ready),
      .s_sfence_rs1_valid(s_sfence_rs1_valid),
      .s_sfence_vaddr(s_sfence_vaddr),
      .s_sfence_rs2_valid(s_sfence_rs2_valid),
      .s_sfence_asid(s_sfence_asid),
      .csr_satp_mode(csr_satp_mode),
      .csr_asid(csr_asid),
      .csr_priv(csr_priv),
      .csr_sum(csr_sum),
      .csr_mxr(csr_mxr),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .m_ptw_rsp_valid(m_ptw_rsp_valid),
      .m_ptw_rsp_id(m_ptw_rsp_id),
      .m_ptw_rsp_status(m_ptw_rsp_status),
      .m_ptw_rsp_pte(m_ptw_rsp_pte),
      .m_ptw_rsp_level(m_ptw_rsp_level),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .idle(tlb_idle)
  );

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
  ) u_trk (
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
      .slot_pl_seg(slot_pl_seg),
      .slot_pl_field(slot_pl_field),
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
      .wb_pl_seg(wb_pl_seg),
      .wb_pl_field(wb_pl_field),
      .idle(trk_idle)
  );

  dvl_ldal #(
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
  ) u_ldal (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .ld_start(ld_start),
      .wbq_ready(wbq_ready),
      .ld_op_age(ld_op_age),
      .ld_op_mode(ld_op_mode),
      .ld_op_nf(ld_op_nf),
      .ld_op_eew(ld_op_eew),
      .ld_op_emul(ld_op_emul),
      .ld_op_vm(ld_op_vm),
      .ld_op_vta(ld_op_vta),
      .ld_op_vma(ld_op_vma),
      .ld_op_evl(ld_op_evl),
      .ld_op_vstart(ld_op_vstart),
      .ld_op_vd(ld_op_vd),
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
      .wb_pl_seg(wb_pl_seg),
      .wb_pl_field(wb_pl_field),
      .cancel_valid(cancel_valid),
      .cancel_age(cancel_age),
      .ld_cpl_valid(ld_cpl_valid),
      .ld_cpl_ready(ld_cpl_ready),
      .ld_cpl_age(ld_cpl_age),
      .ld_cpl_status(ld_cpl_status),
      .ld_cpl_cause(ld_cpl_cause),
      .ld_cpl_vstart(ld_cpl_vstart),
      .ld_cpl_tval(ld_cpl_tval),
      .ld_cpl_vl(ld_cpl_vl),
      .m_lwr_valid(m_lwr_valid),
      .m_lwr_ready(m_lwr_ready),
      .m_lwr_preg(m_lwr_preg),
      .m_lwr_row(m_lwr_row),
      .m_lwr_data(m_lwr_data),
      .m_lwr_be(m_lwr_be),
      .idle(ldal_idle)
  );

  dvl_stb #(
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
  ) u_stb (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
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
      .sp_valid(sp_valid),
      .sp_ready(sp_ready),
      .sp_age(sp_age),
      .sp_fill(sp_fill),
      .sp_cause(sp_cause),
      .sp_line(sp_line),
      .sp_ni(sp_ni),
      .sp_last(sp_last),
      .sp_elem(sp_elem),
      .sp_ofs(sp_ofs),
      .sp_map(sp_map),
      .sp_count(sp_count),
      .sp_eew(sp_eew),
      .sp_emap(sp_emap),
      .sp_vaddr(sp_vaddr),
      .sp_seg(sp_seg),
      .sp_field(sp_field),
      .m_lrdd_valid(m_lrdd_valid),
      .m_lrdd_ready(m_lrdd_ready),
      .m_lrdd_preg(m_lrdd_preg),
      .m_lrdd_row(m_lrdd_row),
      .m_lrdd_rvalid(m_lrdd_rvalid),
      .m_lrdd_rdata(m_lrdd_rdata),
      .st_aw_valid(st_aw_valid),
      .st_aw_ready(st_aw_ready),
      .st_aw_addr(st_aw_addr),
      .st_aw_len(st_aw_len),
      .st_aw_single(st_aw_single),
      .st_aw_size(st_aw_size),
      .st_w_valid(st_w_valid),
      .st_w_ready(st_w_ready),
      .st_w_data(st_w_data),
      .st_w_strb(st_w_strb),
      .st_b_valid(st_b_valid),
      .st_b_ready(st_b_ready),
      .st_b_err(st_b_err),
      .st_wdone_valid(st_wdone_valid),
      .st_wdone_page(st_wdone_page),
      .st_wdone_first(st_wdone_first),
      .st_wdone_last(st_wdone_last),
      .st_cpl_valid(st_cpl_valid),
      .st_cpl_ready(st_cpl_ready),
      .st_cpl_age(st_cpl_age),
      .st_cpl_status(st_cpl_status),
      .st_cpl_cause(st_cpl_cause),
      .st_cpl_vstart(st_cpl_vstart),
      .st_cpl_tval(st_cpl_tval),
      .st_stop_valid(st_stop_valid),
      .st_stop_age(st_stop_age),
      .st_read_valid(st_read_valid),
      .st_read_age(st_read_age),
      .idle(stb_idle)
  );

  dvl_axi #(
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
  ) u_axi (
      .clk(clk),
      .rst(rst),
      .csr_priv(csr_priv),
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
      .st_aw_valid(st_aw_valid),
      .st_aw_ready(st_aw_ready),
      .st_aw_addr(st_aw_addr),
      .st_aw_len(st_aw_len),
      .st_aw_single(st_aw_single),
      .st_aw_size(st_aw_size),
      .st_w_valid(st_w_valid),
      .st_w_ready(st_w_ready),
      .st_w_data(st_w_data),
      .st_w_strb(st_w_strb),
      .st_b_valid(st_b_valid),
      .st_b_ready(st_b_ready),
      .st_b_err(st_b_err),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .idle(axi_idle)
  );

endmodule
