`include "dvl_defs.vh"

module dvl_axi #(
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
    m_axi_bid,
    m_axi_bresp,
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
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,

    idle
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;

  input [1:0] csr_priv;

  // reads from trk
  input ld_ar_valid;
  output ld_ar_ready;
  input [TRK_W-1:0] ld_ar_id;
  input [PA_W-1:0] ld_ar_addr;
  input ld_ar_single;
  input [2:0] ld_ar_size;
  output ld_r_valid;
  input ld_r_ready;
  output [TRK_W-1:0] ld_r_id;
  output [AXI_DATA_W-1:0] ld_r_data;
  output ld_r_err;
  output ld_r_last;

  // writes from stb
  input st_aw_valid;
  output st_aw_ready;
  input [PA_W-1:0] st_aw_addr;
  input [7:0] st_aw_len;
  input st_aw_single;
  input [2:0] st_aw_size;
  input st_w_valid;
  output st_w_ready;
  input [AXI_DATA_W-1:0] st_w_data;
  input [AXI_DATA_W / 8-1:0] st_w_strb;
  output st_b_valid;
  input st_b_ready;
  output st_b_err;

  // axi4 master
  output m_axi_awvalid;
  input m_axi_awready;
  output [TRK_W-1:0] m_axi_awid;
  output [PA_W-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_awlock;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output [3:0] m_axi_awqos;
  output m_axi_wvalid;
  input m_axi_wready;
  output [AXI_DATA_W-1:0] m_axi_wdata;
  output [AXI_DATA_W / 8-1:0] m_axi_wstrb;
  output m_axi_wlast;
  input m_axi_bvalid;
  output m_axi_bready;
  input [TRK_W-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  output m_axi_arvalid;
  input m_axi_arready;
  output [TRK_W-1:0] m_axi_arid;
  output [PA_W-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output [3:0] m_axi_arqos;
  input m_axi_rvalid;
  output m_axi_rready;
  input [TRK_W-1:0] m_axi_rid;
  input [AXI_DATA_W-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;

  output idle;

  localparam LEN_W = 8;
  localparam CACHE_W = 4;
  localparam PROT_W = 3;
  localparam [LEN_W-1:0] LEN_LINE = BEATS[LEN_W-1:0] - 1'b1;
  localparam [2:0] SIZE_PORT = AXI_SIZE[2:0];
  localparam [CACHE_W-1:0] CACHE_NORMAL = 4'b0011;
  localparam [CACHE_W-1:0] CACHE_DEVICE = 4'b0000;
  localparam AX_W = TRK_W + PA_W + LEN_W + 3 + CACHE_W + PROT_W;
  localparam W_W = AXI_DATA_W + BEAT_BYTES + 1;
  localparam R_W = TRK_W + AXI_DATA_W + 2;
  localparam B_W = 1;
  localparam WLEN_PTR_W = 2;
  localparam [WLEN_PTR_W:0] WLEN_DEPTH = 3'd4;
  localparam [WLEN_PTR_W-1:0] WLEN_PTR_ONE = 2'd1;
  localparam [WLEN_PTR_W:0] WLEN_COUNT_ONE = 3'd1;

  // protection, data access and secure
  wire [ PROT_W-1:0] prot = {1'b0, 1'b0, csr_priv != `DVL_PRIV_U};

  // read address
  wire [   PA_W-1:0] ar_addr = ld_ar_single ? ld_ar_addr : {ld_ar_addr[PA_W-1:6], 6'b0};
  wire [  LEN_W-1:0] ar_len = ld_ar_single ? {LEN_W{1'b0}} : LEN_LINE;
  wire [        2:0] ar_size = ld_ar_single ? ld_ar_size : SIZE_PORT;
  wire [CACHE_W-1:0] ar_cache = ld_ar_single ? CACHE_DEVICE : CACHE_NORMAL;
  wire [   AX_W-1:0] ar_in = {ld_ar_id, ar_addr, ar_len, ar_size, ar_cache, prot};
  wire [   AX_W-1:0] ar_out;

  dvl_skid #(
      .WIDTH(AX_W)
  ) u_ar (
      .clk(clk),
      .rst(rst),
      .s_valid(ld_ar_valid),
      .s_ready(ld_ar_ready),
      .s_data(ar_in),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data(ar_out)
  );

  assign {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arcache, m_axi_arprot} = ar_out;
  assign m_axi_arburst = `DVL_AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arqos = 4'b0000;

  // write address
  wire [  LEN_W-1:0] aw_len = st_aw_single ? {LEN_W{1'b0}} : st_aw_len;
  wire [   PA_W-1:0] aw_addr = st_aw_single ? st_aw_addr : {st_aw_addr[PA_W-1:AXI_SIZE], {AXI_SIZE{1'b0}}};
  wire [        2:0] aw_size = st_aw_single ? st_aw_size : SIZE_PORT;
  wire [CACHE_W-1:0] aw_cache = st_aw_single ? CACHE_DEVICE : CACHE_NORMAL;
  wire [   AX_W-1:0] aw_in = {{TRK_W{1'b0}}, aw_addr, aw_len, aw_size, aw_cache, prot};
  wire [   AX_W-1:0] aw_out;
  wire               aw_skid_ready;
  wire               aw_take;

  // burst lengths for the w beat count, one entry per accepted aw
  reg  [LEN_W*WLEN_DEPTH-1:0] wlen_reg;
  reg  [        WLEN_PTR_W:0] wlen_count_reg;
  reg  [        WLEN_PTR_W:0] wlen_count_next;
  reg  [      WLEN_PTR_W-1:0] wlen_wr_reg;
  reg  [      WLEN_PTR_W-1:0] wlen_rd_reg;
  reg  [           LEN_W-1:0] wbeat_reg;
  reg  [           LEN_W-1:0] wbeat_next;

  wire                        wlen_full = wlen_count_reg == WLEN_DEPTH;
  wire                        wlen_empty = wlen_count_reg == {WLEN_PTR_W + 1{1'b0}};

  assign st_aw_ready = aw_skid_ready && !wlen_full;
  assign aw_take = st_aw_valid && st_aw_ready;

  dvl_skid #(
      .WIDTH(AX_W)
  ) u_aw (
      .clk(clk),
      .rst(rst),
      .s_valid(st_aw_valid && !wlen_full),
      .s_ready(aw_skid_ready),
      .s_data(aw_in),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data(aw_out)
  );

  // the id field is constant zero, one write id
  wire [TRK_W-1:0] aw_id_unused;
  assign {aw_id_unused, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awcache, m_axi_awprot} = aw_out;
  assign m_axi_awid = {TRK_W{1'b0}};
  assign m_axi_awburst = `DVL_AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awqos = 4'b0000;

  // write data, last set by counting beats
  wire             w_skid_ready;
  wire [  W_W-1:0] w_out;
  wire [LEN_W-1:0] wlen_head = wlen_reg[wlen_rd_reg*LEN_W+:LEN_W];
  wire             w_last = wbeat_reg == wlen_head;
  wire             w_take = st_w_valid && st_w_ready;

  assign st_w_ready = w_skid_ready && !wlen_empty;

  dvl_skid #(
      .WIDTH(W_W)
  ) u_w (
      .clk(clk),
      .rst(rst),
      .s_valid(st_w_valid && !wlen_empty),
      .s_ready(w_skid_ready),
      .s_data({st_w_data, st_w_strb, w_last}),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data(w_out)
  );

  assign {m_axi_wdata, m_axi_wstrb, m_axi_wlast} = w_out;

  always @* begin
    wlen_count_next = wlen_count_reg;
    wbeat_next = wbeat_reg;
    if (aw_take) wlen_count_next = wlen_count_next + WLEN_COUNT_ONE;
    if (w_take) begin
      if (w_last) begin
        wlen_count_next = wlen_count_next - WLEN_COUNT_ONE;
        wbeat_next = {LEN_W{1'b0}};
      end else begin
        wbeat_next = wbeat_reg + {{LEN_W - 1{1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wlen_count_reg <= {WLEN_PTR_W + 1{1'b0}};
      wlen_wr_reg <= {WLEN_PTR_W{1'b0}};
      wlen_rd_reg <= {WLEN_PTR_W{1'b0}};
      wbeat_reg <= {LEN_W{1'b0}};
    end else begin
      wlen_count_reg <= wlen_count_next;
      wbeat_reg <= wbeat_next;
      if (aw_take) wlen_wr_reg <= wlen_wr_reg + WLEN_PTR_ONE;
      if (w_take && w_last) wlen_rd_reg <= wlen_rd_reg + WLEN_PTR_ONE;
    end
  end

  always @(posedge clk) begin
    if (aw_take) wlen_reg[wlen_wr_reg*LEN_W+:LEN_W] <= aw_len;
  end

  // read data
  wire [R_W-1:0] r_out;

  dvl_skid #(
      .WIDTH(R_W)
  ) u_r (
      .clk(clk),
      .rst(rst),
      .s_valid(m_axi_rvalid),
      .s_ready(m_axi_rready),
      .s_data({m_axi_rid, m_axi_rdata, m_axi_rresp[1], m_axi_rlast}),
      .m_valid(ld_r_valid),
      .m_ready(ld_r_ready),
      .m_data(r_out)
  );

  assign {ld_r_id, ld_r_data, ld_r_err, ld_r_last} = r_out;

  // write response
  wire [B_W-1:0] b_out;

  dvl_skid #(
      .WIDTH(B_W)
  ) u_b (
      .clk(clk),
      .rst(rst),
      .s_valid(m_axi_bvalid),
      .s_ready(m_axi_bready),
      .s_data(m_axi_bresp[1]),
      .m_valid(st_b_valid),
      .m_ready(st_b_ready),
      .m_data(b_out)
  );

  assign st_b_err = b_out[0];

  // okay and exokay both have bit 1 low, and only one write id is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, m_axi_rresp[0], m_axi_bresp[0], m_axi_bid, aw_id_unused};
  /* verilator lint_on UNUSEDSIGNAL */

  // a skid entry is only held behind a full output register
  assign idle = !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !ld_r_valid && !st_b_valid
      && wlen_empty;

endmodule
