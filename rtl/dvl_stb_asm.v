`include "dvl_defs.vh"

module dvl_stb_asm #(
    parameter VLEN = 1024,
    parameter NLANES = 8,
    parameter AXI_DATA_W = 512,
    parameter NTRK = 64,
    parameter LQ_DEPTH = 8,
    parameter SQ_DEPTH = 8,
    parameter WBQ_DEPTH = 8,
    parameter NRP = 128,
    parameter TLB_SETS = 16,
    parameter TLB_WAYS = 4,
    parameter TLB_SP = 8,
    parameter NWALK = 2,
    parameter NADDR = 4,
    parameter NPARK = 8,
    parameter PA_W = 48,
    parameter AGE_W = 8,
    parameter PREG_W = 6,
    parameter SIG_W = 32
) (
    clk,
    rst,

    purge,
    eew,

    v_valid,
    v_ready,
    v_mask,
    v_ofs,
    v_field,
    v_group,
    v_buf,
    v_half,

    row_valid,
    row_ready,
    row_index,
    row_pop,
    row_filled,
    row_data,

    rd_buf,
    rd_beat,
    rd_data,

    busy,
    idle
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam RB_LOG = $clog2(ROW_BYTES);
  localparam GB_W = $clog2(VLEN);
  localparam GROW_W = GB_W - RB_LOG;
  localparam WORD_W = (ROW_BYTES > 8) ? RB_LOG - 3 : 1;
  localparam TB_W = $clog2(2 * BEATS);
  localparam [GROW_W-1:0] GROW_ONE = {{GROW_W - 1{1'b0}}, 1'b1};

  input clk;
  input rst;

  input purge;
  input [1:0] eew;

  // a visit: the entries of one run that go to the transaction buffers now, with their line
  // offsets, fields, group bytes and the buffer and line of the transaction each one joins
  input v_valid;
  output v_ready;
  input [RUN_MAX-1:0] v_mask;
  input [RUN_MAX*6-1:0] v_ofs;
  input [RUN_MAX*3-1:0] v_field;
  input [RUN_MAX*GB_W-1:0] v_group;
  input [RUN_MAX-1:0] v_buf;
  input [RUN_MAX-1:0] v_half;

  output row_valid;
  input row_ready;
  output [GROW_W-1:0] row_index;
  output row_pop;
  input row_filled;
  input [8*ROW_BYTES-1:0] row_data;

  // beats of the transaction being written
  input rd_buf;
  input [TB_W-1:0] rd_beat;
  output [AXI_DATA_W-1:0] rd_data;

  output [1:0] busy;
  output idle;

  integer i;
  integer l;

  // two visits, the head one being assembled
  reg [1:0] q_valid_reg;
  reg [1:0] q_asked_reg;
  reg [2*RUN_MAX-1:0] q_mask_reg;
  reg [2*RUN_MAX-1:0] q_pend_reg;
  reg [2*RUN_MAX*6-1:0] q_ofs_reg;
  reg [2*RUN_MAX*3-1:0] q_field_reg;
  reg [2*RUN_MAX*GB_W-1:0] q_group_reg;
  reg [2*RUN_MAX-1:0] q_buf_reg;
  reg [2*RUN_MAX-1:0] q_half_reg;
  reg q_head_reg;
  reg [1:0] q_count_reg;

  wire q_tail = q_head_reg ^ q_count_reg[0];
  wire q_push = v_valid && v_ready;
  wire q_pop;

  assign v_ready = !purge && q_count_reg != 2'd2;

  // a field pass covers the rows from its first entry's to its last entry's
  function automatic [RUN_MAX-1:0] pass_entries;
    input [RUN_MAX-1:0] mask;
    input [RUN_MAX*3-1:0] fields;
    input [2:0] pass;
    integer k;
    begin
      for (k = 0; k < RUN_MAX; k = k + 1) begin
        pass_entries[k] = mask[k] && fields[k*3+:3] == pass;
      end
    end
  endfunction

  function automatic [7:0] passes_used;
    input [RUN_MAX-1:0] mask;
    input [RUN_MAX*3-1:0] fields;
    integer k;
    begin
      passes_used = 8'd0;
      for (k = 0; k < RUN_MAX; k = k + 1) begin
        if (mask[k]) passes_used = passes_used | (8'd1 << fields[k*3+:3]);
      end
    end
  endfunction

  // row requests
  reg rq_slot_reg;
  reg rq_started_reg;
  reg [2:0] rq_pass_reg;
  reg rq_row_on_reg;
  reg [GROW_W-1:0] rq_row_reg;

  wire [RUN_MAX-1:0] rq_mask = q_mask_reg[rq_slot_reg*RUN_MAX+:RUN_MAX];
  wire [RUN_MAX*3-1:0] rq_fields = q_field_reg[rq_slot_reg*RUN_MAX*3+:RUN_MAX*3];
  wire [RUN_MAX*GB_W-1:0] rq_groups = q_group_reg[rq_slot_reg*RUN_MAX*GB_W+:RUN_MAX*GB_W];
  wire [7:0] rq_used = passes_used(rq_mask, rq_fields);
  wire [2:0] rq_pass = rq_started_reg ? rq_pass_reg : lowest_of_eight(rq_used);
  wire [RUN_MAX-1:0] rq_entries = pass_entries(rq_mask, rq_fields, rq_pass);
  wire [2:0] rq_lo = lowest_of_eight(rq_entries);
  wire [2:0] rq_hi = highest_of_eight(rq_entries);
  wire [GB_W-1:0] rq_lo_group = rq_groups[rq_lo*GB_W+:GB_W];
  wire [GB_W-1:0] rq_hi_group = rq_groups[rq_hi*GB_W+:GB_W];
  wire [GROW_W-1:0] rq_row = rq_row_on_reg ? rq_row_reg : rq_lo_group[GB_W-1:RB_LOG];
  wire rq_pass_end = rq_row == rq_hi_group[GB_W-1:RB_LOG];
  wire [7:0] rq_later = rq_used & ~((8'd2 << rq_pass) - 8'd1);
  wire rq_take = row_valid && row_ready;

  assign row_valid = q_valid_reg[rq_slot_reg] && !q_asked_reg[rq_slot_reg] && !purge;
  assign row_index = rq_row;

  // assembly of the head visit, one row at a time. the pass and its rows are registered, and the
  // first pass of a visit is set up while the visit before it ends or in a cycle of its own
  reg as_ready_reg;
  reg [2:0] as_pass_reg;
  reg [GROW_W-1:0] as_row_reg;
  reg [GROW_W-1:0] as_end_reg;
  reg row_loaded_reg;
  reg [8*ROW_BYTES-1:0] row_reg;

  wire head = q_head_reg;
  wire [RUN_MAX-1:0] as_mask = q_mask_reg[head*RUN_MAX+:RUN_MAX];
  wire [RUN_MAX-1:0] as_pend = q_pend_reg[head*RUN_MAX+:RUN_MAX];
  wire [RUN_MAX*6-1:0] as_ofs = q_ofs_reg[head*RUN_MAX*6+:RUN_MAX*6];
  wire [RUN_MAX*3-1:0] as_fields = q_field_reg[head*RUN_MAX*3+:RUN_MAX*3];
  wire [RUN_MAX*GB_W-1:0] as_groups = q_group_reg[head*RUN_MAX*GB_W+:RUN_MAX*GB_W];
  wire [RUN_MAX-1:0] as_buf = q_buf_reg[head*RUN_MAX+:RUN_MAX];
  wire [RUN_MAX-1:0] as_half = q_half_reg[head*RUN_MAX+:RUN_MAX];
  wire [7:0] as_used = passes_used(as_mask, as_fields);
  wire [RUN_MAX-1:0] as_entries = pass_entries(as_mask, as_fields, as_pass_reg);
  wire [7:0] as_later = as_used & ~((8'd2 << as_pass_reg) - 8'd1);

  // next pass of the head visit
  wire [2:0] next_pass = lowest_of_eight(as_later);
  wire [RUN_MAX-1:0] next_entries = pass_entries(as_mask, as_fields, next_pass);
  wire [GB_W-1:0] next_lo_group = as_groups[lowest_of_eight(next_entries)*GB_W+:GB_W];
  wire [GB_W-1:0] next_hi_group = as_groups[highest_of_eight(next_entries)*GB_W+:GB_W];

  // first pass of the visit coming up: the head until it is set up, then the one behind it
  wire up_slot = as_ready_reg ? !head : head;
  wire [RUN_MAX-1:0] up_mask = q_mask_reg[up_slot*RUN_MAX+:RUN_MAX];
  wire [RUN_MAX*3-1:0] up_fields = q_field_reg[up_slot*RUN_MAX*3+:RUN_MAX*3];
  wire [RUN_MAX*GB_W-1:0] up_groups = q_group_reg[up_slot*RUN_MAX*GB_W+:RUN_MAX*GB_W];
  wire [2:0] up_pass = lowest_of_eight(passes_used(up_mask, up_fields));
  wire [RUN_MAX-1:0] up_entries = pass_entries(up_mask, up_fields, up_pass);
  wire [GB_W-1:0] up_lo_group = up_groups[lowest_of_eight(up_entries)*GB_W+:GB_W];
  wire [GB_W-1:0] up_hi_group = up_groups[highest_of_eight(up_entries)*GB_W+:GB_W];

  reg [RUN_MAX-1:0] row_cand;

  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      row_cand[i] = as_pend[i] && as_entries[i]
          && as_groups[i*GB_W+RB_LOG+:GROW_W] == as_row_reg;
    end
  end

  // up to NADDR entries of the row, all for the same transaction line
  wire [2:0] cand_first = lowest_of_eight(row_cand);
  wire cand_buf = as_buf[cand_first];
  wire cand_half = as_half[cand_first];
  reg [RUN_MAX-1:0] pick_left;
  reg [RUN_MAX-1:0] picked;
  reg [NADDR-1:0] lane_hit;
  reg [NADDR*3-1:0] lane_entry;

  always @* begin
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      pick_left[i] = row_cand[i] && as_buf[i] == cand_buf && as_half[i] == cand_half;
    end
    picked = {RUN_MAX{1'b0}};
    for (l = 0; l < NADDR; l = l + 1) begin
      lane_hit[l] = pick_left != {RUN_MAX{1'b0}};
      lane_entry[l*3+:3] = lowest_of_eight(pick_left);
      if (lane_hit[l]) begin
        picked[lane_entry[l*3+:3]] = 1'b1;
        pick_left[lane_entry[l*3+:3]] = 1'b0;
      end
    end
  end

  wire as_setup = q_valid_reg[head] && !as_ready_reg;
  wire as_live = q_valid_reg[head] && as_ready_reg && row_loaded_reg;
  wire row_done = as_live && (row_cand & ~picked) == {RUN_MAX{1'b0}};
  wire pass_done = row_done && as_row_reg == as_end_reg;
  wire visit_done = pass_done && as_later == 8'd0;
  wire up_load = as_setup || (visit_done && q_valid_reg[!head]);
  wire row_load = row_filled && (!row_loaded_reg || row_done);

  assign q_pop   = visit_done;
  assign row_pop = row_load;

  // lanes: the element is picked from its row, replicated and written under its byte enable
  reg [NADDR-1:0] lane_valid_reg;
  reg [NADDR*64-1:0] lane_rep_reg;
  reg [NADDR*6-1:0] lane_ofs_reg;
  reg lane_buf_reg;
  reg lane_half_reg;

  reg [NADDR*64-1:0] lane_rep;
  reg [NADDR*6-1:0] lane_ofs;
  reg [2:0] entry;
  reg [RB_LOG-1:0] row_byte;
  reg [RB_LOG+2:0] row_word;
  reg [63:0] word;
  reg [63:0] element;

  always @* begin
    for (l = 0; l < NADDR; l = l + 1) begin
      entry = lane_entry[l*3+:3];
      lane_ofs[l*6+:6] = as_ofs[entry*6+:6];
      row_byte = as_groups[entry*GB_W+:RB_LOG];
      row_word = {3'b000, row_byte} >> 3;
      word = 64'd0;
      for (i = 0; i < ROW_BYTES / 8; i = i + 1) begin
        if (row_word[WORD_W-1:0] == i[WORD_W-1:0]) word = row_reg[i*64+:64];
      end
      element = word >> {row_byte[2:0], 3'b000};
      case (eew)
        2'd0: lane_rep[l*64+:64] = {8{element[7:0]}};
        2'd1: lane_rep[l*64+:64] = {4{element[15:0]}};
        2'd2: lane_rep[l*64+:64] = {2{element[31:0]}};
        default: lane_rep[l*64+:64] = element;
      endcase
    end
  end

  reg [7:0] eew_ones;

  always @* begin
    case (eew)
      2'd0: eew_ones = 8'h01;
      2'd1: eew_ones = 8'h03;
      2'd2: eew_ones = 8'h0f;
      default: eew_ones = 8'hff;
    endcase
  end

  // line write of the lanes
  reg [63:0] write_en;
  reg [511:0] write_data;
  reg [63:0] lane_mask;

  always @* begin
    write_en   = 64'd0;
    write_data = 512'd0;
    for (l = 0; l < NADDR; l = l + 1) begin
      lane_mask = lane_valid_reg[l] ? {56'd0, eew_ones} << lane_ofs_reg[l*6+:6] : 64'd0;
      write_en  = write_en | lane_mask;
      for (i = 0; i < 64; i = i + 1) begin
        if (lane_mask[i]) write_data[i*8+:8] = write_data[i*8+:8] | lane_rep_reg[l*64+(i%8)*8+:8];
      end
    end
  end

  // transaction buffers of two lines each
  reg [2*1024-1:0] data_reg;

  reg [AXI_DATA_W-1:0] rd_beat_data;
  integer beat;

  always @* begin
    rd_beat_data = {AXI_DATA_W{1'b0}};
    for (beat = 0; beat < 4 * BEATS; beat = beat + 1) begin
      if ({rd_buf, rd_beat} == beat[TB_W:0]) rd_beat_data = data_reg[beat*AXI_DATA_W+:AXI_DATA_W];
    end
  end

  assign rd_data = rd_beat_data;

  // a buffer is busy while any entry of a queued visit or a lane still has to write it
  reg [1:0] pend_buf;

  always @* begin
    pend_buf = 2'b00;
    for (i = 0; i < 2 * RUN_MAX; i = i + 1) begin
      if (q_valid_reg[i/RUN_MAX] && q_pend_reg[i]) pend_buf[q_buf_reg[i]] = 1'b1;
    end
    if (lane_valid_reg != {NADDR{1'b0}}) pend_buf[lane_buf_reg] = 1'b1;
  end

  assign busy = pend_buf;

  // control state
  always @(posedge clk) begin
    if (rst || purge) begin
      q_valid_reg <= 2'b00;
      q_asked_reg <= 2'b00;
      q_head_reg <= 1'b0;
      q_count_reg <= 2'd0;
      rq_slot_reg <= 1'b0;
      rq_started_reg <= 1'b0;
      rq_row_on_reg <= 1'b0;
      as_ready_reg <= 1'b0;
      row_loaded_reg <= 1'b0;
      lane_valid_reg <= {NADDR{1'b0}};
    end else begin
      if (q_push) begin
        q_valid_reg[q_tail] <= 1'b1;
        q_asked_reg[q_tail] <= 1'b0;
      end
      if (q_pop) begin
        q_valid_reg[head] <= 1'b0;
        q_head_reg <= !q_head_reg;
      end
      q_count_reg <= q_count_reg + {1'b0, q_push} - {1'b0, q_pop};

      if (rq_take) begin
        if (!rq_pass_end) begin
          rq_started_reg <= 1'b1;
          rq_row_on_reg  <= 1'b1;
        end else if (rq_later != 8'd0) begin
          rq_started_reg <= 1'b1;
          rq_row_on_reg  <= 1'b0;
        end else begin
          q_asked_reg[rq_slot_reg] <= 1'b1;
          rq_slot_reg <= !rq_slot_reg;
          rq_started_reg <= 1'b0;
          rq_row_on_reg <= 1'b0;
        end
      end

      if (as_setup) as_ready_reg <= 1'b1;
      else if (visit_done) as_ready_reg <= q_valid_reg[!head];
      if (row_load) row_loaded_reg <= 1'b1;
      else if (row_done) row_loaded_reg <= 1'b0;

      lane_valid_reg <= as_live ? lane_hit : {NADDR{1'b0}};
    end
  end

  // payload registers
  always @(posedge clk) begin
    if (q_push) begin
      q_mask_reg[q_tail*RUN_MAX+:RUN_MAX] <= v_mask;
      q_pend_reg[q_tail*RUN_MAX+:RUN_MAX] <= v_mask;
      q_ofs_reg[q_tail*RUN_MAX*6+:RUN_MAX*6] <= v_ofs;
      q_field_reg[q_tail*RUN_MAX*3+:RUN_MAX*3] <= v_field;
      q_group_reg[q_tail*RUN_MAX*GB_W+:RUN_MAX*GB_W] <= v_group;
      q_buf_reg[q_tail*RUN_MAX+:RUN_MAX] <= v_buf;
      q_half_reg[q_tail*RUN_MAX+:RUN_MAX] <= v_half;
    end
    if (as_live) q_pend_reg[head*RUN_MAX+:RUN_MAX] <= as_pend & ~picked;

    if (rq_take) begin
      if (!rq_pass_end) begin
        rq_row_reg  <= rq_row + GROW_ONE;
        rq_pass_reg <= rq_pass;
      end else begin
        rq_pass_reg <= lowest_of_eight(rq_later);
      end
    end

    if (up_load) begin
      as_pass_reg <= up_pass;
      as_row_reg  <= up_lo_group[GB_W-1:RB_LOG];
      as_end_reg  <= up_hi_group[GB_W-1:RB_LOG];
    end else if (pass_done) begin
      as_pass_reg <= next_pass;
      as_row_reg  <= next_lo_group[GB_W-1:RB_LOG];
      as_end_reg  <= next_hi_group[GB_W-1:RB_LOG];
    end else if (row_done) begin
      as_row_reg <= as_row_reg + GROW_ONE;
    end
    if (row_load) row_reg <= row_data;

    lane_rep_reg  <= lane_rep;
    lane_ofs_reg  <= lane_ofs;
    lane_buf_reg  <= cand_buf;
    lane_half_reg <= cand_half;

    for (i = 0; i < 256; i = i + 1) begin
      if (write_en[i%64] && {lane_buf_reg, lane_half_reg} == i[7:6])
        data_reg[i*8+:8] <= write_data[(i%64)*8+:8];
    end
  end

  wire unused_bits = &{
    1'b0, rq_lo_group, rq_hi_group, next_lo_group, next_hi_group, up_lo_group, up_hi_group, row_word
  };

  assign idle = q_count_reg == 2'd0 && lane_valid_reg == {NADDR{1'b0}} && !row_loaded_reg;

endmodule
