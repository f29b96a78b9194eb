`include "dvl_defs.vh"

module dvl_tlb #(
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
    s_commit_valid,
    s_commit_age,
    slot_head,
    cancel_valid,
    cancel_age,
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
    tk_valid,
    tk_ready,
    tk_age,
    tk_slot,
    tk_fill,
    tk_cause,
    tk_line,
    tk_ni,
    sq_sig_valid,
    sq_sig_age,
    sq_sig,
    sq_page_valid,
    sq_page,
    sq_page_lo,
    sq_page_hi,
    sq_many,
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
    sp_seg,
    sp_field,
    sp_vaddr,
    s_sfence_valid,
    s_sfence_ready,
    s_sfence_rs1_valid,
    s_sfence_vaddr,
    s_sfence_rs2_valid,
    s_sfence_asid,
    csr_satp_mode,
    csr_asid,
    csr_priv,
    csr_sum,
    csr_mxr,
    m_ptw_req_valid,
    m_ptw_req_ready,
    m_ptw_req_id,
    m_ptw_req_vpn,
    m_ptw_rsp_valid,
    m_ptw_rsp_id,
    m_ptw_rsp_status,
    m_ptw_rsp_pte,
    m_ptw_rsp_level,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    idle
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;

  // flush, commit, cancellation
  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;
  input s_commit_valid;
  input [AGE_W-1:0] s_commit_age;
  input [SLOT_W-1:0] slot_head;
  input cancel_valid;
  input [AGE_W-1:0] cancel_age;

  // load port
  input ldreq_valid;
  output ldreq_ready;
  input [AGE_W-1:0] ldreq_age;
  input [`DVL_REQ_W-1:0] ldreq_kind;
  input ldreq_dead;
  input [63:0] ldreq_vaddr;
  input [5:0] ldreq_vend_ofs;
  input [SLOT_W-1:0] ldreq_slot;
  output ld_fault_valid;
  output [AGE_W-1:0] ld_fault_age;
  output tk_valid;
  input tk_ready;
  output [AGE_W-1:0] tk_age;
  output [SLOT_W-1:0] tk_slot;
  output [`DVL_FILL_W-1:0] tk_fill;
  output [`DVL_CAUSE_W-1:0] tk_cause;
  output [LINE_W-1:0] tk_line;
  output tk_ni;

  // store signatures
  input [SQ_DEPTH-1:0] sq_sig_valid;
  input [SQ_DEPTH*AGE_W-1:0] sq_sig_age;
  input [SQ_DEPTH*SIG_W-1:0] sq_sig;
  input [SQ_DEPTH*SQ_PAGES-1:0] sq_page_valid;
  input [SQ_DEPTH*SQ_PAGES*(PA_W-12)-1:0] sq_page;
  input [SQ_DEPTH*SQ_PAGES*12-1:0] sq_page_lo;
  input [SQ_DEPTH*SQ_PAGES*12-1:0] sq_page_hi;
  input [SQ_DEPTH-1:0] sq_many;

  // store port
  input streq_valid;
  output streq_ready;
  input [AGE_W-1:0] streq_age;
  input [SQ_W-1:0] streq_sq;
  input streq_pass2;
  input [`DVL_REQ_W-1:0] streq_kind;
  input streq_last;
  input [63:0] streq_vaddr;
  input [63:0] streq_vend;
  input [VL_W-1:0] streq_elem;
  input [5:0] streq_ofs;
  input [MAP_W-1:0] streq_map;
  input [COUNT_W-1:0] streq_count;
  input [1:0] streq_eew;
  input streq_emap;
  input [VL_W-1:0] streq_seg;
  input [2:0] streq_field;
  output p1_valid;
  output [SQ_W-1:0] p1_sq;
  output p1_last;
  output p1_fault;
  output [`DVL_CAUSE_W-1:0] p1_cause;
  output [VL_W-1:0] p1_elem;
  output [VL_W-1:0] p1_seg;
  output [63:0] p1_tval;
  output [63:0] p1_va_lo;
  output [63:0] p1_va_hi;
  output [SIG_IDX_W-1:0] p1_sig_idx;
  output [LINE_W-1:0] p1_pa_line;
  output sp_valid;
  input sp_ready;
  output [AGE_W-1:0] sp_age;
  output [`DVL_FILL_W-1:0] sp_fill;
  output [`DVL_CAUSE_W-1:0] sp_cause;
  output [LINE_W-1:0] sp_line;
  output sp_ni;
  output sp_last;
  output [VL_W-1:0] sp_elem;
  output [5:0] sp_ofs;
  output [MAP_W-1:0] sp_map;
  output [COUNT_W-1:0] sp_count;
  output [1:0] sp_eew;
  output sp_emap;
  output [VL_W-1:0] sp_seg;
  output [2:0] sp_field;
  output [63:0] sp_vaddr;

  // sfence.vma
  input s_sfence_valid;
  output s_sfence_ready;
  input s_sfence_rs1_valid;
  // only the vpn bits of the sfence address select entries
  /* verilator lint_off UNUSEDSIGNAL */
  input [63:0] s_sfence_vaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input s_sfence_rs2_valid;
  input [`DVL_ASID_W-1:0] s_sfence_asid;

  // translation control
  input [3:0] csr_satp_mode;
  input [`DVL_ASID_W-1:0] csr_asid;
  input [1:0] csr_priv;
  input csr_sum;
  input csr_mxr;

  // walker
  output m_ptw_req_valid;
  input m_ptw_req_ready;
  output [WALK_W-1:0] m_ptw_req_id;
  output [`DVL_VPN_W-1:0] m_ptw_req_vpn;
  input m_ptw_rsp_valid;
  input [WALK_W-1:0] m_ptw_rsp_id;
  input [1:0] m_ptw_rsp_status;
  input [63:0] m_ptw_rsp_pte;
  input [1:0] m_ptw_rsp_level;

  // attribute table
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [`DVL_APB_ADDR_W-1:0] s_apb_paddr;
  input [31:0] s_apb_pwdata;
  output [31:0] s_apb_prdata;
  output s_apb_pready;
  output s_apb_pslverr;

  output idle;

  localparam VPN_W = `DVL_VPN_W;
  localparam ASID_W = `DVL_ASID_W;
  localparam PPN_W = PA_W - 12;
  localparam SET_W = (TLB_SETS > 1) ? $clog2(TLB_SETS) : 1;

  // translation mode
  wire bare_mode = (csr_satp_mode == `DVL_SATP_BARE) || (csr_priv == `DVL_PRIV_M);
  reg [3:0] satp_seen_reg;
  reg [ASID_W-1:0] asid_seen_reg;
  wire csr_change = (csr_satp_mode != satp_seen_reg) || (csr_asid != asid_seen_reg);

  always @(posedge clk) begin
    satp_seen_reg <= csr_satp_mode;
    asid_seen_reg <= csr_asid;
  end

  // walk slots and fills
  wire sfence_fire;
  wire table_write;
  wire rsp_take;
  wire f1_valid;
  wire [WALK_W-1:0] f1_id;
  wire f1_ok;
  wire f1_fault;
  wire f1_fault_page;
  wire [VPN_W-1:0] f1_vpn;
  wire [1:0] f1_level;
  wire f1_global;
  wire [PPN_W-1:0] f1_ppn;
  wire [PPN_W-1:0] f1_page_ppn;
  wire [PPN_W-1:0] f1_base_ppn;
  wire [5:0] f1_perm;
  wire [2:0] f1_attr;
  wire [SIG_IDX_W-1:0] f1_sig;
  wire f1_big;
  wire f1_split;
  wire f1_uniform;
  wire [NWALK-1:0] l1_wmatch;
  wire [NWALK-1:0] st_t1_wmatch;
  wire [NWALK-1:0] walk_busy;
  wire walk_free_any;
  wire [WALK_W-1:0] free_first;
  wire [NWALK-1:0] ld_new_vec;
  wire [NWALK-1:0] st_new_vec;
  wire ld_alloc;
  wire [WALK_W-1:0] ld_alloc_id;
  wire ld_alloc_shared;
  wire st_alloc;
  wire ld_alloc_need;
  wire st_alloc_need;
  wire walk_busy_any;

  // load port outputs
  // only the page number is used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] l1_vaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire l2_valid;
  wire [VPN_W-1:0] l2_vpn;
  wire [TLB_WAYS-1:0] l2_way;
  wire [TLB_SP-1:0] l2_sp;
  wire ld_busy;

  // store port outputs
  // only the page number is used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] st_t1_vaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire s2_valid;
  wire [VPN_W-1:0] s2_vpn;
  wire [TLB_WAYS-1:0] s2_way;
  wire [TLB_SP-1:0] s2_sp;
  wire st_busy;

  // multi-hit and table flushes
  wire ld_flush_all;
  wire st_flush_all;
  wire flush_all = ld_flush_all || st_flush_all || table_write;
  wire array_write = f1_ok || sfence_fire || flush_all;

  dvl_tlb_walk #(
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
  ) u_walk (
      .clk(clk),
      .rst(rst),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .m_ptw_rsp_valid(m_ptw_rsp_valid),
      .m_ptw_rsp_id(m_ptw_rsp_id),
      .m_ptw_rsp_status(m_ptw_rsp_status),
      .m_ptw_rsp_pte(m_ptw_rsp_pte),
      .m_ptw_rsp_level(m_ptw_rsp_level),
      .csr_change(csr_change),
      .sfence_fire(sfence_fire),
      .table_write(table_write),
      .rsp_take(rsp_take),
      .f1_valid(f1_valid),
      .f1_id(f1_id),
      .f1_ok(f1_ok),
      .f1_fault(f1_fault),
      .f1_fault_page(f1_fault_page),
      .f1_vpn(f1_vpn),
      .f1_level(f1_level),
      .f1_global(f1_global),
      .f1_ppn(f1_ppn),
      .f1_page_ppn(f1_page_ppn),
      .f1_base_ppn(f1_base_ppn),
      .f1_perm(f1_perm),
      .f1_sig(f1_sig),
      .f1_big(f1_big),
      .f1_split(f1_split),
      .f1_uniform(f1_uniform),
      .l1_vpn(l1_vaddr[47:12]),
      .st_t1_vpn(st_t1_vaddr[47:12]),
      .l1_wmatch(l1_wmatch),
      .st_t1_wmatch(st_t1_wmatch),
      .ld_alloc_need(ld_alloc_need),
      .st_alloc_need(st_alloc_need),
      .l2_vpn(l2_vpn),
      .s2_vpn(s2_vpn),
      .walk_busy(walk_busy),
      .walk_free_any(walk_free_any),
      .free_first(free_first),
      .ld_new_vec(ld_new_vec),
      .st_new_vec(st_new_vec),
      .ld_alloc(ld_alloc),
      .ld_alloc_id(ld_alloc_id),
      .ld_alloc_shared(ld_alloc_shared),
      .st_alloc(st_alloc),
      .busy(walk_busy_any)
  );

  // attribute table
  wire [2*PPN_W-1:0] direct_pn;
  wire [5:0] direct_attr;

  dvl_tlb_attr #(
      .PA_W(PA_W)
  ) u_attr (
      .clk(clk),
      .rst(rst),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .table_write(table_write),
      .direct_pn(direct_pn),
      .direct_attr(direct_attr),
      .fill_pn(f1_page_ppn),
      .fill_base_pn(f1_base_ppn),
      .fill_level(f1_level),
      .fill_attr(f1_attr),
      .fill_uniform(f1_uniform)
  );

  // arrays, load port in the low half and store port in the high half
  wire [2*VPN_W-1:0] lookup_vpn = {st_t1_vaddr[47:12], l1_vaddr[47:12]};
  wire [2*TLB_WAYS-1:0] lookup_way_hit;
  wire [2*TLB_SP-1:0] lookup_sp_hit;
  wire [2*SET_W-1:0] read_set = {s2_vpn[SET_W+1:2], l2_vpn[SET_W+1:2]};
  wire [3:0] read_page = {s2_vpn[1:0], l2_vpn[1:0]};
  wire [2*TLB_WAYS-1:0] read_way = {s2_way, l2_way};
  wire [2*TLB_SP-1:0] read_sp = {s2_sp, l2_sp};
  wire [2*PPN_W-1:0] read_ppn;
  wire [11:0] read_perm;
  wire [5:0] read_attr;
  wire [2*SIG_IDX_W-1:0] read_sig;
  wire [1:0] read_big;
  wire [3:0] read_level;

  assign direct_pn = {st_t1_vaddr[PA_W-1:12], l1_vaddr[PA_W-1:12]};

  dvl_tlb_array #(
      .TLB_SETS(TLB_SETS),
      .TLB_WAYS(TLB_WAYS),
      .TLB_SP(TLB_SP),
      .PA_W(PA_W),
      .SIG_IDX_W(SIG_IDX_W),
      .SET_W(SET_W)
  ) u_array (
      .clk(clk),
      .rst(rst),
      .lookup_vpn(lookup_vpn),
      .lookup_asid(csr_asid),
      .lookup_way_hit(lookup_way_hit),
      .lookup_sp_hit(lookup_sp_hit),
      .read_set(read_set),
      .read_page(read_page),
      .read_way(read_way),
      .read_sp(read_sp),
      .read_ppn(read_ppn),
      .read_perm(read_perm),
      .read_attr(read_attr),
      .read_sig(read_sig),
      .read_big(read_big),
      .read_level(read_level),
      .fill_valid(f1_ok),
      .fill_vpn(f1_vpn),
      .fill_asid(csr_asid),
      .fill_global(f1_global),
      .fill_level(f1_level),
      .fill_ppn(f1_ppn),
      .fill_perm(f1_perm),
      .fill_attr(f1_attr),
      .fill_sig(f1_sig),
      .fill_big(f1_big),
      .fill_split(f1_split),
      .sfence_valid(sfence_fire),
      .sfence_rs1_valid(s_sfence_rs1_valid),
      .sfence_vpn(s_sfence_vaddr[47:12]),
      .sfence_rs2_valid(s_sfence_rs2_valid),
      .sfence_asid(s_sfence_asid),
      .flush_all(flush_all)
  );

  assign s_sfence_ready = !rst && !f1_valid;
  assign sfence_fire = s_sfence_valid && s_sfence_ready;

  // load port
  dvl_tlb_ld #(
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
  ) u_ld (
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
      .csr_satp_mode(csr_satp_mode),
      .csr_priv(csr_priv),
      .csr_sum(csr_sum),
      .csr_mxr(csr_mxr),
      .bare_mode(bare_mode),
      .l1_vaddr(l1_vaddr),
      .l1_way_hit(lookup_way_hit[0+:TLB_WAYS]),
      .l1_sp_hit(lookup_sp_hit[0+:TLB_SP]),
      .l1_wmatch(l1_wmatch),
      .direct_attr(direct_attr[2:0]),
      .array_write(array_write),
      .sfence_fire(sfence_fire),
      .flush_all(flush_all),
      .l2_valid(l2_valid),
      .l2_vpn(l2_vpn),
      .l2_way(l2_way),
      .l2_sp(l2_sp),
      .read_ppn(read_ppn[0+:PPN_W]),
      .read_perm(read_perm[5:0]),
      .read_attr(read_attr[2:0]),
      .read_sig(read_sig[0+:SIG_IDX_W]),
      .read_big(read_big[0]),
      .read_level(read_level[1:0]),
      .rsp_take(rsp_take),
      .rsp_id(m_ptw_rsp_id),
      .f1_valid(f1_valid),
      .f1_id(f1_id),
      .f1_ok(f1_ok),
      .f1_fault(f1_fault),
      .f1_fault_page(f1_fault_page),
      .f1_vpn(f1_vpn),
      .f1_level(f1_level),
      .walk_busy(walk_busy),
      .free_first(free_first),
      .ld_new_vec(ld_new_vec),
      .st_new_vec(st_new_vec),
      .ld_alloc(ld_alloc),
      .ld_alloc_id(ld_alloc_id),
      .ld_alloc_shared(ld_alloc_shared),
      .st_alloc(st_alloc),
      .ld_alloc_need(ld_alloc_need),
      .ld_flush_all(ld_flush_all),
      .s2_valid(s2_valid),
      .s2_vpn(s2_vpn),
      .busy(ld_busy)
  );

  // store port
  dvl_tlb_st #(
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
  ) u_st (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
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
      .sp_seg(sp_seg),
      .sp_field(sp_field),
      .sp_vaddr(sp_vaddr),
      .csr_satp_mode(csr_satp_mode),
      .csr_priv(csr_priv),
      .csr_sum(csr_sum),
      .bare_mode(bare_mode),
      .st_t1_vaddr(st_t1_vaddr),
      .st_t1_way_hit(lookup_way_hit[TLB_WAYS+:TLB_WAYS]),
      .st_t1_sp_hit(lookup_sp_hit[TLB_SP+:TLB_SP]),
      .st_t1_wmatch(st_t1_wmatch),
      .direct_attr(direct_attr[5:3]),
      .array_write(array_write),
      .s2_valid(s2_valid),
      .s2_vpn(s2_vpn),
      .s2_way(s2_way),
      .s2_sp(s2_sp),
      .read_ppn(read_ppn[PPN_W+:PPN_W]),
      .read_perm(read_perm[11:6]),
      .read_attr(read_attr[5:3]),
      .read_sig(read_sig[SIG_IDX_W+:SIG_IDX_W]),
      .read_big(read_big[1]),
      .read_level(read_level[3:2]),
      .ld_t2_valid(l2_valid),
      .ld_t2_vpn(l2_vpn),
      .walk_busy(walk_busy),
      .walk_free_any(walk_free_any),
      .free_first(free_first),
      .ld_new_vec(ld_new_vec),
      .st_new_vec(st_new_vec),
      .f1_valid(f1_valid),
      .f1_id(f1_id),
      .f1_fault(f1_fault),
      .f1_fault_page(f1_fault_page),
      .st_alloc(st_alloc),
      .st_alloc_need(st_alloc_need),
      .st_flush_all(st_flush_all),
      .sfence_fire(sfence_fire),
      .table_write(table_write),
      .busy(st_busy)
  );

  assign idle = !ld_busy && !st_busy && !walk_busy_any;

endmodule
