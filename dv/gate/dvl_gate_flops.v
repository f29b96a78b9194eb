// the platform's flop models are built on UDP tables, which the Verilator
// testbench cannot read, so the gate-level test uses this model of the one flop
// that synthesis maps to, under the library cell's name
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
