module dvl_formal_skid_ref #(
    parameter WIDTH = 8
) (
    input              clk,
    input              rst,
    input              check,
    input              push,
    input  [WIDTH-1:0] push_data,
    input              s_ready,
    input              m_valid,
    input              m_ready,
    input  [WIDTH-1:0] m_data,
    input              skid_valid,
    input  [WIDTH-1:0] skid_data,
    output [      1:0] count,
    output [WIDTH-1:0] oldest,
    output [WIDTH-1:0] second
);

  reg  [      1:0] count_reg;
  reg  [WIDTH-1:0] oldest_reg;
  reg  [WIDTH-1:0] second_reg;

  wire             pop = m_valid && m_ready;

  assign count  = count_reg;
  assign oldest = oldest_reg;
  assign second = second_reg;

  // reference queue of accepted entries, oldest first
  always @(posedge clk) begin
    if (rst) begin
      count_reg <= 2'd0;
    end else begin
      count_reg <= count_reg + {1'b0, push} - {1'b0, pop};
      if (pop) begin
        oldest_reg <= (count_reg == 2'd2) ? second_reg : push_data;
        if (push && count_reg == 2'd2) second_reg <= push_data;
      end else if (push) begin
        if (count_reg == 2'd0) oldest_reg <= push_data;
        else second_reg <= push_data;
      end
    end
  end

  reg             held_reg = 1'b0;
  reg [WIDTH-1:0] held_data_reg;

  always @(posedge clk) begin
    held_reg <= check && m_valid && !m_ready;
    held_data_reg <= m_data;
  end

  always @(posedge clk) begin
    if (check) begin
      // nothing lost or duplicated, in order
      no_overflow : assert (count_reg <= 2'd2);
      out_when_held : assert (m_valid == (count_reg != 2'd0));
      out_in_order : assert (!m_valid || m_data == oldest_reg);
      full_not_ready : assert (!(count_reg == 2'd2 && s_ready));

      // valid held and payload stable until ready
      if (held_reg) out_stable : assert (m_valid && m_data == held_data_reg);

      // strengthening: the second entry waits in the skid register
      skid_held : assert (skid_valid == (count_reg == 2'd2));
      skid_second : assert (!skid_valid || skid_data == second_reg);
    end
  end

endmodule
