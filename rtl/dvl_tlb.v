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
  localparam FOLDS_W = 4 * SIG_IDX_W;
  localparam WIDE_W = (PPN_W > VPN_W) ? PPN_W : VPN_W;
  localparam PERM_R = 0;
  localparam PERM_W = 1;
  localparam PERM_X = 2;
  localparam PERM_U = 3;
  localparam PERM_A = 4;
  localparam PERM_D = 5;
  localparam ATTR_NI = 0;
  localparam ATTR_NOLOAD = 1;
  localparam ATTR_NOSTORE = 2;

  `include "dvl_tlb_func.vh"

  wire load_kill_new = ldreq_dead || killed_by_flush(
      ldreq_age, s_flush_valid, s_flush_age
  ) || (cancel_valid && (cancel_age == ldreq_age));

  // translation mode
  wire bare_mode = (csr_satp_mode == `DVL_SATP_BARE) || (csr_priv == `DVL_PRIV_M);
  reg [3:0] satp_seen_reg;
  reg [ASID_W-1:0] asid_seen_reg;
  wire csr_change = (csr_satp_mode != satp_seen_reg) || (csr_asid != asid_seen_reg);

  always @(posedge clk) begin
    satp_seen_reg <= csr_satp_mode;
    asid_seen_reg <= csr_asid;
  end

  // walk slots
  reg [NWALK-1:0] walk_busy_reg;
  reg [NWALK-1:0] walk_sent_reg;
  reg [NWALK-1:0] walk_inval_reg;
  reg [NWALK*VPN_W-1:0] walk_vpn_reg;

  // walk response stage
  reg f1_valid_reg;
  reg [WALK_W-1:0] f1_id_reg;
  reg [1:0] f1_status_reg;
  // the pte's software and reserved bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] f1_pte_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] f1_level_reg;
  reg f1_inval_reg;
  reg [VPN_W-1:0] f1_vpn_reg;

  wire sfence_fire;
  wire table_write;
  wire walk_inval_event = sfence_fire || csr_change;
  wire rsp_take = m_ptw_rsp_valid && walk_busy_reg[m_ptw_rsp_id] && walk_sent_reg[m_ptw_rsp_id]
      && !(f1_valid_reg && (f1_id_reg == m_ptw_rsp_id)) && !rst;
  wire f1_discard = f1_inval_reg || csr_change || table_write;
  wire f1_ok = f1_valid_reg && (f1_status_reg == `DVL_PTW_OK) && !f1_discard;
  wire f1_fault = f1_valid_reg && (f1_status_reg != `DVL_PTW_OK) && !f1_discard;
  wire f1_fault_page = (f1_status_reg == `DVL_PTW_PAGE_FAULT);

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f1_inval_reg <= 1'b0;
    end else begin
      f1_valid_reg <= rsp_take;
      f1_id_reg <= m_ptw_rsp_id;
      f1_status_reg <= m_ptw_rsp_status;
      f1_pte_reg <= m_ptw_rsp_pte;
      f1_level_reg <= m_ptw_rsp_level;
      f1_inval_reg <= walk_inval_reg[m_ptw_rsp_id] || walk_inval_event;
      f1_vpn_reg <= walk_vpn_reg[m_ptw_rsp_id*VPN_W+:VPN_W];
    end
  end

  // fill formation
  // the slot keeps its vpn until f1 frees it, so the copy taken with the response stays exact
  wire [VPN_W-1:0] f1_vpn = f1_vpn_reg;
  wire [43:0] f1_ppn_full = f1_pte_reg[53:10];
  wire [VPN_W-1:0] f1_level_mask = level_mask(f1_level_reg);
  wire [PPN_W-1:0] f1_base_ppn = f1_ppn_full[PPN_W-1:0] & ~vpn_to_ppn(f1_level_mask);
  wire [PPN_W-1:0] f1_page_ppn = f1_base_ppn | vpn_to_ppn(f1_vpn & f1_level_mask);
  wire [2:0] f1_attr;
  wire f1_uniform;
  wire f1_split = (f1_level_reg != 2'd0) && !f1_uniform;
  wire f1_small = (f1_level_reg == 2'd0) || f1_split;
  wire [PPN_W-1:0] f1_ppn = f1_small ? f1_page_ppn : f1_base_ppn;
  wire [5:0] f1_perm;
  assign f1_perm[PERM_R] = f1_pte_reg[`DVL_PTE_R];
  assign f1_perm[PERM_W] = f1_pte_reg[`DVL_PTE_W];
  assign f1_perm[PERM_X] = f1_pte_reg[`DVL_PTE_X];
  assign f1_perm[PERM_U] = f1_pte_reg[`DVL_PTE_U];
  assign f1_perm[PERM_A] = f1_pte_reg[`DVL_PTE_A];
  assign f1_perm[PERM_D] = f1_pte_reg[`DVL_PTE_D];
  wire [SIG_IDX_W-1:0] f1_sig = sig_fold({f1_ppn, 6'd0});
  wire f1_big = ppn_beyond(f1_ppn_full);

  // multi-hit and table flushes
  reg ld_flush_all;
  wire st_flush_all;
  wire flush_all = ld_flush_all || st_flush_all || table_write;
  wire array_write = f1_ok || sfence_fire || flush_all;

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
      .fill_level(f1_level_reg),
      .fill_attr(f1_attr),
      .fill_uniform(f1_uniform)
  );

  // arrays
  wire [2*VPN_W-1:0] lookup_vpn;
  wire [2*TLB_WAYS-1:0] lookup_way_hit;
  wire [2*TLB_SP-1:0] lookup_sp_hit;
  wire [2*SET_W-1:0] read_set;
  wire [3:0] read_page;
  wire [2*TLB_WAYS-1:0] read_way;
  wire [2*TLB_SP-1:0] read_sp;
  wire [2*PPN_W-1:0] read_ppn;
  wire [11:0] read_perm;
  wire [5:0] read_attr;
  wire [2*SIG_IDX_W-1:0] read_sig;
  wire [1:0] read_big;
  wire [3:0] read_level;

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
      .fill_global(f1_pte_reg[`DVL_PTE_G]),
      .fill_level(f1_level_reg),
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

  assign s_sfence_ready = !rst && !f1_valid_reg;
  assign sfence_fire = s_sfence_valid && s_sfence_ready;

  // commit point, for the release of non-idempotent requests
  reg commit_any_reg;
  reg [AGE_W-1:0] commit_age_reg;

  always @(posedge clk) begin
    if (rst) begin
      commit_any_reg <= 1'b0;
    end else if (s_commit_valid) begin
      commit_any_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s_commit_valid) begin
      commit_age_reg <= s_commit_age;
    end
  end

  // load pipeline registers
  reg l1_valid_reg;
  reg [PARK_W-1:0] l1_entry_reg;
  reg [AGE_W-1:0] l1_age_reg;
  reg [`DVL_REQ_W-1:0] l1_kind_reg;
  reg [63:0] l1_vaddr_reg;
  reg [SLOT_W-1:0] l1_slot_reg;
  reg l1_dead_reg;
  reg l1_fault_reg;
  reg l1_fault_page_reg;

  reg l2_valid_reg;
  reg [PARK_W-1:0] l2_entry_reg;
  reg [AGE_W-1:0] l2_age_reg;
  reg [`DVL_REQ_W-1:0] l2_kind_reg;
  // the canonical check and the fold were taken in t1
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] l2_vaddr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SLOT_W-1:0] l2_slot_reg;
  reg l2_dead_reg;
  reg l2_fault_reg;
  reg l2_fault_page_reg;
  reg l2_stale_reg;
  reg l2_hit_stale_reg;
  reg [TLB_WAYS-1:0] l2_way_reg;
  reg [TLB_SP-1:0] l2_sp_reg;
  reg l2_hit_reg;
  reg l2_multi_reg;
  reg l2_noncanon_reg;
  reg l2_bare_reg;
  reg l2_bare_big_reg;
  reg [2:0] l2_bare_attr_reg;
  reg [SIG_IDX_W-1:0] l2_bare_sig_reg;
  reg [FOLDS_W-1:0] l2_folds_reg;
  reg [NWALK-1:0] l2_wmatch_reg;
  reg l2_same_ld_reg;
  reg l2_same_st_reg;
  reg [SQ_DEPTH-1:0] l2_older_reg;
  reg l2_ni_go_reg;

  // walk slots allocated last cycle, for requests whose t1 missed them
  reg ld_new_valid_reg;
  reg [WALK_W-1:0] ld_new_id_reg;
  reg st_new_valid_reg;
  reg [WALK_W-1:0] st_new_id_reg;

  // store port outputs used by the shared t1, t2 and walk logic
  // only the page number is used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] st_t1_vaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire s2_valid;
  wire [VPN_W-1:0] s2_vpn;
  wire [TLB_WAYS-1:0] s2_way;
  wire [TLB_SP-1:0] s2_sp;
  wire st_alloc_need;
  wire st_busy;

  wire [VPN_W-1:0] l2_vpn = l2_vaddr_reg[47:12];
  wire [VPN_W-1:0] l1_vpn = l1_vaddr_reg[47:12];
  wire [VPN_W-1:0] st_t1_vpn = st_t1_vaddr[47:12];

  // t1, both ports
  assign lookup_vpn = {st_t1_vpn, l1_vpn};
  assign direct_pn  = {st_t1_vaddr[PA_W-1:12], l1_vaddr_reg[PA_W-1:12]};

  reg [NWALK-1:0] l1_wmatch;
  reg [NWALK-1:0] st_t1_wmatch;
  integer w;

  always @* begin
    for (w = 0; w < NWALK; w = w + 1) begin
      l1_wmatch[w] = walk_busy_reg[w] && !walk_inval_reg[w] && !(f1_valid_reg && (f1_id_reg == w[WALK_W-1:0]))
          && (walk_vpn_reg[w*VPN_W+:VPN_W] == l1_vpn);
      st_t1_wmatch[w] = walk_busy_reg[w] && !walk_inval_reg[w] && !(f1_valid_reg && (f1_id_reg == w[WALK_W-1:0]))
          && (walk_vpn_reg[w*VPN_W+:VPN_W] == st_t1_vpn);
    end
  end

  wire [TLB_WAYS-1:0] l1_way_hit = lookup_way_hit[0+:TLB_WAYS];
  wire [TLB_SP-1:0] l1_sp_hit = lookup_sp_hit[0+:TLB_SP];
  wire l1_multi = two_or_more({l1_sp_hit, l1_way_hit});
  wire l1_hit = ((|l1_way_hit) || (|l1_sp_hit)) && !l1_multi;

  reg [SQ_DEPTH-1:0] l1_older;
  reg [SQ_DEPTH-1:0] l2_older_now;
  integer q;

  always @* begin
    for (q = 0; q < SQ_DEPTH; q = q + 1) begin
      l1_older[q] = age_younger(l1_age_reg, sq_sig_age[q*AGE_W+:AGE_W]);
      l2_older_now[q] = age_younger(l2_age_reg, sq_sig_age[q*AGE_W+:AGE_W]);
    end
  end

  // A non-idempotent request goes out only from the head slot of a committed op. Both
  // conditions hold until the slot is filled, so they are taken in t1.
  wire l1_ni_go = (slot_head == l1_slot_reg) && commit_any_reg && !age_younger(
      l1_age_reg, commit_age_reg
  );

  // load t2
  reg tk_valid_reg;
  wire ld_stall = tk_valid_reg && !tk_ready;
  wire ld_eval = l2_valid_reg && !ld_stall;
  wire ld_dead_now = l2_dead_reg || killed_by_flush(
      l2_age_reg, s_flush_valid, s_flush_age
  ) || (cancel_valid && (cancel_age == l2_age_reg));
  wire ld_prefetch = (l2_kind_reg == `DVL_REQ_PREFETCH);

  assign read_set  = {s2_vpn[SET_W+1:2], l2_vaddr_reg[SET_W+13:14]};
  assign read_page = {s2_vpn[1:0], l2_vaddr_reg[13:12]};
  assign read_way  = {s2_way, l2_way_reg};
  assign read_sp   = {s2_sp, l2_sp_reg};

  wire [PPN_W-1:0] ld_ppn = read_ppn[0+:PPN_W] | vpn_to_ppn(l2_vpn & level_mask(read_level[1:0]));
  wire [5:0] ld_perm = read_perm[5:0];
  wire ld_perm_fault = load_perm_fault(ld_perm, csr_priv, csr_sum, csr_mxr);
  wire [2:0] ld_attr = read_attr[2:0];
  wire [SIG_IDX_W-1:0] ld_sig_idx = read_sig[0+:SIG_IDX_W] ^ l2_folds_reg[read_level[1:0]*SIG_IDX_W+:SIG_IDX_W];
  wire [LINE_W-1:0] ld_line_tr = {ld_ppn, l2_vaddr_reg[11:6]};
  wire [LINE_W-1:0] ld_line_bare = l2_vaddr_reg[PA_W-1:6];

  reg [SQ_DEPTH-1:0] ld_sig_tr;
  reg [SQ_DEPTH-1:0] ld_sig_bare;
  integer sq;

  always @* begin
    for (sq = 0; sq < SQ_DEPTH; sq = sq + 1) begin
      ld_sig_tr[sq] = l2_older_reg[sq] && sq_sig_valid[sq] && sq_sig[sq*SIG_W+{{(32-SIG_IDX_W){1'b0}}, ld_sig_idx}];
      ld_sig_bare[sq] = l2_older_reg[sq] && sq_sig_valid[sq]
          && sq_sig[sq*SIG_W+{{(32-SIG_IDX_W){1'b0}}, l2_bare_sig_reg}];
    end
  end

  // join candidates for each t2
  wire [NWALK-1:0] ld_new_vec = ld_new_valid_reg ? ({{(NWALK - 1) {1'b0}}, 1'b1} << ld_new_id_reg) : {NWALK{1'b0}};
  wire [NWALK-1:0] st_new_vec = st_new_valid_reg ? ({{(NWALK - 1) {1'b0}}, 1'b1} << st_new_id_reg) : {NWALK{1'b0}};
  wire [NWALK-1:0] ld_join_vec = l2_wmatch_reg | ({NWALK{l2_same_ld_reg}} & ld_new_vec)
      | ({NWALK{l2_same_st_reg}} & st_new_vec);
  wire [WALK_W-1:0] ld_join_id = first_one_walk(ld_join_vec);
  wire ld_join_ok = walk_busy_reg[ld_join_id] && !(f1_valid_reg && (f1_id_reg == ld_join_id));

  // free walk slots
  wire [NWALK-1:0] walk_free = ~walk_busy_reg;
  wire [WALK_W-1:0] free_first = first_one_walk(walk_free);
  wire [NWALK-1:0] walk_free_rest = walk_free & ~({{(NWALK - 1) {1'b0}}, 1'b1} << free_first);
  wire [WALK_W-1:0] free_second = first_one_walk(walk_free_rest);
  wire same_vpn_t2 = (l2_vpn == s2_vpn);

  reg ld_alloc_need;
  reg st_alloc;
  reg ld_alloc;
  reg [WALK_W-1:0] ld_alloc_id;
  reg ld_alloc_shared;

  always @* begin
    st_alloc = st_alloc_need && (|walk_free);
    ld_alloc = 1'b0;
    ld_alloc_shared = 1'b0;
    ld_alloc_id = free_first;
    if (ld_alloc_need) begin
      if (st_alloc_need && same_vpn_t2) begin
        ld_alloc_shared = st_alloc;
      end else if (st_alloc) begin
        ld_alloc = |walk_free_rest;
        ld_alloc_id = free_second;
      end else begin
        ld_alloc = |walk_free;
      end
    end
  end

  // load t2 decision
  reg ld_emit;
  reg [`DVL_FILL_W-1:0] ld_emit_fill;
  reg [`DVL_CAUSE_W-1:0] ld_emit_cause;
  reg [LINE_W-1:0] ld_emit_line;
  reg ld_emit_ni;
  reg ld_fault_pulse;
  reg ld_done;
  reg ld_park;
  reg ld_park_walk;
  reg [WALK_W-1:0] ld_park_walk_id;
  reg ld_park_noslot;
  reg [SQ_DEPTH-1:0] ld_park_sig;
  reg ld_park_ready;
  reg ld_park_ni;

  always @* begin
    ld_emit = 1'b0;
    ld_emit_fill = `DVL_FILL_LIVE;
    ld_emit_cause = {`DVL_CAUSE_W{1'b0}};
    ld_emit_line = ld_line_tr;
    ld_emit_ni = 1'b0;
    ld_fault_pulse = 1'b0;
    ld_done = 1'b0;
    ld_park = 1'b0;
    ld_park_walk = 1'b0;
    ld_park_walk_id = ld_join_id;
    ld_park_noslot = 1'b0;
    ld_park_sig = {SQ_DEPTH{1'b0}};
    ld_park_ready = 1'b0;
    ld_park_ni = 1'b0;
    ld_alloc_need = 1'b0;
    ld_flush_all = 1'b0;
    if (ld_eval) begin
      if (ld_dead_now) begin
        ld_emit = !ld_prefetch;
        ld_emit_fill = `DVL_FILL_DEAD;
      end else if (l2_kind_reg == `DVL_REQ_MISALIGN) begin
        ld_emit = 1'b1;
        ld_emit_fill = `DVL_FILL_FAULT;
        ld_emit_cause = `DVL_CAUSE_LD_MISALIGN;
      end else if (l2_kind_reg == `DVL_REQ_END) begin
        ld_emit = 1'b1;
        ld_emit_fill = `DVL_FILL_END;
      end else if (l2_fault_reg) begin
        ld_emit = 1'b1;
        ld_emit_fill = `DVL_FILL_FAULT;
        ld_emit_cause = l2_fault_page_reg ? `DVL_CAUSE_LD_PAGE : `DVL_CAUSE_LD_ACCESS;
        ld_fault_pulse = 1'b1;
      end else if (l2_bare_reg) begin
        if (ld_prefetch) begin
          ld_emit = 1'b0;
        end else if (l2_stale_reg) begin
          ld_park = 1'b1;
          ld_park_ready = 1'b1;
        end else if (l2_bare_big_reg || l2_bare_attr_reg[ATTR_NOLOAD]) begin
          ld_emit = 1'b1;
          ld_emit_fill = `DVL_FILL_FAULT;
          ld_emit_cause = `DVL_CAUSE_LD_ACCESS;
          ld_fault_pulse = 1'b1;
        end else if (ld_sig_bare != {SQ_DEPTH{1'b0}}) begin
          ld_park = 1'b1;
          ld_park_sig = ld_sig_bare;
        end else if (l2_bare_attr_reg[ATTR_NI] && !l2_ni_go_reg) begin
          ld_park = 1'b1;
          ld_park_ni = 1'b1;
        end else begin
          ld_emit = 1'b1;
          ld_emit_line = ld_line_bare;
          ld_emit_ni = l2_bare_attr_reg[ATTR_NI];
        end
      end else if (l2_noncanon_reg) begin
        if (!ld_prefetch) begin
          ld_emit = 1'b1;
          ld_emit_fill = `DVL_FILL_FAULT;
          ld_emit_cause = `DVL_CAUSE_LD_PAGE;
          ld_fault_pulse = 1'b1;
        end
      end else if (l2_hit_reg ? l2_hit_stale_reg : l2_stale_reg) begin
        ld_park = !ld_prefetch;
        ld_park_ready = 1'b1;
      end else if (!l2_hit_reg) begin
        ld_flush_all = l2_multi_reg;
        if (ld_join_vec != {NWALK{1'b0}}) begin
          ld_park = !ld_prefetch;
          ld_park_walk = ld_join_ok;
          ld_park_ready = !ld_join_ok;
        end else begin
          ld_alloc_need = 1'b1;
          ld_park = !ld_prefetch;
          ld_park_walk = ld_alloc || ld_alloc_shared;
          ld_park_walk_id = ld_alloc_shared ? free_first : ld_alloc_id;
          ld_park_noslot = !ld_alloc && !ld_alloc_shared;
          ld_park_ready = !ld_alloc && !ld_alloc_shared && f1_valid_reg;
        end
      end else if (ld_prefetch) begin
        ld_emit = 1'b0;
      end else if (ld_perm_fault) begin
        ld_emit = 1'b1;
        ld_emit_fill = `DVL_FILL_FAULT;
        ld_emit_cause = `DVL_CAUSE_LD_PAGE;
        ld_fault_pulse = 1'b1;
      end else if (read_big[0] || ld_attr[ATTR_NOLOAD]) begin
        ld_emit = 1'b1;
        ld_emit_fill = `DVL_FILL_FAULT;
        ld_emit_cause = `DVL_CAUSE_LD_ACCESS;
        ld_fault_pulse = 1'b1;
      end else if (ld_sig_tr != {SQ_DEPTH{1'b0}}) begin
        ld_park = 1'b1;
        ld_park_sig = ld_sig_tr;
      end else if (ld_attr[ATTR_NI] && !l2_ni_go_reg) begin
        ld_park = 1'b1;
        ld_park_ni = 1'b1;
      end else begin
        ld_emit = 1'b1;
        ld_emit_ni = ld_attr[ATTR_NI];
      end
      ld_done = !ld_park;
    end
  end

  // park queue
  wire park_alloc_ok;
  wire [PARK_W-1:0] park_alloc_index;
  wire release_valid;
  wire [PARK_W-1:0] release_index;
  wire [AGE_W-1:0] release_age;
  wire [`DVL_REQ_W-1:0] release_kind;
  wire [63:0] release_vaddr;
  wire [SLOT_W-1:0] release_slot;
  wire release_dead;
  wire release_fault;
  wire release_fault_page;
  wire park_busy;

  wire l1_advance = l1_valid_reg && !(l2_valid_reg && ld_stall);
  wire l1_open = !l1_valid_reg || l1_advance;
  wire take_release = release_valid && l1_open && !rst;
  assign ldreq_ready = l1_open && !release_valid && park_alloc_ok && !rst;
  wire take_new = ldreq_valid && ldreq_ready;

  dvl_tlb_park #(
      .NPARK(NPARK),
      .NWALK(NWALK),
      .SQ_DEPTH(SQ_DEPTH),
      .AGE_W(AGE_W),
      .SLOT_W(SLOT_W),
      .PARK_W(PARK_W),
      .WALK_W(WALK_W)
  ) u_park (
      .clk(clk),
      .rst(rst),
      .flush_valid(s_flush_valid),
      .flush_age(s_flush_age),
      .cancel_valid(cancel_valid),
      .cancel_age(cancel_age),
      .alloc_valid(take_new),
      .alloc_age(ldreq_age),
      .alloc_kind(ldreq_kind),
      .alloc_vaddr(ldreq_vaddr),
      .alloc_slot(ldreq_slot),
      .alloc_ok(park_alloc_ok),
      .alloc_index(park_alloc_index),
      .park_valid(ld_park),
      .park_index(l2_entry_reg),
      .park_walk(ld_park_walk),
      .park_walk_id(ld_park_walk_id),
      .park_noslot(ld_park_noslot),
      .park_sig(ld_park_sig),
      .park_ni(ld_park_ni),
      .park_ready(ld_park_ready),
      .done_valid(ld_done),
      .done_index(l2_entry_reg),
      .release_take(take_release),
      .release_valid(release_valid),
      .release_index(release_index),
      .release_age(release_age),
      .release_kind(release_kind),
      .release_vaddr(release_vaddr),
      .release_slot(release_slot),
      .release_dead(release_dead),
      .release_fault(release_fault),
      .release_fault_page(release_fault_page),
      .walk_rsp_valid(rsp_take),
      .walk_rsp_id(m_ptw_rsp_id),
      .walk_event_valid(f1_valid_reg),
      .walk_event_id(f1_id_reg),
      .walk_event_fault(f1_fault),
      .walk_event_page(f1_fault_page),
      .sq_sig_valid(sq_sig_valid),
      .slot_head(slot_head),
      .commit_any(commit_any_reg),
      .commit_age(commit_age_reg),
      .busy(park_busy)
  );

  // load t1 register
  always @(posedge clk) begin
    if (rst) begin
      l1_valid_reg <= 1'b0;
    end else if (take_release) begin
      l1_valid_reg <= 1'b1;
      l1_entry_reg <= release_index;
      l1_age_reg <= release_age;
      l1_kind_reg <= release_kind;
      l1_vaddr_reg <= release_vaddr;
      l1_slot_reg <= release_slot;
      l1_dead_reg <= release_dead || killed_by_flush(
          release_age, s_flush_valid, s_flush_age
      ) || (cancel_valid && (cancel_age == release_age));
      l1_fault_reg <= release_fault;
      l1_fault_page_reg <= release_fault_page;
    end else if (take_new) begin
      l1_valid_reg <= 1'b1;
      l1_entry_reg <= park_alloc_index;
      l1_age_reg <= ldreq_age;
      l1_kind_reg <= ldreq_kind;
      l1_vaddr_reg <= ldreq_vaddr;
      l1_slot_reg <= ldreq_slot;
      l1_dead_reg <= load_kill_new;
      l1_fault_reg <= 1'b0;
      l1_fault_page_reg <= 1'b0;
    end else if (l1_advance) begin
      l1_valid_reg <= 1'b0;
    end else if (l1_valid_reg) begin
      l1_dead_reg <= l1_dead_reg || killed_by_flush(l1_age_reg, s_flush_valid, s_flush_age) ||
          (cancel_valid && (cancel_age == l1_age_reg));
    end
  end

  // load t2 register
  wire walk_alloc_now = st_alloc || ld_alloc;

  // A 4 KB fill changes the payload of its own set and page only, and t2 reads a hit through
  // exactly that payload, so a t1 hit elsewhere needs no second pass.
  wire l1_fill_elsewhere = (f1_level_reg == 2'd0) && (f1_vpn[SET_W+1:0] != l1_vpn[SET_W+1:0]);
  wire l1_hit_stale = sfence_fire || flush_all || (f1_ok && !l1_fill_elsewhere);

  always @(posedge clk) begin
    if (rst) begin
      l2_valid_reg <= 1'b0;
    end else if (l1_advance) begin
      l2_valid_reg <= 1'b1;
      l2_entry_reg <= l1_entry_reg;
      l2_age_reg <= l1_age_reg;
      l2_kind_reg <= l1_kind_reg;
      l2_vaddr_reg <= l1_vaddr_reg;
      l2_slot_reg <= l1_slot_reg;
      l2_dead_reg <= l1_dead_reg || killed_by_flush(
          l1_age_reg, s_flush_valid, s_flush_age
      ) || (cancel_valid && (cancel_age == l1_age_reg));
      l2_fault_reg <= l1_fault_reg;
      l2_fault_page_reg <= l1_fault_page_reg;
      l2_stale_reg <= array_write;
      l2_hit_stale_reg <= l1_hit_stale;
      l2_way_reg <= l1_way_hit;
      l2_sp_reg <= l1_sp_hit;
      l2_hit_reg <= l1_hit;
      l2_multi_reg <= l1_multi;
      l2_noncanon_reg <= noncanonical(l1_vaddr_reg[63:38], csr_satp_mode);
      l2_bare_reg <= bare_mode;
      l2_bare_big_reg <= (l1_vaddr_reg >> PA_W) != 64'd0;
      l2_bare_attr_reg <= direct_attr[2:0];
      l2_bare_sig_reg <= sig_fold(l1_vaddr_reg[PA_W-1:6]);
      l2_folds_reg <= page_folds(l1_vaddr_reg[38:6]);
      l2_wmatch_reg <= l1_wmatch;
      l2_same_ld_reg <= l2_valid_reg && (l2_vpn == l1_vpn);
      l2_same_st_reg <= s2_valid && (s2_vpn == l1_vpn);
      l2_older_reg <= l1_older;
      l2_ni_go_reg <= l1_ni_go;
    end else if (ld_eval) begin
      l2_valid_reg <= 1'b0;
    end else if (l2_valid_reg) begin
      l2_dead_reg <= ld_dead_now;
      l2_stale_reg <= l2_stale_reg || array_write || walk_alloc_now;
      l2_hit_stale_reg <= l2_hit_stale_reg || array_write;
      l2_wmatch_reg <= ld_join_vec;
      // a store entry can be freed and taken by a younger store while t2 is held
      l2_older_reg <= l2_older_now;
      l2_same_ld_reg <= 1'b0;
      l2_same_st_reg <= 1'b0;
    end
  end

  // load output
  reg [AGE_W-1:0] tk_age_reg;
  reg [SLOT_W-1:0] tk_slot_reg;
  reg [`DVL_FILL_W-1:0] tk_fill_reg;
  reg [`DVL_CAUSE_W-1:0] tk_cause_reg;
  reg [LINE_W-1:0] tk_line_reg;
  reg tk_ni_reg;
  reg ld_fault_valid_reg;
  reg [AGE_W-1:0] ld_fault_age_reg;
  wire tk_kill = killed_by_flush(
      tk_age_reg, s_flush_valid, s_flush_age
  ) || (cancel_valid && (cancel_age == tk_age_reg));

  always @(posedge clk) begin
    if (rst) begin
      tk_valid_reg <= 1'b0;
      ld_fault_valid_reg <= 1'b0;
    end else begin
      if (ld_emit) begin
        tk_valid_reg <= 1'b1;
        tk_age_reg <= l2_age_reg;
        tk_slot_reg <= l2_slot_reg;
        tk_fill_reg <= ld_emit_fill;
        tk_cause_reg <= ld_emit_cause;
        tk_line_reg <= ld_emit_line;
        tk_ni_reg <= ld_emit_ni;
      end else if (tk_ready) begin
        tk_valid_reg <= 1'b0;
      end else if (tk_valid_reg && tk_kill) begin
        tk_fill_reg <= `DVL_FILL_DEAD;
      end
      ld_fault_valid_reg <= ld_fault_pulse;
      ld_fault_age_reg   <= l2_age_reg;
    end
  end

  assign tk_valid = tk_valid_reg;
  assign tk_age = tk_age_reg;
  assign tk_slot = tk_slot_reg;
  assign tk_fill = tk_fill_reg;
  assign tk_cause = tk_cause_reg;
  assign tk_line = tk_line_reg;
  assign tk_ni = tk_ni_reg;
  assign ld_fault_valid = ld_fault_valid_reg;
  assign ld_fault_age = ld_fault_age_reg;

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
      .ld_t2_valid(l2_valid_reg),
      .ld_t2_vpn(l2_vpn),
      .walk_busy(walk_busy_reg),
      .walk_free_any(|walk_free),
      .free_first(free_first),
      .ld_new_vec(ld_new_vec),
      .st_new_vec(st_new_vec),
      .f1_valid(f1_valid_reg),
      .f1_id(f1_id_reg),
      .f1_fault(f1_fault),
      .f1_fault_page(f1_fault_page),
      .st_alloc(st_alloc),
      .st_alloc_need(st_alloc_need),
      .st_flush_all(st_flush_all),
      .busy(st_busy)
  );

  // walk slot state
  reg req_hold_reg;
  reg [WALK_W-1:0] req_hold_id_reg;
  wire [WALK_W-1:0] req_id = req_hold_reg ? req_hold_id_reg : first_one_walk(
      walk_busy_reg & ~walk_sent_reg
  );
  assign m_ptw_req_valid = |(walk_busy_reg & ~walk_sent_reg);
  assign m_ptw_req_id = req_id;
  assign m_ptw_req_vpn = walk_vpn_reg[req_id*VPN_W+:VPN_W];

  reg [NWALK-1:0] walk_busy_next;
  reg [NWALK-1:0] walk_sent_next;
  reg [NWALK-1:0] walk_inval_next;

  always @* begin
    walk_busy_next  = walk_busy_reg;
    walk_sent_next  = walk_sent_reg;
    walk_inval_next = walk_inval_reg;
    if (m_ptw_req_valid && m_ptw_req_ready) walk_sent_next[req_id] = 1'b1;
    if (f1_valid_reg) walk_busy_next[f1_id_reg] = 1'b0;
    if (st_alloc) begin
      walk_busy_next[free_first]  = 1'b1;
      walk_sent_next[free_first]  = 1'b0;
      walk_inval_next[free_first] = 1'b0;
    end
    if (ld_alloc) begin
      walk_busy_next[ld_alloc_id]  = 1'b1;
      walk_sent_next[ld_alloc_id]  = 1'b0;
      walk_inval_next[ld_alloc_id] = 1'b0;
    end
    if (walk_inval_event) walk_inval_next = walk_inval_next | walk_busy_next;
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_busy_reg <= {NWALK{1'b0}};
      walk_sent_reg <= {NWALK{1'b0}};
      walk_inval_reg <= {NWALK{1'b0}};
      req_hold_reg <= 1'b0;
      ld_new_valid_reg <= 1'b0;
      st_new_valid_reg <= 1'b0;
    end else begin
      walk_busy_reg <= walk_busy_next;
      walk_sent_reg <= walk_sent_next;
      walk_inval_reg <= walk_inval_next;
      req_hold_reg <= m_ptw_req_valid && !m_ptw_req_ready;
      req_hold_id_reg <= req_id;
      ld_new_valid_reg <= ld_alloc || ld_alloc_shared;
      ld_new_id_reg <= ld_alloc_shared ? free_first : ld_alloc_id;
      st_new_valid_reg <= st_alloc;
      st_new_id_reg <= free_first;
    end
  end

  always @(posedge clk) begin
    if (st_alloc) walk_vpn_reg[free_first*VPN_W+:VPN_W] <= s2_vpn;
    if (ld_alloc) walk_vpn_reg[ld_alloc_id*VPN_W+:VPN_W] <= l2_vpn;
  end

  assign idle = !l1_valid_reg && !l2_valid_reg && !park_busy && !st_busy
      && !tk_valid_reg && !ld_fault_valid_reg && !f1_valid_reg
      && (walk_busy_reg == {NWALK{1'b0}});

endmodule
