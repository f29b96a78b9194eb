`timescale 1ns / 10ps
`include "dvl_defs.vh"

module dvl_gate_reset_tb #(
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
    parameter RESET_CYCLES = 8,
    parameter IDLE_CYCLES = 32
) ();

  localparam VL_W = $clog2(VLEN) + 1;
  localparam ROW_W = (VLEN / (64 * NLANES) > 1) ? $clog2(VLEN / (64 * NLANES)) : 1;
  localparam AXI_ID_W = (NTRK > 1) ? $clog2(NTRK) : 1;
  localparam WALK_ID_W = (NWALK > 1) ? $clog2(NWALK) : 1;

  reg clk;
  reg rst;

  // control outputs
  wire s_uop_ready;
  wire m_cpl_valid;
  wire s_sfence_ready;
  wire idle;
  wire m_lrda_valid;
  wire m_lrdd_valid;
  wire [NLANES-1:0] m_lwr_valid;
  wire m_ptw_req_valid;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_apb_pready;
  wire s_apb_pslverr;

  // data outputs
  wire [AGE_W-1:0] m_cpl_age;
  wire m_cpl_store;
  wire [1:0] m_cpl_status;
  wire [`DVL_CAUSE_W-1:0] m_cpl_cause;
  wire [VL_W-1:0] m_cpl_vstart;
  wire [63:0] m_cpl_tval;
  wire [VL_W-1:0] m_cpl_vl;
  wire [PREG_W-1:0] m_lrda_preg;
  wire [ROW_W-1:0] m_lrda_row;
  wire [PREG_W-1:0] m_lrdd_preg;
  wire [ROW_W-1:0] m_lrdd_row;
  wire [NLANES*PREG_W-1:0] m_lwr_preg;
  wire [NLANES*ROW_W-1:0] m_lwr_row;
  wire [64*NLANES-1:0] m_lwr_data;
  wire [8*NLANES-1:0] m_lwr_be;
  wire [WALK_ID_W-1:0] m_ptw_req_id;
  wire [`DVL_VPN_W-1:0] m_ptw_req_vpn;
  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [PA_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire [AXI_DATA_W-1:0] m_axi_wdata;
  wire [AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire [31:0] s_apb_prdata;

  // every input idle and known, so only the flops start unknown
  dvl_top #(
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
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .s_uop_valid(1'b0),
      .s_uop_ready(s_uop_ready),
      .s_uop_age({AGE_W{1'b0}}),
      .s_uop_store(1'b0),
      .s_uop_mop(2'd0),
      .s_uop_umop(5'd0),
      .s_uop_nf(3'd0),
      .s_uop_width(3'd0),
      .s_uop_vm(1'b0),
      .s_uop_vsew(3'd0),
      .s_uop_vlmul(3'd0),
      .s_uop_vta(1'b0),
      .s_uop_vma(1'b0),
      .s_uop_vl({VL_W{1'b0}}),
      .s_uop_vstart({VL_W{1'b0}}),
      .s_uop_rs1(64'd0),
      .s_uop_rs2(64'd0),
      .s_uop_vd({PREG_W{1'b0}}),
      .s_uop_vs2({PREG_W{1'b0}}),
      .s_uop_v0({PREG_W{1'b0}}),
      .s_commit_valid(1'b0),
      .s_commit_age({AGE_W{1'b0}}),
      .s_flush_valid(1'b0),
      .s_flush_age({AGE_W{1'b0}}),
      .m_cpl_valid(m_cpl_valid),
      .m_cpl_ready(1'b0),
      .m_cpl_age(m_cpl_age),
      .m_cpl_store(m_cpl_store),
      .m_cpl_status(m_cpl_status),
      .m_cpl_cause(m_cpl_cause),
      .m_cpl_vstart(m_cpl_vstart),
      .m_cpl_tval(m_cpl_tval),
      .m_cpl_vl(m_cpl_vl),
      .s_sfence_valid(1'b0),
      .s_sfence_ready(s_sfence_ready),
      .s_sfence_rs1_valid(1'b0),
      .s_sfence_vaddr(64'd0),
      .s_sfence_rs2_valid(1'b0),
      .s_sfence_asid({`DVL_ASID_W{1'b0}}),
      .csr_satp_mode(4'd0),
      .csr_asid({`DVL_ASID_W{1'b0}}),
      .csr_priv(2'd3),
      .csr_sum(1'b0),
      .csr_mxr(1'b0),
      .idle(idle),
      .m_lrda_valid(m_lrda_valid),
      .m_lrda_ready(1'b0),
      .m_lrda_preg(m_lrda_preg),
      .m_lrda_row(m_lrda_row),
      .m_lrda_rvalid(1'b0),
      .m_lrda_rdata({64 * NLANES{1'b0}}),
      .m_lrdd_valid(m_lrdd_valid),
      .m_lrdd_ready(1'b0),
      .m_lrdd_preg(m_lrdd_preg),
      .m_lrdd_row(m_lrdd_row),
      .m_lrdd_rvalid(1'b0),
      .m_lrdd_rdata({64 * NLANES{1'b0}}),
      .m_lwr_valid(m_lwr_valid),
      .m_lwr_ready(1'b0),
      .m_lwr_preg(m_lwr_preg),
      .m_lwr_row(m_lwr_row),
      .m_lwr_data(m_lwr_data),
      .m_lwr_be(m_lwr_be),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(1'b0),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .m_ptw_rsp_valid(1'b0),
      .m_ptw_rsp_id({WALK_ID_W{1'b0}}),
      .m_ptw_rsp_status(2'd0),
      .m_ptw_rsp_pte(64'd0),
      .m_ptw_rsp_level(2'd0),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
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
      .m_axi_wready(1'b0),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid({AXI_ID_W{1'b0}}),
      .m_axi_bresp(2'd0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid({AXI_ID_W{1'b0}}),
      .m_axi_rdata({AXI_DATA_W{1'b0}}),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr({`DVL_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata(32'd0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  wire [NLANES+13:0] control = {
    s_uop_ready,
    m_cpl_valid,
    s_sfence_ready,
    idle,
    m_lrda_valid,
    m_lrdd_valid,
    m_lwr_valid,
    m_ptw_req_valid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    s_apb_pslverr
  };

  wire [AGE_W+VL_W*2+`DVL_CAUSE_W+66:0] completion = {
    m_cpl_age, m_cpl_store, m_cpl_status, m_cpl_cause, m_cpl_vstart, m_cpl_tval, m_cpl_vl
  };

  integer cycle;
  integer failures;

  // outputs that are not control may hold anything until their valid
  task report_data;
    begin
      $display(
          "gate reset: unknown data bits: completion %0d, lane writes %0d, aw %0d, w %0d, ar %0d, walker %0d, apb %0d",
          count_unknown(completion), count_unknown(m_lwr_data) + count_unknown(m_lwr_be),
          count_unknown(m_axi_awaddr), count_unknown(m_axi_wdata), count_unknown(m_axi_araddr),
          count_unknown(m_ptw_req_vpn), count_unknown(s_apb_prdata));
    end
  endtask

  function integer count_unknown;
    input [1023:0] value;
    integer bit_index;
    begin
      count_unknown = 0;
      for (bit_index = 0; bit_index < 1024; bit_index = bit_index + 1) begin
        if (value[bit_index] === 1'bx || value[bit_index] === 1'bz) begin
          count_unknown = count_unknown + 1;
        end
      end
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial begin
    failures = 0;
    rst = 1'b1;
    #0.5;
    if (^control !== 1'bx) begin
      $display(
          "gate reset: control outputs already known before the first clock, the flops did not start unknown");
      failures = failures + 1;
    end
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
    end
    #0.5;
    if (^control === 1'bx) begin
      $display("gate reset: control outputs unknown at the end of reset: %b", control);
      failures = failures + 1;
    end
    rst = 1'b0;
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      if (^control === 1'bx) begin
        $display("gate reset: control outputs unknown %0d cycles after reset: %b", cycle + 1,
                 control);
        failures = failures + 1;
      end
    end
    if (idle !== 1'b1) begin
      $display("gate reset: idle is %b after reset with no work", idle);
      failures = failures + 1;
    end
    report_data;
    if (failures == 0) begin
      $display("GATE RESET PASSED control outputs %b", control);
    end else begin
      $display("GATE RESET FAILED");
    end
    $finish;
  end

endmodule
