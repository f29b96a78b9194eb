`include "dvl_defs.vh"

module dvl_opq_cpl #(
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

    m_cpl_valid,
    m_cpl_ready,
    m_cpl_age,
    m_cpl_store,
    m_cpl_status,
    m_cpl_cause,
    m_cpl_vstart,
    m_cpl_tval,
    m_cpl_vl,

    ld_cpl_valid,
    ld_cpl_ready,
    ld_cpl_age,
    ld_cpl_status,
    ld_cpl_cause,
    ld_cpl_vstart,
    ld_cpl_tval,
    ld_cpl_vl,

    st_cpl_valid,
    st_cpl_ready,
    st_cpl_age,
    st_cpl_status,
    st_cpl_cause,
    st_cpl_vstart,
    st_cpl_tval,

    st_cpl_take,
    sq_head_fault,
    sq_head_cause,
    sq_head_kseg,
    sq_head_tval
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;

  // flush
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

  // load completion
  input ld_cpl_valid;
  output ld_cpl_ready;
  input [AGE_W-1:0] ld_cpl_age;
  input [1:0] ld_cpl_status;
  input [`DVL_CAUSE_W-1:0] ld_cpl_cause;
  input [VL_W-1:0] ld_cpl_vstart;
  input [63:0] ld_cpl_tval;
  input [VL_W-1:0] ld_cpl_vl;

  // store completion
  input st_cpl_valid;
  output st_cpl_ready;
  input [AGE_W-1:0] st_cpl_age;
  input [1:0] st_cpl_status;
  input [`DVL_CAUSE_W-1:0] st_cpl_cause;
  input [VL_W-1:0] st_cpl_vstart;
  input [63:0] st_cpl_tval;

  // pass-1 fault of the oldest store
  output st_cpl_take;
  input sq_head_fault;
  input [`DVL_CAUSE_W-1:0] sq_head_cause;
  input [VL_W-1:0] sq_head_kseg;
  input [63:0] sq_head_tval;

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

  wire st_p1_trap = st_cpl_status == `DVL_CPL_OK && sq_head_fault;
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
      cpl_cause_reg <= !st_trap ? {`DVL_CAUSE_W{1'b0}} : st_p1_trap ? sq_head_cause : st_cpl_cause;
      cpl_vstart_reg <= !st_trap ? {VL_W{1'b0}} : st_p1_trap ? sq_head_kseg : st_cpl_vstart;
      cpl_tval_reg <= !st_trap ? 64'd0 : st_p1_trap ? sq_head_tval : st_cpl_tval;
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

endmodule
