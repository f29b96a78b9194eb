module dvl_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input                   clk,
    input                   wr_en,
    input      [ADDR_W-1:0] wr_addr,
    input      [ WIDTH-1:0] wr_data,
    input                   rd_en,
    input      [ADDR_W-1:0] rd_addr,
    output reg [ WIDTH-1:0] rd_data
);

  // behavioral model; layout swaps in the platform register-file macros
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // a read of the address written in the same cycle returns the old data
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
