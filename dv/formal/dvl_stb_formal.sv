`include "dvl_defs.vh"

module dvl_stb_formal #(
    parameter VLEN = 128,
    parameter NLANES = 1,
    parameter AXI_DATA_W = 64,
    parameter NTRK = 4,
    parameter LQ_DEPTH = 2,
    parameter SQ_DEPTH = 2,
    parameter WBQ_DEPTH = 2,
    parameter NRP = 8,
    parameter TLB_SETS = 2,
    parameter TLB_WAYS = 2,
    parameter TLB_SP = 2,
    parameter NWALK = 1,
    parameter NADDR = 1,
    parameter NPARK = 2,
    parameter PA_W = 40,
    parameter AGE_W = 4,
    parameter PREG_W = 6,
    parameter SIG_W = 4,
    parameter SQ_W = 1,
    parameter VL_W = $clog2(VLEN) + 1,
    parameter ROW_W = (VLEN / (64 * NLANES) > 1) ? $clog2(VLEN / (64 * NLANES)) : 1,
    parameter LIVE_SLACK = 16
) (
    input                    clk,
    input                    rst,
    input                    s_flush_valid,
    input [       AGE_W-1:0] s_flush_age,
    input                    sth_valid,
    input [       AGE_W-1:0] sth_age,
    input [        SQ_W-1:0] sth_sq,
    input                    sth_committed,
    input [ `DVL_MODE_W-1:0] sth_mode,
    input [             2:0] sth_nf,
    input [             1:0] sth_eew,
    input [             1:0] sth_emul,
    input [      PREG_W-1:0] sth_vs3,
    input [            63:0] sth_vhi,
    input                    sp_valid,
    input [       AGE_W-1:0] sp_age,
    input [ `DVL_FILL_W-1:0] sp_fill,
    input [`DVL_CAUSE_W-1:0] sp_cause,
    input [        PA_W-7:0] sp_line,
    input                    sp_ni,
    input                    sp_last,
    input [        VL_W-1:0] sp_elem,
    input [        VL_W-1:0] sp_seg,
    input [             2:0] sp_field,
    input [             5:0] sp_ofs,
    input [            63:0] sp_map,
    input [             6:0] sp_count,
    input [             1:0] sp_eew,
    input                    sp_emap,
    input [            63:0] sp_vaddr,
    input                    m_lrdd_ready,
    input                    m_lrdd_rvalid,
    input [   64*NLANES-1:0] m_lrdd_rdata,
    input                    st_aw_ready,
    input                    st_w_ready,
    input                    st_b_valid,
    input                    st_b_err,
    input                    st_cpl_ready
);

  localparam PB = AXI_DATA_W / 8;
  localparam PB_LOG = $clog2(PB);

  wire                    sp_ready;
  wire                    m_lrdd_valid;
  wire [      PREG_W-1:0] m_lrdd_preg;
  wire [       ROW_W-1:0] m_lrdd_row;
  wire                    st_aw_valid;
  wire [        PA_W-1:0] st_aw_addr;
  wire [             7:0] st_aw_len;
  wire                    st_aw_single;
  wire [             2:0] st_aw_size;
  wire                    st_w_valid;
  wire [  AXI_DATA_W-1:0] st_w_data;
  wire [          PB-1:0] st_w_strb;
  wire                    st_b_ready;
  wire                    st_wdone_valid;
  wire [       PA_W-13:0] st_wdone_page;
  wire [             5:0] st_wdone_first;
  wire [             5:0] st_wdone_last;
  wire                    st_cpl_valid;
  wire [       AGE_W-1:0] st_cpl_age;
  wire [             1:0] st_cpl_status;
  wire [`DVL_CAUSE_W-1:0] st_cpl_cause;
  wire [        VL_W-1:0] st_cpl_vstart;
  wire [            63:0] st_cpl_tval;
  wire                    st_stop_valid;
  wire [       AGE_W-1:0] st_stop_age;
  wire                    idle;

  dvl_stb #(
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
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_age(s_flush_age),
      .sth_valid(sth_valid),
      .sth_age(sth_age),
      .sth_sq(sth_sq),
      .sth_committed(sth_committed),
      .sth_mode(sth_mode),
      .sth_nf(sth_nf),
      .sth_eew(sth_eew),
      .sth_emul(sth_emul),
      .sth_vs3(sth_vs3),
      .sth_vhi(sth_vhi),
      .sp_valid(sp_valid),
      .sp_ready(sp_ready),
      .sp_age(sp_age),
      .sp_fill(sp_fill),
      .sp_cause(sp_cause),
      .sp_line(sp_line),
      .sp_ni(sp_ni),
      .sp_last(sp_last),
      .sp_elem(sp_elem),
      .sp_seg(sp_seg),
      .sp_field(sp_field),
      .sp_ofs(sp_ofs),
      .sp_map(sp_map),
      .sp_count(sp_count),
      .sp_eew(sp_eew),
      .sp_emap(sp_emap),
      .sp_vaddr(sp_vaddr),
      .m_lrdd_valid(m_lrdd_valid),
      .m_lrdd_ready(m_lrdd_ready),
      .m_lrdd_preg(m_lrdd_preg),
      .m_lrdd_row(m_lrdd_row),
      .m_lrdd_rvalid(m_lrdd_rvalid),
      .m_lrdd_rdata(m_lrdd_rdata),
      .st_aw_valid(st_aw_valid),
      .st_aw_ready(st_aw_ready),
      .st_aw_addr(st_aw_addr),
      .st_aw_len(st_aw_len),
      .st_aw_single(st_aw_single),
      .st_aw_size(st_aw_size),
      .st_w_valid(st_w_valid),
      .st_w_ready(st_w_ready),
      .st_w_data(st_w_data),
      .st_w_strb(st_w_strb),
      .st_b_valid(st_b_valid),
      .st_b_ready(st_b_ready),
      .st_b_err(st_b_err),
      .st_wdone_valid(st_wdone_valid),
      .st_wdone_page(st_wdone_page),
      .st_wdone_first(st_wdone_first),
      .st_wdone_last(st_wdone_last),
      .st_cpl_valid(st_cpl_valid),
      .st_cpl_ready(st_cpl_ready),
      .st_cpl_age(st_cpl_age),
      .st_cpl_status(st_cpl_status),
      .st_cpl_cause(st_cpl_cause),
      .st_cpl_vstart(st_cpl_vstart),
      .st_cpl_tval(st_cpl_tval),
      .st_stop_valid(st_stop_valid),
      .st_stop_age(st_stop_age),
      .st_read_valid(1'b0),
      .st_read_age({AGE_W{1'b0}}),
      .idle(idle)
  );

  `include "dvl_func.vh"

  // reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire check = started && !rst;

  always @* begin
    if (!started) assume (rst);
  end

  // oldest store: it stays until it completes or an uncommitted store is flushed, its commit is
  // never taken back, and a flush never reaches past it once it is committed
  reg last_valid;
  reg [AGE_W-1:0] last_age;
  reg last_committed;
  reg [SQ_W-1:0] last_sq;
  reg [`DVL_MODE_W-1:0] last_mode;
  reg [2:0] last_nf;
  reg [1:0] last_eew;
  reg [1:0] last_emul;
  reg [PREG_W-1:0] last_vs3;
  reg [63:0] last_vhi;
  reg last_gone;

  wire cpl_take = st_cpl_valid && st_cpl_ready;
  wire squashed = s_flush_valid && age_younger(sth_age, s_flush_age);
  wire head_gone = (cpl_take && st_cpl_age == sth_age) || squashed;

  always @(posedge clk) begin
    last_valid <= check && sth_valid;
    last_age <= sth_age;
    last_committed <= sth_committed;
    last_sq <= sth_sq;
    last_mode <= sth_mode;
    last_nf <= sth_nf;
    last_eew <= sth_eew;
    last_emul <= sth_emul;
    last_vs3 <= sth_vs3;
    last_vhi <= sth_vhi;
    last_gone <= head_gone;
  end

  always @* begin
    if (check) begin
      if (sth_valid && sth_committed) assume (!squashed);
      if (last_valid && !last_gone) begin
        assume (sth_valid && sth_age == last_age && sth_sq == last_sq && sth_mode == last_mode
                && sth_nf == last_nf && sth_eew == last_eew && sth_emul == last_emul
                && sth_vs3 == last_vs3 && sth_vhi == last_vhi);
        if (last_committed) assume (sth_committed);
      end
      if (last_valid && last_gone && sth_valid) assume (sth_age != last_age);
    end
  end

  // pass-2 lines of the oldest store, as agen and the tlb send them
  localparam GROUP_BYTES = VLEN;
  localparam SPAN_W = $clog2(VLEN) + 2;
  localparam VLENB = VLEN / 8;

  wire line_of_head = sp_valid && sp_age == sth_age && sth_valid && sp_fill == `DVL_FILL_LIVE;
  wire [63:0] line_bytes_above = {64{1'b1}} << sp_vaddr[5:0];
  wire [63:0] line_bytes_to_vhi = {64{1'b1}} >> (6'd63 - sth_vhi[5:0]);
  wire [VL_W+2:0] line_group = {3'b000, sp_elem} << sp_eew;
  wire [SPAN_W-1:0] line_delta = line_group[SPAN_W-1:0] - sp_vaddr[SPAN_W-1:0];
  wire [6:0] elem_bytes = 7'd1 << sp_eew;
  integer g;

  reg op_lines;
  reg op_ended;
  reg [AGE_W-1:0] lines_age;
  reg [SPAN_W-1:0] op_delta;
  reg [63:6] last_line;
  reg [63:12] last_vpage;
  reg [PA_W-13:0] last_ppage;
  reg last_ni;
  reg [15:0] next_flat;
  reg last_full;

  wire same_lines = op_lines && lines_age == sth_age;

  // the watched byte, a physical address fixed but free, whether a line of the store at the head
  // made it active, and its writes
  reg [PA_W-1:0] watch_addr;
  reg watch_active;
  reg [1:0] watch_writes;

  always @(posedge clk) watch_addr <= watch_addr;

  wire watch_line = sp_line == watch_addr[PA_W-1:6];
  wire [5:0] watch_ofs = watch_addr[5:0];

`ifndef DVL_FORMAL_ELEM
  // contiguous stores (unit-stride without fields, whole-register and mask): lines in address order,
  // each from its first active byte, at most the store's last byte, with one offset between memory
  // and register group and one physical page per virtual page
  wire burst_line = line_of_head && !sp_emap && sth_nf == 3'd0;
  wire contiguous = (sth_mode == `DVL_MODE_UNIT) || (sth_mode == `DVL_MODE_WHOLE)
      || (sth_mode == `DVL_MODE_MASK);
  reg split_element;

  always @* begin
    split_element = 1'b0;
    for (g = 0; g < 64; g = g + 1) begin
      if (g % (1 << sp_eew) != 0 && sp_map[g] != sp_map[g-(g%(1<<sp_eew))]) split_element = 1'b1;
    end

    if (check && sth_valid) begin
      assume (sth_nf == 3'd0 && contiguous);
      if (line_of_head) assume (!sp_emap);
    end
    if (check && burst_line) begin
      assume (sp_vaddr[11:6] == sp_line[5:0] && sp_ofs == sp_vaddr[5:0]);
      assume (sp_eew == sth_eew && (sp_vaddr[2:0] & ((3'd1 << sp_eew) - 3'd1)) == 3'd0);
      assume (!split_element);
      assume (sp_map[sp_vaddr[5:0]] && (sp_map & ~line_bytes_above) == 64'd0);
      assume (sp_vaddr <= sth_vhi && sth_vhi - sp_vaddr < GROUP_BYTES);
      if (sp_vaddr[63:6] == sth_vhi[63:6]) assume ((sp_map & ~line_bytes_to_vhi) == 64'd0);
      assume (line_group < GROUP_BYTES && {1'b0, line_delta} + {1'b0, sth_vhi[SPAN_W-1:0]} < GROUP_BYTES);
      assume (!op_ended);
      if (same_lines) begin
        assume (line_delta == op_delta && sp_vaddr[63:6] > last_line);
        if (sp_vaddr[63:12] == last_vpage)
          assume (sp_line[PA_W-7:6] == last_ppage && sp_ni == last_ni);
      end
    end
  end

  // the register byte that belongs at the watched address, by the store's offset (pages are 4 KB,
  // so the low twelve bits of virtual and physical addresses agree)
  wire watch_set = burst_line && sp_ready && watch_line && sp_map[watch_ofs];
  wire [SPAN_W-1:0] watch_group = watch_addr[SPAN_W-1:0] + op_delta;
`else
  // strided and indexed stores without fields send element-map runs, and unmasked unit-stride
  // segment stores send the byte maps of the line walker. one map kind per store, lines in element
  // order, entries aligned, rising and disjoint, and the register groups inside the eight registers
  wire strided = (sth_mode == `DVL_MODE_STRIDE) || (sth_mode == `DVL_MODE_IDXU)
      || (sth_mode == `DVL_MODE_IDXO);
  wire elem_store = (sth_nf == 3'd0 && strided) || (sth_nf != 3'd0 && sth_mode == `DVL_MODE_UNIT);
  wire elem_line = line_of_head && elem_store;
  wire [3:0] fields = {1'b0, sth_nf} + 4'd1;
  wire [15:0] field_elems = (16'd1 << sth_emul) * VLENB >> sth_eew;
  wire [15:0] line_flat = {{16 - VL_W{1'b0}}, sp_seg} * fields + {13'd0, sp_field};
  wire [15:0] line_end = (sp_emap ? {{16 - VL_W{1'b0}}, sp_seg} : line_flat) + {9'd0, sp_count};
  wire [15:0] walk_end = {10'd0, sp_ofs} + ({9'd0, sp_count} << sp_eew);
  wire [63:0] walk_map = walk_end[6] ? line_bytes_above : line_bytes_above & ~({64{1'b1}} << walk_end[5:0]);
  reg run_ok;
  reg [6:0] run_next;
  reg watch_in_run;
  reg [SPAN_W-1:0] run_group;

  always @* begin
    run_ok = sp_count != 7'd0 && sp_count <= 7'd8 && sp_map[6] && sp_map[63:56] == 8'd0
        && sp_map[5:0] == sp_vaddr[5:0];
    run_next = 7'd0;
    watch_in_run = 1'b0;
    run_group = {SPAN_W{1'b0}};
    for (g = 0; g < 8; g = g + 1) begin
      if (sp_map[g*7+6]) begin
        if (g >= sp_count || {1'b0, sp_map[g*7+:6]} < run_next) run_ok = 1'b0;
        if ((sp_map[g*7+:3] & ((3'd1 << sp_eew) - 3'd1)) != 3'd0) run_ok = 1'b0;
        run_next = {1'b0, sp_map[g*7+:6]} + elem_bytes;
        if (watch_ofs >= sp_map[g*7+:6] && {1'b0, watch_ofs} < {1'b0, sp_map[g*7+:6]} + elem_bytes) begin
          watch_in_run = 1'b1;
          run_group = (({{SPAN_W - VL_W{1'b0}}, sp_seg} + g[SPAN_W-1:0]) << sp_eew)
              + {{SPAN_W - 6{1'b0}}, watch_ofs - sp_map[g*7+:6]};
        end
      end
    end
    if (sp_count != 7'd0 && !sp_map[(sp_count-7'd1)*7+6]) run_ok = 1'b0;

    if (check && sth_valid) begin
      assume (elem_store);
      assume (({4'd0, fields} << sth_emul) <= 8'd8);
    end
    if (check && elem_line) begin
      assume (sp_emap == (sth_nf == 3'd0) && sp_eew == sth_eew);
      assume (sp_vaddr[11:6] == sp_line[5:0] && sp_ofs == sp_vaddr[5:0]);
      assume ((sp_vaddr[2:0] & ((3'd1 << sp_eew) - 3'd1)) == 3'd0);
      assume (!op_ended);
      if (same_lines && sp_vaddr[63:12] == last_vpage) assume (sp_line[PA_W-7:6] == last_ppage);
      if (sp_emap) begin
        assume (run_ok && sp_field == 3'd0);
        assume (line_end <= field_elems);
        if (same_lines) assume ({{16 - VL_W{1'b0}}, sp_seg} >= next_flat);
      end else begin
        assume (sp_count != 7'd0 && walk_end <= 16'd64 && sp_map == walk_map);
        assume (sp_field <= sth_nf && line_end <= field_elems * fields);
        if (same_lines)
          assume (last_full && sp_vaddr == {last_line + 58'd1, 6'd0} && line_flat == next_flat);
      end
    end
  end

  // the watched byte is made active by one line at most, so repeated addresses of an indexed store
  // are left out. its register byte is a free constant that the line must name
  reg [SPAN_W-1:0] watch_group;
  reg [VL_W-1:0] watch_seg;
  reg [2:0] watch_field;

  always @(posedge clk) begin
    watch_group <= watch_group;
    watch_seg   <= watch_seg;
    watch_field <= watch_field;
  end

  wire [15:0] watch_flat = line_flat + ({10'd0, watch_ofs - sp_ofs} >> sp_eew);
  wire [SPAN_W-1:0] walk_group = (({{SPAN_W - 3{1'b0}}, watch_field} << sth_emul) * VLENB)
      + ({{SPAN_W - VL_W{1'b0}}, watch_seg} << sp_eew)
      + {{SPAN_W - 6{1'b0}}, watch_ofs & (elem_bytes[5:0] - 6'd1)};
  wire watch_set = elem_line && sp_ready && watch_line && (sp_emap ? watch_in_run : sp_map[watch_ofs]);

  always @* begin
    if (check && watch_set) begin
      assume (!watch_active);
      if (sp_emap) begin
        assume (run_group == watch_group);
      end else begin
        assume ({{16 - VL_W{1'b0}}, watch_seg} * fields + {13'd0, watch_field} == watch_flat);
        assume (watch_field <= sth_nf && walk_group == watch_group);
      end
    end
  end
`endif

  // no line of a store follows its last line, its end marker or its fault
  wire line_live = sp_fill == `DVL_FILL_LIVE;
  wire line_dead = sp_fill == `DVL_FILL_DEAD;
  wire head_end = sp_valid && sp_ready && sth_valid && sp_age == sth_age && !line_dead
      && (sp_last || !line_live);

  always @(posedge clk) begin
    if (rst || !(last_valid && !last_gone)) op_ended <= 1'b0;
    if (check && head_end) op_ended <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      op_lines <= 1'b0;
    end else if (line_of_head && sp_ready) begin
      op_lines   <= 1'b1;
      lines_age  <= sth_age;
      op_delta   <= line_delta;
      last_line  <= sp_vaddr[63:6];
      last_vpage <= sp_vaddr[63:12];
      last_ppage <= sp_line[PA_W-7:6];
      last_ni    <= sp_ni;
`ifdef DVL_FORMAL_ELEM
      next_flat <= line_end;
      last_full <= walk_end == 16'd64;
`endif
    end
  end

  // port d answers each request once, in order, one or more cycles after it. the register byte at
  // the watched group byte holds its own index, and every other byte is free, so a byte taken from
  // anywhere else can differ from it
  localparam ROWS = VLEN / (64 * NLANES);
  localparam ROW_BYTES = 8 * NLANES;

  reg [4:0] rows_out;
  reg [16*(PREG_W+ROW_W)-1:0] row_fifo;
  reg [3:0] fifo_head;
  reg [3:0] fifo_tail;
  reg row_asked;
  wire row_ask = m_lrdd_valid && m_lrdd_ready;
  wire [PREG_W-1:0] answer_preg = row_fifo[fifo_head*(PREG_W+ROW_W)+ROW_W+:PREG_W];
  wire [ROW_W-1:0] answer_row = row_fifo[fifo_head*(PREG_W+ROW_W)+:ROW_W];
  wire [SPAN_W-1:0] answer_base = ({{SPAN_W - PREG_W{1'b0}}, answer_preg - sth_vs3} * ROWS
      + {{SPAN_W - ROW_W{1'b0}}, answer_row}) * ROW_BYTES;
  integer lane;

  always @(posedge clk) begin
    if (rst) begin
      rows_out  <= 5'd0;
      fifo_head <= 4'd0;
      fifo_tail <= 4'd0;
      row_asked <= 1'b0;
    end else begin
      rows_out  <= rows_out + row_ask - m_lrdd_rvalid;
      row_asked <= row_ask;
      if (row_ask) begin
        row_fifo[fifo_tail*(PREG_W+ROW_W)+:PREG_W+ROW_W] <= {m_lrdd_preg, m_lrdd_row};
        fifo_tail <= fifo_tail + 4'd1;
      end
      if (m_lrdd_rvalid) fifo_head <= fifo_head + 4'd1;
    end
  end

  always @* begin
    if (check && m_lrdd_rvalid) begin
      assume (rows_out != 5'd0);
`ifndef DVL_FORMAL_CONTROL
      for (lane = 0; lane < ROW_BYTES; lane = lane + 1) begin
        if (answer_base + lane == watch_group) assume (m_lrdd_rdata[lane*8+:8] == watch_group[7:0]);
      end
`endif
    end
    if (rst) assume (!m_lrdd_rvalid);
  end

  // writes: the transaction outstanding, its beats still due and loaded, and an error response of
  // the store in the unit
  reg txn_out;
  reg txn_single;
  reg [7:0] txn_len;
  reg [8:0] beats_left;
  reg [8:0] beats_loaded;
  reg failed;

  wire aw_take = st_aw_valid && st_aw_ready;
  wire w_take = st_w_valid && st_w_ready;
  wire b_take = st_b_valid && st_b_ready;
  wire w_load = dut.w_load;
  wire unit_w_end = dut.op_elem_reg ? dut.u_elem.w_end : dut.u_burst.w_end;

  // the slave answers only after the last beat
  always @* begin
    if (check && st_b_valid) assume (txn_out && beats_left == 9'd0);
    if (rst) assume (!st_b_valid);
  end

  always @(posedge clk) begin
    if (rst) begin
      txn_out <= 1'b0;
      beats_left <= 9'd0;
      beats_loaded <= 9'd0;
      failed <= 1'b0;
    end else begin
      if (aw_take) begin
        txn_out <= 1'b1;
        txn_len <= st_aw_len;
        txn_single <= st_aw_single;
        beats_left <= {1'b0, st_aw_len} + 9'd1;
        beats_loaded <= 9'd0;
      end else begin
        if (w_take) beats_left <= beats_left - 9'd1;
        if (w_load) beats_loaded <= beats_loaded + 9'd1;
      end
      if (b_take) txn_out <= 1'b0;
      if (b_take && st_b_err) failed <= 1'b1;
      else if (cpl_take) failed <= 1'b0;
    end
  end

  // the address of each beat
  reg [PA_W-1:0] beat_addr;
  reg [PB-1:0] beat_watched;
  reg watched_right;
  integer b;

  always @(posedge clk) begin
    if (aw_take) beat_addr <= {st_aw_addr[PA_W-1:PB_LOG], {PB_LOG{1'b0}}};
    else if (w_take) beat_addr <= beat_addr + PB;
  end

  always @* begin
    watched_right = 1'b1;
    for (b = 0; b < PB; b = b + 1) begin
      beat_watched[b] = st_w_strb[b] && (beat_addr + b == watch_addr);
      if (beat_watched[b] && st_w_data[b*8+:8] != watch_group[7:0]) watched_right = 1'b0;
    end
  end

  wire new_head = !(last_valid && !last_gone);
  wire watch_hit = w_take && beat_watched != {PB{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      watch_active <= 1'b0;
      watch_writes <= 2'd0;
    end else begin
      watch_active <= (watch_active && !new_head) || watch_set;
      if (new_head) watch_writes <= {1'b0, watch_hit};
      else if (watch_hit && watch_writes != 2'd3) watch_writes <= watch_writes + 2'd1;
    end
  end

`ifndef DVL_FORMAL_CONTROL
  always @(posedge clk) begin
    if (check) begin
      // every byte leaves once, from its own place in the register group
      if (w_take && same_lines) watch_own_byte : assert (watched_right);
`ifdef DVL_FORMAL_STROBED
      // bursts partition the store's bytes, so the beat of an active byte strobes it. this check is
      // left out of dvl_stb_bytes, whose time it doubles
      if (w_take && watch_active && !txn_single
          && beat_addr[PA_W-1:PB_LOG] == watch_addr[PA_W-1:PB_LOG])
        watch_strobed : assert (beat_watched != {PB{1'b0}});
`endif
      watch_once : assert (watch_writes <= 2'd1);
      if (watch_writes != 2'd0) watch_was_active : assert (watch_active);
      if (cpl_take && st_cpl_status == `DVL_CPL_OK && st_cpl_age == sth_age && watch_active)
        watch_written : assert (watch_writes == 2'd1);
    end
  end
`endif

  // the progress proof checks only its bound, since its environment is narrower than the others
`ifdef DVL_FORMAL_CONTROL
`ifndef DVL_FORMAL_LIVE
  always @(posedge clk) begin
    if (check) begin
      // nothing is written before commit
      if (aw_take) aw_committed : assert (sth_valid && sth_committed);
      if (w_take) w_committed : assert (sth_valid && sth_committed);

      // one transaction at a time, the next only after an OKAY response
      if (aw_take) begin
        aw_one : assert (!txn_out);
        aw_after_okay : assert (!failed);
      end

      // no path presents an AW while a transaction is outstanding
      aw_alone : assert (!(dut.txn_valid_reg && dut.aw_cand));

      // every beat follows its own AW, and no transaction has more than AWLEN + 1 beats
      if (w_take) w_after_aw : assert (txn_out && beats_left != 9'd0);

      // the unit loads exactly AWLEN + 1 beats and marks the last one
      if (w_load)
        w_count :
        assert (txn_out && beats_loaded <= {1'b0, txn_len}
          && unit_w_end == (beats_loaded == {1'b0, txn_len}));

      // a burst is beat aligned and stays in its page, and an element is one beat
      if (st_aw_valid && !st_aw_single)
        aw_burst_shape :
        assert (st_aw_addr[PB_LOG-1:0] == {PB_LOG{1'b0}} && st_aw_size == PB_LOG
            && {1'b0, st_aw_addr[11:0]} + ({5'd0, st_aw_len} + 13'd1) * PB <= 13'd4096);
    end
  end
`endif
`endif

`ifdef DVL_FORMAL_LIVE
  // lines arrive back to back from commit to the store's end, port D answers every read in the
  // next cycle and WREADY stays high
  wire lines_due = sth_valid && sth_committed && !op_ended;
  reg [8:0] aw_age;

  always @* begin
    if (check) begin
      assume (st_w_ready && m_lrdd_ready);
      assume (m_lrdd_rvalid == row_asked);
      if (lines_due) assume (sp_valid && sp_age == sth_age && !line_dead);
    end
  end

  always @(posedge clk) begin
    if (rst || aw_take) aw_age <= 9'd0;
    else if (aw_age != 9'h1ff) aw_age <= aw_age + 9'd1;
  end

  always @(posedge clk) begin
    if (check && txn_out && beats_left != 9'd0)
      w_in_time : assert (aw_age <= {1'b0, txn_len} + LIVE_SLACK);
  end
`endif

`ifdef DVL_FORMAL_COVER
  // multi-beat transactions answered OKAY, and bursts cut at a page or a 256-beat boundary before the
  // store's last byte
  reg [1:0] full_okay;
  reg [1:0] okays;
  reg cut_page;
  reg cut_chunk;
  reg [1:0] cut_after;
  wire [13:0] aw_stop = {2'b00, st_aw_addr[11:0]} + ({6'd0, st_aw_len} + 14'd1) * PB;
  wire aw_before_vhi = !st_aw_single && ((dut.aw_tval[63:12] == sth_vhi[63:12])
      ? {2'b00, sth_vhi[11:0]} >= aw_stop : dut.aw_tval[63:12] < sth_vhi[63:12]);
  reg two_line_okay;

  always @(posedge clk) begin
    if (rst || new_head) begin
      full_okay <= 2'd0;
      okays <= 2'd0;
      cut_page <= 1'b0;
      cut_chunk <= 1'b0;
      cut_after <= 2'd0;
      two_line_okay <= 1'b0;
    end else begin
      if (b_take && !st_b_err && txn_len != 8'd0 && full_okay != 2'd3)
        full_okay <= full_okay + 2'd1;
      if (b_take && !st_b_err && okays != 2'd3) okays <= okays + 2'd1;
      if (aw_take && aw_before_vhi && aw_stop == 14'd4096) cut_page <= 1'b1;
      if (aw_take && aw_before_vhi && aw_stop[10:0] == 11'd0 && aw_stop != 14'd4096)
        cut_chunk <= 1'b1;
      if (aw_take && (cut_page || cut_chunk) && cut_after != 2'd3) cut_after <= cut_after + 2'd1;
      if (b_take && !st_b_err && two_line_okay == 1'b0 && sth_nf != 3'd0 && txn_len == 8'd2 * (64 / PB) - 8'd1)
        two_line_okay <= 1'b1;
    end
  end

  wire cpl_ok = cpl_take && st_cpl_status == `DVL_CPL_OK && st_cpl_age == sth_age;

  // a 64-bit port cuts bursts at 256 beats inside the page, and wider ports only at the page end
  generate
`ifndef DVL_FORMAL_ELEM
    if (PB == 8) begin : g_chunk
      always @(posedge clk) begin
        if (check) c_chunk_cut : cover (cut_chunk && cut_after != 2'd0);
      end
    end else begin : g_wide
      always @(posedge clk) begin
        if (check) begin
          c_two_full : cover (full_okay == 2'd2);
          c_two_full_done : cover (cpl_ok && full_okay == 2'd2);
          c_page_cut : cover (cut_page && cut_after != 2'd0);
        end
      end
    end
`else
    always @(posedge clk) begin
      if (check) begin
        c_stride : cover (cpl_ok && sth_mode == `DVL_MODE_STRIDE && okays == 2'd2);
        c_indexed : cover (cpl_ok && sth_mode == `DVL_MODE_IDXO && okays == 2'd2);
        c_segment : cover (cpl_ok && sth_nf != 3'd0 && okays == 2'd2);
        c_two_line : cover (cpl_ok && two_line_okay);
      end
    end
`endif
  endgenerate

`ifndef DVL_FORMAL_CONTROL
  always @(posedge clk) begin
    if (check) c_watch_written : cover (cpl_ok && watch_active && watch_writes == 2'd1);
  end
`endif
`endif

endmodule
