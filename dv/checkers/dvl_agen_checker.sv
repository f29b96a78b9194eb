`include "dvl_defs.vh"

module dvl_agen_checker #(
    parameter VLEN = 1024,
    parameter NLANES = 8,
    parameter AXI_DATA_W = 512,
    parameter NRP = 128,
    parameter AGE_W = 8,
    parameter PREG_W = 6,
    parameter MROWS = 4,
    parameter ORDER_W = 4,
    parameter DIR_ROWS = 6
) (
    input clk,
    input rst,
    input s_flush_valid,
    input [AGE_W-1:0] s_flush_age,
    input ld_start,
    input agen_ld_ready,
    input [AGE_W-1:0] ld_op_age,
    input [`DVL_MODE_W-1:0] ld_op_mode,
    input [2:0] ld_op_nf,
    input [1:0] ld_op_eew,
    input ld_op_vm,
    input [$clog2(VLEN):0] ld_op_evl,
    input [$clog2(VLEN):0] ld_op_vstart,
    input [63:0] ld_op_base,
    input ld_fault_valid,
    input [AGE_W-1:0] ld_fault_age,
    input cancel_valid,
    input [AGE_W-1:0] cancel_age,
    input st_op_valid,
    input st_op_ready,
    input [AGE_W-1:0] st_op_age,
    input [2:0] st_op_nf,
    input slot_alloc_valid,
    input slot_alloc_ready,
    input [$clog2(NRP)-1:0] slot_tail,
    input slot_pl_last,
    input [`DVL_REQ_W-1:0] slot_pl_kind,
    input [$clog2(VLEN):0] slot_pl_elem,
    input [$clog2(VLEN):0] slot_pl_seg,
    input [2:0] slot_pl_field,
    input [63:0] slot_pl_map,
    input [6:0] slot_pl_count,
    input [63:6] slot_pl_vline,
    input [1:0] slot_pl_eew,
    input slot_pl_emap,
    input ldreq_valid,
    input ldreq_ready,
    input [AGE_W-1:0] ldreq_age,
    input [`DVL_REQ_W-1:0] ldreq_kind,
    input [63:0] ldreq_vaddr,
    input [5:0] ldreq_vend_ofs,
    input [$clog2(NRP)-1:0] ldreq_slot,
    input streq_valid,
    input streq_ready,
    input [AGE_W-1:0] streq_age,
    input [`DVL_REQ_W-1:0] streq_kind,
    input streq_last,
    input [63:0] streq_vaddr,
    input [63:0] streq_vend,
    input [63:0] streq_map,
    input [$clog2(VLEN):0] streq_elem,
    input [$clog2(VLEN):0] streq_seg,
    input [2:0] streq_field,
    input [6:0] streq_count,
    input streq_emap,
    input [1:0] streq_eew,
    input m_lrda_valid,
    input m_lrda_ready,
    input [PREG_W-1:0] m_lrda_preg,
    input [((VLEN / (64 * NLANES) > 1) ? $clog2(VLEN / (64 * NLANES)) : 1)-1:0] m_lrda_row,
    input m_lrda_rvalid,
    input idle,
    input [ORDER_W:0] order_count_reg,
    input [2:0] ld_held,
    input [2:0] st_held
);

  `include "dvl_func.vh"

  localparam OPEN_DEPTH = 8;
  localparam RUN_MAX = 8;
  localparam ENTRY_W = 7;
  localparam BEAT_LOG = $clog2(AXI_DATA_W / 8);

  // element-map run rules: the run starts at an active element, holds at most RUN_MAX elements in
  // non-decreasing beat order (stores: rising and disjoint), and names no element past its count
  function automatic bit run_ok(input logic [63:0] map, input logic [6:0] count, input logic [1:0] eew,
                                input bit store);
    int last_ofs;
    int entry;
    int ofs;
    logic [6:0] field;
    logic [63:0] seen;
    bit ok;
    ok = count >= 1 && count <= RUN_MAX && map[ENTRY_W-1] && map[63:RUN_MAX*ENTRY_W] == '0;
    last_ofs = -1;
    seen = '0;
    for (entry = 0; entry < RUN_MAX; entry++) begin
      field = map[entry*ENTRY_W+:ENTRY_W];
      ofs = int'(field[5:0]);
      if (field[6]) begin
        if (entry >= count) ok = 0;
        if ((ofs & ((1 << eew) - 1)) != 0) ok = 0;
        if (last_ofs >= 0) begin
          if (store && ofs < last_ofs + (1 << eew)) ok = 0;
          if (!store && (ofs >> BEAT_LOG) < (last_ofs >> BEAT_LOG)) ok = 0;
        end
        // one element per line offset in a load run
        if (seen[ofs]) ok = 0;
        seen[ofs] = 1'b1;
        last_ofs = ofs;
      end
    end
    if (count >= 1 && !map[(count-1)*ENTRY_W+ENTRY_W-1]) ok = 0;
    return ok;
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // load requests hold until taken, and line kinds only with a free slot
  a_ldreq_stable :
  assert property (ldreq_valid && !ldreq_ready |=> ldreq_valid && $stable(
      ldreq_age
  ) && $stable(
      ldreq_kind
  ) && $stable(
      ldreq_vaddr
  ) && $stable(
      ldreq_vend_ofs
  ) && $stable(
      ldreq_slot
  ));
  a_ldreq_slot_ready :
  assert property (ldreq_valid && ldreq_kind != `DVL_REQ_PREFETCH |-> slot_alloc_ready);
  a_slot_with_request :
  assert property (slot_alloc_valid |-> ldreq_valid && ldreq_ready && slot_alloc_ready
                                        && ldreq_kind != `DVL_REQ_PREFETCH && ldreq_slot == slot_tail
                                        && slot_pl_kind == ldreq_kind);
  a_request_with_slot :
  assert property (ldreq_valid && ldreq_ready && ldreq_kind !=
  `DVL_REQ_PREFETCH
  |-> slot_alloc_valid);
  a_prefetch_page :
  assert property (ldreq_valid && ldreq_kind == `DVL_REQ_PREFETCH |-> ldreq_vaddr[11:0] == 12'd0);

  // store requests hold until taken, and a squashed one is gone after the flush cycle
  a_streq_stable :
  assert property (streq_valid && !streq_ready && !s_flush_valid |=> streq_valid && $stable(
      streq_age
  ) && $stable(
      streq_kind
  ) && $stable(
      streq_last
  ) && $stable(
      streq_vaddr
  ) && $stable(
      streq_vend
  ) && $stable(
      streq_map
  ));
  a_streq_squashed :
  assert property (s_flush_valid |=> !streq_valid || !age_younger(streq_age, $past(s_flush_age)));
  a_streq_kind :
  assert property (streq_valid |-> streq_kind != `DVL_REQ_PREFETCH);
  a_streq_last :
  assert property (streq_valid && streq_kind != `DVL_REQ_LINE |-> streq_last);

  // lane port a
  a_port_stable :
  assert property (m_lrda_valid && !m_lrda_ready |=> m_lrda_valid && $stable(
      m_lrda_preg
  ) && $stable(
      m_lrda_row
  ));
  a_port_bound :
  assert property (int'(order_count_reg) <= 2 * DIR_ROWS);
  a_port_response :
  assert property (m_lrda_rvalid |-> order_count_reg != 0);
  a_held_load :
  assert property (ld_held <= MROWS);
  a_held_store :
  assert property (st_held <= MROWS);
  a_buffer_load :
  assert property (dvl_agen.u_ld.mheld <= MROWS);
  a_buffer_store :
  assert property (dvl_agen.u_st.mheld <= MROWS);

  // ready is low in reset
  a_reset_ready :
  assert property (@(posedge clk) rst |-> !agen_ld_ready && !st_op_ready);

  // exactly one last slot per started load op, in start order
  reg [AGE_W-1:0] open_age[0:OPEN_DEPTH-1];
  reg [2:0] open_nf[0:OPEN_DEPTH-1];
  reg open_vm[0:OPEN_DEPTH-1];
  reg [1:0] open_eew[0:OPEN_DEPTH-1];
  reg [$clog2(VLEN):0] open_evl[0:OPEN_DEPTH-1];
  reg [$clog2(VLEN):0] open_vstart[0:OPEN_DEPTH-1];
  reg [63:0] open_base[0:OPEN_DEPTH-1];
  reg [2:0] open_head;
  reg [2:0] open_tail;
  reg [3:0] open_count;
  wire slot_take = slot_alloc_valid;
  wire slot_close = slot_take && slot_pl_last;

  always @(posedge clk) begin
    if (rst) begin
      open_head  <= 3'd0;
      open_tail  <= 3'd0;
      open_count <= 4'd0;
    end else begin
      if (ld_start) begin
        open_age[open_tail] <= ld_op_age;
        open_nf[open_tail] <= ld_op_nf;
        open_vm[open_tail] <= ld_op_vm;
        open_eew[open_tail] <= ld_op_eew;
        open_evl[open_tail] <= ld_op_evl;
        open_vstart[open_tail] <= ld_op_vstart;
        open_base[open_tail] <= ld_op_base;
        open_tail <= open_tail + 3'd1;
      end
      if (slot_close) open_head <= open_head + 3'd1;
      open_count <= open_count + {3'd0, ld_start} - {3'd0, slot_close};
    end
  end

  a_slot_open_op :
  assert property (slot_take |-> open_count != 0 && ldreq_age == open_age[open_head]);

  // segment and field name the first flat element of every slot and store request, evl segments for END
  function automatic bit seg_field_ok(input int segment, input int field, input int element, input int nf);
    return field <= nf && segment * (nf + 1) + field == element;
  endfunction

  reg [2:0] st_nf_by_age[0:(1<<AGE_W)-1];

  always @(posedge clk) begin
    if (!rst && st_op_valid && st_op_ready) st_nf_by_age[st_op_age] <= st_op_nf;
  end

  a_slot_seg_field :
  assert property (slot_take |-> seg_field_ok(
      int'(slot_pl_seg), int'(slot_pl_field), int'(slot_pl_elem), int'(open_nf[open_head])
  ))
  else
    $error(
        "slot elem %0d, seg %0d field %0d, nf %0d", slot_pl_elem, slot_pl_seg, slot_pl_field, open_nf[open_head]
    );
  a_streq_seg_field :
  assert property (streq_valid && streq_ready |-> seg_field_ok(
      int'(streq_seg), int'(streq_field), int'(streq_elem), int'(st_nf_by_age[streq_age])
  ))
  else
    $error(
        "store request elem %0d, seg %0d field %0d, nf %0d", streq_elem, streq_seg, streq_field,
        st_nf_by_age[streq_age]
    );
  a_open_bound :
  assert property (open_count <= OPEN_DEPTH);
  a_start_ready :
  assert property (ld_start |-> agen_ld_ready);
  a_idle_closed :
  assert property (idle |-> open_count == 0 && !ldreq_valid && !streq_valid && !m_lrda_valid);

  // element runs on both ports
  a_load_run :
  assert property (slot_alloc_valid && slot_pl_emap && slot_pl_kind == `DVL_REQ_LINE
                   |-> run_ok(slot_pl_map, slot_pl_count, slot_pl_eew, 0));
  a_store_run :
  assert property (streq_valid && streq_emap && streq_kind == `DVL_REQ_LINE
                   |-> run_ok(streq_map, streq_count, streq_eew, 1));
  a_store_page :
  assert property (streq_valid && streq_kind == `DVL_REQ_LINE |-> streq_vaddr[63:12] == streq_vend[63:12]);

  // slots of one op cover rising, disjoint element ranges, and only the last slot is not a line
  reg slot_open;
  reg [$clog2(VLEN)+1:0] slot_next_elem;

  always @(posedge clk) begin
    if (rst) begin
      slot_open <= 1'b0;
    end else if (slot_alloc_valid) begin
      slot_open <= !slot_pl_last;
      slot_next_elem <= {1'b0, slot_pl_elem} + {{($clog2(VLEN) - 5) {1'b0}}, slot_pl_count};
    end
  end

  a_slot_order :
  assert property (slot_alloc_valid && slot_open |-> {1'b0, slot_pl_elem} >= slot_next_elem);
  a_slot_kind_last :
  assert property (slot_alloc_valid && slot_pl_kind != `DVL_REQ_LINE |-> slot_pl_last);

  // byte span of a load line: the lowest and highest byte that its element or byte map reads, 64 and -1
  // when the map is empty
  function automatic int map_low(input logic [63:0] map, input bit emap);
    int low;
    low = 64;
    if (emap) begin
      for (int entry = 0; entry < RUN_MAX; entry++)
        if (map[entry*ENTRY_W+ENTRY_W-1] && int'(map[entry*ENTRY_W+:6]) < low) low = int'(map[entry*ENTRY_W+:6]);
    end else begin
      for (int b = 63; b >= 0; b--) if (map[b]) low = b;
    end
    return low;
  endfunction

  function automatic int map_high(input logic [63:0] map, input bit emap, input logic [1:0] eew);
    int high;
    int last;
    high = -1;
    if (emap) begin
      for (int entry = 0; entry < RUN_MAX; entry++) begin
        last = int'(map[entry*ENTRY_W+:6]) + (1 << eew) - 1;
        if (map[entry*ENTRY_W+ENTRY_W-1] && last > high) high = last;
      end
    end else begin
      for (int b = 0; b < 64; b++) if (map[b]) high = b;
    end
    return high;
  endfunction

  // every byte the map reads lies in the span, each element up to its last byte
  function automatic bit span_covers(input logic [63:0] map, input bit emap, input logic [1:0] eew, input int low,
                                     input int high);
    int first;
    bit ok;
    ok = 1'b1;
    if (emap) begin
      for (int entry = 0; entry < RUN_MAX; entry++) begin
        first = int'(map[entry*ENTRY_W+:6]);
        if (map[entry*ENTRY_W+ENTRY_W-1] && (first < low || first + (1 << eew) - 1 > high)) ok = 1'b0;
      end
    end else begin
      for (int b = 0; b < 64; b++) if (map[b] && (b < low || b > high)) ok = 1'b0;
    end
    return ok;
  endfunction

  // a masked line of the line walker may span masked-off bytes, but only those of the op's own bytes in the line
  function automatic bit span_in_op(input logic [63:6] line, input int low, input int high, input logic [63:0] base,
                                    input int vstart, input int evl, input int nf, input logic [1:0] eew);
    int first_elem;
    int end_elem;
    logic [63:0] op_first;
    logic [63:0] op_end;
    first_elem = vstart * (nf + 1);
    end_elem = evl * (nf + 1);
    op_first = base + (64'(first_elem) << eew);
    op_end = base + (64'(end_elem) << eew);
    return low <= high && {line, 6'd0} + 64'(low) >= op_first && {line, 6'd0} + 64'(high) < op_end;
  endfunction

  wire ld_line = ldreq_valid && ldreq_kind == `DVL_REQ_LINE;
  wire ld_span_exact = slot_pl_emap || open_vm[open_head];
  wire [63:6] ld_line_addr = ldreq_vaddr[63:6];
  int ld_low;
  int ld_high;
  int ld_span_low;
  int ld_span_high;

  always_comb begin
    ld_low = map_low(slot_pl_map, slot_pl_emap);
    ld_high = map_high(slot_pl_map, slot_pl_emap, slot_pl_eew);
    ld_span_low = int'(ldreq_vaddr[5:0]);
    ld_span_high = int'(ldreq_vend_ofs);
  end

  a_load_span_covers :
  assert property (ld_line |-> span_covers(slot_pl_map, slot_pl_emap, slot_pl_eew, ld_span_low, ld_span_high))
  else $error("load line span %0d..%0d misses a byte of map %h (emap %0d)", ld_span_low, ld_span_high, slot_pl_map,
              slot_pl_emap);
  a_load_span_exact :
  assert property (ld_line && ld_span_exact |-> ld_span_low == ld_low && ld_span_high == ld_high)
  else $error("load line span %0d..%0d, map bytes %0d..%0d", ld_span_low, ld_span_high, ld_low, ld_high);
  a_load_span_masked :
  assert property (ld_line && !ld_span_exact |-> ld_low <= ld_high && ld_span_low <= ld_low && ld_span_high >= ld_high
                   && span_in_op(ld_line_addr, ld_span_low, ld_span_high, open_base[open_head],
                                 int'(open_vstart[open_head]), int'(open_evl[open_head]), int'(open_nf[open_head]),
                                 open_eew[open_head]))
  else $error("masked load line span %0d..%0d, map bytes %0d..%0d", ld_span_low, ld_span_high, ld_low, ld_high);

  // debug trace of every reserved slot, with +TRACE_AGEN
  bit trace_on;
  initial trace_on = $test$plusargs("TRACE_AGEN");

  always @(posedge clk) begin
    if (!rst && trace_on && slot_alloc_valid)
      $display("%t agen slot %0d age %0d kind %0d last %0d emap %0d elem %0d seg %0d field %0d count %0d vline %h map %h",
               $time, slot_tail, ldreq_age, slot_pl_kind, slot_pl_last, slot_pl_emap, slot_pl_elem, slot_pl_seg,
               slot_pl_field, slot_pl_count, slot_pl_vline, slot_pl_map);
    if (!rst && trace_on && ld_start)
      $display("%t agen load start age %0d mode %0d open %0d", $time, ld_op_age, ld_op_mode, open_count);
    if (!rst && trace_on && (ld_fault_valid || cancel_valid || s_flush_valid))
      $display("%t agen stop fault %0d age %0d cancel %0d age %0d flush %0d age %0d", $time, ld_fault_valid,
               ld_fault_age, cancel_valid, cancel_age, s_flush_valid, s_flush_age);
    if (!rst && trace_on && streq_valid && streq_ready)
      $display("%t agen store age %0d kind %0d last %0d emap %0d elem %0d seg %0d field %0d count %0d vaddr %h map %h",
               $time, streq_age, streq_kind, streq_last, streq_emap, streq_elem, streq_seg, streq_field, streq_count,
               streq_vaddr, streq_map);
  end

  // prefetch requests never reserve a slot
  c_prefetch :
  cover property (ldreq_valid && ldreq_ready && ldreq_kind == `DVL_REQ_PREFETCH);
  c_misalign :
  cover property (slot_take && slot_pl_kind == `DVL_REQ_MISALIGN);
  c_end :
  cover property (slot_take && slot_pl_kind == `DVL_REQ_END);
  c_load_run_descends :
  cover property (ld_line && slot_pl_emap && ld_span_low != int'(slot_pl_map[5:0]));

endmodule

bind dvl_agen dvl_agen_checker #(
    .VLEN(VLEN),
    .NLANES(NLANES),
    .AXI_DATA_W(AXI_DATA_W),
    .NRP(NRP),
    .AGE_W(AGE_W),
    .PREG_W(PREG_W),
    .MROWS(MROWS),
    .ORDER_W(ORDER_W),
    .DIR_ROWS(DIR_ROWS)
) u_agen_checker (
    .clk(clk),
    .rst(rst),
    .s_flush_valid(s_flush_valid),
    .s_flush_age(s_flush_age),
    .ld_start(ld_start),
    .agen_ld_ready(agen_ld_ready),
    .ld_op_age(ld_op_age),
    .ld_op_mode(ld_op_mode),
    .ld_op_nf(ld_op_nf),
    .ld_op_eew(ld_op_eew),
    .ld_op_vm(ld_op_vm),
    .ld_op_evl(ld_op_evl),
    .ld_op_vstart(ld_op_vstart),
    .ld_op_base(ld_op_base),
    .ld_fault_valid(ld_fault_valid),
    .ld_fault_age(ld_fault_age),
    .cancel_valid(cancel_valid),
    .cancel_age(cancel_age),
    .st_op_valid(st_op_valid),
    .st_op_ready(st_op_ready),
    .st_op_age(st_op_age),
    .st_op_nf(st_op_nf),
    .slot_alloc_valid(slot_alloc_valid),
    .slot_alloc_ready(slot_alloc_ready),
    .slot_tail(slot_tail),
    .slot_pl_last(slot_pl_last),
    .slot_pl_kind(slot_pl_kind),
    .slot_pl_elem(slot_pl_elem),
    .slot_pl_seg(slot_pl_seg),
    .slot_pl_field(slot_pl_field),
    .slot_pl_map(slot_pl_map),
    .slot_pl_count(slot_pl_count),
    .slot_pl_vline(slot_pl_vline),
    .slot_pl_eew(slot_pl_eew),
    .slot_pl_emap(slot_pl_emap),
    .ldreq_valid(ldreq_valid),
    .ldreq_ready(ldreq_ready),
    .ldreq_age(ldreq_age),
    .ldreq_kind(ldreq_kind),
    .ldreq_vaddr(ldreq_vaddr),
    .ldreq_vend_ofs(ldreq_vend_ofs),
    .ldreq_slot(ldreq_slot),
    .streq_valid(streq_valid),
    .streq_ready(streq_ready),
    .streq_age(streq_age),
    .streq_kind(streq_kind),
    .streq_last(streq_last),
    .streq_vaddr(streq_vaddr),
    .streq_vend(streq_vend),
    .streq_map(streq_map),
    .streq_elem(streq_elem),
    .streq_seg(streq_seg),
    .streq_field(streq_field),
    .streq_count(streq_count),
    .streq_emap(st_elem_valid),
    .streq_eew(st_elem_eew),
    .m_lrda_valid(m_lrda_valid),
    .m_lrda_ready(m_lrda_ready),
    .m_lrda_preg(m_lrda_preg),
    .m_lrda_row(m_lrda_row),
    .m_lrda_rvalid(m_lrda_rvalid),
    .idle(idle),
    .order_count_reg(order_count_reg),
    .ld_held(ld_mask_held),
    .st_held(st_mask_held)
);
