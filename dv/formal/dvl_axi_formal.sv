`include "dvl_defs.vh"

module dvl_axi_formal (
    input        clk,
    input        rst,
    input [ 1:0] csr_priv,
    input        ld_ar_valid,
    input [ 1:0] ld_ar_id,
    input [11:0] ld_ar_addr,
    input        ld_ar_single,
    input [ 2:0] ld_ar_size,
    input        ld_r_ready,
    input        st_aw_valid,
    input [11:0] st_aw_addr,
    input  [7:0] st_aw_len,
    input        st_aw_single,
    input [ 2:0] st_aw_size,
    input        st_w_valid,
    input [63:0] st_w_data,
    input [ 7:0] st_w_strb,
    input        st_b_ready,
    input        m_axi_awready,
    input        m_axi_wready,
    input        m_axi_bvalid,
    input [ 1:0] m_axi_bid,
    input [ 1:0] m_axi_bresp,
    input        m_axi_arready,
    input        m_axi_rvalid,
    input [ 1:0] m_axi_rid,
    input [63:0] m_axi_rdata,
    input [ 1:0] m_axi_rresp,
    input        m_axi_rlast
);

  localparam TRK_W = 2;
  localparam PA_W = 12;
  localparam DATA_W = 64;
  localparam STRB_W = DATA_W / 8;
  localparam BEATS = 8;
  localparam [7:0] LEN_LINE = BEATS - 1;
  localparam AXI_SIZE = 3;
  localparam [2:0] SIZE_PORT = 3'd3;
  localparam AX_W = TRK_W + PA_W + 8 + 3 + 4 + 3;
  localparam W_W = DATA_W + STRB_W + 1;
  localparam R_W = TRK_W + DATA_W + 2;
  localparam LENQ_W = 3;
  localparam LENQ_DEPTH = 8;

  wire              ld_ar_ready;
  wire              ld_r_valid;
  wire [ TRK_W-1:0] ld_r_id;
  wire [DATA_W-1:0] ld_r_data;
  wire              ld_r_err;
  wire              ld_r_last;
  wire              st_aw_ready;
  wire              st_w_ready;
  wire              st_b_valid;
  wire              st_b_err;
  wire              m_axi_awvalid;
  wire [ TRK_W-1:0] m_axi_awid;
  wire [  PA_W-1:0] m_axi_awaddr;
  wire [       7:0] m_axi_awlen;
  wire [       2:0] m_axi_awsize;
  wire [       1:0] m_axi_awburst;
  wire              m_axi_awlock;
  wire [       3:0] m_axi_awcache;
  wire [       2:0] m_axi_awprot;
  wire [       3:0] m_axi_awqos;
  wire              m_axi_wvalid;
  wire [DATA_W-1:0] m_axi_wdata;
  wire [STRB_W-1:0] m_axi_wstrb;
  wire              m_axi_wlast;
  wire              m_axi_bready;
  wire              m_axi_arvalid;
  wire [ TRK_W-1:0] m_axi_arid;
  wire [  PA_W-1:0] m_axi_araddr;
  wire [       7:0] m_axi_arlen;
  wire [       2:0] m_axi_arsize;
  wire [       1:0] m_axi_arburst;
  wire              m_axi_arlock;
  wire [       3:0] m_axi_arcache;
  wire [       2:0] m_axi_arprot;
  wire [       3:0] m_axi_arqos;
  wire              m_axi_rready;
  wire              idle;

  dvl_axi #(
      .VLEN(128),
      .NLANES(1),
      .AXI_DATA_W(DATA_W),
      .NTRK(4),
      .LQ_DEPTH(2),
      .SQ_DEPTH(2),
      .WBQ_DEPTH(2),
      .NRP(8),
      .TLB_SETS(2),
      .TLB_WAYS(2),
      .TLB_SP(2),
      .NWALK(1),
      .NADDR(1),
      .NPARK(2),
      .PA_W(PA_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .csr_priv(csr_priv),
      .ld_ar_valid(ld_ar_valid),
      .ld_ar_ready(ld_ar_ready),
      .ld_ar_id(ld_ar_id),
      .ld_ar_addr(ld_ar_addr),
      .ld_ar_single(ld_ar_single),
      .ld_ar_size(ld_ar_size),
      .ld_r_valid(ld_r_valid),
      .ld_r_ready(ld_r_ready),
      .ld_r_id(ld_r_id),
      .ld_r_data(ld_r_data),
      .ld_r_err(ld_r_err),
      .ld_r_last(ld_r_last),
      .st_aw_valid(st_aw_valid),
      .st_aw_ready(st_aw_ready),
      .st_aw_addr(st_aw_addr),
      .st_aw_len(st_aw_len),
      .st_aw_single(st_aw_single),
      .st_aw_size(st_aw_size),
      .st_w_valid(st_w_valid),
      .st_w_ready(st_w_ready),
      .st_w_data(st_w_data),
      .st_w_strb(st_w_strb),
      .st_b_valid(st_b_valid),
      .st_b_ready(st_b_ready),
      .st_b_err(st_b_err),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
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
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .idle(idle)
  );

  // reset in the first cycle, and the privilege changes only while idle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire check = started && !rst;

  always @* begin
    if (!started) assume (rst);
  end

  reg [1:0] priv_reg;

  always @(posedge clk) priv_reg <= csr_priv;

  always @* begin
    if (check && !idle) assume (csr_priv == priv_reg);
  end

  wire [2:0] prot = {2'b00, csr_priv != `DVL_PRIV_U};

  // read and write addresses as the interface gives them
  wire [PA_W-1:0] ar_addr = ld_ar_single ? ld_ar_addr : {ld_ar_addr[PA_W-1:6], 6'd0};
  wire [7:0] ar_len = ld_ar_single ? 8'd0 : LEN_LINE;
  wire [2:0] ar_size = ld_ar_single ? ld_ar_size : SIZE_PORT;
  wire [3:0] ar_cache = ld_ar_single ? 4'b0000 : 4'b0011;
  wire [AX_W-1:0] ar_expect = {ld_ar_id, ar_addr, ar_len, ar_size, ar_cache, prot};

  wire [PA_W-1:0] aw_addr = st_aw_single ? st_aw_addr : {st_aw_addr[PA_W-1:AXI_SIZE], {AXI_SIZE{1'b0}}};
  wire [7:0] aw_len = st_aw_single ? 8'd0 : st_aw_len;
  wire [2:0] aw_size = st_aw_single ? st_aw_size : SIZE_PORT;
  wire [3:0] aw_cache = st_aw_single ? 4'b0000 : 4'b0011;
  wire [AX_W-1:0] aw_expect = {{TRK_W{1'b0}}, aw_addr, aw_len, aw_size, aw_cache, prot};

  wire ar_take = ld_ar_valid && ld_ar_ready;
  wire aw_take = st_aw_valid && st_aw_ready;
  wire w_take = st_w_valid && st_w_ready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire wlast_out = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  // burst lengths of accepted writes, by the beat counts at the sender and at the port
  reg [LENQ_W-1:0] lenq_tail;
  reg [LENQ_W-1:0] lenq_send;
  reg [LENQ_W-1:0] lenq_port;
  reg [7:0] lenq[0:LENQ_DEPTH-1];
  reg [7:0] send_beat;

  wire send_pending = lenq_send != lenq_tail;
  wire send_last = send_beat == lenq[lenq_send];

  always @(posedge clk) begin
    if (rst) begin
      lenq_tail <= {LENQ_W{1'b0}};
      lenq_send <= {LENQ_W{1'b0}};
      lenq_port <= {LENQ_W{1'b0}};
      send_beat <= 8'd0;
    end else begin
      if (aw_take) begin
        lenq[lenq_tail] <= aw_len;
        lenq_tail <= lenq_tail + 1'b1;
      end
      if (w_take) begin
        send_beat <= send_last ? 8'd0 : send_beat + 1'b1;
        if (send_last) lenq_send <= lenq_send + 1'b1;
      end
      if (wlast_out) lenq_port <= lenq_port + 1'b1;
    end
  end

  // reference queues through each registered channel
  wire [1:0] ar_count;
  wire [1:0] aw_count;
  wire [1:0] w_count;
  wire [1:0] r_count;
  wire [1:0] b_count;
  wire [AX_W-1:0] ar_oldest;
  wire [AX_W-1:0] ar_second;
  wire [AX_W-1:0] aw_oldest;
  wire [AX_W-1:0] aw_second;
  wire [W_W-1:0] w_oldest;
  wire [W_W-1:0] w_second;
  wire [R_W-1:0] r_oldest;
  wire [R_W-1:0] r_second;
  wire b_oldest;
  wire b_second;

  dvl_formal_skid_ref #(
      .WIDTH(AX_W)
  ) u_ar_ref (
      .clk(clk),
      .rst(rst),
      .check(check),
      .push(ar_take),
      .push_data(ar_expect),
      .s_ready(ld_ar_ready),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arcache, m_axi_arprot}),
      .skid_valid(dut.u_ar.skid_valid_reg),
      .skid_data(dut.u_ar.skid_data_reg),
      .count(ar_count),
      .oldest(ar_oldest),
      .second(ar_second)
  );

  dvl_formal_skid_ref #(
      .WIDTH(AX_W)
  ) u_aw_ref (
      .clk(clk),
      .rst(rst),
      .check(check),
      .push(aw_take),
      .push_data(aw_expect),
      .s_ready(dut.aw_skid_ready),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awcache, m_axi_awprot}),
      .skid_valid(dut.u_aw.skid_valid_reg),
      .skid_data(dut.u_aw.skid_data_reg),
      .count(aw_count),
      .oldest(aw_oldest),
      .second(aw_second)
  );

  dvl_formal_skid_ref #(
      .WIDTH(W_W)
  ) u_w_ref (
      .clk(clk),
      .rst(rst),
      .check(check),
      .push(w_take),
      .push_data({st_w_data, st_w_strb, send_last}),
      .s_ready(dut.w_skid_ready),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
      .skid_valid(dut.u_w.skid_valid_reg),
      .skid_data(dut.u_w.skid_data_reg),
      .count(w_count),
      .oldest(w_oldest),
      .second(w_second)
  );

  dvl_formal_skid_ref #(
      .WIDTH(R_W)
  ) u_r_ref (
      .clk(clk),
      .rst(rst),
      .check(check),
      .push(r_take),
      .push_data({m_axi_rid, m_axi_rdata, m_axi_rresp[1], m_axi_rlast}),
      .s_ready(m_axi_rready),
      .m_valid(ld_r_valid),
      .m_ready(ld_r_ready),
      .m_data({ld_r_id, ld_r_data, ld_r_err, ld_r_last}),
      .skid_valid(dut.u_r.skid_valid_reg),
      .skid_data(dut.u_r.skid_data_reg),
      .count(r_count),
      .oldest(r_oldest),
      .second(r_second)
  );

  dvl_formal_skid_ref #(
      .WIDTH(1)
  ) u_b_ref (
      .clk(clk),
      .rst(rst),
      .check(check),
      .push(b_take),
      .push_data(m_axi_bresp[1]),
      .s_ready(m_axi_bready),
      .m_valid(st_b_valid),
      .m_ready(st_b_ready),
      .m_data(st_b_err),
      .skid_valid(dut.u_b.skid_valid_reg),
      .skid_data(dut.u_b.skid_data_reg),
      .count(b_count),
      .oldest(b_oldest),
      .second(b_second)
  );

  // write beats whose burst ends in the data register or its skid
  wire [1:0] lasts_held = {1'b0, w_count != 2'd0 && w_oldest[0]} + {1'b0, w_count == 2'd2 && w_second[0]};
  wire [LENQ_W-1:0] sent_count = lenq_tail - lenq_send;

  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_len
      wire [1:0] entry = dut.wlen_rd_reg + i[1:0];
      wire [LENQ_W-1:0] expect_index = lenq_send + i[LENQ_W-1:0];

      always @(posedge clk) begin
        if (check && i < dut.wlen_count_reg) begin
          lens_match : assert (dut.wlen_reg[entry*8+:8] == lenq[expect_index]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (check) begin
      // every w beat follows its address, and wlast closes the burst that awlen gives
      if (w_take) w_after_aw : assert (send_pending);
      if (wlast_out) wlast_burst : assert (lenq_port != lenq_send);
      fixed_fields :
      assert (m_axi_arburst == `DVL_AXI_BURST_INCR && m_axi_awburst ==
      `DVL_AXI_BURST_INCR
      && !m_axi_arlock && !m_axi_awlock && m_axi_arqos == 4'd0 && m_axi_awqos == 4'd0);

      // nothing held while idle
      if (idle)
        idle_empty :
        assert (ar_count == 2'd0 && aw_count == 2'd0 && w_count == 2'd0
                                     && r_count == 2'd0 && b_count == 2'd0 && lenq_port == lenq_tail);

      // strengthening: the beat count and the length queue agree with the design
      if (aw_count == 2'd2) aw_second_id : assert (aw_second[AX_W-1-:TRK_W] == {TRK_W{1'b0}});
      lens_bound : assert (dut.wlen_count_reg <= 3'd4);
      lens_pointers : assert (dut.wlen_wr_reg == dut.wlen_rd_reg + dut.wlen_count_reg[1:0]);
      beat_count : assert (send_beat == dut.wbeat_reg);
      lens_open : assert ({1'b0, sent_count} == {1'b0, dut.wlen_count_reg});
      lasts_in_flight : assert (lenq_send - lenq_port == {1'b0, lasts_held});
      if (send_pending)
        burst_open :
        assert (send_beat <= lenq[lenq_send]);
        else burst_closed : assert (send_beat == 8'd0);
    end
  end

endmodule
