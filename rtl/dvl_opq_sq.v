`include "dvl_defs.vh"

module dvl_opq_sq #(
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

    sq_push,
    uop_commit,
    s_uop_age,
    s_uop_vstart,
    s_uop_rs1,
    s_uop_rs2,
    s_uop_vd,
    s_uop_vs2,
    s_uop_v0,
    dec_mode,
    dec_nf,
    dec_eew,
    dec_ieew,
    dec_emul,
    dec_iemul,
    dec_vm,
    dec_evl,
    sq_full,

    s_commit_valid,
    s_commit_age,
    s_flush_valid,
    s_flush_age,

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

    st_cpl_take,
    sq_head_fault,
    sq_head_cause,
    sq_head_kseg,
    sq_head_tval,

    sq_valid_reg,
    sq_p1_done_reg,
    sq_any_reg,
    sq_age_reg,
    sq_lo_reg,
    sq_hi_reg,
    sq_idle
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam SQ_CNT_W = SQ_W + 1;
  localparam PPN_W = PA_W - 12;
  localparam RECORDS = SQ_DEPTH * SQ_PAGES;

  input clk;
  input rst;

  // enqueue
  input sq_push;
  input uop_commit;
  input [AGE_W-1:0] s_uop_age;
  input [VL_W-1:0] s_uop_vstart;
  input [63:0] s_uop_rs1;
  input [63:0] s_uop_rs2;
  input [PREG_W-1:0] s_uop_vd;
  input [PREG_W-1:0] s_uop_vs2;
  input [PREG_W-1:0] s_uop_v0;
  input [`DVL_MODE_W-1:0] dec_mode;
  input [2:0] dec_nf;
  input [1:0] dec_eew;
  input [1:0] dec_ieew;
  input [1:0] dec_emul;
  input [1:0] dec_iemul;
  input dec_vm;
  input [VL_W-1:0] dec_evl;
  output sq_full;

  // commit and flush
  input s_commit_valid;
  input [AGE_W-1:0] s_commit_age;
  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;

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
  output [RECORDS-1:0] sq_page_valid;
  output [RECORDS * PPN_W-1:0] sq_page;
  output [RECORDS * 12-1:0] sq_page_lo;
  output [RECORDS * 12-1:0] sq_page_hi;
  output [SQ_DEPTH-1:0] sq_many;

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

  // completion of the oldest store
  input st_cpl_take;
  output sq_head_fault;
  output [`DVL_CAUSE_W-1:0] sq_head_cause;
  output [VL_W-1:0] sq_head_kseg;
  output [63:0] sq_head_tval;

  // queue state
  output [SQ_DEPTH-1:0] sq_valid_reg;
  output [SQ_DEPTH-1:0] sq_p1_done_reg;
  output [SQ_DEPTH-1:0] sq_any_reg;
  output [SQ_DEPTH * AGE_W-1:0] sq_age_reg;
  output [SQ_DEPTH * 64-1:0] sq_lo_reg;
  output [SQ_DEPTH * 64-1:0] sq_hi_reg;
  output sq_idle;

  function automatic [SQ_CNT_W-1:0] count_sq;
    input [SQ_DEPTH-1:0] bits;
    integer i;
    begin
      count_sq = {SQ_CNT_W{1'b0}};
      for (i = 0; i < SQ_DEPTH; i = i + 1) count_sq = count_sq + {{SQ_CNT_W - 1{1'b0}}, bits[i]};
    end
  endfunction

  reg [SQ_DEPTH-1:0] sq_valid_reg;
  reg [SQ_DEPTH-1:0] sq_p1_started_reg;
  reg [SQ_DEPTH-1:0] sq_p1_done_reg;
  reg [SQ_DEPTH-1:0] sq_p2_started_reg;
  reg [SQ_DEPTH-1:0] sq_committed_reg;
  reg [SQ_DEPTH-1:0] sq_fault_reg;
  reg [SQ_DEPTH-1:0] sq_any_reg;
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
  reg [SQ_DEPTH * (`DVL_CAUSE_W)-1:0] sq_cause_reg;
  reg [SQ_DEPTH * VL_W-1:0] sq_kseg_reg;
  reg [SQ_DEPTH * 64-1:0] sq_tval_reg;
  reg [SQ_DEPTH * 64-1:0] sq_lo_reg;
  reg [SQ_DEPTH * 64-1:0] sq_hi_reg;
  reg [SQ_DEPTH * SIG_W-1:0] sq_sig_reg;
  reg [RECORDS-1:0] sq_page_valid_reg;
  reg [RECORDS * PPN_W-1:0] sq_page_reg;
  reg [RECORDS * 12-1:0] sq_page_lo_reg;
  reg [RECORDS * 12-1:0] sq_page_hi_reg;
  reg [SQ_DEPTH-1:0] sq_many_reg;

  assign sq_full = sq_valid_reg[sq_tail_reg];

  // age relations per entry
  wire [SQ_DEPTH-1:0] sq_squash;
  wire [SQ_DEPTH-1:0] sq_commit;
  genvar e;
  generate
    for (e = 0; e < SQ_DEPTH; e = e + 1) begin : g_sq_age
      assign sq_squash[e] = s_flush_valid && age_younger(sq_age_reg[e*AGE_W+:AGE_W], s_flush_age);
      assign sq_commit[e] = s_commit_valid && !age_younger(
          sq_age_reg[e*AGE_W+:AGE_W], s_commit_age
      );
    end
  endgenerate

  // queue occupancy, where a flush squashes only the youngest entries
  reg [SQ_DEPTH-1:0] sq_keep;
  wire [SQ_DEPTH-1:0] sq_head_hot = {{SQ_DEPTH - 1{1'b0}}, 1'b1} << sq_head_reg;
  integer g;
  always @* begin
    for (g = 0; g < SQ_DEPTH; g = g + 1) begin
      sq_keep[g] = sq_valid_reg[g] && !sq_squash[g] && !(st_cpl_take && sq_head_hot[g]);
    end
  end

  wire [SQ_W-1:0] sq_head_next = sq_head_reg + {{SQ_W - 1{1'b0}}, st_cpl_take};
  wire [SQ_CNT_W-1:0] sq_kept = count_sq(sq_keep);
  wire [SQ_W-1:0] sq_tail_next = sq_head_next + sq_kept[SQ_W-1:0] + {{SQ_W - 1{1'b0}}, sq_push};

  // pass-1 results, registered before the entry update
  reg p1_valid_reg;
  reg [SQ_W-1:0] p1_sq_reg;
  reg p1_last_reg;
  reg p1_fault_reg;
  reg [`DVL_CAUSE_W-1:0] p1_cause_reg;
  reg [VL_W-1:0] p1_seg_reg;
  reg [63:0] p1_tval_reg;
  reg [63:0] p1_lo_reg;
  reg [63:0] p1_hi_reg;
  reg [SIG_IDX_W-1:0] p1_sig_idx_reg;
  reg [PPN_W-1:0] p1_page_reg;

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
    p1_seg_reg <= p1_seg;
    p1_tval_reg <= p1_tval;
    p1_lo_reg <= p1_va_lo;
    p1_hi_reg <= p1_va_hi;
    p1_sig_idx_reg <= p1_sig_idx;
    p1_page_reg <= p1_pa_line[LINE_W-1:6];
  end

  // an end request reports seg = evl and carries no line
  wire p1_live = p1_valid_reg && sq_valid_reg[p1_sq_reg] && !sq_squash[p1_sq_reg] && !sq_p1_done_reg[p1_sq_reg];
  wire p1_first_fault = p1_live && !sq_fault_reg[p1_sq_reg] && p1_fault_reg;
  wire p1_line = p1_live && !sq_fault_reg[p1_sq_reg] && !p1_fault_reg && p1_seg_reg < sq_evl_reg[p1_sq_reg*VL_W+:VL_W];
  wire p1_lower = !sq_any_reg[p1_sq_reg] || p1_lo_reg < sq_lo_reg[p1_sq_reg*64+:64];
  wire p1_higher = !sq_any_reg[p1_sq_reg] || p1_hi_reg > sq_hi_reg[p1_sq_reg*64+:64];
  wire [SIG_W-1:0] p1_sig_bit = {{SIG_W - 1{1'b0}}, 1'b1} << p1_sig_idx_reg;

  // A line of a recorded page widens that record's byte range, a line of a new page takes the
  // first free record, and a line that finds neither marks the entry as many. The line's bytes
  // have the same offsets in the virtual and the physical page.
  wire [PPN_W-1:0] p1_page = p1_page_reg;
  wire [11:0] p1_page_lo = p1_lo_reg[11:0];
  wire [11:0] p1_page_hi = p1_hi_reg[11:0];
  wire [SQ_PAGES-1:0] p1_record_valid = sq_page_valid_reg[p1_sq_reg*SQ_PAGES+:SQ_PAGES];
  wire [SQ_PAGES*PPN_W-1:0] p1_record_page = sq_page_reg[p1_sq_reg*SQ_PAGES*PPN_W+:SQ_PAGES*PPN_W];
  wire [SQ_PAGES*12-1:0] p1_record_lo = sq_page_lo_reg[p1_sq_reg*SQ_PAGES*12+:SQ_PAGES*12];
  wire [SQ_PAGES*12-1:0] p1_record_hi = sq_page_hi_reg[p1_sq_reg*SQ_PAGES*12+:SQ_PAGES*12];
  reg [SQ_PAGES-1:0] p1_page_hit;
  reg [SQ_PAGES-1:0] p1_page_new;
  reg p1_page_any;
  reg p1_page_free;
  reg [SQ_PAGES-1:0] p1_record_valid_next;
  reg [SQ_PAGES*PPN_W-1:0] p1_record_page_next;
  reg [SQ_PAGES*12-1:0] p1_record_lo_next;
  reg [SQ_PAGES*12-1:0] p1_record_hi_next;
  integer pg;

  always @* begin
    for (pg = 0; pg < SQ_PAGES; pg = pg + 1) begin
      p1_page_hit[pg] = p1_record_valid[pg] && (p1_record_page[pg*PPN_W+:PPN_W] == p1_page);
    end
    p1_page_any  = p1_page_hit != {SQ_PAGES{1'b0}};
    p1_page_free = 1'b0;
    for (pg = 0; pg < SQ_PAGES; pg = pg + 1) begin
      p1_page_new[pg] = !p1_page_any && !p1_page_free && !p1_record_valid[pg];
      p1_page_free = p1_page_free || !p1_record_valid[pg];
      p1_record_valid_next[pg] = p1_record_valid[pg] || p1_page_new[pg];
      p1_record_page_next[pg*PPN_W+:PPN_W] = p1_page_new[pg] ? p1_page : p1_record_page[pg*PPN_W+:PPN_W];
      p1_record_lo_next[pg*12+:12] = p1_record_lo[pg*12+:12];
      p1_record_hi_next[pg*12+:12] = p1_record_hi[pg*12+:12];
      if (p1_page_new[pg] || (p1_page_hit[pg] && (p1_page_lo < p1_record_lo[pg*12+:12])))
        p1_record_lo_next[pg*12+:12] = p1_page_lo;
      if (p1_page_new[pg] || (p1_page_hit[pg] && (p1_page_hi > p1_record_hi[pg*12+:12])))
        p1_record_hi_next[pg*12+:12] = p1_page_hi;
    end
  end

  wire p1_page_over = !p1_page_any && !p1_page_free;

  // store pass selection, held until taken
  wire [SQ_CNT_W-1:0] p1_started_count = count_sq(sq_valid_reg & sq_p1_started_reg);
  wire [SQ_W-1:0] p1_index = sq_head_reg + p1_started_count[SQ_W-1:0];
  wire p1_candidate = sq_valid_reg[p1_index] && !sq_p1_started_reg[p1_index];
  wire p2_candidate = sq_valid_reg[sq_head_reg] && sq_p1_done_reg[sq_head_reg] && !sq_p2_started_reg[sq_head_reg];
  wire pick_p2 = p2_candidate && (sq_committed_reg[sq_head_reg] || !p1_candidate);

  // pass 2 of the second store once the committed head has started its own, so that its first
  // lines wait at the store buffer while the head awaits its last response
  wire [SQ_W-1:0] sq_second = sq_head_reg + {{SQ_W - 1{1'b0}}, 1'b1};
  wire early_candidate = SQ_DEPTH > 1 && sq_valid_reg[sq_head_reg] && sq_committed_reg[sq_head_reg]
      && sq_p2_started_reg[sq_head_reg] && sq_valid_reg[sq_second] && sq_p1_done_reg[sq_second]
      && !sq_p2_started_reg[sq_second];
  wire pick_early = early_candidate && !p1_candidate;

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
    end else if (!s_flush_valid && (pick_p2 || p1_candidate || pick_early)) begin
      st_op_valid_reg <= 1'b1;
      st_op_pass2_reg <= pick_p2 || !p1_candidate;
      st_op_index_reg <= pick_p2 ? sq_head_reg : p1_candidate ? p1_index : sq_second;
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
      sq_page_valid_reg <= {RECORDS{1'b0}};
      sq_many_reg <= {SQ_DEPTH{1'b0}};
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
      if (p1_first_fault) sq_fault_reg[p1_sq_reg] <= 1'b1;
      if (p1_line) sq_any_reg[p1_sq_reg] <= 1'b1;
      if (p1_line) sq_page_valid_reg[p1_sq_reg*SQ_PAGES+:SQ_PAGES] <= p1_record_valid_next;
      if (p1_line && p1_page_over) sq_many_reg[p1_sq_reg] <= 1'b1;
      if (sq_push) begin
        sq_valid_reg[sq_tail_reg] <= 1'b1;
        sq_p1_started_reg[sq_tail_reg] <= 1'b0;
        sq_p1_done_reg[sq_tail_reg] <= 1'b0;
        sq_p2_started_reg[sq_tail_reg] <= 1'b0;
        sq_committed_reg[sq_tail_reg] <= uop_commit;
        sq_fault_reg[sq_tail_reg] <= 1'b0;
        sq_any_reg[sq_tail_reg] <= 1'b0;
        sq_page_valid_reg[sq_tail_reg*SQ_PAGES+:SQ_PAGES] <= {SQ_PAGES{1'b0}};
        sq_many_reg[sq_tail_reg] <= 1'b0;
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
      sq_sig_reg[sq_tail_reg*SIG_W+:SIG_W] <= {SIG_W{1'b0}};
    end
    if (p1_first_fault) begin
      sq_cause_reg[p1_sq_reg*`DVL_CAUSE_W+:`DVL_CAUSE_W] <= p1_cause_reg;
      sq_kseg_reg[p1_sq_reg*VL_W+:VL_W] <= p1_seg_reg;
      sq_tval_reg[p1_sq_reg*64+:64] <= p1_tval_reg;
    end
    if (p1_line) begin
      if (p1_lower) sq_lo_reg[p1_sq_reg*64+:64] <= p1_lo_reg;
      if (p1_higher) sq_hi_reg[p1_sq_reg*64+:64] <= p1_hi_reg;
      sq_sig_reg[p1_sq_reg*SIG_W+:SIG_W] <= sq_sig_reg[p1_sq_reg*SIG_W+:SIG_W] | p1_sig_bit;
      sq_page_reg[p1_sq_reg*SQ_PAGES*PPN_W+:SQ_PAGES*PPN_W] <= p1_record_page_next;
      sq_page_lo_reg[p1_sq_reg*SQ_PAGES*12+:SQ_PAGES*12] <= p1_record_lo_next;
      sq_page_hi_reg[p1_sq_reg*SQ_PAGES*12+:SQ_PAGES*12] <= p1_record_hi_next;
    end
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

  assign sq_page_valid = sq_page_valid_reg;
  assign sq_page = sq_page_reg;
  assign sq_page_lo = sq_page_lo_reg;
  assign sq_page_hi = sq_page_hi_reg;
  assign sq_many = sq_many_reg;

  assign sth_valid = sq_valid_reg[sq_head_reg];
  assign sth_age = sq_age_reg[sq_head_reg*AGE_W+:AGE_W];
  assign sth_sq = sq_head_reg;
  // a commit counts in the cycle it arrives, so that a prepared write goes out in that cycle
  assign sth_committed = sq_committed_reg[sq_head_reg] || sq_commit[sq_head_reg];
  assign sth_mode = sq_mode_reg[sq_head_reg*`DVL_MODE_W+:`DVL_MODE_W];
  assign sth_nf = sq_nf_reg[sq_head_reg*3+:3];
  assign sth_eew = sq_eew_reg[sq_head_reg*2+:2];
  assign sth_emul = sq_emul_reg[sq_head_reg*2+:2];
  assign sth_vs3 = sq_vs3_reg[sq_head_reg*PREG_W+:PREG_W];
  assign sth_vhi = sq_hi_reg[sq_head_reg*64+:64];

  // pass-1 fault of the oldest store
  assign sq_head_fault = sq_fault_reg[sq_head_reg];
  assign sq_head_cause = sq_cause_reg[sq_head_reg*`DVL_CAUSE_W+:`DVL_CAUSE_W];
  assign sq_head_kseg = sq_kseg_reg[sq_head_reg*VL_W+:VL_W];
  assign sq_head_tval = sq_tval_reg[sq_head_reg*64+:64];

  assign sq_idle = !(|sq_valid_reg) && !p1_valid_reg;

  wire unused_bits = &{1'b0, sq_kept[SQ_W], p1_started_count[SQ_W], p1_pa_line[5:0]};

endmodule
