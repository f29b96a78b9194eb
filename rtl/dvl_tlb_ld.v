`include "dvl_defs.vh"

module dvl_tlb_ld #(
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
    csr_satp_mode,
    csr_priv,
    csr_sum,
    csr_mxr,
    bare_mode,
    l1_vaddr,
    l1_way_hit,
    l1_sp_hit,
    l1_wmatch,
    direct_attr,
    array_write,
    sfence_fire,
    flush_all,
    l2_valid,
    l2_vpn,
    l2_way,
    l2_sp,
    read_ppn,
    read_perm,
    read_attr,
    read_sig,
    read_big,
    read_level,
    rsp_take,
    rsp_id,
    f1_valid,
    f1_id,
    f1_ok,
    f1_fault,
    f1_fault_page,
    f1_vpn,
    f1_level,
    walk_busy,
    free_first,
    ld_new_vec,
    st_new_vec,
    ld_alloc,
    ld_alloc_id,
    ld_alloc_shared,
    st_alloc,
    ld_alloc_need,
    ld_flush_all,
    s2_valid,
    s2_vpn,
    busy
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

  // requests
  input ldreq_valid;
  output ldreq_ready;
  input [AGE_W-1:0] ldreq_age;
  input [`DVL_REQ_W-1:0] ldreq_kind;
  input ldreq_dead;
  input [63:0] ldreq_vaddr;
  input [5:0] ldreq_vend_ofs;
  input [SLOT_W-1:0] ldreq_slot;

  // fills to the trackers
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

  // translation control
  input [3:0] csr_satp_mode;
  input [1:0] csr_priv;
  input csr_sum;
  input csr_mxr;
  input bare_mode;

  // t1 lookup
  output [63:0] l1_vaddr;
  input [TLB_WAYS-1:0] l1_way_hit;
  input [TLB_SP-1:0] l1_sp_hit;
  input [NWALK-1:0] l1_wmatch;
  input [2:0] direct_attr;
  input array_write;
  input sfence_fire;
  input flush_all;

  // t2 read
  output l2_valid;
  output [`DVL_VPN_W-1:0] l2_vpn;
  output [TLB_WAYS-1:0] l2_way;
  output [TLB_SP-1:0] l2_sp;
  input [PA_W-13:0] read_ppn;
  input [5:0] read_perm;
  input [2:0] read_attr;
  input [SIG_IDX_W-1:0] read_sig;
  input read_big;
  input [1:0] read_level;

  // walks
  input rsp_take;
  input [WALK_W-1:0] rsp_id;
  input f1_valid;
  input [WALK_W-1:0] f1_id;
  input f1_ok;
  input f1_fault;
  input f1_fault_page;
  // only the set and page bits of the fill are compared
  /* verilator lint_off UNUSEDSIGNAL */
  input [`DVL_VPN_W-1:0] f1_vpn;
  /* verilator lint_on UNUSEDSIGNAL */
  input [1:0] f1_level;
  input [NWALK-1:0] walk_busy;
  input [WALK_W-1:0] free_first;
  input [NWALK-1:0] ld_new_vec;
  input [NWALK-1:0] st_new_vec;
  input ld_alloc;
  input [WALK_W-1:0] ld_alloc_id;
  input ld_alloc_shared;
  input st_alloc;
  output reg ld_alloc_need;
  output reg ld_flush_all;

  // store t2
  input s2_valid;
  input [`DVL_VPN_W-1:0] s2_vpn;

  output busy;

  localparam VPN_W = `DVL_VPN_W;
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

  `include "dvl_tlb_func.vh"

  wire load_kill_new = ldreq_dead || killed_by_flush(
      ldreq_age, s_flush_valid, s_flush_age
  ) || (cancel_valid && (cancel_age == ldreq_age));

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
  reg [5:0] l1_vend_ofs_reg;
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
  reg [5:0] l2_vend_ofs_reg;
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

  assign l1_vaddr = l1_vaddr_reg;
  assign l2_vpn   = l2_vaddr_reg[47:12];
  wire [VPN_W-1:0] l1_vpn = l1_vaddr_reg[47:12];

  // t1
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

  assign l2_valid = l2_valid_reg;
  assign l2_way = l2_way_reg;
  assign l2_sp = l2_sp_reg;

  wire [PPN_W-1:0] ld_ppn = read_ppn | vpn_to_ppn(l2_vpn & level_mask(read_level));
  wire [5:0] ld_perm = read_perm;
  wire ld_perm_fault = load_perm_fault(ld_perm, csr_priv, csr_sum, csr_mxr);
  wire [2:0] ld_attr = read_attr;
  wire [SIG_IDX_W-1:0] ld_sig_idx = read_sig ^ l2_folds_reg[read_level*SIG_IDX_W+:SIG_IDX_W];
  wire [LINE_W-1:0] ld_line_tr = {ld_ppn, l2_vaddr_reg[11:6]};
  wire [LINE_W-1:0] ld_line_bare = l2_vaddr_reg[PA_W-1:6];

  // store page records, compared beside the signature lookup from the same ppn. A record holds
  // the request when their byte ranges in the page meet.
  wire [11:0] ld_first_ofs = l2_vaddr_reg[11:0];
  wire [11:0] ld_last_ofs = {l2_vaddr_reg[11:6], l2_vend_ofs_reg};
  reg [SQ_DEPTH*SQ_PAGES-1:0] ld_in_range;
  reg [SQ_DEPTH*SQ_PAGES-1:0] ld_in_page_tr;
  reg [SQ_DEPTH*SQ_PAGES-1:0] ld_in_page_bare;
  integer rec;

  always @* begin
    for (rec = 0; rec < SQ_DEPTH * SQ_PAGES; rec = rec + 1) begin
      ld_in_range[rec] = sq_page_valid[rec] && (ld_last_ofs >= sq_page_lo[rec*12+:12])
          && (ld_first_ofs <= sq_page_hi[rec*12+:12]);
      ld_in_page_tr[rec] = ld_in_range[rec] && (sq_page[rec*PPN_W+:PPN_W] == ld_ppn);
      ld_in_page_bare[rec] = ld_in_range[rec] && (sq_page[rec*PPN_W+:PPN_W] == l2_vaddr_reg[PA_W-1:12]);
    end
  end

  reg [SQ_DEPTH-1:0] ld_sig_tr;
  reg [SQ_DEPTH-1:0] ld_sig_bare;
  integer sq;

  always @* begin
    for (sq = 0; sq < SQ_DEPTH; sq = sq + 1) begin
      ld_sig_tr[sq] = l2_older_reg[sq] && sq_sig_valid[sq] && sq_sig[sq*SIG_W+{{(32-SIG_IDX_W){1'b0}}, ld_sig_idx}]
          && (sq_many[sq] || (ld_in_page_tr[sq*SQ_PAGES+:SQ_PAGES] != {SQ_PAGES{1'b0}}));
      ld_sig_bare[sq] = l2_older_reg[sq] && sq_sig_valid[sq]
          && sq_sig[sq*SIG_W+{{(32-SIG_IDX_W){1'b0}}, l2_bare_sig_reg}]
          && (sq_many[sq] || (ld_in_page_bare[sq*SQ_PAGES+:SQ_PAGES] != {SQ_PAGES{1'b0}}));
    end
  end

  // walk join candidates
  wire [NWALK-1:0] ld_join_vec = l2_wmatch_reg | ({NWALK{l2_same_ld_reg}} & ld_new_vec)
      | ({NWALK{l2_same_st_reg}} & st_new_vec);
  wire [WALK_W-1:0] ld_join_id = first_one_walk(ld_join_vec);
  wire ld_join_ok = walk_busy[ld_join_id] && !(f1_valid && (f1_id == ld_join_id));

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
          ld_park_ready = !ld_alloc && !ld_alloc_shared && f1_valid;
        end
      end else if (ld_prefetch) begin
        ld_emit = 1'b0;
      end else if (ld_perm_fault) begin
        ld_emit = 1'b1;
        ld_emit_fill = `DVL_FILL_FAULT;
        ld_emit_cause = `DVL_CAUSE_LD_PAGE;
        ld_fault_pulse = 1'b1;
      end else if (read_big || ld_attr[ATTR_NOLOAD]) begin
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
  wire [5:0] release_vend_ofs;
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
      .alloc_vend_ofs(ldreq_vend_ofs),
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
      .release_vend_ofs(release_vend_ofs),
      .release_slot(release_slot),
      .release_dead(release_dead),
      .release_fault(release_fault),
      .release_fault_page(release_fault_page),
      .walk_rsp_valid(rsp_take),
      .walk_rsp_id(rsp_id),
      .walk_event_valid(f1_valid),
      .walk_event_id(f1_id),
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
      l1_vend_ofs_reg <= release_vend_ofs;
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
      l1_vend_ofs_reg <= ldreq_vend_ofs;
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
  wire l1_fill_elsewhere = (f1_level == 2'd0) && (f1_vpn[SET_W+1:0] != l1_vpn[SET_W+1:0]);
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
      l2_vend_ofs_reg <= l1_vend_ofs_reg;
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
      l2_bare_attr_reg <= direct_attr;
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

  assign busy = l1_valid_reg || l2_valid_reg || park_busy || tk_valid_reg || ld_fault_valid_reg;

endmodule
