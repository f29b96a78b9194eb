`include "dvl_defs.vh"

module dvl_ldal_wbq #(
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

    ld_start,
    wbq_ready,
    ld_op_age,
    ld_op_mode,
    ld_op_nf,
    ld_op_eew,
    ld_op_emul,
    ld_op_vm,
    ld_op_vta,
    ld_op_vma,
    ld_op_evl,
    ld_op_vstart,
    ld_op_vd,

    cur_age,
    cur_mode,
    cur_nf,
    cur_eew,
    cur_emul,
    cur_vm,
    cur_vta,
    cur_vma,
    cur_evl,
    cur_vstart,
    cur_vd,

    take,
    op_end,
    result_write,
    record,
    record_fault,
    record_cause,
    record_k,
    record_tval,

    ld_cpl_valid,
    ld_cpl_ready,
    ld_cpl_age,
    ld_cpl_status,
    ld_cpl_cause,
    ld_cpl_vstart,
    ld_cpl_tval,
    ld_cpl_vl,

    rd_pending,
    squashed,
    wbq_valid_reg,
    wbq_rd_reg,
    wbq_cur_reg
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam WBQ_TOP = WBQ_DEPTH - 1;
  localparam WBQ_STEP = 1;
  localparam [WBQ_W-1:0] WBQ_LAST = WBQ_TOP[WBQ_W-1:0];
  localparam [WBQ_W-1:0] WBQ_ONE = WBQ_STEP[WBQ_W-1:0];

  input clk;
  input rst;

  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;

  // write-back descriptors
  input ld_start;
  output wbq_ready;
  input [AGE_W-1:0] ld_op_age;
  input [`DVL_MODE_W-1:0] ld_op_mode;
  input [2:0] ld_op_nf;
  input [1:0] ld_op_eew;
  input [1:0] ld_op_emul;
  input ld_op_vm;
  input ld_op_vta;
  input ld_op_vma;
  input [VL_W-1:0] ld_op_evl;
  input [VL_W-1:0] ld_op_vstart;
  input [PREG_W-1:0] ld_op_vd;

  // current op
  output [AGE_W-1:0] cur_age;
  output [`DVL_MODE_W-1:0] cur_mode;
  output [2:0] cur_nf;
  output [1:0] cur_eew;
  output [1:0] cur_emul;
  output cur_vm;
  output cur_vta;
  output cur_vma;
  output [VL_W-1:0] cur_evl;
  output [VL_W-1:0] cur_vstart;
  output [PREG_W-1:0] cur_vd;

  // head item results
  input take;
  input op_end;
  input result_write;
  input record;
  input record_fault;
  input [`DVL_CAUSE_W-1:0] record_cause;
  input [VL_W-1:0] record_k;
  input [63:0] record_tval;

  // completion
  output ld_cpl_valid;
  input ld_cpl_ready;
  output [AGE_W-1:0] ld_cpl_age;
  output [1:0] ld_cpl_status;
  output [`DVL_CAUSE_W-1:0] ld_cpl_cause;
  output [VL_W-1:0] ld_cpl_vstart;
  output [63:0] ld_cpl_tval;
  output [VL_W-1:0] ld_cpl_vl;

  // queue state
  input rd_pending;
  output [WBQ_DEPTH-1:0] squashed;
  output [WBQ_DEPTH-1:0] wbq_valid_reg;
  output [WBQ_W-1:0] wbq_rd_reg;
  output [WBQ_W-1:0] wbq_cur_reg;

  integer i;

  // descriptor queue
  reg [WBQ_DEPTH-1:0] wbq_valid_reg;
  reg [WBQ_DEPTH-1:0] wbq_squash_reg;
  reg [WBQ_DEPTH-1:0] wbq_drained_reg;
  reg [WBQ_DEPTH-1:0] wbq_done_reg;
  reg [WBQ_DEPTH-1:0] wbq_sent_reg;
  reg [WBQ_W-1:0] wbq_wr_reg;
  reg [WBQ_W-1:0] wbq_rd_reg;
  reg [WBQ_W-1:0] wbq_cur_reg;

  reg [WBQ_DEPTH*AGE_W-1:0] wbq_age_reg;
  reg [WBQ_DEPTH*`DVL_MODE_W-1:0] wbq_mode_reg;
  reg [WBQ_DEPTH*3-1:0] wbq_nf_reg;
  reg [WBQ_DEPTH*2-1:0] wbq_eew_reg;
  reg [WBQ_DEPTH*2-1:0] wbq_emul_reg;
  reg [WBQ_DEPTH-1:0] wbq_vm_reg;
  reg [WBQ_DEPTH-1:0] wbq_vta_reg;
  reg [WBQ_DEPTH-1:0] wbq_vma_reg;
  reg [WBQ_DEPTH*VL_W-1:0] wbq_evl_reg;
  reg [WBQ_DEPTH*VL_W-1:0] wbq_vstart_reg;
  reg [WBQ_DEPTH*PREG_W-1:0] wbq_vd_reg;

  // fault record, rewritten by every item of the op until its fault point
  reg [WBQ_DEPTH-1:0] wbq_fault_reg;
  reg [WBQ_DEPTH*`DVL_CAUSE_W-1:0] wbq_cause_reg;
  reg [WBQ_DEPTH*VL_W-1:0] wbq_k_reg;
  reg [WBQ_DEPTH*64-1:0] wbq_tval_reg;

  reg [WBQ_DEPTH-1:0] flush_hit;

  always @* begin
    for (i = 0; i < WBQ_DEPTH; i = i + 1) begin
      flush_hit[i] = s_flush_valid && wbq_valid_reg[i] &&
          age_younger(wbq_age_reg[i*AGE_W+:AGE_W], s_flush_age);
    end
  end

  wire [WBQ_DEPTH-1:0] squashed = wbq_squash_reg | flush_hit;

  function automatic [WBQ_W-1:0] wbq_inc;
    input [WBQ_W-1:0] ptr;
    begin
      wbq_inc = (ptr == WBQ_LAST) ? {WBQ_W{1'b0}} : ptr + WBQ_ONE;
    end
  endfunction

  assign wbq_ready = !wbq_valid_reg[wbq_wr_reg];

  // current op, the one the head items belong to
  assign cur_age = wbq_age_reg[wbq_cur_reg*AGE_W+:AGE_W];
  assign cur_mode = wbq_mode_reg[wbq_cur_reg*`DVL_MODE_W+:`DVL_MODE_W];
  assign cur_nf = wbq_nf_reg[wbq_cur_reg*3+:3];
  assign cur_eew = wbq_eew_reg[wbq_cur_reg*2+:2];
  assign cur_emul = wbq_emul_reg[wbq_cur_reg*2+:2];
  assign cur_vm = wbq_vm_reg[wbq_cur_reg];
  assign cur_vta = wbq_vta_reg[wbq_cur_reg];
  assign cur_vma = wbq_vma_reg[wbq_cur_reg];
  assign cur_evl = wbq_evl_reg[wbq_cur_reg*VL_W+:VL_W];
  assign cur_vstart = wbq_vstart_reg[wbq_cur_reg*VL_W+:VL_W];
  assign cur_vd = wbq_vd_reg[wbq_cur_reg*PREG_W+:PREG_W];

  // fault-only-first trims instead of trapping when the fault is above element 0
  wire rd_fault = wbq_fault_reg[wbq_rd_reg];
  wire rd_trim = rd_fault && wbq_mode_reg[wbq_rd_reg*`DVL_MODE_W+:`DVL_MODE_W] ==
  `DVL_MODE_FF
  && wbq_k_reg[wbq_rd_reg*VL_W+:VL_W] != {VL_W{1'b0}};
  wire rd_trap = rd_fault && !rd_trim;

  assign ld_cpl_valid = wbq_valid_reg[wbq_rd_reg] && wbq_done_reg[wbq_rd_reg] && !wbq_sent_reg[wbq_rd_reg]
      && !wbq_squash_reg[wbq_rd_reg] && !rd_pending;
  assign ld_cpl_age = wbq_age_reg[wbq_rd_reg*AGE_W+:AGE_W];
  assign ld_cpl_status = rd_trap ? `DVL_CPL_TRAP : rd_trim ? `DVL_CPL_TRIM : `DVL_CPL_OK;
  assign ld_cpl_cause = rd_trap ? wbq_cause_reg[wbq_rd_reg*`DVL_CAUSE_W+:`DVL_CAUSE_W] : {`DVL_CAUSE_W{1'b0}};
  assign ld_cpl_vstart = rd_trap ? wbq_k_reg[wbq_rd_reg*VL_W+:VL_W] : {VL_W{1'b0}};
  assign ld_cpl_tval = rd_trap ? wbq_tval_reg[wbq_rd_reg*64+:64] : 64'd0;
  assign ld_cpl_vl = rd_trim ? wbq_k_reg[wbq_rd_reg*VL_W+:VL_W] : {VL_W{1'b0}};

  wire cpl_take = ld_cpl_valid && ld_cpl_ready;
  wire wbq_pop = wbq_valid_reg[wbq_rd_reg] && wbq_drained_reg[wbq_rd_reg] && !rd_pending
      && (wbq_sent_reg[wbq_rd_reg] || wbq_squash_reg[wbq_rd_reg] || cpl_take);

  always @(posedge clk) begin
    if (rst) begin
      wbq_valid_reg <= {WBQ_DEPTH{1'b0}};
      wbq_squash_reg <= {WBQ_DEPTH{1'b0}};
      wbq_drained_reg <= {WBQ_DEPTH{1'b0}};
      wbq_done_reg <= {WBQ_DEPTH{1'b0}};
      wbq_sent_reg <= {WBQ_DEPTH{1'b0}};
      wbq_wr_reg <= {WBQ_W{1'b0}};
      wbq_rd_reg <= {WBQ_W{1'b0}};
      wbq_cur_reg <= {WBQ_W{1'b0}};
    end else begin
      wbq_squash_reg <= squashed;
      if (take && op_end) begin
        wbq_drained_reg[wbq_cur_reg] <= 1'b1;
        wbq_cur_reg <= wbq_inc(wbq_cur_reg);
      end
      if (result_write) wbq_done_reg[wbq_cur_reg] <= 1'b1;
      if (cpl_take) wbq_sent_reg[wbq_rd_reg] <= 1'b1;
      if (wbq_pop) begin
        wbq_valid_reg[wbq_rd_reg] <= 1'b0;
        wbq_rd_reg <= wbq_inc(wbq_rd_reg);
      end
      if (ld_start) begin
        wbq_valid_reg[wbq_wr_reg] <= 1'b1;
        wbq_squash_reg[wbq_wr_reg] <= s_flush_valid && age_younger(ld_op_age, s_flush_age);
        wbq_drained_reg[wbq_wr_reg] <= 1'b0;
        wbq_done_reg[wbq_wr_reg] <= 1'b0;
        wbq_sent_reg[wbq_wr_reg] <= 1'b0;
        wbq_wr_reg <= wbq_inc(wbq_wr_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (ld_start) begin
      wbq_age_reg[wbq_wr_reg*AGE_W+:AGE_W] <= ld_op_age;
      wbq_mode_reg[wbq_wr_reg*`DVL_MODE_W+:`DVL_MODE_W] <= ld_op_mode;
      wbq_nf_reg[wbq_wr_reg*3+:3] <= ld_op_nf;
      wbq_eew_reg[wbq_wr_reg*2+:2] <= ld_op_eew;
      wbq_emul_reg[wbq_wr_reg*2+:2] <= ld_op_emul;
      wbq_vm_reg[wbq_wr_reg] <= ld_op_vm;
      wbq_vta_reg[wbq_wr_reg] <= ld_op_vta;
      wbq_vma_reg[wbq_wr_reg] <= ld_op_vma;
      wbq_evl_reg[wbq_wr_reg*VL_W+:VL_W] <= ld_op_evl;
      wbq_vstart_reg[wbq_wr_reg*VL_W+:VL_W] <= ld_op_vstart;
      wbq_vd_reg[wbq_wr_reg*PREG_W+:PREG_W] <= ld_op_vd;
    end
    if (record) begin
      wbq_fault_reg[wbq_cur_reg] <= record_fault;
      wbq_cause_reg[wbq_cur_reg*`DVL_CAUSE_W+:`DVL_CAUSE_W] <= record_cause;
      wbq_k_reg[wbq_cur_reg*VL_W+:VL_W] <= record_k;
      wbq_tval_reg[wbq_cur_reg*64+:64] <= record_tval;
    end
  end

endmodule
