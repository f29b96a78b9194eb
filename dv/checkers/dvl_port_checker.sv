module dvl_port_checker #(
    parameter VLEN = 1024,
    parameter NLANES = 8,
    parameter AXI_DATA_W = 512,
    parameter PA_W = 48,
    parameter AGE_W = 8,
    parameter PREG_W = 6,
    parameter VL_W = 11,
    parameter ROW_W = 1,
    parameter AXI_ID_W = 6,
    parameter WALK_ID_W = 1
) (
    input clk,
    input rst,

    input              s_flush_valid,
    input [AGE_W-1:0]  s_flush_age,
    input              s_uop_valid,
    input              s_uop_ready,
    input [AGE_W-1:0]  s_uop_age,
    input              s_uop_store,
    input [1:0]        s_uop_mop,
    input [4:0]        s_uop_umop,
    input [2:0]        s_uop_nf,
    input [2:0]        s_uop_width,
    input              s_uop_vm,
    input [2:0]        s_uop_vsew,
    input [2:0]        s_uop_vlmul,
    input [VL_W-1:0]   s_uop_vl,
    input [VL_W-1:0]   s_uop_vstart,
    input [63:0]       s_uop_rs1,
    input [PREG_W-1:0] s_uop_vd,
    input [PREG_W-1:0] s_uop_vs2,
    input [PREG_W-1:0] s_uop_v0,

    input             m_cpl_valid,
    input             m_cpl_ready,
    input [AGE_W-1:0] m_cpl_age,
    input [1:0]       m_cpl_status,
    input [63:0]      m_cpl_tval,

    input        s_sfence_valid,
    input        s_sfence_ready,
    input        s_sfence_rs1_valid,
    input [63:0] s_sfence_vaddr,
    input        s_sfence_rs2_valid,
    input [15:0] s_sfence_asid,

    input [3:0]  csr_satp_mode,
    input [15:0] csr_asid,
    input [1:0]  csr_priv,
    input        csr_sum,
    input        csr_mxr,
    input        idle,

    input              m_lrda_valid,
    input              m_lrda_ready,
    input [PREG_W-1:0] m_lrda_preg,
    input [ROW_W-1:0]  m_lrda_row,
    input              m_lrdd_valid,
    input              m_lrdd_ready,
    input [PREG_W-1:0] m_lrdd_preg,
    input [ROW_W-1:0]  m_lrdd_row,

    input [NLANES-1:0]        m_lwr_valid,
    input                     m_lwr_ready,
    input [NLANES*PREG_W-1:0] m_lwr_preg,
    input [NLANES*ROW_W-1:0]  m_lwr_row,
    input [64*NLANES-1:0]     m_lwr_data,
    input [8*NLANES-1:0]      m_lwr_be,

    input                 m_ptw_req_valid,
    input                 m_ptw_req_ready,
    input [WALK_ID_W-1:0] m_ptw_req_id,
    input [35:0]          m_ptw_req_vpn,
    input                 m_ptw_rsp_valid,

    input                    m_axi_awvalid,
    input                    m_axi_awready,
    input [AXI_ID_W-1:0]     m_axi_awid,
    input [PA_W-1:0]         m_axi_awaddr,
    input [7:0]              m_axi_awlen,
    input [2:0]              m_axi_awsize,
    input [1:0]              m_axi_awburst,
    input                    m_axi_awlock,
    input [3:0]              m_axi_awcache,
    input [2:0]              m_axi_awprot,
    input [3:0]              m_axi_awqos,
    input                    m_axi_wvalid,
    input                    m_axi_wready,
    input [AXI_DATA_W-1:0]   m_axi_wdata,
    input [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input                    m_axi_wlast,
    input                    m_axi_bvalid,
    input                    m_axi_bready,
    input [AXI_ID_W-1:0]     m_axi_bid,
    input [1:0]              m_axi_bresp,
    input                    m_axi_arvalid,
    input                    m_axi_arready,
    input [AXI_ID_W-1:0]     m_axi_arid,
    input [PA_W-1:0]         m_axi_araddr,
    input [7:0]              m_axi_arlen,
    input [2:0]              m_axi_arsize,
    input [1:0]              m_axi_arburst,
    input                    m_axi_arlock,
    input [3:0]              m_axi_arcache,
    input [2:0]              m_axi_arprot,
    input [3:0]              m_axi_arqos,
    input                    m_axi_rvalid,
    input                    m_axi_rready,
    input [AXI_ID_W-1:0]     m_axi_rid,
    input [AXI_DATA_W-1:0]   m_axi_rdata,
    input [1:0]              m_axi_rresp,
    input                    m_axi_rlast,

    input s_apb_pready
);

  localparam BEATS = 512 / AXI_DATA_W;


  function automatic bit flush_squashes(input [AGE_W-1:0] age, input [AGE_W-1:0] flush_age);
    reg [AGE_W-1:0] diff;
    diff = age - flush_age;
    return diff != 0 && !diff[AGE_W-1];
  endfunction
  localparam PORT_SIZE = $clog2(AXI_DATA_W / 8);

  // nothing moves while reset is asserted, from its first clock edge on
  bit reset_edge_seen = 1'b0;
  always @(posedge clk) if (rst) reset_edge_seen <= 1'b1;

  always @(posedge clk) begin
    if (rst && $past(rst) && reset_edge_seen) begin
      if (s_uop_ready || s_sfence_ready || m_axi_rready || m_axi_bready || s_apb_pready)
        $error("a ready is high during reset: s_uop %0d s_sfence %0d rready %0d bready %0d pready %0d",
               s_uop_ready, s_sfence_ready, m_axi_rready, m_axi_bready, s_apb_pready);
      if (m_cpl_valid || m_lrda_valid || m_lrdd_valid || |m_lwr_valid || m_ptw_req_valid ||
          m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)
        $error("a valid is high during reset: cpl %0d lrda %0d lrdd %0d lwr %h ptw %0d ar %0d aw %0d w %0d",
               m_cpl_valid, m_lrda_valid, m_lrdd_valid, m_lwr_valid, m_ptw_req_valid, m_axi_arvalid,
               m_axi_awvalid, m_axi_wvalid);
      // AXI4 asks the memory to hold its valids low in reset, and the unit ignores every other input,
      // so the neighbours' readies and their other valids may take any value
      if (m_axi_rvalid || m_axi_bvalid)
        $error("the memory drives a valid during reset: rvalid %0d bvalid %0d", m_axi_rvalid, m_axi_bvalid);
    end
  end

  // valid and payload hold until ready
  a_uop_stable : assert property (@(posedge clk) disable iff (rst)
    s_uop_valid && !s_uop_ready && !s_flush_valid |=> s_flush_valid || s_uop_valid && $stable({s_uop_age, s_uop_store, s_uop_mop, s_uop_umop,
        s_uop_nf, s_uop_width, s_uop_vm, s_uop_vl, s_uop_vstart, s_uop_rs1, s_uop_vd}))
  else $error("s_uop changed before ready");

  // a flush may withdraw a squashed completion or lane write, but never a live one
  a_cpl_withdraw : assert property (@(posedge clk) disable iff (rst)
    m_cpl_valid && !m_cpl_ready && s_flush_valid && !flush_squashes(m_cpl_age, s_flush_age) |=>
        m_cpl_valid && $stable({m_cpl_age, m_cpl_status, m_cpl_tval}))
  else $error("m_cpl of a live op withdrawn in a flush cycle");

  // the first cycle after reset takes a micro-op and a fence
  a_ready_after_reset : assert property (@(posedge clk) $past(rst) && !rst |-> s_uop_ready && s_sfence_ready)
  else $error("s_uop_ready or s_sfence_ready low in the first cycle after reset");

  a_cpl_stable : assert property (@(posedge clk) disable iff (rst)
    m_cpl_valid && !m_cpl_ready && !s_flush_valid |=> m_cpl_valid && $stable({m_cpl_age, m_cpl_status, m_cpl_tval}))
  else $error("m_cpl changed before ready");

  a_sfence_stable : assert property (@(posedge clk) disable iff (rst)
    s_sfence_valid && !s_sfence_ready |=> s_sfence_valid &&
        $stable({s_sfence_rs1_valid, s_sfence_vaddr, s_sfence_rs2_valid, s_sfence_asid}))
  else $error("s_sfence changed before ready");

  a_lrda_stable : assert property (@(posedge clk) disable iff (rst)
    m_lrda_valid && !m_lrda_ready |=> m_lrda_valid && $stable({m_lrda_preg, m_lrda_row}))
  else $error("m_lrda request changed before ready");

  a_lrdd_stable : assert property (@(posedge clk) disable iff (rst)
    m_lrdd_valid && !m_lrdd_ready |=> m_lrdd_valid && $stable({m_lrdd_preg, m_lrdd_row}))
  else $error("m_lrdd request changed before ready");

  a_lwr_stable : assert property (@(posedge clk) disable iff (rst)
    |m_lwr_valid && !m_lwr_ready && !s_flush_valid |=> $stable({m_lwr_valid, m_lwr_preg, m_lwr_row, m_lwr_data, m_lwr_be}))
  else $error("m_lwr changed before ready");

  a_ptw_stable : assert property (@(posedge clk) disable iff (rst)
    m_ptw_req_valid && !m_ptw_req_ready |=> m_ptw_req_valid && $stable({m_ptw_req_id, m_ptw_req_vpn}))
  else $error("m_ptw request changed before ready");

  a_ar_stable : assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
        $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
  else $error("ar changed before arready");

  a_aw_stable : assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
        $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
  else $error("aw changed before awready");

  a_w_stable : assert property (@(posedge clk) disable iff (rst)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  else $error("w changed before wready");

  a_r_stable : assert property (@(posedge clk) disable iff (rst)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
        $stable({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
  else $error("r changed before rready");

  a_b_stable : assert property (@(posedge clk) disable iff (rst)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable({m_axi_bid, m_axi_bresp}))
  else $error("b changed before bready");

  // translation inputs change only while the unit is idle
  a_csr_idle : assert property (@(posedge clk) disable iff (rst)
    !$stable({csr_satp_mode, csr_asid, csr_priv, csr_sum, csr_mxr}) |-> $past(idle) || $past(rst))
  else $error("translation inputs changed while the unit was busy");

  // burst shapes: a whole line for a read, a burst in one page for a store, or one element
  a_ar_shape : assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid |-> m_axi_arburst == 2'b01 &&
        ((m_axi_arsize == 3'(PORT_SIZE) && m_axi_arlen == 8'(BEATS - 1) && m_axi_araddr[5:0] == 6'd0) ||
         (m_axi_arlen == 8'd0 && m_axi_arsize <= 3'd3)))
  else $error("read burst is neither a line nor one element");

  // a store burst of port-wide beats from a port-aligned address stays in its 4 KB page
  function automatic bit aw_in_page(input [11:0] offset, input [7:0] len);
    return int'(offset) + (int'(len) + 1) * (AXI_DATA_W / 8) <= 4096;
  endfunction

  a_aw_shape : assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid |-> m_axi_awburst == 2'b01 && m_axi_awid == '0 &&
        ((m_axi_awsize == 3'(PORT_SIZE) && (m_axi_awaddr & PA_W'(AXI_DATA_W / 8 - 1)) == '0 &&
          aw_in_page(m_axi_awaddr[11:0], m_axi_awlen)) ||
         (m_axi_awlen == 8'd0 && m_axi_awsize <= 3'd3 && (m_axi_awaddr & ((PA_W'(1) << m_axi_awsize) - 1)) == '0)))
  else $error("write is neither a port-aligned burst inside one page nor one element");

  // attributes: cacheable lines, device elements, privileged when not in u mode
  a_ar_attr : assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid |-> !m_axi_arlock && m_axi_arqos == 4'd0 &&
        m_axi_arprot == {2'b00, csr_priv != 2'd0} &&
        m_axi_arcache == (m_axi_arlen == 8'(BEATS - 1) && m_axi_arsize == 3'(PORT_SIZE) ? 4'b0011 : 4'b0000))
  else $error("read attributes differ from the specification");

  // a single beat of the port's width may be a burst or an element, and only the address monitor
  // tells them apart
  a_aw_attr : assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid |-> !m_axi_awlock && m_axi_awqos == 4'd0 &&
        m_axi_awprot == {2'b00, csr_priv != 2'd0} &&
        (m_axi_awsize != 3'(PORT_SIZE) ? m_axi_awcache == 4'b0000 :
         m_axi_awlen != 8'd0 ? m_axi_awcache == 4'b0011 :
         m_axi_awcache == 4'b0011 || m_axi_awcache == 4'b0000))
  else $error("write attributes differ from the specification");

  // outstanding reads, writes and walks
  bit line_open[longint unsigned];
  longint unsigned id_line[int];
  int writes_open;
  int walks_open;

  always @(posedge clk) begin
    if (rst) begin
      line_open.delete();
      id_line.delete();
      writes_open = 0;
      walks_open = 0;
    end else begin
      if (m_ptw_req_valid && m_ptw_req_ready) walks_open++;

      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        if (!id_line.exists(int'(m_axi_rid))) $error("read data on id %0d with no read open", m_axi_rid);
        else begin
          line_open.delete(id_line[int'(m_axi_rid)]);
          id_line.delete(int'(m_axi_rid));
        end
      end
      if (m_axi_bvalid && m_axi_bready) writes_open--;
      if (m_ptw_rsp_valid) walks_open--;

      // an idle unit holds nothing and asks for nothing; a response in this cycle counts as ended
      if (idle && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_ptw_req_valid || m_lrda_valid ||
                   m_lrdd_valid || |m_lwr_valid || m_cpl_valid))
        $error("a request is valid while idle is high");
      if (idle && (id_line.size() != 0 || writes_open != 0 || walks_open != 0))
        $error("idle is high with %0d reads, %0d writes and %0d walks outstanding", id_line.size(),
               writes_open, walks_open);

      if (m_axi_arvalid && m_axi_arready) begin
        longint unsigned line;
        line = longint'(m_axi_araddr) >> 6;
        if (line_open.exists(line))
          $error("read of line %h while a read of it is outstanding", line << 6);
        if (id_line.exists(int'(m_axi_arid)))
          $error("read id %0d reused while outstanding", m_axi_arid);
        line_open[line] = 1;
        id_line[int'(m_axi_arid)] = line;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        if (writes_open != 0) $error("a second write transaction was issued before the b of the first");
        writes_open++;
      end
    end
  end

  // source rows of the ops in flight
  localparam ROWS = VLEN / (64 * NLANES);

  typedef struct packed {
    bit [AGE_W-1:0] age;
    bit squashed;
    int index_base;
    int index_regs;
    int mask_reg;
    int data_base;
    int data_regs;
  } sources_t;

  sources_t sources[$];

  function automatic int group_regs(input int emul8);
    return emul8 < 8 ? 1 : emul8 / 8;
  endfunction

  function automatic sources_t decode_sources();
    sources_t entry;
    int lmul8;
    int sew;
    int eew;
    bit indexed;
    bit whole;
    bit mask_op;
    lmul8 = s_uop_vlmul[2] ? 8 >> (8 - int'(s_uop_vlmul)) : 8 << s_uop_vlmul;
    sew = 8 << s_uop_vsew;
    eew = s_uop_width == 3'b000 ? 8 : s_uop_width == 3'b101 ? 16 : s_uop_width == 3'b110 ? 32 : 64;
    indexed = s_uop_mop[0];
    whole = s_uop_mop == 2'b00 && s_uop_umop == 5'b01000;
    mask_op = s_uop_mop == 2'b00 && s_uop_umop == 5'b01011;
    entry.age = s_uop_age;
    entry.squashed = 1'b0;
    entry.index_base = int'(s_uop_vs2);
    entry.index_regs = indexed ? group_regs(lmul8 * eew / sew) : 0;
    entry.mask_reg = !s_uop_vm && !whole && !mask_op ? int'(s_uop_v0) : -1;
    entry.data_base = int'(s_uop_vd);
    if (!s_uop_store) entry.data_regs = 0;
    else if (whole) entry.data_regs = int'(s_uop_nf) + 1;
    else if (mask_op) entry.data_regs = 1;
    else entry.data_regs = (int'(s_uop_nf) + 1) * group_regs(indexed ? lmul8 : lmul8 * eew / sew);
    return entry;
  endfunction

  // port a reads index and mask rows, port d store data rows
  function automatic bit source_row(input bit port_d, input [PREG_W-1:0] preg, input [ROW_W-1:0] row);
    int index;
    index = int'(preg);
    if (int'(row) >= ROWS) return 0;
    foreach (sources[n]) begin
      if (port_d && index >= sources[n].data_base && index < sources[n].data_base + sources[n].data_regs) return 1;
      if (!port_d && index >= sources[n].index_base && index < sources[n].index_base + sources[n].index_regs)
        return 1;
      if (!port_d && index == sources[n].mask_reg) return 1;
    end
    return 0;
  endfunction

  // A request in the cycle of its op's completion or squash still reads held registers. After a
  // flush the rows of the squashed ops stay readable until the unit next goes idle, because their
  // reads may drain after the flush.
  always @(posedge clk) begin
    if (rst) sources.delete();
    else begin
      if (s_uop_valid && s_uop_ready) sources.push_back(decode_sources());

      if (m_lrda_valid && !source_row(1'b0, m_lrda_preg, m_lrda_row))
        $error("port A reads register %0d row %0d, which is no index or mask row of an op in flight",
               m_lrda_preg, m_lrda_row);
      if (m_lrdd_valid && !source_row(1'b1, m_lrdd_preg, m_lrdd_row))
        $error("port D reads register %0d row %0d, which is no store data row of an op in flight",
               m_lrdd_preg, m_lrdd_row);

      if (m_cpl_valid && m_cpl_ready && !(s_flush_valid && flush_squashes(m_cpl_age, s_flush_age)))
        foreach (sources[n])
          if (!sources[n].squashed && sources[n].age == m_cpl_age) begin
            sources.delete(n);
            break;
          end
      if (idle)
        for (int n = sources.size() - 1; n >= 0; n--) if (sources[n].squashed) sources.delete(n);
      if (s_flush_valid)
        foreach (sources[n]) if (flush_squashes(sources[n].age, s_flush_age)) sources[n].squashed = 1'b1;
    end
  end

endmodule

bind dvl_top dvl_port_checker #(
    .VLEN(VLEN),
    .NLANES(NLANES),
    .AXI_DATA_W(AXI_DATA_W),
    .PA_W(PA_W),
    .AGE_W(AGE_W),
    .PREG_W(PREG_W),
    .VL_W(VL_W),
    .ROW_W(ROW_W),
    .AXI_ID_W(AXI_ID_W),
    .WALK_ID_W(WALK_ID_W)
) u_port_checker (.*);

