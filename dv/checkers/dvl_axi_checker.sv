`include "dvl_defs.vh"

module dvl_axi_checker #(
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
    ld_ar_valid,
    ld_ar_ready,
    ld_ar_id,
    ld_ar_addr,
    ld_ar_single,
    ld_ar_size,
    ld_r_valid,
    ld_r_ready,
    ld_r_id,
    ld_r_data,
    ld_r_err,
    ld_r_last,
    st_aw_valid,
    st_aw_ready,
    st_aw_addr,
    st_aw_two,
    st_aw_single,
    st_aw_size,
    st_w_valid,
    st_w_ready,
    st_w_data,
    st_w_strb,
    st_b_valid,
    st_b_ready,
    st_b_err,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_rvalid,
    m_axi_rready,
    idle
);

  `include "dvl_params.vh"

  input clk;
  input rst;
  input ld_ar_valid;
  input ld_ar_ready;
  input [TRK_W-1:0] ld_ar_id;
  input [PA_W-1:0] ld_ar_addr;
  input ld_ar_single;
  input [2:0] ld_ar_size;
  input ld_r_valid;
  input ld_r_ready;
  input [TRK_W-1:0] ld_r_id;
  input [AXI_DATA_W-1:0] ld_r_data;
  input ld_r_err;
  input ld_r_last;
  input st_aw_valid;
  input st_aw_ready;
  input [PA_W-1:0] st_aw_addr;
  input st_aw_two;
  input st_aw_single;
  input [2:0] st_aw_size;
  input st_w_valid;
  input st_w_ready;
  input [AXI_DATA_W-1:0] st_w_data;
  input [AXI_DATA_W/8-1:0] st_w_strb;
  input st_b_valid;
  input st_b_ready;
  input st_b_err;
  input m_axi_awvalid;
  input m_axi_awready;
  input [TRK_W-1:0] m_axi_awid;
  input [PA_W-1:0] m_axi_awaddr;
  input [7:0] m_axi_awlen;
  input [2:0] m_axi_awsize;
  input [1:0] m_axi_awburst;
  input m_axi_awlock;
  input [3:0] m_axi_awcache;
  input [2:0] m_axi_awprot;
  input [3:0] m_axi_awqos;
  input m_axi_wvalid;
  input m_axi_wready;
  input [AXI_DATA_W-1:0] m_axi_wdata;
  input [AXI_DATA_W/8-1:0] m_axi_wstrb;
  input m_axi_wlast;
  input m_axi_bvalid;
  input m_axi_bready;
  input m_axi_arvalid;
  input m_axi_arready;
  input [TRK_W-1:0] m_axi_arid;
  input [PA_W-1:0] m_axi_araddr;
  input [7:0] m_axi_arlen;
  input [2:0] m_axi_arsize;
  input [1:0] m_axi_arburst;
  input m_axi_arlock;
  input [3:0] m_axi_arcache;
  input [2:0] m_axi_arprot;
  input [3:0] m_axi_arqos;
  input m_axi_rvalid;
  input m_axi_rready;
  input idle;

  localparam [7:0] LEN_LINE = BEATS - 1;
  localparam [7:0] LEN_TWO = 2 * BEATS - 1;

  // quiet port while reset is held
  // armed from the first reset edge, because flops hold random values before it
  bit reset_edge_seen = 1'b0;
  always @(posedge clk) if (rst) reset_edge_seen <= 1'b1;

  reset_quiet :
  assert property (@(posedge clk) rst && $past(
      rst
  ) && reset_edge_seen |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready &&
      !ld_ar_ready && !st_aw_ready && !st_w_ready && !ld_r_valid && !st_b_valid);

  // handshake stability, the port and both internal sides
  ar_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr,
      m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock, m_axi_arcache, m_axi_arprot,
      m_axi_arqos}
  ));

  aw_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr,
      m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awlock, m_axi_awcache, m_axi_awprot,
      m_axi_awqos}
  ));

  w_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid
      && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  r_stable :
  assert property (@(posedge clk) disable iff (rst)
      ld_r_valid && !ld_r_ready |=> ld_r_valid && $stable(
      {ld_r_id, ld_r_data, ld_r_err, ld_r_last}
  ));

  b_stable :
  assert property (@(posedge clk) disable iff (rst)
      st_b_valid && !st_b_ready |=> st_b_valid && $stable(
      st_b_err
  ));

  ld_ar_stable :
  assert property (@(posedge clk) disable iff (rst)
      ld_ar_valid && !ld_ar_ready |=> ld_ar_valid
      && $stable(
      {ld_ar_id, ld_ar_addr, ld_ar_single, ld_ar_size}
  ));

  st_aw_stable :
  assert property (@(posedge clk) disable iff (rst)
      st_aw_valid && !st_aw_ready |=> st_aw_valid
      && $stable(
      {st_aw_addr, st_aw_two, st_aw_single, st_aw_size}
  ));

  st_w_stable :
  assert property (@(posedge clk) disable iff (rst)
      st_w_valid && !st_w_ready |=> st_w_valid && $stable(
      {st_w_data, st_w_strb}
  ));

  // burst format
  ar_format :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> m_axi_arburst == `DVL_AXI_BURST_INCR && !m_axi_arlock && m_axi_arqos == 4'd0
      && m_axi_arprot[2:1] == 2'b00 && (m_axi_arlen == LEN_LINE && m_axi_arsize == AXI_SIZE
      && m_axi_araddr[5:0] == 6'd0 && m_axi_arcache == 4'b0011
      || m_axi_arlen == 8'd0 && m_axi_arcache == 4'b0000));

  aw_format :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> m_axi_awburst == `DVL_AXI_BURST_INCR && !m_axi_awlock && m_axi_awqos == 4'd0
      && m_axi_awid == {TRK_W{1'b0}} && m_axi_awprot[2:1] == 2'b00
      && ((m_axi_awlen == LEN_LINE || m_axi_awlen == LEN_TWO) && m_axi_awsize == AXI_SIZE
      && m_axi_awaddr[5:0] == 6'd0 && m_axi_awcache == 4'b0011
      || m_axi_awlen == 8'd0 && m_axi_awcache == 4'b0000));

  // burst length per store transaction, and wlast on the beat that ends it
  int unsigned aw_lens[$];
  int unsigned w_lens [$];
  int unsigned beat;
  int unsigned len;

  always @(posedge clk) begin
    if (rst) begin
      aw_lens.delete();
      w_lens.delete();
      beat <= 0;
    end else begin
      if (st_aw_valid && st_aw_ready) begin
        len = st_aw_single ? 0 : st_aw_two ? 2 * BEATS - 1 : BEATS - 1;
        aw_lens.push_back(len);
        w_lens.push_back(len);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        awlen_match : assert (aw_lens.size() > 0 && m_axi_awlen == aw_lens[0]);
        if (aw_lens.size() > 0) void'(aw_lens.pop_front());
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_after_aw : assert (w_lens.size() > 0);
        if (w_lens.size() > 0) begin
          wlast_count : assert (m_axi_wlast == (beat == w_lens[0]));
          if (m_axi_wlast) begin
            void'(w_lens.pop_front());
            beat <= 0;
          end else begin
            beat <= beat + 1;
          end
        end
      end
      if (idle)
        idle_quiet :
        assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !ld_r_valid && !st_b_valid);
    end
  end

endmodule

bind dvl_axi dvl_axi_checker #(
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
) u_axi_checker (.*);
