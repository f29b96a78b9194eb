`include "dvl_defs.vh"

module dvl_tlb_st #(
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
    csr_satp_mode,
    csr_priv,
    csr_sum,
    bare_mode,
    st_t1_vaddr,
    st_t1_way_hit,
    st_t1_sp_hit,
    st_t1_wmatch,
    direct_attr,
    array_write,
    s2_valid,
    s2_vpn,
    s2_way,
    s2_sp,
    read_ppn,
    read_perm,
    read_attr,
    read_sig,
    read_big,
    read_level,
    ld_t2_valid,
    ld_t2_vpn,
    walk_busy,
    walk_free_any,
    free_first,
    ld_new_vec,
    st_new_vec,
    f1_valid,
    f1_id,
    f1_fault,
    f1_fault_page,
    st_alloc,
    st_alloc_need,
    st_flush_all,
    sfence_fire,
    table_write,
    busy
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;
  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;

  // requests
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

  // pass-1 results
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

  // pass-2 lines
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

  // translation control
  input [3:0] csr_satp_mode;
  input [1:0] csr_priv;
  input csr_sum;
  input bare_mode;

  // t1 lookup
  output [63:0] st_t1_vaddr;
  input [TLB_WAYS-1:0] st_t1_way_hit;
  input [TLB_SP-1:0] st_t1_sp_hit;
  input [NWALK-1:0] st_t1_wmatch;
  input [2:0] direct_attr;
  input array_write;

  // t2 read
  output s2_valid;
  output [`DVL_VPN_W-1:0] s2_vpn;
  output [TLB_WAYS-1:0] s2_way;
  output [TLB_SP-1:0] s2_sp;
  input [PA_W-13:0] read_ppn;
  input [5:0] read_perm;
  input [2:0] read_attr;
  input [SIG_IDX_W-1:0] read_sig;
  input read_big;
  input [1:0] read_level;

  // walks
  input ld_t2_valid;
  input [`DVL_VPN_W-1:0] ld_t2_vpn;
  input [NWALK-1:0] walk_busy;
  input walk_free_any;
  input [WALK_W-1:0] free_first;
  input [NWALK-1:0] ld_new_vec;
  input [NWALK-1:0] st_new_vec;
  input f1_valid;
  input [WALK_W-1:0] f1_id;
  input f1_fault;
  input f1_fault_page;
  input st_alloc;
  output reg st_alloc_need;
  output reg st_flush_all;

  // translation changes
  input sfence_fire;
  input table_write;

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
  localparam ATTR_NI = 0;
  localparam ATTR_NOSTORE = 2;

  `include "dvl_tlb_func.vh"

  // pipeline registers
  reg s1_valid_reg;
  reg [AGE_W-1:0] s1_age_reg;
  reg [SQ_W-1:0] s1_sq_reg;
  reg s1_pass2_reg;
  reg [`DVL_REQ_W-1:0] s1_kind_reg;
  reg s1_last_reg;
  reg [63:0] s1_vaddr_reg;
  reg [63:0] s1_vend_reg;
  reg [VL_W-1:0] s1_elem_reg;
  reg [5:0] s1_ofs_reg;
  reg [MAP_W-1:0] s1_map_reg;
  reg [COUNT_W-1:0] s1_count_reg;
  reg [1:0] s1_eew_reg;
  reg s1_emap_reg;
  reg [VL_W-1:0] s1_seg_reg;
  reg [2:0] s1_field_reg;

  reg s2_valid_reg;
  reg [AGE_W-1:0] s2_age_reg;
  reg [SQ_W-1:0] s2_sq_reg;
  reg s2_pass2_reg;
  reg [`DVL_REQ_W-1:0] s2_kind_reg;
  reg s2_last_reg;
  reg [63:0] s2_vaddr_reg;
  reg [63:0] s2_vend_reg;
  reg [VL_W-1:0] s2_elem_reg;
  reg [5:0] s2_ofs_reg;
  reg [MAP_W-1:0] s2_map_reg;
  reg [COUNT_W-1:0] s2_count_reg;
  reg [1:0] s2_eew_reg;
  reg s2_emap_reg;
  reg [VL_W-1:0] s2_seg_reg;
  reg [2:0] s2_field_reg;
  reg s2_wait_walk_reg;
  reg [WALK_W-1:0] s2_walk_id_reg;
  reg s2_wait_slot_reg;
  reg s2_retry_reg;
  reg s2_fault_reg;
  reg s2_fault_page_reg;
  reg s2_stale_reg;
  reg [TLB_WAYS-1:0] s2_way_reg;
  reg [TLB_SP-1:0] s2_sp_reg;
  reg s2_hit_reg;
  reg s2_multi_reg;
  reg s2_noncanon_reg;
  reg s2_bare_reg;
  reg s2_bare_big_reg;
  reg [2:0] s2_bare_attr_reg;
  reg [SIG_IDX_W-1:0] s2_bare_sig_reg;
  reg [FOLDS_W-1:0] s2_folds_reg;
  reg [NWALK-1:0] s2_wmatch_reg;
  reg s2_same_ld_reg;
  reg s2_same_st_reg;
  reg s2_reuse_reg;

  // held page of the contiguous op in pass 2
  reg hold_valid_reg;
  reg [AGE_W-1:0] hold_age_reg;
  reg [51:0] hold_vpage_reg;
  reg [PPN_W-1:0] hold_ppn_reg;
  reg hold_ni_reg;

  // t1 address, new or retried
  assign s2_vpn = s2_vaddr_reg[47:12];
  wire st_kill_now = killed_by_flush(s2_age_reg, s_flush_valid, s_flush_age);
  wire st_retry_now = s2_valid_reg && s2_retry_reg && !st_kill_now;
  assign st_t1_vaddr = st_retry_now ? s2_vaddr_reg : s1_vaddr_reg;
  wire [VPN_W-1:0] st_t1_vpn = st_t1_vaddr[47:12];
  wire st_t1_multi = two_or_more({st_t1_sp_hit, st_t1_way_hit});
  wire st_t1_hit = ((|st_t1_way_hit) || (|st_t1_sp_hit)) && !st_t1_multi;

  // walk join candidates
  wire [NWALK-1:0] st_join_vec = s2_wmatch_reg | ({NWALK{s2_same_ld_reg}} & ld_new_vec)
      | ({NWALK{s2_same_st_reg}} & st_new_vec);
  wire [WALK_W-1:0] st_join_id = first_one_walk(st_join_vec);
  wire st_join_ok = walk_busy[st_join_id] && !(f1_valid && (f1_id == st_join_id));

  // store t2 conditions
  reg sp_valid_reg;
  reg skid_valid_reg;
  // a line whose held page is dropped while it waits in t2 falls back on its own lookup
  wire st_reuse = s2_reuse_reg && hold_valid_reg;
  wire st_blocked = s2_wait_walk_reg || s2_wait_slot_reg || s2_retry_reg;
  wire st_out_stall = s2_pass2_reg && sp_valid_reg && skid_valid_reg;
  wire st_translate = ((s2_kind_reg == `DVL_REQ_LINE) || (s2_kind_reg == `DVL_REQ_PREFETCH)) && !s2_fault_reg
      && !s2_bare_reg && !s2_noncanon_reg;
  wire st_bare_line = (s2_kind_reg == `DVL_REQ_LINE) && !s2_fault_reg && s2_bare_reg;
  wire st_need_walk = !st_reuse && ((st_translate && (s2_stale_reg || !s2_hit_reg))
      || (st_bare_line && s2_stale_reg));
  wire st_active = s2_valid_reg && !st_blocked && !st_kill_now;
  wire st_can_emit = s2_valid_reg && !st_blocked && !st_need_walk && !st_out_stall;
  wire st_emit = st_can_emit && !st_kill_now;
  wire st_miss = st_active && st_need_walk;
  wire s2_finish = s2_valid_reg && (st_kill_now || st_emit);

  wire [PPN_W-1:0] st_ppn = read_ppn | vpn_to_ppn(s2_vpn & level_mask(read_level));
  wire [5:0] st_perm = read_perm;
  wire st_perm_fault = store_perm_fault(st_perm, csr_priv, csr_sum);
  wire [2:0] st_attr = read_attr;
  wire [SIG_IDX_W-1:0] st_sig_tr = read_sig ^ s2_folds_reg[read_level*SIG_IDX_W+:SIG_IDX_W];

  // store t2 result
  reg st_fault;
  reg [`DVL_CAUSE_W-1:0] st_cause;
  reg [`DVL_FILL_W-1:0] st_fill;
  reg [LINE_W-1:0] st_line;
  reg st_ni;
  reg [SIG_IDX_W-1:0] st_sig_idx;

  always @* begin
    st_fault = 1'b0;
    st_cause = {`DVL_CAUSE_W{1'b0}};
    st_fill = `DVL_FILL_LIVE;
    st_line = {st_ppn, s2_vaddr_reg[11:6]};
    st_ni = 1'b0;
    st_sig_idx = {SIG_IDX_W{1'b0}};
    if (s2_kind_reg == `DVL_REQ_MISALIGN) begin
      st_fault = 1'b1;
      st_cause = `DVL_CAUSE_ST_MISALIGN;
    end else if (s2_kind_reg == `DVL_REQ_END) begin
      st_fill = `DVL_FILL_END;
    end else if (st_reuse) begin
      st_line = {hold_ppn_reg, s2_vaddr_reg[11:6]};
      st_ni   = hold_ni_reg;
    end else if (s2_fault_reg) begin
      st_fault = 1'b1;
      st_cause = s2_fault_page_reg ? `DVL_CAUSE_ST_PAGE : `DVL_CAUSE_ST_ACCESS;
    end else if (s2_bare_reg) begin
      st_line = s2_vaddr_reg[PA_W-1:6];
      if (s2_bare_big_reg || s2_bare_attr_reg[ATTR_NOSTORE]) begin
        st_fault = 1'b1;
        st_cause = `DVL_CAUSE_ST_ACCESS;
      end else begin
        st_ni = s2_bare_attr_reg[ATTR_NI];
        st_sig_idx = s2_bare_sig_reg;
      end
    end else if (s2_noncanon_reg) begin
      st_fault = 1'b1;
      st_cause = `DVL_CAUSE_ST_PAGE;
    end else if (st_perm_fault) begin
      st_fault = 1'b1;
      st_cause = `DVL_CAUSE_ST_PAGE;
    end else if (read_big || st_attr[ATTR_NOSTORE]) begin
      st_fault = 1'b1;
      st_cause = `DVL_CAUSE_ST_ACCESS;
    end else begin
      st_ni = st_attr[ATTR_NI];
      st_sig_idx = st_sig_tr;
    end
    if (st_fault) st_fill = `DVL_FILL_FAULT;
  end

  // store miss handling
  reg st_join;
  reg st_replay;
  reg st_wait_slot;

  always @* begin
    st_alloc_need = 1'b0;
    st_join = 1'b0;
    st_replay = 1'b0;
    st_wait_slot = 1'b0;
    st_flush_all = 1'b0;
    if (st_miss) begin
      if (s2_stale_reg) begin
        st_replay = 1'b1;
      end else if (st_join_vec != {NWALK{1'b0}}) begin
        st_flush_all = s2_multi_reg;
        st_join = st_join_ok;
        st_replay = !st_join_ok;
      end else begin
        st_flush_all = s2_multi_reg;
        st_alloc_need = 1'b1;
        st_wait_slot = !walk_free_any && !f1_valid;
        st_replay = !walk_free_any && f1_valid;
      end
    end
  end

  // A contiguous pass-2 line that translates without a fault sets the held page. The last
  // request of the pass, an sfence.vma or an attribute table write drops it, and so does a flush
  // of its age unless a line that survives the flush sets it again in that cycle.
  wire st_contig = s2_pass2_reg && !s2_emap_reg && (s2_kind_reg == `DVL_REQ_LINE);
  wire hold_load = st_emit && st_contig && !st_fault && !s2_last_reg;
  wire hold_drop = (st_emit && s2_pass2_reg && s2_last_reg) || sfence_fire || table_write;
  wire hold_kill = killed_by_flush(hold_age_reg, s_flush_valid, s_flush_age);

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else if (hold_drop) begin
      hold_valid_reg <= 1'b0;
    end else if (hold_load) begin
      hold_valid_reg <= 1'b1;
    end else if (hold_kill) begin
      hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hold_load) begin
      hold_age_reg <= s2_age_reg;
      hold_vpage_reg <= s2_vaddr_reg[63:12];
      hold_ppn_reg <= st_line[LINE_W-1:6];
      hold_ni_reg <= st_ni;
    end
  end

  // A later contiguous pass-2 line of the op in the held page takes the held translation. The
  // choice is made as the line enters t2, against the page its predecessor sets in that cycle.
  wire s1_contig = s1_pass2_reg && !s1_emap_reg && (s1_kind_reg == `DVL_REQ_LINE);
  wire s1_after_s2 = (s1_age_reg == s2_age_reg) && (s1_vaddr_reg[63:12] == s2_vaddr_reg[63:12]);
  wire s1_in_hold = hold_valid_reg && (s1_age_reg == hold_age_reg) && (s1_vaddr_reg[63:12] == hold_vpage_reg);
  wire s1_reuse = s1_contig && !hold_drop && (hold_load ? s1_after_s2 : (s1_in_hold && !hold_kill));

  // store t1 and t2 registers
  // T1 moves on when T2 is empty or can emit, whether or not a flush kills T2. Leaving the flush
  // compare and sp_ready out keeps streq_ready on registers alone, and a killed T2 that cannot
  // emit frees a cycle later.
  wire s1_advance = s1_valid_reg && (!s2_valid_reg || st_can_emit);
  assign streq_ready = !rst && (!s1_valid_reg || s1_advance);
  wire st_take = streq_valid && streq_ready;
  wire st_event = f1_valid && s2_wait_walk_reg && (f1_id == s2_walk_id_reg);

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else if (st_take) begin
      s1_valid_reg <= !killed_by_flush(streq_age, s_flush_valid, s_flush_age);
      s1_age_reg <= streq_age;
      s1_sq_reg <= streq_sq;
      s1_pass2_reg <= streq_pass2;
      s1_kind_reg <= streq_kind;
      s1_last_reg <= streq_last;
      s1_vaddr_reg <= streq_vaddr;
      s1_vend_reg <= streq_vend;
      s1_elem_reg <= streq_elem;
      s1_ofs_reg <= streq_ofs;
      s1_map_reg <= streq_map;
      s1_count_reg <= streq_count;
      s1_eew_reg <= streq_eew;
      s1_emap_reg <= streq_emap;
      s1_seg_reg <= streq_seg;
      s1_field_reg <= streq_field;
    end else if (s1_advance || killed_by_flush(s1_age_reg, s_flush_valid, s_flush_age)) begin
      s1_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
      s2_wait_walk_reg <= 1'b0;
      s2_wait_slot_reg <= 1'b0;
      s2_retry_reg <= 1'b0;
      s2_reuse_reg <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_reg <= !killed_by_flush(s1_age_reg, s_flush_valid, s_flush_age);
      s2_age_reg <= s1_age_reg;
      s2_sq_reg <= s1_sq_reg;
      s2_pass2_reg <= s1_pass2_reg;
      s2_kind_reg <= s1_kind_reg;
      s2_last_reg <= s1_last_reg;
      s2_vaddr_reg <= s1_vaddr_reg;
      s2_vend_reg <= s1_vend_reg;
      s2_elem_reg <= s1_elem_reg;
      s2_ofs_reg <= s1_ofs_reg;
      s2_map_reg <= s1_map_reg;
      s2_count_reg <= s1_count_reg;
      s2_eew_reg <= s1_eew_reg;
      s2_emap_reg <= s1_emap_reg;
      s2_seg_reg <= s1_seg_reg;
      s2_field_reg <= s1_field_reg;
      s2_wait_walk_reg <= 1'b0;
      s2_wait_slot_reg <= 1'b0;
      s2_retry_reg <= 1'b0;
      s2_fault_reg <= 1'b0;
      s2_fault_page_reg <= 1'b0;
      s2_reuse_reg <= s1_reuse;
    end else if (s2_finish) begin
      s2_valid_reg <= 1'b0;
      s2_wait_walk_reg <= 1'b0;
      s2_wait_slot_reg <= 1'b0;
      s2_retry_reg <= 1'b0;
    end else if (s2_valid_reg) begin
      if (s2_retry_reg) s2_retry_reg <= 1'b0;
      if (st_event) begin
        s2_wait_walk_reg <= 1'b0;
        if (f1_fault) begin
          s2_fault_reg <= 1'b1;
          s2_fault_page_reg <= f1_fault_page;
        end else begin
          s2_retry_reg <= 1'b1;
        end
      end
      if (s2_wait_slot_reg && f1_valid) begin
        s2_wait_slot_reg <= 1'b0;
        s2_retry_reg <= 1'b1;
      end
      if (st_replay) s2_retry_reg <= 1'b1;
      if (st_join) begin
        s2_wait_walk_reg <= 1'b1;
        s2_walk_id_reg   <= st_join_id;
      end
      if (st_alloc) begin
        s2_wait_walk_reg <= 1'b1;
        s2_walk_id_reg   <= free_first;
      end
      if (st_wait_slot) s2_wait_slot_reg <= 1'b1;
    end
  end

  // store t1 results, captured on entry to t2 and on a retry
  wire st_capture = s1_advance || st_retry_now;

  always @(posedge clk) begin
    if (st_capture) begin
      s2_stale_reg <= array_write;
      s2_way_reg <= st_t1_way_hit;
      s2_sp_reg <= st_t1_sp_hit;
      s2_hit_reg <= st_t1_hit;
      s2_multi_reg <= st_t1_multi;
      s2_noncanon_reg <= noncanonical(st_t1_vaddr[63:38], csr_satp_mode);
      s2_bare_reg <= bare_mode;
      s2_bare_big_reg <= (st_t1_vaddr >> PA_W) != 64'd0;
      s2_bare_attr_reg <= direct_attr;
      s2_bare_sig_reg <= sig_fold(st_t1_vaddr[PA_W-1:6]);
      s2_folds_reg <= page_folds(st_t1_vaddr[38:6]);
      s2_wmatch_reg <= st_t1_wmatch;
      s2_same_ld_reg <= ld_t2_valid && (ld_t2_vpn == st_t1_vpn);
      s2_same_st_reg <= s2_valid_reg && !st_retry_now && (s2_vpn == st_t1_vpn);
    end else if (s2_valid_reg) begin
      s2_stale_reg   <= s2_stale_reg || array_write;
      s2_same_ld_reg <= 1'b0;
      s2_same_st_reg <= 1'b0;
    end
  end

  // store outputs
  reg p1_valid_reg;
  reg [SQ_W-1:0] p1_sq_reg;
  reg p1_last_reg;
  reg p1_fault_reg;
  reg [`DVL_CAUSE_W-1:0] p1_cause_reg;
  reg [VL_W-1:0] p1_elem_reg;
  reg [VL_W-1:0] p1_seg_reg;
  reg [63:0] p1_va_lo_reg;
  reg [63:0] p1_va_hi_reg;
  reg [SIG_IDX_W-1:0] p1_sig_idx_reg;
  reg [LINE_W-1:0] p1_pa_line_reg;

  // pass-2 output queue, the head on sp_* and the skid entry behind it
  localparam SP_W = AGE_W + `DVL_FILL_W + `DVL_CAUSE_W + LINE_W + 1 + 1 + VL_W + 6 + MAP_W + COUNT_W + 2 + 1
      + VL_W + 3 + 64;

  reg [SP_W-1:0] sp_head_reg;
  reg [SP_W-1:0] skid_reg;

  wire [SP_W-1:0] sp_entry = {
    s2_age_reg,
    st_fill,
    st_cause,
    st_line,
    st_ni,
    s2_last_reg,
    s2_elem_reg,
    s2_ofs_reg,
    s2_map_reg,
    s2_count_reg,
    s2_eew_reg,
    s2_emap_reg,
    s2_seg_reg,
    s2_field_reg,
    s2_vaddr_reg
  };

  wire [AGE_W-1:0] skid_age = skid_reg[SP_W-1-:AGE_W];
  wire sp_push = st_emit && s2_pass2_reg;
  wire head_kill = killed_by_flush(sp_age, s_flush_valid, s_flush_age);
  wire skid_kill = killed_by_flush(skid_age, s_flush_valid, s_flush_age);
  wire head_keep = sp_valid_reg && !sp_ready && !head_kill;
  wire skid_keep = skid_valid_reg && !skid_kill;

  // T2 pushes only while the skid entry is empty, so a push goes to the head when the head
  // leaves and to the skid entry when it stays, and a skid entry moves up as the head leaves.
  always @(posedge clk) begin
    if (rst) begin
      sp_valid_reg   <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (head_keep) begin
      skid_valid_reg <= skid_keep || sp_push;
    end else begin
      sp_valid_reg   <= skid_keep || sp_push;
      skid_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!head_keep) sp_head_reg <= skid_keep ? skid_reg : sp_entry;
    if (sp_push) skid_reg <= sp_entry;
  end

  // pass-1 result
  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= st_emit && !s2_pass2_reg;
      if (st_emit && !s2_pass2_reg) begin
        p1_sq_reg <= s2_sq_reg;
        p1_last_reg <= s2_last_reg;
        p1_fault_reg <= st_fault;
        p1_cause_reg <= st_cause;
        p1_elem_reg <= s2_elem_reg;
        p1_seg_reg <= s2_seg_reg;
        p1_va_lo_reg <= s2_vaddr_reg;
        p1_va_hi_reg <= s2_vend_reg;
        p1_sig_idx_reg <= st_sig_idx;
        p1_pa_line_reg <= st_line;
      end
    end
  end

  assign p1_valid = p1_valid_reg;
  assign p1_sq = p1_sq_reg;
  assign p1_last = p1_last_reg;
  assign p1_fault = p1_fault_reg;
  assign p1_cause = p1_cause_reg;
  assign p1_elem = p1_elem_reg;
  assign p1_seg = p1_seg_reg;
  assign p1_tval = p1_va_lo_reg;
  assign p1_va_lo = p1_va_lo_reg;
  assign p1_va_hi = p1_va_hi_reg;
  assign p1_sig_idx = p1_sig_idx_reg;
  assign p1_pa_line = p1_pa_line_reg;
  assign sp_valid = sp_valid_reg;
  assign {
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
    sp_vaddr
  } = sp_head_reg;

  assign s2_valid = s2_valid_reg;
  assign s2_way = s2_way_reg;
  assign s2_sp = s2_sp_reg;
  assign busy = s1_valid_reg || s2_valid_reg || sp_valid_reg || skid_valid_reg || p1_valid_reg;

endmodule
