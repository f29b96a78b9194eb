module dvl_tlb_park_checker #(
    parameter NPARK = 8,
    parameter SQ_DEPTH = 8,
    parameter AGE_W = 8,
    parameter PARK_W = 3
) (
    input clk,
    input rst,
    input [NPARK-1:0] parked_reg,
    input [NPARK-1:0] ready_reg,
    input [NPARK-1:0] wait_walk_reg,
    input [NPARK-1:0] wait_slot_reg,
    input [NPARK*SQ_DEPTH-1:0] sig_mask_reg,
    input [NPARK*AGE_W-1:0] age_reg,
    input release_valid,
    input [PARK_W-1:0] release_index
);

  `include "dvl_func.vh"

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

  // release order, from the ages themselves: slot waiters first, then the oldest of the class
  logic [NPARK-1:0] ready_all;
  logic [NPARK-1:0] ready_slot;
  logic [NPARK-1:0] pool;
  logic [NPARK-1:0] older_waiting;

  always_comb begin
    ready_all = parked_reg & ready_reg;
    ready_slot = ready_all & wait_slot_reg;
    pool = (ready_slot != '0) ? ready_slot : ready_all;
    for (int e = 0; e < NPARK; e++)
    older_waiting[e] = pool[e] &&
        age_younger(age_reg[release_index*AGE_W+:AGE_W], age_reg[e*AGE_W+:AGE_W]);
  end

  oldest_first :
  assert property (@(posedge clk) disable iff (rst)
      release_valid |-> pool[release_index] && older_waiting == '0)
  else
    $error("park entry %0d released ahead of older ready entries %b", release_index, older_waiting);

endmodule

bind dvl_tlb_park dvl_tlb_park_checker #(
    .NPARK(NPARK),
    .SQ_DEPTH(SQ_DEPTH),
    .AGE_W(AGE_W),
    .PARK_W(PARK_W)
) u_park_checker (
    .clk(clk),
    .rst(rst),
    .parked_reg(parked_reg),
    .ready_reg(ready_reg),
    .wait_walk_reg(wait_walk_reg),
    .wait_slot_reg(wait_slot_reg),
    .sig_mask_reg(sig_mask_reg),
    .age_reg(age_reg),
    .release_valid(release_valid),
    .release_index(release_index)
);
