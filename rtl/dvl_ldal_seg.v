`include "dvl_defs.vh"

module dvl_ldal_seg #(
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

    item_valid,
    item_live,
    item_fault,
    op_end,
    fresh,
    empty,
    slot_seg,
    slot_field,
    first_step,
    last_step,
    fault_step,
    fault_ofs,
    pl_ofs,
    map,
    element_map,
    nf,
    eew,
    emul,
    evl,
    vstart,
    fill_ma,
    fill_ta,

    out_free,
    gather_on,
    gather_map,
    gather_hold,
    gather_hold_value,
    packed_data,
    packed_map,

    item_done,
    emit,
    sub_lo,
    sub_hi,
    sub_dlo,
    sub_dhi,
    sub_split,
    sub_data,
    sub_rotate,
    fault_seg,
    fault_item,
    fault_seg_ofs
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  localparam POS_W = $clog2(VLEN) + 1;
  // element steps from the slot's first element, signed, within -8 to 127
  localparam D_W = 9;
  localparam VLENB_LOG = $clog2(VLENB);
  localparam [POS_W-1:0] VLENB_POS = VLENB[POS_W-1:0];

  input clk;
  input rst;

  // head item of a live segment op
  input item_valid;
  input item_live;
  input item_fault;
  input op_end;
  input fresh;
  input empty;
  input [VL_W-1:0] slot_seg;
  input [2:0] slot_field;
  input [6:0] first_step;
  input [6:0] last_step;
  input [6:0] fault_step;
  input [5:0] fault_ofs;
  input [5:0] pl_ofs;
  input [MAP_W-1:0] map;
  input element_map;
  input [2:0] nf;
  input [1:0] eew;
  input [1:0] emul;
  input [VL_W-1:0] evl;
  input [VL_W-1:0] vstart;
  input fill_ma;
  input fill_ta;

  // entries for the shared gather
  input out_free;
  output gather_on;
  output [MAP_W-1:0] gather_map;
  output gather_hold;
  output [63:0] gather_hold_value;
  input [511:0] packed_data;
  input [63:0] packed_map;

  // sub-items, one field of up to RUN_MAX segments each
  output item_done;
  output emit;
  output [POS_W-1:0] sub_lo;
  output [POS_W-1:0] sub_hi;
  output [POS_W-1:0] sub_dlo;
  output [POS_W-1:0] sub_dhi;
  output [POS_W-1:0] sub_split;
  output sub_data;
  output [5:0] sub_rotate;
  output [VL_W-1:0] fault_seg;
  output fault_item;
  output [5:0] fault_seg_ofs;

  wire [3:0] fields = {1'b0, nf} + 4'd1;
  wire [POS_W-1:0] field_bytes = VLENB_POS << emul;

  // position of segment s of field f in the destination group
  function automatic [POS_W-1:0] place;
    input [2:0] field;
    input [VL_W-1:0] segment;
    input [1:0] width;
    input [1:0] group_log;
    begin
      place = (({{POS_W - 3{1'b0}}, field} << VLENB_LOG) << group_log) + ({{POS_W - VL_W{1'b0}}, segment} << width);
    end
  endfunction

  // per-item state: capture, decode, setup, then one step a cycle through E1 and E2
  reg dec_valid_reg;
  reg setup_valid_reg;
  reg [VL_W-1:0] front_reg;
  reg [7:0] hold_valid_reg;
  reg [511:0] hold_data_reg;

  reg [VL_W-1:0] d_front_reg;
  reg [VL_W-1:0] d_lo_reg;
  reg [VL_W-1:0] d_hi_reg;
  reg [VL_W-1:0] d_k_reg;
  reg [5:0] d_k_ofs_reg;
  reg d_fault_reg;
  reg d_live_reg;
  reg d_end_reg;
  reg [7:0] d_held_reg;

  wire [VL_W-1:0] front = fresh ? vstart : front_reg;
  wire [7:0] held = fresh ? 8'd0 : hold_valid_reg;

  // capture: element steps of the item from the slot's first element, registered ahead of the split to
  // keep the beat decode and the compare chain in separate cycles
  reg cap_valid_reg;
  reg [VL_W-1:0] cap_seg_reg;
  reg [6:0] cap_first_step_reg;
  reg [6:0] cap_end_step_reg;
  reg [6:0] cap_first_count_reg;
  reg [6:0] cap_end_count_reg;
  reg [6:0] cap_fault_count_reg;
  reg [5:0] cap_fault_ofs_reg;
  reg cap_live_reg;
  reg cap_faults_reg;
  reg cap_op_end_reg;
  reg [VL_W-1:0] cap_front_reg;
  reg [7:0] cap_held_reg;

  wire cap_go = item_valid && !cap_valid_reg;

  always @(posedge clk) begin
    if (cap_go) begin
      cap_seg_reg <= slot_seg;
      cap_first_step_reg <= first_step;
      cap_end_step_reg <= last_step + 7'd1;
      cap_first_count_reg <= first_step + {4'd0, slot_field};
      cap_end_count_reg <= last_step + {4'd0, slot_field} + 7'd1;
      cap_fault_count_reg <= fault_step + {4'd0, slot_field};
      cap_fault_ofs_reg <= fault_ofs;
      cap_live_reg <= item_live;
      cap_faults_reg <= item_fault;
      cap_op_end_reg <= op_end;
      cap_front_reg <= front;
      cap_held_reg <= held;
    end
  end

  // decode: segment bounds of the item, as the slot's segment plus the whole segments in a step, and the
  // steps to field 0 of the first and of the partial segment
  wire [9:0] first_split = split_fields(cap_first_count_reg, nf);
  wire [9:0] end_split = split_fields(cap_end_count_reg, nf);
  wire [9:0] k_split = split_fields(cap_fault_count_reg, nf);
  wire [VL_W-1:0] first_seg = cap_seg_reg + {{VL_W - 7{1'b0}}, first_split[9:3]};
  wire [VL_W-1:0] end_seg = cap_seg_reg + {{VL_W - 7{1'b0}}, end_split[9:3]};
  wire [VL_W-1:0] k_seg = cap_seg_reg + {{VL_W - 7{1'b0}}, k_split[9:3]};
  wire [D_W-1:0] lo_step = {2'b00, cap_first_step_reg} - {{D_W - 3{1'b0}}, first_split[2:0]};
  wire [D_W-1:0] hi_step = {2'b00, cap_end_step_reg} - {{D_W - 3{1'b0}}, end_split[2:0]};
  wire [511:0] hold_shifted;
  wire unused_split = &{1'b0, k_split[2:0], hold_shifted[511:64]};
  wire dec_go = cap_valid_reg && !dec_valid_reg;

  reg [D_W-1:0] d_lo_step_reg;
  reg [D_W-1:0] d_hi_step_reg;
  reg d_partial_reg;

  always @(posedge clk) begin
    if (dec_go) begin
      d_front_reg <= cap_front_reg;
      d_k_reg <= k_seg;
      d_k_ofs_reg <= cap_fault_ofs_reg;
      d_fault_reg <= cap_faults_reg;
      d_live_reg <= cap_live_reg && !cap_faults_reg;
      d_end_reg <= cap_op_end_reg && !cap_faults_reg && !empty;
      d_lo_reg <= !cap_live_reg ? (cap_faults_reg ? k_seg : cap_front_reg)
          : (cap_held_reg != 8'd0) ? cap_front_reg : first_seg;
      d_hi_reg <= cap_faults_reg ? k_seg : cap_live_reg ? end_seg : cap_front_reg;
      d_held_reg <= cap_held_reg;
      d_lo_step_reg <= lo_step;
      d_hi_step_reg <= hi_step;
      d_partial_reg <= end_split[2:0] != 3'd0;
    end
  end

  // the gather serves the steps after decode, so the fault offset is kept from decode
  assign fault_seg = d_k_reg;
  assign fault_seg_ofs = d_k_ofs_reg;
  assign fault_item = d_fault_reg;

  // setup: first steps and the partial segment at the end of the item
  reg [D_W-1:0] d0_reg;
  reg [D_W-1:0] d0_field_reg;
  reg [D_W-1:0] dh_reg;
  reg [2:0] f_reg;
  reg [VL_W-1:0] c_reg;
  reg sub_left_reg;
  reg hold_left_reg;
  reg d_keep_reg;

  wire setup_go = dec_valid_reg && !setup_valid_reg;
  wire has_data = d_hi_reg > d_lo_reg;
  wire ma_gap = fill_ma && d_lo_reg > d_front_reg;
  wire tail = d_end_reg && (fill_ta || (fill_ma && evl > d_hi_reg));
  wire need_sub = has_data || ma_gap || tail;
  wire partial = d_live_reg && d_partial_reg;

  // E2 register
  reg e2_valid_reg;
  reg e2_hold_reg;
  reg e2_last_reg;
  reg e2_keep_reg;
  reg [2:0] e2_field_reg;
  reg [MAP_W-1:0] e2_map_reg;
  reg e2_hold0_reg;
  reg e2_data_reg;
  reg [POS_W-1:0] e2_lo_reg;
  reg [POS_W-1:0] e2_hi_reg;
  reg [POS_W-1:0] e2_dlo_reg;
  reg [POS_W-1:0] e2_dhi_reg;
  reg [POS_W-1:0] e2_split_reg;

  wire e2_go = e2_valid_reg && (e2_hold_reg || out_free);
  wire e1_free = !e2_valid_reg || e2_go;
  wire e1_go = setup_valid_reg && (sub_left_reg || hold_left_reg) && e1_free;
  wire e1_hold = !sub_left_reg;

  // E1: one field chunk of up to RUN_MAX segments, or the fields of the partial segment
  wire first_chunk = c_reg == d_lo_reg;
  wire [VL_W-1:0] c_next = c_reg + RUN_MAX[VL_W-1:0];
  wire last_chunk = !has_data || c_next >= d_hi_reg;
  wire last_field = f_reg == nf;
  wire [VL_W-1:0] chunk_hi = last_chunk ? d_hi_reg : c_next;
  wire [VL_W-1:0] lo_seg = (first_chunk && fill_ma) ? d_front_reg : c_reg;
  wire [POS_W-1:0] field_end = place(f_reg, {VL_W{1'b0}}, eew, emul) + field_bytes;
  wire [POS_W-1:0] region_hi = !(last_chunk && d_end_reg) ? place(
      f_reg, chunk_hi, eew, emul
  ) : fill_ta ? field_end : fill_ma ? place(
      f_reg, evl, eew, emul
  ) : place(
      f_reg, chunk_hi, eew, emul
  );
  wire hold0 = !e1_hold && has_data && first_chunk && c_reg == d_front_reg && d_held_reg[f_reg];
  wire [D_W-1:0] step = e1_hold ? {{D_W - 1{1'b0}}, 1'b1} : {{D_W - 4{1'b0}}, fields};
  wire [D_W-1:0] d_base = e1_hold ? dh_reg : d0_reg;
  wire [VL_W-1:0] run_count = e1_hold ? {{VL_W - 4{1'b0}}, fields} : chunk_hi - c_reg;

  reg [MAP_W-1:0] e1_map;
  reg [D_W-1:0] d_entry;
  reg [D_W+3:0] byte_ofs;
  reg [6:0] picked;
  reg byte_ok;
  integer i;

  always @* begin
    e1_map = {MAP_W{1'b0}};
    for (i = 0; i < RUN_MAX; i = i + 1) begin
      d_entry  = d_base + step * i[D_W-1:0];
      byte_ofs = ({4'd0, d_entry} << eew) + {{D_W - 2{1'b0}}, pl_ofs};
      byte_ok  = !d_entry[D_W-1] && byte_ofs < 64 && map[byte_ofs[5:0]];
      picked   = map[7*d_entry[2:0]+:7];
      if (i[VL_W-1:0] < run_count && !(i == 0 && hold0)) begin
        if (element_map) begin
          e1_map[7*i+:7] = (!d_entry[D_W-1] && d_entry < 8) ? picked : 7'd0;
        end else begin
          e1_map[7*i+:7] = {byte_ok, byte_ofs[5:0]};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst || !item_valid || item_done) begin
      cap_valid_reg <= 1'b0;
      dec_valid_reg <= 1'b0;
      setup_valid_reg <= 1'b0;
      sub_left_reg <= 1'b0;
      hold_left_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
    end else begin
      if (cap_go) cap_valid_reg <= 1'b1;
      if (dec_go) dec_valid_reg <= 1'b1;
      if (setup_go) begin
        setup_valid_reg <= 1'b1;
        sub_left_reg <= need_sub;
        hold_left_reg <= partial;
      end
      if (e1_go && !e1_hold && last_chunk && last_field) sub_left_reg <= 1'b0;
      if (e1_go && e1_hold) hold_left_reg <= 1'b0;
      if (e1_free) e2_valid_reg <= e1_go;
    end
  end

  always @(posedge clk) begin
    if (setup_go) begin
      d0_reg <= d_lo_step_reg;
      d0_field_reg <= d_lo_step_reg;
      dh_reg <= d_hi_step_reg;
      f_reg <= 3'd0;
      c_reg <= d_lo_reg;
      d_keep_reg <= d_hi_reg == d_front_reg;
    end else if (e1_go && !e1_hold) begin
      if (last_chunk) begin
        f_reg <= f_reg + 3'd1;
        c_reg <= d_lo_reg;
        d0_reg <= d0_field_reg + {{D_W - 1{1'b0}}, 1'b1};
        d0_field_reg <= d0_field_reg + {{D_W - 1{1'b0}}, 1'b1};
      end else begin
        c_reg  <= c_next;
        d0_reg <= d0_reg + ({{D_W - 4{1'b0}}, fields} << 3);
      end
    end
  end

  always @(posedge clk) begin
    if (e1_free) begin
      e2_hold_reg <= e1_hold;
      e2_last_reg <= e1_hold || (last_chunk && last_field && !hold_left_reg);
      e2_keep_reg <= d_keep_reg;
      e2_field_reg <= f_reg;
      e2_map_reg <= e1_map;
      e2_hold0_reg <= hold0;
      e2_data_reg <= has_data;
      e2_lo_reg <= place(f_reg, lo_seg, eew, emul);
      e2_hi_reg <= region_hi;
      e2_dlo_reg <= place(f_reg, c_reg, eew, emul);
      e2_dhi_reg <= place(f_reg, chunk_hi, eew, emul);
      e2_split_reg <= place(f_reg, evl, eew, emul);
    end
  end

  // E2: sub-item to stage 2, or fields into the hold buffer
  assign gather_on = e2_valid_reg;
  assign gather_map = e2_map_reg;
  assign gather_hold = e2_hold0_reg;
  assign hold_shifted = hold_data_reg >> {({3'b000, e2_field_reg} << eew), 3'b000};
  assign gather_hold_value = hold_shifted[63:0];
  assign emit = e2_valid_reg && !e2_hold_reg && out_free;
  assign item_done = (e2_go && e2_last_reg) || (setup_go && !need_sub && !partial);
  assign sub_lo = e2_lo_reg;
  assign sub_hi = e2_hi_reg;
  assign sub_dlo = e2_dlo_reg;
  assign sub_dhi = e2_dhi_reg;
  assign sub_split = e2_split_reg;
  assign sub_data = e2_data_reg;
  assign sub_rotate = e2_dlo_reg[5:0];

  reg [7:0] captured;
  integer n;

  always @* begin
    for (n = 0; n < 8; n = n + 1) captured[n] = packed_map[n<<eew];
  end

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 8'd0;
    end else if (e2_go && e2_hold_reg) begin
      hold_valid_reg <= (e2_keep_reg ? d_held_reg : 8'd0) | captured;
    end else if (item_done) begin
      hold_valid_reg <= 8'd0;
    end
  end

  always @(posedge clk) begin
    if (e2_go && e2_hold_reg) begin
      for (n = 0; n < 64; n = n + 1) begin
        if (packed_map[n]) hold_data_reg[8*n+:8] <= packed_data[8*n+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (item_done && d_live_reg) front_reg <= d_hi_reg;
  end


endmodule
