`include "dvl_defs.vh"

module dvl_trk_match_formal (
    input                    clk,
    input                    rst,
    input                    s_flush_valid,
    input [             3:0] s_flush_age,
    input                    cancel_valid,
    input                    st_wdone_valid,
    input [             1:0] st_wdone_page,
    input [             5:0] st_wdone_first,
    input [             5:0] st_wdone_last,
    input                    tk_valid,
    input [             3:0] tk_age,
    input [             2:0] tk_slot,
    input [ `DVL_FILL_W-1:0] tk_fill,
    input [`DVL_CAUSE_W-1:0] tk_cause,
    input [             7:0] tk_line,
    input                    tk_ni,
    input [             2:0] slot_head,
    input [             7:0] buf_free,
    input [            63:0] pl_map,
    input [             1:0] pl_eew,
    input                    pl_emap,
    input                    ld_ar_ready,
    input                    ld_r_valid,
    input                    ld_r_ready,
    input [             1:0] ld_r_id,
    input [            63:0] ld_r_data,
    input                    ld_r_err
);

  localparam NTRK = 4;
  localparam TRK_W = 2;
  localparam LINE_W = 8;
  localparam SLOT_W = 3;
  localparam BEATS = 8;
  localparam BEAT_W = 3;
  localparam AR_ID_LSB = LINE_W;

  wire                    tk_ready;
  wire                    fill_valid;
  wire [      SLOT_W-1:0] fill_slot;
  wire [ `DVL_FILL_W-1:0] fill_kind;
  wire [      SLOT_W-1:0] fill_buf;
  wire [`DVL_CAUSE_W-1:0] fill_cause;
  wire                    fill_alloc;
  wire                    fill_merge;
  wire [      SLOT_W-1:0] merge_buf;
  wire [             7:0] alloc_onehot_buf;
  wire                    ni_pl_read;
  wire                    ld_ar_valid;
  wire [       TRK_W-1:0] ld_ar_id;
  wire [      LINE_W-1:0] ld_ar_line;
  wire                    ld_ar_single;
  wire [             5:0] ld_ar_ofs;
  wire [             2:0] ld_ar_size;
  wire                    beat_valid;
  wire [      SLOT_W-1:0] beat_buf;
  wire [      BEAT_W-1:0] beat_index;
  wire [            63:0] beat_data;
  wire                    beat_last;
  wire [       BEATS-1:0] arrive_mask;
  wire [       BEATS-1:0] arrive_err;
  wire                    ni_err_valid;
  wire [             5:0] ni_err_ofs;
  wire                    busy;

  dvl_trk_match #(
      .VLEN(128),
      .NLANES(1),
      .AXI_DATA_W(64),
      .NTRK(NTRK),
      .LQ_DEPTH(2),
      .SQ_DEPTH(2),
      .WBQ_DEPTH(2),
      .NRP(8),
      .TLB_SETS(2),
      .TLB_WAYS(2),
      .TLB_SP(2),
      .NWALK(1),
      .NADDR(1),
      .NPARK(2),
      .PA_W(14),
      .AGE_W(4)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .nomerge_event(s_flush_valid || cancel_valid),
      .st_wdone_valid(st_wdone_valid),
      .st_wdone_page(st_wdone_page),
      .st_wdone_first(st_wdone_first),
      .st_wdone_last(st_wdone_last),
      .tk_valid(tk_valid),
      .tk_ready(tk_ready),
      .tk_age(tk_age),
      .tk_slot(tk_slot),
      .tk_fill(tk_fill),
      .tk_cause(tk_cause),
      .tk_line(tk_line),
      .tk_ni(tk_ni),
      .slot_head(slot_head),
      .buf_free(buf_free),
      .fill_valid(fill_valid),
      .fill_slot(fill_slot),
      .fill_kind(fill_kind),
      .fill_buf(fill_buf),
      .fill_cause(fill_cause),
      .fill_alloc(fill_alloc),
      .fill_merge(fill_merge),
      .merge_buf(merge_buf),
      .alloc_onehot_buf(alloc_onehot_buf),
      .ni_pl_read(ni_pl_read),
      .pl_map(pl_map),
      .pl_eew(pl_eew),
      .pl_emap(pl_emap),
      .ld_ar_valid(ld_ar_valid),
      .ld_ar_ready(ld_ar_ready),
      .ld_ar_id(ld_ar_id),
      .ld_ar_line(ld_ar_line),
      .ld_ar_single(ld_ar_single),
      .ld_ar_ofs(ld_ar_ofs),
      .ld_ar_size(ld_ar_size),
      .ld_r_valid(ld_r_valid),
      .ld_r_ready(ld_r_ready),
      .ld_r_id(ld_r_id),
      .ld_r_data(ld_r_data),
      .ld_r_err(ld_r_err),
      .beat_valid(beat_valid),
      .beat_buf(beat_buf),
      .beat_index(beat_index),
      .beat_data(beat_data),
      .beat_last(beat_last),
      .arrive_mask(arrive_mask),
      .arrive_err(arrive_err),
      .ni_err_valid(ni_err_valid),
      .ni_err_ofs(ni_err_ofs),
      .busy(busy)
  );

  // reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (rst);
  end

  // reads in flight, from the accepted address to the last beat
  reg  [       NTRK-1:0] pending;
  reg  [       NTRK-1:0] pending_single;
  reg  [NTRK*BEAT_W-1:0] pending_beats;

  wire                   ar_take = ld_ar_valid && ld_ar_ready;
  wire                   r_take = ld_r_valid && ld_r_ready;
  wire [     BEAT_W-1:0] r_beat = pending_beats[ld_r_id*BEAT_W+:BEAT_W];
  wire                   r_last = pending_single[ld_r_id] || (r_beat == BEATS - 1);

  // the memory answers only reads in flight
  always @* begin
    if (started && !rst && ld_r_valid) assume (pending[ld_r_id]);
  end

  always @(posedge clk) begin
    if (rst) begin
      pending <= {NTRK{1'b0}};
    end else begin
      if (r_take && r_last) pending[ld_r_id] <= 1'b0;
      if (ar_take) pending[ld_ar_id] <= 1'b1;
    end
    if (r_take) pending_beats[ld_r_id*BEAT_W+:BEAT_W] <= r_beat + 1'b1;
    if (ar_take) begin
      pending_single[ld_ar_id] <= ld_ar_single;
      pending_beats[ld_ar_id*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
    end
  end

  // tracker table and stage state seen through the hierarchy
  wire [NTRK-1:0] valid = dut.trk_valid_reg;
  wire            hit_held = dut.m2_hit_reg && valid[dut.m2_trk_reg];

  function automatic [LINE_W-1:0] line_of;
    input integer index;
    begin
      line_of = dut.trk_line_reg[index*LINE_W+:LINE_W];
    end
  endfunction

  // exclusive ownership: no two valid trackers hold one line
  genvar a, b;
  generate
    for (a = 0; a < NTRK; a = a + 1) begin : g_first
      for (b = a + 1; b < NTRK; b = b + 1) begin : g_second
        always @(posedge clk) begin
          if (started && !rst) begin
            one_tracker_per_line : assert (!(valid[a] && valid[b] && line_of(a) == line_of(b)));
          end
        end
      end

      // strengthening: a request that missed in m1 still finds no tracker of its line
      always @(posedge clk) begin
        if (started && !rst && dut.m2_valid_reg && !hit_held) begin
          m2_miss_line : assert (!(valid[a] && line_of(a) == dut.m2_line_reg));
        end
      end
    end
  endgenerate

  // reads waiting in the request skid
  localparam AR_W = 1 + 3 + 6 + TRK_W + LINE_W;

  wire [AR_W-1:0] main_entry = dut.u_ar_skid.main_data_reg;
  wire [AR_W-1:0] skid_entry = dut.u_ar_skid.skid_data_reg;
  wire main_held = dut.u_ar_skid.main_valid_reg;
  wire skid_held = dut.u_ar_skid.skid_valid_reg;
  wire [TRK_W-1:0] main_id = main_entry[AR_ID_LSB+:TRK_W];
  wire [TRK_W-1:0] skid_id = skid_entry[AR_ID_LSB+:TRK_W];
  wire ni_busy = dut.u_ni.state_reg != 3'd0;
  wire ni_waits = dut.u_ni.state_reg == 3'd4;
  wire [TRK_W-1:0] ni_trk = dut.u_ni.trk_reg;

  generate
    for (a = 0; a < NTRK; a = a + 1) begin : g_read
      wire queued = (main_held && main_id == a) || (skid_held && skid_id == a);
      wire queued_twice = main_held && skid_held && main_id == a && skid_id == a;
      wire ni_owned = ni_busy && ni_trk == a;

      always @(posedge clk) begin
        if (started && !rst) begin
          // a read in flight keeps its tracker
          pending_valid : assert (!pending[a] || valid[a]);

          // strengthening: one read at a time per tracker, line or element
          queued_once : assert (!queued_twice);
          queued_valid : assert (!queued || valid[a]);
          line_read_once : assert (!valid[a] || ni_owned || (queued != pending[a]));
          line_read_beats :
          assert (!valid[a] || ni_owned || !pending[a]
                                    || (!pending_single[a]
                                    && pending_beats[a*BEAT_W+:BEAT_W] == dut.trk_beats_reg[a*BEAT_W+:BEAT_W]));
          line_read_start :
          assert (!queued || ni_owned || dut.trk_beats_reg[a*BEAT_W+:BEAT_W] == 0);
          element_read_once :
          assert (!ni_owned || (ni_waits ? (queued != pending[a]) : (!queued && !pending[a])));
          element_read_single : assert (!ni_owned || !pending[a] || pending_single[a]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (started && !rst) begin
      // read ids unique: an address goes out only for a tracker with no read in flight
      if (ar_take) read_id_free : assert (valid[ld_ar_id] && !pending[ld_ar_id]);
      if (ni_busy) ni_tracker_valid : assert (valid[ni_trk]);
      if (main_held) main_kind : assert (main_entry[AR_W-1] == (ni_busy && main_id == ni_trk));
      if (skid_held) skid_kind : assert (skid_entry[AR_W-1] == (ni_busy && skid_id == ni_trk));

      if (dut.m2_alloc) alloc_free_tracker : assert (!valid[dut.alloc_trk]);

      // strengthening: the m2 hit names the tracker of its line
      if (dut.m2_valid_reg && hit_held)
        m2_hit_line : assert (line_of(dut.m2_trk_reg) == dut.m2_line_reg);
    end
  end

endmodule
