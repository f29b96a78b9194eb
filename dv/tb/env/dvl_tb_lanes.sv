module dvl_tb_lanes
  import dvl_tb_pkg::*;
#(
    parameter NLANES = 8,
    parameter PREG_W = 6,
    parameter ROW_W  = 1
) (
    input clk,
    input rst,
    input [63:0] cycle,

    input                        m_lrda_valid,
    output                       m_lrda_ready,
    input      [     PREG_W-1:0] m_lrda_preg,
    input      [      ROW_W-1:0] m_lrda_row,
    output                       m_lrda_rvalid,
    output reg [64 * NLANES-1:0] m_lrda_rdata,

    input                        m_lrdd_valid,
    output                       m_lrdd_ready,
    input      [     PREG_W-1:0] m_lrdd_preg,
    input      [      ROW_W-1:0] m_lrdd_row,
    output                       m_lrdd_rvalid,
    output reg [64 * NLANES-1:0] m_lrdd_rdata,

    input [      NLANES-1:0] m_lwr_valid,
    output                   m_lwr_ready,
    input [NLANES*PREG_W-1:0] m_lwr_preg,
    input [ NLANES*ROW_W-1:0] m_lwr_row,
    input [   64*NLANES-1:0] m_lwr_data,
    input [    8*NLANES-1:0] m_lwr_be
);

  localparam ROW_BYTES = 8 * NLANES;

  dvl_env env;

  bit a_ready_q;
  bit a_rvalid_q;
  bit d_ready_q;
  bit d_rvalid_q;
  bit lwr_ready_q;

  // responses in request order, each with the cycle it is due
  bit [64*NLANES-1:0] a_data_q[$];
  longint a_due_q[$];
  bit [64*NLANES-1:0] d_data_q[$];
  longint d_due_q[$];

  // the state above is blocking, the pins below follow it through registers
  reg a_ready_r;
  reg a_rvalid_r;
  reg d_ready_r;
  reg d_rvalid_r;
  reg lwr_ready_r;
  reg reset_ready_r = 1'b0;

  assign m_lrda_ready = rst ? reset_ready_r : a_ready_r;
  assign m_lrda_rvalid = a_rvalid_r && !rst;
  assign m_lrdd_ready = rst ? reset_ready_r : d_ready_r;
  assign m_lrdd_rvalid = d_rvalid_r && !rst;
  assign m_lwr_ready = rst ? reset_ready_r : lwr_ready_r;

  function automatic bit [64*NLANES-1:0] read_row(int preg, int row);
    bit [64*NLANES-1:0] data;
    for (int b = 0; b < ROW_BYTES; b++) data[8*b+:8] = env.dut_vrf.rd8(preg, row * ROW_BYTES + b);
    return data;
  endfunction

  function automatic longint due_after(longint last_due, int lat_max);
    longint due;
    due = longint'(cycle) + longint'(env.rng.range(env.knobs.lane_lat_min, lat_max));
    if (due <= last_due) due = last_due + 1;
    return due;
  endfunction

  function automatic void reset_state();
    a_ready_q = 0;
    a_rvalid_q = 0;
    d_ready_q = 0;
    d_rvalid_q = 0;
    lwr_ready_q = 0;
    a_data_q.delete();
    a_due_q.delete();
    d_data_q.delete();
    d_due_q.delete();
  endfunction

  function automatic void lane_writes();
    int preg;
    int row;
    int count;
    bit [63:0] data;
    bit [7:0] be;
    count = 0;
    for (int lane = 0; lane < NLANES; lane++) begin
      if (m_lwr_valid[lane]) begin
        preg = int'(m_lwr_preg[lane*PREG_W+:PREG_W]);
        row = int'(m_lwr_row[lane*ROW_W+:ROW_W]);
        data = m_lwr_data[64*lane+:64];
        be = m_lwr_be[8*lane+:8];
        if (row * ROW_BYTES >= env.cfg.vlenb())
          env.fail($sformatf("cycle %0d: lane %0d writes row %0d beyond the register", cycle, lane, row));
        else begin
          for (int b = 0; b < 8; b++)
            if (be[b]) env.dut_vrf.wr8(preg, (row * NLANES + lane) * 8 + b, data[8*b+:8]);
          begin
            dvl_event e;
            e = new();
            e.kind = EV_LANE_WRITE;
            e.cycle = longint'(cycle);
            e.preg = preg;
            e.row = row;
            e.lane = lane;
            e.data = data;
            e.be = be;
            env.post(e);
          end
        end
        count += $countones(be);
        env.lane_writes++;
      end
    end
    if (count > 0) env.log_lane_write(longint'(cycle), count);
  endfunction

  always @(posedge clk) begin
    env = dvl_tb_pkg::g_env;
    if (env != null) begin
      if (rst) begin
        if (env.lanes_epoch != env.reset_epoch) reset_state();
        env.lanes_epoch = env.reset_epoch;
      end else begin
        // requests
        if (env.log_lane_reads) begin
          if (m_lrda_valid) env.log_lane_read(longint'(cycle), 0, int'(m_lrda_preg), int'(m_lrda_row), a_ready_q);
          if (m_lrdd_valid) env.log_lane_read(longint'(cycle), 1, int'(m_lrdd_preg), int'(m_lrdd_row), d_ready_q);
        end
        if (m_lrda_valid && a_ready_q) begin
          a_data_q.push_back(read_row(int'(m_lrda_preg), int'(m_lrda_row)));
          a_due_q.push_back(due_after(a_due_q.size() > 0 ? a_due_q[$] : 0, env.knobs.lane_lat_max));
        end
        if (m_lrdd_valid && !d_ready_q && env.w_burst_open) env.d_stall_cycles++;
        if (m_lrdd_valid && d_ready_q) begin
          d_data_q.push_back(read_row(int'(m_lrdd_preg), int'(m_lrdd_row)));
          d_due_q.push_back(due_after(d_due_q.size() > 0 ? d_due_q[$] : 0,
                                      env.knobs.lrdd_lat_max >= 0 ? env.knobs.lrdd_lat_max : env.knobs.lane_lat_max));
        end

        if (lwr_ready_q) lane_writes();

        // responses, one per cycle and without ready
        a_rvalid_q = 0;
        if (a_due_q.size() > 0 && a_due_q[0] <= longint'(cycle) + 1) begin
          a_rvalid_q = 1;
          m_lrda_rdata <= a_data_q.pop_front();
          void'(a_due_q.pop_front());
        end
        d_rvalid_q = 0;
        if (d_due_q.size() > 0 && d_due_q[0] <= longint'(cycle) + 1) begin
          d_rvalid_q = 1;
          m_lrdd_rdata <= d_data_q.pop_front();
          void'(d_due_q.pop_front());
        end

        a_ready_q = env.rng.chance(env.knobs.lane_rd_ready_pct);
        d_ready_q = env.rng.chance(env.knobs.lrdd_ready_pct >= 0 ? env.knobs.lrdd_ready_pct : env.knobs.lane_rd_ready_pct);
        lwr_ready_q = env.rng.chance(env.knobs.lwr_ready_pct);
      end
      a_ready_r <= a_ready_q;
      a_rvalid_r <= a_rvalid_q;
      d_ready_r <= d_ready_q;
      d_rvalid_r <= d_rvalid_q;
      lwr_ready_r <= lwr_ready_q;
      reset_ready_r <= env.knobs.ready_in_reset;
    end
  end

endmodule
