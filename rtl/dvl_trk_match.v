`include "dvl_defs.vh"

module dvl_trk_match #(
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

    s_flush_valid,
    s_flush_age,
    nomerge_event,
    st_wdone_valid,
    st_wdone_page,
    st_wdone_first,
    st_wdone_last,

    tk_valid,
    tk_ready,
    tk_age,
    tk_slot,
    tk_fill,
    tk_cause,
    tk_line,
    tk_ni,
    slot_head,

    buf_free,

    fill_valid,
    fill_slot,
    fill_kind,
    fill_buf,
    fill_cause,
    fill_alloc,
    fill_merge,
    merge_buf,
    alloc_onehot_buf,

    ni_pl_read,
    pl_map,
    pl_eew,
    pl_emap,

    ld_ar_valid,
    ld_ar_ready,
    ld_ar_id,
    ld_ar_line,
    ld_ar_single,
    ld_ar_ofs,
    ld_ar_size,

    ld_r_valid,
    ld_r_ready,
    ld_r_id,
    ld_r_data,
    ld_r_err,
    beat_valid,
    beat_buf,
    beat_index,
    beat_data,
    beat_last,
    arrive_mask,
    arrive_err,
    ni_err_valid,
    ni_err_ofs,

    busy
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam AR_W = 1 + 3 + 6 + TRK_W + LINE_W;
  localparam [2:0] SIZE_PORT = AXI_SIZE[2:0];
  localparam [BEAT_W-1:0] BEAT_END = BEATS[BEAT_W-1:0] - 1'b1;

  input clk;
  input rst;

  input s_flush_valid;
  input [AGE_W-1:0] s_flush_age;
  input nomerge_event;
  input st_wdone_valid;
  input [LINE_W-7:0] st_wdone_page;
  input [5:0] st_wdone_first;
  input [5:0] st_wdone_last;

  input tk_valid;
  output tk_ready;
  input [AGE_W-1:0] tk_age;
  input [SLOT_W-1:0] tk_slot;
  input [`DVL_FILL_W-1:0] tk_fill;
  input [`DVL_CAUSE_W-1:0] tk_cause;
  input [LINE_W-1:0] tk_line;
  input tk_ni;
  input [SLOT_W-1:0] slot_head;

  input [NRP-1:0] buf_free;

  output fill_valid;
  output [SLOT_W-1:0] fill_slot;
  output [`DVL_FILL_W-1:0] fill_kind;
  output [SLOT_W-1:0] fill_buf;
  output [`DVL_CAUSE_W-1:0] fill_cause;
  output fill_alloc;
  output fill_merge;
  output [SLOT_W-1:0] merge_buf;
  output [NRP-1:0] alloc_onehot_buf;

  output ni_pl_read;
  input [MAP_W-1:0] pl_map;
  input [1:0] pl_eew;
  input pl_emap;

  output ld_ar_valid;
  input ld_ar_ready;
  output [TRK_W-1:0] ld_ar_id;
  output [LINE_W-1:0] ld_ar_line;
  output ld_ar_single;
  output [5:0] ld_ar_ofs;
  output [2:0] ld_ar_size;

  input ld_r_valid;
  input ld_r_ready;
  input [TRK_W-1:0] ld_r_id;
  input [AXI_DATA_W-1:0] ld_r_data;
  input ld_r_err;
  output beat_valid;
  output [SLOT_W-1:0] beat_buf;
  output [BEAT_W-1:0] beat_index;
  output [AXI_DATA_W-1:0] beat_data;
  output beat_last;
  output [BEATS-1:0] arrive_mask;
  output [BEATS-1:0] arrive_err;
  output ni_err_valid;
  output [5:0] ni_err_ofs;

  output busy;

  // lowest set bit, by a prefix tree
  function automatic [NTRK-1:0] first_trk;
    input [NTRK-1:0] vec;
    reg [NTRK-1:0] below;
    integer step;
    begin
      below = vec << 1;
      for (step = 1; step < NTRK; step = step * 2) begin
        below = below | (below << step);
      end
      first_trk = vec & ~below;
    end
  endfunction

  function automatic [NRP-1:0] first_buf;
    input [NRP-1:0] vec;
    reg [NRP-1:0] below;
    integer step;
    begin
      below = vec << 1;
      for (step = 1; step < NRP; step = step * 2) begin
        below = below | (below << step);
      end
      first_buf = vec & ~below;
    end
  endfunction

  function automatic [TRK_W-1:0] encode_trk;
    input [NTRK-1:0] onehot;
    integer i;
    begin
      encode_trk = {TRK_W{1'b0}};
      for (i = 0; i < NTRK; i = i + 1) begin
        if (onehot[i]) begin
          encode_trk = encode_trk | i[TRK_W-1:0];
        end
      end
    end
  endfunction

  function automatic [SLOT_W-1:0] encode_buf;
    input [NRP-1:0] onehot;
    integer i;
    begin
      encode_buf = {SLOT_W{1'b0}};
      for (i = 0; i < NRP; i = i + 1) begin
        if (onehot[i]) begin
          encode_buf = encode_buf | i[SLOT_W-1:0];
        end
      end
    end
  endfunction

  // tracker table
  reg [NTRK-1:0] trk_valid_reg;
  reg [NTRK-1:0] trk_nomerge_reg;
  reg [NTRK*LINE_W-1:0] trk_line_reg;
  reg [NTRK*SLOT_W-1:0] trk_buf_reg;
  reg [NTRK*BEAT_W-1:0] trk_beats_reg;

  // input skid entry
  reg in_valid_reg;
  reg in_valid_next;
  reg in_dead_reg;
  reg in_dead_next;
  reg [AGE_W-1:0] in_age_reg;
  reg [SLOT_W-1:0] in_slot_reg;
  reg [`DVL_FILL_W-1:0] in_fill_reg;
  reg [`DVL_CAUSE_W-1:0] in_cause_reg;
  reg [LINE_W-1:0] in_line_reg;
  reg in_ni_reg;
  reg tk_ready_reg;

  // m1
  reg m1_valid_reg;
  reg m1_valid_next;
  reg m1_dead_reg;
  reg m1_dead_next;
  reg [AGE_W-1:0] m1_age_reg;
  reg [AGE_W-1:0] m1_age_next;
  reg [SLOT_W-1:0] m1_slot_reg;
  reg [SLOT_W-1:0] m1_slot_next;
  reg [`DVL_FILL_W-1:0] m1_fill_reg;
  reg [`DVL_FILL_W-1:0] m1_fill_next;
  reg [`DVL_CAUSE_W-1:0] m1_cause_reg;
  reg [`DVL_CAUSE_W-1:0] m1_cause_next;
  reg [LINE_W-1:0] m1_line_reg;
  reg [LINE_W-1:0] m1_line_next;
  reg m1_ni_reg;
  reg m1_ni_next;

  // m2
  reg m2_valid_reg;
  reg m2_valid_next;
  reg m2_dead_reg;
  reg m2_dead_next;
  reg [AGE_W-1:0] m2_age_reg;
  reg [SLOT_W-1:0] m2_slot_reg;
  reg [`DVL_FILL_W-1:0] m2_fill_reg;
  reg [`DVL_CAUSE_W-1:0] m2_cause_reg;
  reg [LINE_W-1:0] m2_line_reg;
  reg m2_ni_reg;
  reg m2_hit_reg;
  reg [TRK_W-1:0] m2_trk_reg;

  wire tk_take = tk_valid && tk_ready_reg;
  wire tk_dead = (tk_fill == `DVL_FILL_DEAD) || (s_flush_valid && age_younger(tk_age, s_flush_age));
  wire in_kill = s_flush_valid && age_younger(in_age_reg, s_flush_age);
  wire m1_kill = s_flush_valid && age_younger(m1_age_reg, s_flush_age);
  wire m2_kill = s_flush_valid && age_younger(m2_age_reg, s_flush_age);

  assign tk_ready = tk_ready_reg;

  // lines of the write that just completed, one page and a range of its lines
  function automatic written;
    input [LINE_W-1:0] line;
    begin
      written = st_wdone_valid && line[LINE_W-1:6] == st_wdone_page && line[5:0] >= st_wdone_first
          && line[5:0] <= st_wdone_last;
    end
  endfunction

  // m2 decision
  wire m2_dead = m2_dead_reg || m2_kill;
  wire m2_written = written(m2_line_reg);
  wire m2_live = (m2_fill_reg == `DVL_FILL_LIVE) && !m2_dead;
  wire hit_valid = m2_hit_reg && trk_valid_reg[m2_trk_reg];
  wire hit_mergeable = !trk_nomerge_reg[m2_trk_reg] && !nomerge_event && !m2_written && !m2_ni_reg;
  wire [SLOT_W-1:0] hit_buf = trk_buf_reg[m2_trk_reg*SLOT_W+:SLOT_W];

  wire [NTRK-1:0] alloc_onehot = first_trk(~trk_valid_reg);
  wire [TRK_W-1:0] alloc_trk = encode_trk(alloc_onehot);
  wire trk_free_any = !(&trk_valid_reg);
  wire [NRP-1:0] buf_onehot = first_buf(buf_free);
  wire [SLOT_W-1:0] alloc_buf = encode_buf(buf_onehot);
  wire buf_free_any = |buf_free;
  wire ar_ready;
  wire ni_busy;
  wire ni_ar_valid;

  // A non-idempotent request takes a tracker of its own for its element reads, one at a
  // time. It waits for the sequencer and for its slot to be the head, which the tlb
  // already ensures, so that the payload read below never meets a head read.
  wire m2_fresh = m2_valid_reg && m2_live && !hit_valid && trk_free_any && buf_free_any;
  wire m2_alloc_line = m2_fresh && !m2_ni_reg && ar_ready && !ni_ar_valid;
  wire m2_alloc_ni = m2_fresh && m2_ni_reg && !ni_busy && (slot_head == m2_slot_reg);

  wire m2_merge = m2_valid_reg && m2_live && hit_valid && hit_mergeable;
  wire m2_alloc = m2_alloc_line || m2_alloc_ni;
  wire m2_other = m2_valid_reg && !m2_live;
  wire m2_done = m2_merge || m2_alloc || m2_other;
  wire m2_take = m1_valid_reg && (!m2_valid_reg || m2_done);

  assign fill_valid = m2_done;
  assign fill_slot = m2_slot_reg;
  assign fill_kind = m2_dead ? `DVL_FILL_DEAD : m2_fill_reg;
  assign fill_buf = m2_merge ? hit_buf : alloc_buf;
  assign fill_cause = (!m2_dead && m2_fill_reg == `DVL_FILL_FAULT) ? m2_cause_reg : {`DVL_CAUSE_W{1'b0}};
  assign fill_alloc = m2_alloc;
  assign fill_merge = m2_merge;
  assign merge_buf = hit_buf;
  assign alloc_onehot_buf = buf_onehot;

  // m1 compare, with a bypass from the allocation in m2
  reg [NTRK-1:0] hit_vec;
  integer t;

  always @* begin
    for (t = 0; t < NTRK; t = t + 1) begin
      hit_vec[t] = trk_valid_reg[t] && (trk_line_reg[t*LINE_W+:LINE_W] == m1_line_reg);
    end
  end

  wire bypass = m2_alloc && (m2_line_reg == m1_line_reg);
  wire m1_hit = bypass || (|hit_vec);
  wire [TRK_W-1:0] m1_trk = bypass ? alloc_trk : encode_trk(hit_vec);

  // input skid and m1
  always @* begin
    in_valid_next = in_valid_reg;
    in_dead_next  = in_dead_reg || in_kill;
    m1_valid_next = m1_valid_reg;
    m1_dead_next  = m1_dead_reg || m1_kill;
    m1_age_next   = m1_age_reg;
    m1_slot_next  = m1_slot_reg;
    m1_fill_next  = m1_fill_reg;
    m1_cause_next = m1_cause_reg;
    m1_line_next  = m1_line_reg;
    m1_ni_next    = m1_ni_reg;
    if (!m1_valid_reg || m2_take) begin
      if (in_valid_reg) begin
        in_valid_next = 1'b0;
        m1_valid_next = 1'b1;
        m1_dead_next  = in_dead_reg || in_kill;
        m1_age_next   = in_age_reg;
        m1_slot_next  = in_slot_reg;
        m1_fill_next  = in_fill_reg;
        m1_cause_next = in_cause_reg;
        m1_line_next  = in_line_reg;
        m1_ni_next    = in_ni_reg;
      end else begin
        m1_valid_next = tk_take;
        m1_dead_next  = tk_dead;
        m1_age_next   = tk_age;
        m1_slot_next  = tk_slot;
        m1_fill_next  = tk_fill;
        m1_cause_next = tk_cause;
        m1_line_next  = tk_line;
        m1_ni_next    = tk_ni;
      end
    end else if (tk_take) begin
      in_valid_next = 1'b1;
      in_dead_next  = tk_dead;
    end
  end

  always @* begin
    m2_valid_next = m2_valid_reg;
    m2_dead_next  = m2_dead;
    if (m2_take) begin
      m2_valid_next = 1'b1;
      m2_dead_next  = m1_dead_reg || m1_kill;
    end else if (m2_done) begin
      m2_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
      tk_ready_reg <= 1'b0;
      m1_valid_reg <= 1'b0;
      m2_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_valid_next;
      tk_ready_reg <= !in_valid_next;
      m1_valid_reg <= m1_valid_next;
      m2_valid_reg <= m2_valid_next;
    end
  end

  always @(posedge clk) begin
    in_dead_reg  <= in_dead_next;
    m1_dead_reg  <= m1_dead_next;
    m1_age_reg   <= m1_age_next;
    m1_slot_reg  <= m1_slot_next;
    m1_fill_reg  <= m1_fill_next;
    m1_cause_reg <= m1_cause_next;
    m1_line_reg  <= m1_line_next;
    m1_ni_reg    <= m1_ni_next;
    m2_dead_reg  <= m2_dead_next;
    if (tk_take && !(!m1_valid_reg || m2_take)) begin
      in_age_reg   <= tk_age;
      in_slot_reg  <= tk_slot;
      in_fill_reg  <= tk_fill;
      in_cause_reg <= tk_cause;
      in_line_reg  <= tk_line;
      in_ni_reg    <= tk_ni;
    end
    if (m2_take) begin
      m2_age_reg   <= m1_age_reg;
      m2_slot_reg  <= m1_slot_reg;
      m2_fill_reg  <= m1_fill_reg;
      m2_cause_reg <= m1_cause_reg;
      m2_line_reg  <= m1_line_reg;
      m2_ni_reg    <= m1_ni_reg;
      m2_hit_reg   <= m1_hit;
      m2_trk_reg   <= m1_trk;
    end
  end

  // element sequencer for non-idempotent slots
  wire [TRK_W-1:0] ni_trk;
  wire [LINE_W-1:0] ni_ar_line;
  wire [5:0] ni_ar_ofs;
  wire [2:0] ni_ar_size;
  wire ni_r_valid;
  wire [BEAT_W-1:0] ni_wr_beat;
  wire [AXI_DATA_W-1:0] ni_wr_data;
  wire [BEATS-1:0] ni_arrive_mask;
  wire [BEATS-1:0] ni_arrive_err;
  wire ni_finish;

  dvl_trk_ni #(
      .VLEN(VLEN),
      .NLANES(NLANES),
      .AXI_DATA_W(AXI_DATA_W),
      .NTRK(NTRK),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH),
      .WBQ_DEPTH(WBQ_DEPTH),
      .NRP(NRP),
      .TLB_SETS(TLB_SETS),
      .TLB_WAYS(TLB_WAYS),
      .TLB_SP(TLB_SP),
      .NWALK(NWALK),
      .NADDR(NADDR),
      .NPARK(NPARK),
      .PA_W(PA_W),
      .AGE_W(AGE_W),
      .PREG_W(PREG_W),
      .SIG_W(SIG_W)
  ) u_ni (
      .clk(clk),
      .rst(rst),
      .start_valid(m2_alloc_ni),
      .start_trk(alloc_trk),
      .start_line(m2_line_reg),
      .pl_map(pl_map),
      .pl_eew(pl_eew),
      .pl_emap(pl_emap),
      .busy(ni_busy),
      .trk(ni_trk),
      .ar_valid(ni_ar_valid),
      .ar_ready(ar_ready),
      .ar_line(ni_ar_line),
      .ar_ofs(ni_ar_ofs),
      .ar_size(ni_ar_size),
      .r_valid(ni_r_valid),
      .r_data(ld_r_data),
      .r_err(ld_r_err),
      .wr_beat(ni_wr_beat),
      .wr_data(ni_wr_data),
      .arrive_mask(ni_arrive_mask),
      .arrive_err(ni_arrive_err),
      .finish(ni_finish),
      .err_valid(ni_err_valid),
      .err_ofs(ni_err_ofs)
  );

  assign ni_pl_read = m2_alloc_ni;

  // read requests leave through a skid, and a stalled port cannot change a tracker pick
  wire [AR_W-1:0] ar_data;

  dvl_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(m2_alloc_line || ni_ar_valid),
      .s_ready(ar_ready),
      .s_data(ni_ar_valid ? {1'b1, ni_ar_size, ni_ar_ofs, ni_trk, ni_ar_line} :
                            {1'b0, SIZE_PORT, 6'd0, alloc_trk, m2_line_reg}),
      .m_valid(ld_ar_valid),
      .m_ready(ld_ar_ready),
      .m_data(ar_data)
  );

  assign {ld_ar_single, ld_ar_size, ld_ar_ofs, ld_ar_id, ld_ar_line} = ar_data;

  // read beats: the tracker gives the buffer and the beat, the sequencer those of an element
  wire r_take = ld_r_valid && ld_r_ready;
  wire [BEAT_W-1:0] line_beat = trk_beats_reg[ld_r_id*BEAT_W+:BEAT_W];
  wire line_last = (line_beat == BEAT_END);

  assign ni_r_valid = r_take && ni_busy && (ld_r_id == ni_trk);
  assign beat_valid = r_take;
  assign beat_buf = trk_buf_reg[ld_r_id*SLOT_W+:SLOT_W];
  assign beat_index = ni_r_valid ? ni_wr_beat : line_beat;
  assign beat_data = ni_r_valid ? ni_wr_data : ld_r_data;
  assign beat_last = ni_r_valid ? ni_finish : line_last;
  assign arrive_mask = ni_r_valid ? ni_arrive_mask : ({{(BEATS - 1) {1'b0}}, 1'b1} << line_beat);
  assign arrive_err = ni_r_valid ? ni_arrive_err : {BEATS{ld_r_err}};

  // table writes: allocation, no-merge marking, beat count and free on the last beat
  genvar g;
  generate
    for (g = 0; g < NTRK; g = g + 1) begin : g_trk
      localparam [TRK_W-1:0] ID = g;
      wire alloc_here = m2_alloc && alloc_onehot[g];
      wire beat_here = beat_valid && (ld_r_id == ID);
      wire written_here = written(trk_line_reg[g*LINE_W+:LINE_W]);

      always @(posedge clk) begin
        if (rst) begin
          trk_valid_reg[g] <= 1'b0;
        end else if (alloc_here) begin
          trk_valid_reg[g] <= 1'b1;
        end else if (beat_here && beat_last) begin
          trk_valid_reg[g] <= 1'b0;
        end
      end

      // a tracker taken in the cycle of a no-merge event or of a write to its line counts as in flight at it
      always @(posedge clk) begin
        if (alloc_here) begin
          trk_nomerge_reg[g] <= nomerge_event || m2_written || m2_ni_reg;
          trk_line_reg[g*LINE_W+:LINE_W] <= m2_line_reg;
          trk_buf_reg[g*SLOT_W+:SLOT_W] <= alloc_buf;
          trk_beats_reg[g*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
        end else begin
          if (nomerge_event) begin
            trk_nomerge_reg[g] <= 1'b1;
          end
          if (written_here) begin
            trk_nomerge_reg[g] <= 1'b1;
          end
          if (beat_here) begin
            trk_beats_reg[g*BEAT_W+:BEAT_W] <= trk_beats_reg[g*BEAT_W+:BEAT_W] + 1'b1;
          end
        end
      end
    end
  endgenerate

  assign busy = in_valid_reg || m1_valid_reg || m2_valid_reg || (|trk_valid_reg);

endmodule
