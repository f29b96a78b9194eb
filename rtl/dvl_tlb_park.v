`include "dvl_defs.vh"

module dvl_tlb_park #(
    parameter NPARK = 8,
    parameter NWALK = 2,
    parameter SQ_DEPTH = 8,
    parameter AGE_W = 8,
    parameter SLOT_W = 7,
    parameter PARK_W = (NPARK > 1) ? $clog2(NPARK) : 1,
    parameter WALK_W = (NWALK > 1) ? $clog2(NWALK) : 1
) (
    input clk,
    input rst,

    input             flush_valid,
    input [AGE_W-1:0] flush_age,
    input             cancel_valid,
    input [AGE_W-1:0] cancel_age,

    // entry reserved when a request enters t1
    input                   alloc_valid,
    input  [     AGE_W-1:0] alloc_age,
    input  [`DVL_REQ_W-1:0] alloc_kind,
    input  [          63:0] alloc_vaddr,
    input  [           5:0] alloc_vend_ofs,
    input  [    SLOT_W-1:0] alloc_slot,
    output                  alloc_ok,
    output [    PARK_W-1:0] alloc_index,

    // t2 parks or retires its entry
    input                park_valid,
    input [  PARK_W-1:0] park_index,
    input                park_walk,
    input [  WALK_W-1:0] park_walk_id,
    input                park_noslot,
    input [SQ_DEPTH-1:0] park_sig,
    input                park_ni,
    input                park_ready,
    input                done_valid,
    input [  PARK_W-1:0] done_index,

    // release to t1
    input                   release_take,
    output                  release_valid,
    output [    PARK_W-1:0] release_index,
    output [     AGE_W-1:0] release_age,
    output [`DVL_REQ_W-1:0] release_kind,
    output [          63:0] release_vaddr,
    output [           5:0] release_vend_ofs,
    output [    SLOT_W-1:0] release_slot,
    output                  release_dead,
    output                  release_fault,
    output                  release_fault_page,

    // wake-up events
    input                walk_rsp_valid,
    input [  WALK_W-1:0] walk_rsp_id,
    input                walk_event_valid,
    input [  WALK_W-1:0] walk_event_id,
    input                walk_event_fault,
    input                walk_event_page,
    input [SQ_DEPTH-1:0] sq_sig_valid,
    input [  SLOT_W-1:0] slot_head,
    input                commit_any,
    input [   AGE_W-1:0] commit_age,

    output busy
);

  `include "dvl_func.vh"

  reg     [           NPARK-1:0] own_reg;
  reg     [           NPARK-1:0] parked_reg;
  reg     [           NPARK-1:0] ready_reg;
  reg     [           NPARK-1:0] dead_reg;
  reg     [           NPARK-1:0] wait_walk_reg;
  reg     [           NPARK-1:0] walk_filling_reg;
  reg     [    NPARK*WALK_W-1:0] walk_id_reg;
  reg     [           NPARK-1:0] wait_slot_reg;
  reg     [  NPARK*SQ_DEPTH-1:0] sig_mask_reg;
  reg     [           NPARK-1:0] ni_reg;
  reg     [           NPARK-1:0] fault_reg;
  reg     [           NPARK-1:0] fault_page_reg;

  reg     [     NPARK*AGE_W-1:0] age_reg;
  reg     [NPARK*`DVL_REQ_W-1:0] kind_reg;
  reg     [        NPARK*64-1:0] vaddr_reg;
  reg     [         NPARK*6-1:0] vend_ofs_reg;
  reg     [    NPARK*SLOT_W-1:0] slot_reg;

  // entry order, bit i*NPARK+j set when entry i is older than entry j
  reg     [     NPARK*NPARK-1:0] older_reg;

  // free entry and release choice
  reg     [          PARK_W-1:0] free_index;
  reg     [          PARK_W-1:0] pick_index;
  wire    [           NPARK-1:0] release_ready;
  wire    [           NPARK-1:0] release_slot_wait;
  wire    [           NPARK-1:0] release_pool;
  reg     [           NPARK-1:0] pick_hot;
  integer                        i;
  integer                        j;

  assign release_ready = parked_reg & ready_reg;
  assign release_slot_wait = release_ready & wait_slot_reg;

  // A request that waits for a walk slot is released first, so that a slot freed by a walk
  // response is taken again as early as possible.
  assign release_pool = (|release_slot_wait) ? release_slot_wait : release_ready;

  always @* begin
    free_index = {PARK_W{1'b0}};
    for (i = NPARK - 1; i >= 0; i = i - 1) begin
      if (!own_reg[i]) free_index = i[PARK_W-1:0];
    end
  end

  // The order is kept as a matrix written at allocation, so the release picks the oldest entry
  // of the pool with one and-or level and no age compare.
  always @* begin
    for (i = 0; i < NPARK; i = i + 1) begin
      pick_hot[i] = release_pool[i];
      for (j = 0; j < NPARK; j = j + 1) begin
        if (j != i && older_reg[j*NPARK+i]) pick_hot[i] = pick_hot[i] && !release_pool[j];
      end
    end
  end

  always @* begin
    pick_index = {PARK_W{1'b0}};
    for (i = 0; i < NPARK; i = i + 1) begin
      if (pick_hot[i]) pick_index = pick_index | i[PARK_W-1:0];
    end
  end

  assign alloc_ok = !(&own_reg);
  assign alloc_index = free_index;
  assign release_valid = |release_ready;
  assign release_index = pick_index;
  assign release_age = age_reg[pick_index*AGE_W+:AGE_W];
  assign release_kind = kind_reg[pick_index*`DVL_REQ_W+:`DVL_REQ_W];
  assign release_vaddr = vaddr_reg[pick_index*64+:64];
  assign release_vend_ofs = vend_ofs_reg[pick_index*6+:6];
  assign release_slot = slot_reg[pick_index*SLOT_W+:SLOT_W];
  assign release_dead = dead_reg[pick_index];

  // An entry woken by its walk response can leave while the response is still in the fill
  // stage, so a fault reported there is forwarded to the release.
  wire release_walk_fault = walk_filling_reg[pick_index] && walk_event_valid && walk_event_fault;

  assign release_fault = fault_reg[pick_index] || release_walk_fault;
  assign release_fault_page = fault_reg[pick_index] ? fault_page_reg[pick_index] : walk_event_page;

  assign busy = |own_reg;

  // entry state
  reg [NPARK-1:0] kill;
  reg [NPARK-1:0] rsp_wake;
  reg [NPARK-1:0] wake;
  integer e;
  integer we;

  always @* begin
    for (we = 0; we < NPARK; we = we + 1) begin
      kill[we] = (flush_valid && age_younger(age_reg[we*AGE_W+:AGE_W], flush_age)) ||
          (cancel_valid && (cancel_age == age_reg[we*AGE_W+:AGE_W]));
      rsp_wake[we] = wait_walk_reg[we] && walk_rsp_valid && (walk_id_reg[we*WALK_W+:WALK_W] == walk_rsp_id);
      wake[we] = rsp_wake[we]
          || (wait_walk_reg[we] && walk_event_valid && (walk_id_reg[we*WALK_W+:WALK_W] == walk_event_id))
          || (wait_slot_reg[we] && (walk_rsp_valid || walk_event_valid))
          || ((sig_mask_reg[we*SQ_DEPTH+:SQ_DEPTH] & ~sq_sig_valid) != {SQ_DEPTH{1'b0}})
          || (ni_reg[we] && (slot_reg[we*SLOT_W+:SLOT_W] == slot_head) && commit_any
              && !age_younger(age_reg[we*AGE_W+:AGE_W], commit_age));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      own_reg <= {NPARK{1'b0}};
      parked_reg <= {NPARK{1'b0}};
      ready_reg <= {NPARK{1'b0}};
      dead_reg <= {NPARK{1'b0}};
      wait_walk_reg <= {NPARK{1'b0}};
      walk_filling_reg <= {NPARK{1'b0}};
      wait_slot_reg <= {NPARK{1'b0}};
      sig_mask_reg <= {NPARK * SQ_DEPTH{1'b0}};
      ni_reg <= {NPARK{1'b0}};
      fault_reg <= {NPARK{1'b0}};
      fault_page_reg <= {NPARK{1'b0}};
    end else begin
      walk_filling_reg <= parked_reg & ~ready_reg & rsp_wake;

      for (e = 0; e < NPARK; e = e + 1) begin
        if (parked_reg[e] && kill[e]) begin
          dead_reg[e]  <= 1'b1;
          ready_reg[e] <= 1'b1;
        end
        if (parked_reg[e] && !ready_reg[e] && wake[e]) begin
          ready_reg[e] <= 1'b1;
        end
        // the walk slot can serve another walk while an entry woken earlier still waits to leave
        if (parked_reg[e] && wait_walk_reg[e] && (!ready_reg[e] || walk_filling_reg[e]) && walk_event_valid
            && (walk_id_reg[e*WALK_W+:WALK_W] == walk_event_id) && walk_event_fault) begin
          fault_reg[e] <= 1'b1;
          fault_page_reg[e] <= walk_event_page;
        end
      end

      if (release_take) begin
        parked_reg[pick_index] <= 1'b0;
        ready_reg[pick_index] <= 1'b0;
        wait_walk_reg[pick_index] <= 1'b0;
        wait_slot_reg[pick_index] <= 1'b0;
        sig_mask_reg[pick_index*SQ_DEPTH+:SQ_DEPTH] <= {SQ_DEPTH{1'b0}};
        ni_reg[pick_index] <= 1'b0;
      end

      if (park_valid) begin
        parked_reg[park_index] <= 1'b1;
        ready_reg[park_index] <= park_ready;
        dead_reg[park_index] <= 1'b0;
        wait_walk_reg[park_index] <= park_walk;
        walk_id_reg[park_index*WALK_W+:WALK_W] <= park_walk_id;
        wait_slot_reg[park_index] <= park_noslot;
        sig_mask_reg[park_index*SQ_DEPTH+:SQ_DEPTH] <= park_sig;
        ni_reg[park_index] <= park_ni;
        fault_reg[park_index] <= 1'b0;
        fault_page_reg[park_index] <= 1'b0;
      end

      if (done_valid) own_reg[done_index] <= 1'b0;

      if (alloc_valid) begin
        own_reg[free_index] <= 1'b1;
        parked_reg[free_index] <= 1'b0;
        ready_reg[free_index] <= 1'b0;
        dead_reg[free_index] <= 1'b0;
        wait_walk_reg[free_index] <= 1'b0;
        wait_slot_reg[free_index] <= 1'b0;
        sig_mask_reg[free_index*SQ_DEPTH+:SQ_DEPTH] <= {SQ_DEPTH{1'b0}};
        ni_reg[free_index] <= 1'b0;
        fault_reg[free_index] <= 1'b0;
        fault_page_reg[free_index] <= 1'b0;
      end
    end
  end

  // order at allocation, later among equal ages because the requests of one op arrive in
  // element order
  wire [NPARK-1:0] alloc_hot = alloc_valid ? ({{(NPARK - 1) {1'b0}}, 1'b1} << free_index) : {NPARK{1'b0}};
  reg [NPARK-1:0] alloc_older;
  integer o;
  integer r;
  integer c;

  always @* begin
    for (o = 0; o < NPARK; o = o + 1) begin
      alloc_older[o] = age_younger(age_reg[o*AGE_W+:AGE_W], alloc_age);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      older_reg <= {NPARK * NPARK{1'b0}};
    end else begin
      for (r = 0; r < NPARK; r = r + 1) begin
        for (c = 0; c < NPARK; c = c + 1) begin
          if (r != c && alloc_hot[r]) older_reg[r*NPARK+c] <= alloc_older[c];
          else if (r != c && alloc_hot[c]) older_reg[r*NPARK+c] <= !alloc_older[r];
        end
      end
    end
  end

  // request payload, no reset
  always @(posedge clk) begin
    if (alloc_valid) begin
      age_reg[free_index*AGE_W+:AGE_W] <= alloc_age;
      kind_reg[free_index*`DVL_REQ_W+:`DVL_REQ_W] <= alloc_kind;
      vaddr_reg[free_index*64+:64] <= alloc_vaddr;
      vend_ofs_reg[free_index*6+:6] <= alloc_vend_ofs;
      slot_reg[free_index*SLOT_W+:SLOT_W] <= alloc_slot;
    end
  end

endmodule
