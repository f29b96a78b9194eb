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

  wire             s_take = s_valid && s_ready;
  wire             m_take = m_valid && m_ready;
  wire             check = started && !rst;
  wire [      1:0] count;
  wire [WIDTH-1:0] oldest;
  wire [WIDTH-1:0] second;

  // order, nothing lost or duplicated, and stable output
  dvl_formal_skid_ref #(
      .WIDTH(WIDTH)
  ) u_ref (
      .clk(clk),
      .rst(rst),
      .check(check),
      .push(s_take),
      .push_data(s_data),
      .s_ready(s_ready),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .skid_valid(dut.skid_valid_reg),
      .skid_data(dut.skid_data_reg),
      .count(count),
      .oldest(oldest),
      .second(second)
  );

  // progress: the sender waits at most one cycle after the sink takes a beat
  always @(posedge clk) begin
    if (check && out_of_reset) begin
      if ($past(m_take)) ready_after_take : assert (s_ready);
      ready_flop : assert (s_ready == !dut.skid_valid_reg);
    end
  end

endmodule
