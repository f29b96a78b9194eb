module dvl_skid #(
    parameter WIDTH = 8
) (
    input clk,
    input rst,

    input              s_valid,
    output             s_ready,
    input  [WIDTH-1:0] s_data,

    output             m_valid,
    input              m_ready,
    output [WIDTH-1:0] m_data
);

  reg              main_valid_reg;
  reg              main_valid_next;
  reg  [WIDTH-1:0] main_data_reg;
  reg  [WIDTH-1:0] main_data_next;
  reg              skid_valid_reg;
  reg              skid_valid_next;
  reg  [WIDTH-1:0] skid_data_reg;
  reg  [WIDTH-1:0] skid_data_next;
  reg              ready_reg;

  wire             take = s_valid && ready_reg;
  wire             give = main_valid_reg && m_ready;

  assign s_ready = ready_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

  always @* begin
    main_valid_next = main_valid_reg;
    main_data_next  = main_data_reg;
    skid_valid_next = skid_valid_reg;
    skid_data_next  = skid_data_reg;
    if (give || !main_valid_reg) begin
      if (skid_valid_reg) begin
        main_valid_next = 1'b1;
        main_data_next  = skid_data_reg;
        skid_valid_next = 1'b0;
      end else begin
        main_valid_next = take;
        main_data_next  = s_data;
      end
    end else if (take) begin
      skid_valid_next = 1'b1;
      skid_data_next  = s_data;
    end
  end

  // ready is a flop, so the sender sees no path through this buffer
  always @(posedge clk) begin
    if (rst) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      ready_reg      <= 1'b0;
    end else begin
      main_valid_reg <= main_valid_next;
      skid_valid_reg <= skid_valid_next;
      ready_reg      <= !skid_valid_next;
    end
  end

  always @(posedge clk) begin
    main_data_reg <= main_data_next;
    skid_data_reg <= skid_data_next;
  end

endmodule
