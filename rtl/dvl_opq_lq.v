`include "dvl_defs.vh"

module dvl_opq_lq #(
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

    lq_push,
    s_uop_age,
    s_uop_vma,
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
    dec_vta,
    dec_evl,
    dec_known,
    dec_empty,
    dec_ofs_start,
    dec_ofs_end,
    lq_full,

    s_flush_valid,
    s_flush_age,

    sq_valid_reg,
    sq_p1_done_reg,
    sq_any_reg,
    sq_age_reg,
    sq_lo_reg,
    sq_hi_reg,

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

    lq_valid_reg
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam OFS_W = VL_W + 6;
  localparam LQ_CNT_W = LQ_W + 1;

  input clk;
  input rst;

  // enqueue
  input lq_push;
  input [AGE_W-1:0] s_uop_age;
  input s_uop_vma;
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
  input dec_vta;
  input [VL_W-1:0] dec_evl;
  input dec_known;
  input dec_empty;
  input [OFS_W-1:0] dec_ofs_start;
  input [OFS_W-1:0] dec_ofs_end;
  output lq_full;

  // flush
  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;

  // store queue
  input [SQ_DEPTH-1:0] sq_valid_reg;
  input [SQ_DEPTH-1:0] sq_p1_done_reg;
  input [SQ_DEPTH-1:0] sq_any_reg;
  input [SQ_DEPTH * AGE_W-1:0] sq_age_reg;
  input [SQ_DEPTH * 64-1:0] sq_lo_reg;
  input [SQ_DEPTH * 64-1:0] sq_hi_reg;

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

  // queue state
  output [LQ_DEPTH-1:0] lq_valid_reg;

  function automatic [LQ_CNT_W-1:0] count_lq;
    input [LQ_DEPTH-1:0] bits;
    integer i;
    begin
      count_lq = {LQ_CNT_W{1'b0}};
      for (i = 0; i < LQ_DEPTH; i = i + 1) count_lq = count_lq + {{LQ_CNT_W - 1{1'b0}}, bits[i]};
    end
  endfunction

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

  assign lq_full = lq_valid_reg[lq_tail_reg];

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
  wire [SQ_DEPTH-1:0] sq_older;
  genvar e;
  generate
    for (e = 0; e < LQ_DEPTH; e = e + 1) begin : g_lq_age
      assign lq_squash[e] = s_flush_valid && age_younger(lq_age_reg[e*AGE_W+:AGE_W], s_flush_age);
    end
    for (e = 0; e < SQ_DEPTH; e = e + 1) begin : g_sq_age
      assign sq_older[e] = age_younger(lq_head_age, sq_age_reg[e*AGE_W+:AGE_W]);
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
  reg  [LQ_DEPTH-1:0] lq_keep;
  wire [LQ_DEPTH-1:0] lq_head_hot = {{LQ_DEPTH - 1{1'b0}}, 1'b1} << lq_head_reg;
  always @* begin
    for (g = 0; g < LQ_DEPTH; g = g + 1) begin
      lq_keep[g] = lq_valid_reg[g] && !lq_squash[g] && !(ld_start && lq_head_hot[g]);
    end
  end

  wire [LQ_W-1:0] lq_head_next = lq_head_reg + {{LQ_W - 1{1'b0}}, ld_start};
  wire [LQ_CNT_W-1:0] lq_kept = count_lq(lq_keep);
  wire [LQ_W-1:0] lq_tail_next = lq_head_next + lq_kept[LQ_W-1:0] + {{LQ_W - 1{1'b0}}, lq_push};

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

  wire unused_bits = &{1'b0, lq_kept[LQ_W]};

endmodule
