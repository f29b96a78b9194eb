module dvl_trk_ni_formal (
    input         clk,
    input         rst,
    input         start_valid,
    input [  1:0] start_trk,
    input [  5:0] start_line,
    input [ 63:0] pl_map,
    input [  1:0] pl_eew,
    input         pl_emap,
    input         ar_ready,
    input         r_valid,
    input [127:0] r_data,
    input         r_err
);

  localparam DATA_W = 128;
  localparam BEATS = 4;
  localparam BEAT_W = 2;
  localparam MAP_W = 64;
  localparam RUN_MAX = 8;
  localparam ENTRY_W = 7;

  wire              busy;
  wire [       1:0] trk;
  wire              ar_valid;
  wire [       5:0] ar_line;
  wire [       5:0] ar_ofs;
  wire [       2:0] ar_size;
  wire [BEAT_W-1:0] wr_beat;
  wire [DATA_W-1:0] wr_data;
  wire [ BEATS-1:0] arrive_mask;
  wire [ BEATS-1:0] arrive_err;
  wire              finish;
  wire              err_valid;
  wire [       5:0] err_ofs;

  dvl_trk_ni #(
      .VLEN(256),
      .NLANES(2),
      .AXI_DATA_W(DATA_W),
      .NTRK(4),
      .LQ_DEPTH(4),
      .SQ_DEPTH(4),
      .WBQ_DEPTH(8),
      .NRP(8),
      .TLB_SETS(4),
      .TLB_WAYS(4),
      .TLB_SP(4),
      .NWALK(1),
      .NADDR(1),
      .NPARK(4),
      .PA_W(12)
  ) dut (
      .clk(clk),
      .rst(rst),
      .start_valid(start_valid),
      .start_trk(start_trk),
      .start_line(start_line),
      .pl_map(pl_map),
      .pl_eew(pl_eew),
      .pl_emap(pl_emap),
      .busy(busy),
      .trk(trk),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar_line(ar_line),
      .ar_ofs(ar_ofs),
      .ar_size(ar_size),
      .r_valid(r_valid),
      .r_data(r_data),
      .r_err(r_err),
      .wr_beat(wr_beat),
      .wr_data(wr_data),
      .arrive_mask(arrive_mask),
      .arrive_err(arrive_err),
      .finish(finish),
      .err_valid(err_valid),
      .err_ofs(err_ofs)
  );

  // reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire check = started && !rst;

  always @* begin
    if (!started) assume (rst);
  end

  // the slot's payload is read in the cycle after the start
  reg loading;
  reg running;
  reg outstanding;
  reg stopped;
  reg [5:0] line;
  reg [2:0] size;
  reg emap;
  reg [MAP_W-1:0] left_bytes;
  reg [RUN_MAX-1:0] left_entries;
  reg [MAP_W-1:0] map;
  reg [BEATS-1:0] arrived;

  wire start_take = start_valid && !busy;
  wire ar_take = ar_valid && ar_ready;
  wire r_take = r_valid && outstanding;

  // payload rules: at least one element, and run entries at distinct offsets in
  // non-decreasing beat order, aligned to eew
  integer a;
  integer b;
  genvar a2;

  always @* begin
    if (check && loading) begin
      // every request holds at least one element
      assume (pl_emap ? entries_of(
          pl_map
      ) != {RUN_MAX{1'b0}} : starts_of(
          pl_map, pl_eew
      ) != {MAP_W{1'b0}});
      for (a = 0; a < RUN_MAX; a = a + 1) begin
        if (pl_emap && pl_map[a*ENTRY_W+6]) begin
          assume ((pl_map[a*ENTRY_W+:6] & ((6'd1 << pl_eew) - 1'b1)) == 6'd0);
          for (b = a + 1; b < RUN_MAX; b = b + 1) begin
            if (pl_map[b*ENTRY_W+6]) begin
              assume (pl_map[a*ENTRY_W+:6] != pl_map[b*ENTRY_W+:6]);
              assume (pl_map[a*ENTRY_W+4+:2] <= pl_map[b*ENTRY_W+4+:2]);
            end
          end
        end
      end
    end
  end

  // a start only while idle, and a response only for the read in flight
  always @* begin
    if (check) begin
      if (start_valid) assume (!busy);
      if (r_valid) assume (outstanding);
    end
  end

  function automatic [MAP_W-1:0] starts_of;
    input [MAP_W-1:0] bytes;
    input [1:0] eew;
    integer k;
    begin
      for (k = 0; k < MAP_W; k = k + 1) starts_of[k] = bytes[k] && (k % (1 << eew)) == 0;
    end
  endfunction

  function automatic [RUN_MAX-1:0] entries_of;
    input [MAP_W-1:0] entries;
    integer k;
    begin
      for (k = 0; k < RUN_MAX; k = k + 1) entries_of[k] = entries[k*ENTRY_W+6];
    end
  endfunction

  // the next element: lowest element start, or first valid entry
  wire [MAP_W-1:0] next_byte = left_bytes & ~(left_bytes - 1'b1);
  wire [RUN_MAX-1:0] next_entry = left_entries & ~(left_entries - 1'b1);
  reg [5:0] next_ofs;

  always @* begin
    next_ofs = 6'd0;
    for (a = 0; a < MAP_W; a = a + 1) if (!emap && next_byte[a]) next_ofs = a[5:0];
    for (a = 0; a < RUN_MAX; a = a + 1) if (emap && next_entry[a]) next_ofs = map[a*ENTRY_W+:6];
  end

  wire none_left = emap ? (left_entries & ~next_entry) == {RUN_MAX{1'b0}} : (left_bytes & ~next_byte) == {MAP_W{1'b0}};
  wire [BEAT_W-1:0] next_beat = next_ofs[5:4];

  always @(posedge clk) begin
    if (rst) begin
      loading <= 1'b0;
      running <= 1'b0;
      outstanding <= 1'b0;
      stopped <= 1'b0;
    end else begin
      loading <= start_take;
      if (start_take) begin
        line <= start_line;
        running <= 1'b1;
        stopped <= 1'b0;
        arrived <= {BEATS{1'b0}};
      end
      if (loading) begin
        emap <= pl_emap;
        map <= pl_map;
        size <= {1'b0, pl_eew};
        left_bytes <= pl_emap ? {MAP_W{1'b0}} : starts_of(pl_map, pl_eew);
        left_entries <= pl_emap ? entries_of(pl_map) : {RUN_MAX{1'b0}};
      end
      if (ar_take) outstanding <= 1'b1;
      if (r_take) begin
        outstanding <= 1'b0;
        arrived <= arrived | arrive_mask;
        left_bytes <= left_bytes & ~next_byte;
        left_entries <= left_entries & ~next_entry;
        if (r_err || none_left) begin
          running <= 1'b0;
          stopped <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (check) begin
      // one element read at a time, in map order, none after the slot stops
      if (ar_valid) one_read : assert (!outstanding && running && !loading);
      if (ar_valid)
        read_in_order : assert (ar_ofs == next_ofs && ar_line == line && ar_size == size);
      if (!running) idle_quiet : assert (!ar_valid);

      // a response stops the slot at its first error or after its last element
      if (r_take) stop_rule : assert (finish == (r_err || none_left));
      if (r_take) beat_of_read : assert (wr_beat == next_beat);

      // an arrived beat is never written again
      if (r_take) beat_final : assert (!arrived[wr_beat]);
      if (r_take && finish) all_arrived : assert (arrive_mask == {BEATS{1'b1}});

      // strengthening: the sequencer follows the reference state
      busy_running : assert (busy == (running || loading));
      load_state : assert ((dut.state_reg == 3'd1) == loading);
      wait_state : assert ((dut.state_reg == 3'd4) == outstanding);
      if (running || loading) line_held : assert (dut.line_reg == line);
      if (running && !loading) begin
        payload_held :
        assert (size == {1'b0, dut.eew_reg} && dut.emap_reg == emap && dut.map_reg == map
                               && dut.state_reg != 3'd0);
        left_in_map :
        assert (emap ? (left_entries & ~entries_of(
            map
        )) == {RUN_MAX{1'b0}} && left_bytes == {MAP_W{1'b0}} :
            left_entries == {RUN_MAX{1'b0}} && (left_bytes & ~starts_of(
            map, size[1:0]
        )) == {MAP_W{1'b0}});
        element_left :
        assert (emap ? left_entries != {RUN_MAX{1'b0}} : left_bytes != {MAP_W{1'b0}});
        if (dut.state_reg == 3'd2) begin
          pick_pending :
          assert (dut.pending_reg == (emap ? {{(MAP_W - RUN_MAX) {1'b0}}, left_entries} : left_bytes));
        end else begin
          read_pending :
          assert (dut.pending_reg == (emap ? {{(MAP_W - RUN_MAX) {1'b0}}, left_entries & ~next_entry}
                                                          : left_bytes & ~next_byte));
          read_offset : assert (dut.cur_ofs_reg == next_ofs);
        end
        if (dut.prev_valid_reg) begin
          arrived_below : assert ((arrived >> dut.prev_beat_reg) == {BEATS{1'b0}});
        end else begin
          none_arrived : assert (arrived == {BEATS{1'b0}});
        end
      end
      if (!running && !loading) stopped_idle : assert (dut.state_reg == 3'd0);
    end
  end

  // strengthening: the elements left lie at or above the beat of the last element read
  genvar g;
  generate
    for (g = 0; g < RUN_MAX; g = g + 1) begin : g_entry
      always @(posedge clk) begin
        if (check && running && !loading && emap && map[g*ENTRY_W+6]) begin
          if (left_entries[g] && dut.prev_valid_reg)
            entry_above : assert (map[g*ENTRY_W+4+:2] >= dut.prev_beat_reg);
          if (!left_entries[g] && dut.state_reg != 3'd2)
            entry_read : assert (map[g*ENTRY_W+4+:2] <= next_beat);
        end
      end
    end
    for (g = 0; g < RUN_MAX; g = g + 1) begin : g_order
      for (a2 = g + 1; a2 < RUN_MAX; a2 = a2 + 1) begin : g_later
        always @(posedge clk) begin
          if (check && running && !loading && emap && map[g*ENTRY_W+6] && map[a2*ENTRY_W+6]) begin
            entry_order :
            assert (map[g*ENTRY_W+4+:2] <= map[a2*ENTRY_W+4+:2]
                                  && map[g*ENTRY_W+:6] != map[a2*ENTRY_W+:6]);
            if (left_entries[g]) entry_suffix : assert (left_entries[a2]);
          end
        end
      end
    end
    for (g = 0; g < MAP_W; g = g + 1) begin : g_byte
      always @(posedge clk) begin
        if (check && running && !loading && !emap && left_bytes[g] && dut.prev_valid_reg) begin
          byte_above : assert (g / 16 >= dut.prev_beat_reg);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (check) begin
    end
  end

endmodule
