`include "dvl_defs.vh"

module dvl_tlb_walk #(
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
    m_ptw_req_valid,
    m_ptw_req_ready,
    m_ptw_req_id,
    m_ptw_req_vpn,
    m_ptw_rsp_valid,
    m_ptw_rsp_id,
    m_ptw_rsp_status,
    m_ptw_rsp_pte,
    m_ptw_rsp_level,
    csr_change,
    sfence_fire,
    table_write,
    rsp_take,
    f1_valid,
    f1_id,
    f1_ok,
    f1_fault,
    f1_fault_page,
    f1_vpn,
    f1_level,
    f1_global,
    f1_ppn,
    f1_page_ppn,
    f1_base_ppn,
    f1_perm,
    f1_sig,
    f1_big,
    f1_split,
    f1_uniform,
    l1_vpn,
    st_t1_vpn,
    l1_wmatch,
    st_t1_wmatch,
    ld_alloc_need,
    st_alloc_need,
    l2_vpn,
    s2_vpn,
    walk_busy,
    walk_free_any,
    free_first,
    ld_new_vec,
    st_new_vec,
    ld_alloc,
    ld_alloc_id,
    ld_alloc_shared,
    st_alloc,
    busy
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;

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

  // invalidation
  input csr_change;
  input sfence_fire;
  input table_write;

  // response and fill
  output rsp_take;
  output f1_valid;
  output [WALK_W-1:0] f1_id;
  output f1_ok;
  output f1_fault;
  output f1_fault_page;
  output [`DVL_VPN_W-1:0] f1_vpn;
  output [1:0] f1_level;
  output f1_global;
  output [PA_W-13:0] f1_ppn;
  output [PA_W-13:0] f1_page_ppn;
  output [PA_W-13:0] f1_base_ppn;
  output [5:0] f1_perm;
  output [SIG_IDX_W-1:0] f1_sig;
  output f1_big;
  output f1_split;
  input f1_uniform;

  // t1 matches
  input [`DVL_VPN_W-1:0] l1_vpn;
  input [`DVL_VPN_W-1:0] st_t1_vpn;
  output reg [NWALK-1:0] l1_wmatch;
  output reg [NWALK-1:0] st_t1_wmatch;

  // t2 allocation
  input ld_alloc_need;
  input st_alloc_need;
  input [`DVL_VPN_W-1:0] l2_vpn;
  input [`DVL_VPN_W-1:0] s2_vpn;
  output [NWALK-1:0] walk_busy;
  output walk_free_any;
  output [WALK_W-1:0] free_first;
  output [NWALK-1:0] ld_new_vec;
  output [NWALK-1:0] st_new_vec;
  output reg ld_alloc;
  output reg [WALK_W-1:0] ld_alloc_id;
  output reg ld_alloc_shared;
  output reg st_alloc;

  output busy;

  localparam VPN_W = `DVL_VPN_W;
  localparam PPN_W = PA_W - 12;
  localparam FOLDS_W = 4 * SIG_IDX_W;
  localparam WIDE_W = (PPN_W > VPN_W) ? PPN_W : VPN_W;
  localparam PERM_R = 0;
  localparam PERM_W = 1;
  localparam PERM_X = 2;
  localparam PERM_U = 3;
  localparam PERM_A = 4;
  localparam PERM_D = 5;

  `include "dvl_tlb_func.vh"

  // walk slots
  reg [NWALK-1:0] walk_busy_reg;
  reg [NWALK-1:0] walk_sent_reg;
  reg [NWALK-1:0] walk_inval_reg;
  reg [NWALK*VPN_W-1:0] walk_vpn_reg;

  // response stage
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

  wire walk_inval_event = sfence_fire || csr_change;
  assign rsp_take = m_ptw_rsp_valid && walk_busy_reg[m_ptw_rsp_id] && walk_sent_reg[m_ptw_rsp_id]
      && !(f1_valid_reg && (f1_id_reg == m_ptw_rsp_id)) && !rst;
  wire f1_discard = f1_inval_reg || csr_change || table_write;
  assign f1_ok = f1_valid_reg && (f1_status_reg == `DVL_PTW_OK) && !f1_discard;
  assign f1_fault = f1_valid_reg && (f1_status_reg != `DVL_PTW_OK) && !f1_discard;
  assign f1_fault_page = (f1_status_reg == `DVL_PTW_PAGE_FAULT);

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

  assign f1_valid = f1_valid_reg;
  assign f1_id = f1_id_reg;
  assign f1_level = f1_level_reg;
  assign f1_global = f1_pte_reg[`DVL_PTE_G];

  // fill formation
  // the slot keeps its vpn until f1 frees it, so the copy taken with the response stays exact
  assign f1_vpn = f1_vpn_reg;
  wire [43:0] f1_ppn_full = f1_pte_reg[53:10];
  wire [VPN_W-1:0] f1_level_mask = level_mask(f1_level_reg);
  assign f1_base_ppn = f1_ppn_full[PPN_W-1:0] & ~vpn_to_ppn(f1_level_mask);
  assign f1_page_ppn = f1_base_ppn | vpn_to_ppn(f1_vpn & f1_level_mask);
  assign f1_split = (f1_level_reg != 2'd0) && !f1_uniform;
  wire f1_small = (f1_level_reg == 2'd0) || f1_split;
  assign f1_ppn = f1_small ? f1_page_ppn : f1_base_ppn;
  assign f1_perm[PERM_R] = f1_pte_reg[`DVL_PTE_R];
  assign f1_perm[PERM_W] = f1_pte_reg[`DVL_PTE_W];
  assign f1_perm[PERM_X] = f1_pte_reg[`DVL_PTE_X];
  assign f1_perm[PERM_U] = f1_pte_reg[`DVL_PTE_U];
  assign f1_perm[PERM_A] = f1_pte_reg[`DVL_PTE_A];
  assign f1_perm[PERM_D] = f1_pte_reg[`DVL_PTE_D];
  assign f1_sig = sig_fold({f1_ppn, 6'd0});
  assign f1_big = ppn_beyond(f1_ppn_full);

  // t1 matches, both ports
  integer w;

  always @* begin
    for (w = 0; w < NWALK; w = w + 1) begin
      l1_wmatch[w] = walk_busy_reg[w] && !walk_inval_reg[w] && !(f1_valid_reg && (f1_id_reg == w[WALK_W-1:0]))
          && (walk_vpn_reg[w*VPN_W+:VPN_W] == l1_vpn);
      st_t1_wmatch[w] = walk_busy_reg[w] && !walk_inval_reg[w] && !(f1_valid_reg && (f1_id_reg == w[WALK_W-1:0]))
          && (walk_vpn_reg[w*VPN_W+:VPN_W] == st_t1_vpn);
    end
  end

  // slots allocated last cycle, for requests whose t1 missed them
  reg ld_new_valid_reg;
  reg [WALK_W-1:0] ld_new_id_reg;
  reg st_new_valid_reg;
  reg [WALK_W-1:0] st_new_id_reg;

  assign ld_new_vec = ld_new_valid_reg ? ({{(NWALK - 1) {1'b0}}, 1'b1} << ld_new_id_reg) : {NWALK{1'b0}};
  assign st_new_vec = st_new_valid_reg ? ({{(NWALK - 1) {1'b0}}, 1'b1} << st_new_id_reg) : {NWALK{1'b0}};

  // free slots
  wire [NWALK-1:0] walk_free = ~walk_busy_reg;
  assign free_first = first_one_walk(walk_free);
  wire [NWALK-1:0] walk_free_rest = walk_free & ~({{(NWALK - 1) {1'b0}}, 1'b1} << free_first);
  wire [WALK_W-1:0] free_second = first_one_walk(walk_free_rest);
  wire same_vpn_t2 = (l2_vpn == s2_vpn);

  assign walk_busy = walk_busy_reg;
  assign walk_free_any = |walk_free;

  // the store t2 takes the first free slot, and the load t2 shares it on the same page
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

  // slot state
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

  assign busy = f1_valid_reg || (walk_busy_reg != {NWALK{1'b0}});

endmodule
