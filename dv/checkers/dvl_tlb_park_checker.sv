module dvl_tlb_park_checker #(
    parameter NPARK = 8,
    parameter SQ_DEPTH = 8
) (
    input clk,
    input rst,
    input [NPARK-1:0] parked_reg,
    input [NPARK-1:0] ready_reg,
    input [NPARK-1:0] wait_walk_reg,
    input [NPARK*SQ_DEPTH-1:0] sig_mask_reg
);

  // an entry that holds no parked request keeps no wake-up state
  for (genvar e = 0; e < NPARK; e++) begin : g_entry
    idle_clear :
    assert property (@(posedge clk) disable iff (rst)
        !parked_reg[e] |-> !ready_reg[e] && sig_mask_reg[e*SQ_DEPTH+:SQ_DEPTH] == '0)
    else $error("park entry %0d is idle but keeps ready %0d or a signature mask", e, ready_reg[e]);

    // a request parks on a walk or on older stores, never on both
    one_reason :
    assert property (@(posedge clk) disable iff (rst)
        parked_reg[e] && wait_walk_reg[e] |-> sig_mask_reg[e*SQ_DEPTH+:SQ_DEPTH] == '0)
    else $error("park entry %0d waits on a walk and on stores at once", e);
  end

endmodule

bind dvl_tlb_park dvl_tlb_park_checker #(
    .NPARK(NPARK),
    .SQ_DEPTH(SQ_DEPTH)
) u_park_checker (
    .clk(clk),
    .rst(rst),
    .parked_reg(parked_reg),
    .ready_reg(ready_reg),
    .wait_walk_reg(wait_walk_reg),
    .sig_mask_reg(sig_mask_reg)
);
