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
    csr_priv,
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
    st_aw_len,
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
  input [1:0] csr_priv;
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
  input [7:0] st_aw_len;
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
      {st_aw_addr, st_aw_len, st_aw_single, st_aw_size}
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
      && (m_axi_awsize == AXI_SIZE && m_axi_awcache == 4'b0011
      && (m_axi_awaddr & PA_W'(BEAT_BYTES - 1)) == '0
      && 13'(m_axi_awaddr[11:0]) + 13'((int'(m_axi_awlen) + 1) * BEAT_BYTES) <= 13'd4096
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
        len = st_aw_single ? 0 : int'(st_aw_len);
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

  // Twins of the dvl_axi formal proof. Each accepted request leaves as exactly one address
  // beat, in order, with the fields the interface gives it; wlast closes the burst of awlen.
  localparam AX_W = TRK_W + PA_W + 8 + 3 + 4 + 1;
  localparam QUEUE_W = 3;
  localparam QUEUE_DEPTH = 8;

  wire ar_take = ld_ar_valid && ld_ar_ready;
  wire aw_take = st_aw_valid && st_aw_ready;
  wire w_port_take = m_axi_wvalid && m_axi_wready;
  wire privileged = csr_priv != `DVL_PRIV_U;

  wire [AX_W-1:0] ar_accepted = ld_ar_single ? {ld_ar_id, ld_ar_addr, 8'd0, ld_ar_size, 4'b0000, privileged}
      : {ld_ar_id, ld_ar_addr[PA_W-1:6], 6'd0, LEN_LINE, 3'(AXI_SIZE), 4'b0011, privileged};
  wire [7:0] aw_accepted_len = st_aw_single ? 8'd0 : st_aw_len;
  wire [AX_W-1:0] aw_accepted = st_aw_single ? {TRK_W'(0), st_aw_addr, 8'd0, st_aw_size, 4'b0000, privileged}
      : {TRK_W'(0), st_aw_addr[PA_W-1:AXI_SIZE], AXI_SIZE'(0), aw_accepted_len, 3'(AXI_SIZE), 4'b0011, privileged};
  wire [AX_W-1:0] ar_port = {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arcache, m_axi_arprot[0]};
  wire [AX_W-1:0] aw_port = {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awcache, m_axi_awprot[0]};

  logic [AX_W-1:0] ar_queue[QUEUE_DEPTH];
  logic [AX_W-1:0] aw_queue[QUEUE_DEPTH];
  logic [7:0] len_queue[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] ar_head, ar_tail, aw_head, aw_tail, len_head, len_tail;
  logic [7:0] port_beat;

  always @(posedge clk) begin
    if (rst) begin
      ar_head <= '0;
      ar_tail <= '0;
      aw_head <= '0;
      aw_tail <= '0;
      len_head <= '0;
      len_tail <= '0;
      port_beat <= '0;
    end else begin
      if (ar_take) begin
        ar_queue[ar_tail] <= ar_accepted;
        ar_tail <= ar_tail + 1'b1;
      end
      if (m_axi_arvalid && m_axi_arready) ar_head <= ar_head + 1'b1;
      if (aw_take) begin
        aw_queue[aw_tail] <= aw_accepted;
        len_queue[len_tail] <= aw_accepted_len;
        aw_tail <= aw_tail + 1'b1;
        len_tail <= len_tail + 1'b1;
      end
      if (m_axi_awvalid && m_axi_awready) aw_head <= aw_head + 1'b1;
      if (w_port_take) begin
        port_beat <= m_axi_wlast ? 8'd0 : port_beat + 1'b1;
        if (m_axi_wlast) len_head <= len_head + 1'b1;
      end
    end
  end

  ar_in_order: assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> ar_head != ar_tail && ar_port == ar_queue[ar_head]);

  aw_in_order: assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> aw_head != aw_tail && aw_port == aw_queue[aw_head]);

  w_burst_len: assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid |-> len_head != len_tail && m_axi_wlast == (port_beat == len_queue[len_head]));

  idle_empty: assert property (@(posedge clk) disable iff (rst)
      idle |-> ar_head == ar_tail && aw_head == aw_tail && len_head == len_tail
      && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !ld_r_valid && !st_b_valid);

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

// the skid buffers of the port are checked with the unit that holds most of them
/* verilator lint_off DECLFILENAME */
module dvl_skid_checker #(
    parameter WIDTH = 8
) (
    input             clk,
    input             rst,
    input             s_valid,
    input             s_ready,
    input [WIDTH-1:0] s_data,
    input             m_valid,
    input             m_ready,
    input [WIDTH-1:0] m_data
);

  // entries accepted and not yet given, oldest first
  logic [1:0] count;
  logic [WIDTH-1:0] oldest;
  logic [WIDTH-1:0] second;

  wire s_take = s_valid && s_ready;
  wire m_take = m_valid && m_ready;

  always @(posedge clk) begin
    if (rst) begin
      count <= 2'd0;
    end else begin
      count <= count + {1'b0, s_take} - {1'b0, m_take};
      if (m_take) begin
        oldest <= (count == 2'd2) ? second : s_data;
        if (s_take && count == 2'd2) second <= s_data;
      end else if (s_take) begin
        if (count == 2'd0) oldest <= s_data;
        else second <= s_data;
      end
    end
  end

  // twins of the dvl_skid formal proof: nothing lost or duplicated, order, stable output, progress
  skid_no_overflow: assert property (@(posedge clk) disable iff (rst)
      count <= 2'd2 && !(count == 2'd2 && s_ready));

  skid_out_held: assert property (@(posedge clk) disable iff (rst) m_valid == (count != 2'd0));

  skid_in_order: assert property (@(posedge clk) disable iff (rst) m_valid |-> m_data == oldest);

  skid_stable: assert property (@(posedge clk) disable iff (rst)
      m_valid && !m_ready |=> m_valid && $stable(m_data));

  skid_ready_after_take: assert property (@(posedge clk) disable iff (rst) m_take |=> s_ready);

endmodule
/* verilator lint_on DECLFILENAME */

bind dvl_skid dvl_skid_checker #(
    .WIDTH(WIDTH)
) u_skid_checker (
    .*
);
