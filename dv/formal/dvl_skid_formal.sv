module dvl_skid_formal (
    input       clk,
    input       rst,
    input       s_valid,
    input [7:0] s_data,
    input       m_ready
);

  localparam WIDTH = 8;

  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;

  dvl_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data)
  );

  // reset in the first cycle
  reg started = 1'b0;
  reg out_of_reset = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    out_of_reset <= started && !rst;
  end

  always @* begin
    if (!started) assume (rst);
  end

  // reference queue of accepted beats, oldest first
  reg  [      1:0] count;
  reg  [WIDTH-1:0] oldest;
  reg  [WIDTH-1:0] second;

  wire             s_take = s_valid && s_ready;
  wire             m_take = m_valid && m_ready;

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

  always @(posedge clk) begin
    if (started && !rst) begin
      // nothing lost or duplicated, in order
      no_overflow : assert (count <= 2'd2);
      out_when_held : assert (m_valid == (count != 2'd0));
      out_in_order : assert (!m_valid || m_data == oldest);
      full_not_ready : assert (!(count == 2'd2 && s_ready));

      // progress: the sender waits at most one cycle after the sink takes a beat
      if (out_of_reset && $past(m_take)) ready_after_take : assert (s_ready);

      // strengthening invariants
      skid_held : assert (dut.skid_valid_reg == (count == 2'd2));
      skid_second : assert (!dut.skid_valid_reg || dut.skid_data_reg == second);
      if (out_of_reset) ready_flop : assert (s_ready == !dut.skid_valid_reg);
    end
  end

endmodule
