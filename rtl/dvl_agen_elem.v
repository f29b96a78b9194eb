`include "dvl_defs.vh"

module dvl_agen_elem #(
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
    parameter SIG_W = 32,
    parameter STORE = 0,
    parameter TAG_W = 1,
    parameter MASK_ROWS = 2,
    parameter INDEX_ROWS = 4,
    parameter HELD_W = 4
) (
    clk,
    rst,

    flush_valid,
    flush_age,
    stop_valid,
    stop_age,
    stop2_valid,
    stop2_age,

    op_valid,
    op_ready,
    op_age,
    op_tag,
    op_mode,
    op_nf,
    op_eew,
    op_ieew,
    op_vm,
    op_evl,
    op_vstart,
    op_base,
    op_stride,
    op_vs2,
    op_v0,

    rd_valid,
    rd_ready,
    rd_preg,
    rd_row,
    rsp_valid,
    rsp_data,
    rows_held,

    req_valid,
    req_ready,
    req_age,
    req_tag,
    req_kind,
    req_last,
    req_dead,
    req_vaddr,
    req_vend,
    req_elem,
    req_ofs,
    req_map,
    req_count,
    req_eew,

    busy
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  input clk;
  input rst;

  input flush_valid;
  input [AGE_W-1:0] flush_age;
  input stop_valid;
  input [AGE_W-1:0] stop_age;
  input stop2_valid;
  input [AGE_W-1:0] stop2_age;

  // op in
  input op_valid;
  output op_ready;
  input [AGE_W-1:0] op_age;
  input [TAG_W-1:0] op_tag;
  input [`DVL_MODE_W-1:0] op_mode;
  input [2:0] op_nf;
  input [1:0] op_eew;
  input [1:0] op_ieew;
  input op_vm;
  input [VL_W-1:0] op_evl;
  input [VL_W-1:0] op_vstart;
  input [63:0] op_base;
  input [63:0] op_stride;
  input [PREG_W-1:0] op_vs2;
  input [PREG_W-1:0] op_v0;

  // mask and index rows
  output rd_valid;
  input rd_ready;
  output [PREG_W-1:0] rd_preg;
  output [ROW_W-1:0] rd_row;
  input rsp_valid;
  input [DATA_W-1:0] rsp_data;
  output [HELD_W-1:0] rows_held;

  // requests
  output req_valid;
  input req_ready;
  output [AGE_W-1:0] req_age;
  output [TAG_W-1:0] req_tag;
  output [`DVL_REQ_W-1:0] req_kind;
  output req_last;
  output req_dead;
  output [63:0] req_vaddr;
  output [63:0] req_vend;
  output [VL_W-1:0] req_elem;
  output [5:0] req_ofs;
  output [MAP_W-1:0] req_map;
  output [COUNT_W-1:0] req_count;
  output [1:0] req_eew;

  output busy;

  localparam N = NADDR;
  localparam N_LOG = $clog2(NADDR);
  localparam P_W = 4;
  localparam LOG_DW = $clog2(DATA_W);
  localparam ROWB_LOG = $clog2(ROW_BYTES);
  localparam ROWS_LOG = $clog2(ROWS);
  localparam GROW_W = $clog2(8 * ROWS) + 1;
  localparam S_W = VL_W + 1;
  localparam ENTRY_W = 7;
  localparam RMAP_W = RUN_MAX * ENTRY_W;
  localparam RIDX_W = $clog2(RUN_MAX);
  localparam ORDER_W = $clog2(MASK_ROWS + INDEX_ROWS);
  localparam ORDER_DEPTH = 1 << ORDER_W;
  localparam MHELD_W = $clog2(MASK_ROWS) + 2;
  localparam IHELD_W = $clog2(INDEX_ROWS) + 2;

  localparam FLAT_W = VL_W + 3;
  localparam WIN_W = (N * 64 > DATA_W) ? N * 64 : DATA_W;
  localparam BEAT_LOG = $clog2(BEAT_BYTES);

  function automatic [FLAT_W-1:0] times_fields;
    input [VL_W-1:0] count;
    input [2:0] nf;
    reg [FLAT_W-1:0] wide;
    begin
      wide = {3'b000, count};
      times_fields = wide + (nf[0] ? wide : {FLAT_W{1'b0}})
          + (nf[1] ? (wide << 1) : {FLAT_W{1'b0}})
          + (nf[2] ? (wide << 2) : {FLAT_W{1'b0}});
    end
  endfunction

  // stage 0: op taken, first-element address by shift and add
  reg s0_valid_reg;
  reg s0_stop_reg;
  reg s0_fresh_reg;
  reg [AGE_W-1:0] s0_age_reg;
  reg [TAG_W-1:0] s0_tag_reg;
  reg [2:0] s0_nf_reg;
  reg [1:0] s0_eew_reg;
  reg [1:0] s0_ieew_reg;
  reg s0_indexed_reg;
  reg s0_masked_reg;
  reg s0_end_only_reg;
  reg [N_LOG:0] s0_group_log_reg;
  reg [VL_W-1:0] s0_first_reg;
  reg [VL_W-1:0] s0_vstart_reg;
  reg [VL_W-1:0] s0_evl_reg;
  reg [VL_W-1:0] s0_flat_end_reg;
  reg [63:0] s0_base_reg;
  reg [63:0] s0_stride_reg;
  reg [63:0] s0_acc_reg;
  reg [63:0] s0_addend_reg;
  reg [VL_W-1:0] s0_rem_reg;
  reg [63:0] s0_triple_reg;

  wire in_indexed = op_mode == `DVL_MODE_IDXU || op_mode == `DVL_MODE_IDXO;
  wire in_strided = op_mode == `DVL_MODE_STRIDE;
  wire [3:0] in_fields = {1'b0, op_nf} + 4'd1;
  wire [63:0] in_stride = in_strided ? op_stride : {58'd0, {2'b00, in_fields} << op_eew};
  wire in_end_only = op_vstart >= op_evl;
  wire [2:0] in_row_log = ROWB_LOG[2:0] - {1'b0, op_ieew};
  wire [N_LOG:0] in_group_log;

  // an indexed group never needs more than one index row
  generate
    if (N_LOG == 0) begin : g_group_one
      assign in_group_log = 1'b0;
    end else begin : g_group_rows
      assign in_group_log = (op_nf == 3'd0 && in_indexed && in_row_log < N_LOG[2:0]) ? in_row_log[N_LOG:0]
          : N_LOG[N_LOG:0];
    end
  endgenerate
  wire [VL_W-1:0] in_group_mask = (op_nf != 3'd0) ? {VL_W{1'b0}} : ~({VL_W{1'b1}} << in_group_log);
  wire [VL_W-1:0] in_first = op_vstart & ~in_group_mask;
  wire [FLAT_W-1:0] in_flat_end = times_fields(op_evl, op_nf);
  wire [VL_W-1:0] in_last = op_evl - 1'b1;

  // row ranges of the op's mask and index elements
  wire [FLAT_W-1:0] in_mask_first = {3'b000, in_first} >> LOG_DW;
  wire [FLAT_W-1:0] in_mask_last = {3'b000, in_last} >> LOG_DW;
  wire [FLAT_W-1:0] in_index_first = ({3'b000, in_first} << op_ieew) >> ROWB_LOG;
  wire [FLAT_W-1:0] in_index_last = ({3'b000, in_last} << op_ieew) >> ROWB_LOG;

  wire seq_take;
  wire [FLAT_W-1:0] s0_flat_first = times_fields(s0_first_reg, s0_nf_reg);
  wire s0_prep_done = !s0_fresh_reg && s0_rem_reg == {VL_W{1'b0}};
  assign op_ready = !rst && (!s0_valid_reg || seq_take);
  wire op_take = op_valid && op_ready;
  wire op_squash = flush_valid && age_younger(op_age, flush_age);
  wire s0_squash = flush_valid && age_younger(s0_age_reg, flush_age);

  always @(posedge clk) begin
    if (rst) begin
      s0_valid_reg <= 1'b0;
      s0_stop_reg  <= 1'b0;
      s0_fresh_reg <= 1'b0;
    end else if (op_take) begin
      s0_valid_reg <= 1'b1;
      s0_stop_reg  <= op_squash;
      s0_fresh_reg <= 1'b1;
    end else begin
      if (seq_take) s0_valid_reg <= 1'b0;
      if (s0_squash) s0_stop_reg <= 1'b1;
      s0_fresh_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (op_take) begin
      s0_age_reg <= op_age;
      s0_tag_reg <= op_tag;
      s0_nf_reg <= op_nf;
      s0_eew_reg <= op_eew;
      s0_ieew_reg <= op_ieew;
      s0_indexed_reg <= in_indexed;
      s0_masked_reg <= !op_vm;
      s0_end_only_reg <= in_end_only;
      s0_group_log_reg <= in_group_log;
      s0_first_reg <= in_first;
      s0_vstart_reg <= op_vstart;
      s0_evl_reg <= op_evl;
      s0_flat_end_reg <= in_flat_end[VL_W-1:0];
      s0_base_reg <= op_base;
      s0_stride_reg <= in_stride;
      s0_acc_reg <= op_base;
      s0_addend_reg <= in_stride;
      s0_rem_reg <= in_indexed ? {VL_W{1'b0}} : in_first;
    end else if (s0_rem_reg != {VL_W{1'b0}}) begin
      if (s0_rem_reg[0]) s0_acc_reg <= add_split(s0_acc_reg, s0_addend_reg);
      s0_addend_reg <= s0_addend_reg << 1;
      s0_rem_reg <= s0_rem_reg >> 1;
    end
    s0_triple_reg <= add_split(s0_stride_reg, s0_stride_reg << 1);
  end

  // mask and index row streams
  wire rows_next_load = op_take;
  wire mask_need = op_take && !op_vm && !in_end_only;
  wire index_need = op_take && in_indexed && !in_end_only;
  wire seq_done;

  wire mask_rd_valid;
  wire mask_rd_ready;
  wire [PREG_W-1:0] mask_rd_preg;
  wire [ROW_W-1:0] mask_rd_row;
  wire mask_rsp_valid;
  wire mask_head_valid;
  wire [DATA_W-1:0] mask_head;
  wire mask_pop;
  wire [MHELD_W-1:0] mask_held;

  dvl_agen_rows #(
      .DATA_W(DATA_W),
      .PREG_W(PREG_W),
      .GROW_W(GROW_W),
      .ROW_W(ROW_W),
      .ROWS_LOG(ROWS_LOG),
      .DEPTH(MASK_ROWS)
  ) u_mask (
      .clk(clk),
      .rst(rst),
      .next_load(rows_next_load),
      .next_need(mask_need),
      .next_preg(op_v0),
      .next_first(in_mask_first[GROW_W-1:0]),
      .next_last(in_mask_last[GROW_W-1:0]),
      .op_take(seq_take),
      .op_done(seq_done),
      .rd_valid(mask_rd_valid),
      .rd_ready(mask_rd_ready),
      .rd_preg(mask_rd_preg),
      .rd_row(mask_rd_row),
      .rsp_valid(mask_rsp_valid),
      .rsp_data(rsp_data),
      .head_valid(mask_head_valid),
      .head_data(mask_head),
      .pop(mask_pop),
      .held(mask_held)
  );

  wire index_rd_valid;
  wire index_rd_ready;
  wire [PREG_W-1:0] index_rd_preg;
  wire [ROW_W-1:0] index_rd_row;
  wire index_rsp_valid;
  wire index_head_valid;
  wire [DATA_W-1:0] index_head;
  wire index_pop;
  wire [IHELD_W-1:0] index_held;

  dvl_agen_rows #(
      .DATA_W(DATA_W),
      .PREG_W(PREG_W),
      .GROW_W(GROW_W),
      .ROW_W(ROW_W),
      .ROWS_LOG(ROWS_LOG),
      .DEPTH(INDEX_ROWS)
  ) u_index (
      .clk(clk),
      .rst(rst),
      .next_load(rows_next_load),
      .next_need(index_need),
      .next_preg(op_vs2),
      .next_first(in_index_first[GROW_W-1:0]),
      .next_last(in_index_last[GROW_W-1:0]),
      .op_take(seq_take),
      .op_done(seq_done),
      .rd_valid(index_rd_valid),
      .rd_ready(index_rd_ready),
      .rd_preg(index_rd_preg),
      .rd_row(index_rd_row),
      .rsp_valid(index_rsp_valid),
      .rsp_data(rsp_data),
      .head_valid(index_head_valid),
      .head_data(index_head),
      .pop(index_pop),
      .held(index_held)
  );

  // index rows take the port ahead of mask rows, through one request register, responses in request order
  reg rdq_valid_reg;
  reg rdq_index_reg;
  reg [PREG_W-1:0] rdq_preg_reg;
  reg [ROW_W-1:0] rdq_row_reg;
  reg [ORDER_DEPTH-1:0] order_reg;
  reg [ORDER_W-1:0] order_head_reg;
  reg [ORDER_W-1:0] order_tail_reg;
  wire rd_take = rd_valid && rd_ready;
  wire rdq_load = !rdq_valid_reg || rd_take;
  wire pick_index = index_rd_valid;

  assign index_rd_ready = rdq_load;
  assign mask_rd_ready = rdq_load && !pick_index;
  assign rd_valid = rdq_valid_reg;
  assign rd_preg = rdq_preg_reg;
  assign rd_row = rdq_row_reg;
  assign index_rsp_valid = rsp_valid && order_reg[order_head_reg];
  assign mask_rsp_valid = rsp_valid && !order_reg[order_head_reg];
  assign rows_held = {{HELD_W - MHELD_W{1'b0}}, mask_held} + {{HELD_W - IHELD_W{1'b0}}, index_held};

  always @(posedge clk) begin
    if (rst) begin
      rdq_valid_reg  <= 1'b0;
      order_head_reg <= {ORDER_W{1'b0}};
      order_tail_reg <= {ORDER_W{1'b0}};
    end else begin
      if (rdq_load) rdq_valid_reg <= index_rd_valid || mask_rd_valid;
      if (rd_take) order_tail_reg <= order_tail_reg + 1'b1;
      if (rsp_valid) order_head_reg <= order_head_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rdq_load) begin
      rdq_index_reg <= pick_index;
      rdq_preg_reg  <= pick_index ? index_rd_preg : mask_rd_preg;
      rdq_row_reg   <= pick_index ? index_rd_row : mask_rd_row;
    end
    if (rd_take) order_reg[order_tail_reg] <= rdq_index_reg;
  end

  // sequencer: one group of up to NADDR consecutive flat elements per cycle
  reg seq_valid_reg;
  reg seq_stop_reg;
  reg seq_dead_reg;
  reg seq_first_reg;
  reg [AGE_W-1:0] seq_age_reg;
  reg [TAG_W-1:0] seq_tag_reg;
  reg [2:0] seq_nf_reg;
  reg [1:0] seq_eew_reg;
  reg [1:0] seq_ieew_reg;
  reg seq_indexed_reg;
  reg seq_masked_reg;
  reg seq_end_only_reg;
  reg [N_LOG:0] seq_group_log_reg;
  reg [VL_W-1:0] seq_pos_reg;
  reg [2:0] seq_field_reg;
  reg [VL_W-1:0] seq_flat_reg;
  reg [VL_W-1:0] seq_vstart_reg;
  reg [VL_W-1:0] seq_evl_reg;
  reg [VL_W-1:0] seq_flat_end_reg;
  reg [63:0] seq_base_reg;
  reg [63:0] seq_acc_reg;
  reg [63:0] seq_stride_reg;
  reg [63:0] seq_step_reg;
  reg [63:0] seq_triple_reg;

  wire a1_accept;
  wire seq_stop_hit = (stop_valid && stop_age == seq_age_reg) || (stop2_valid && stop2_age == seq_age_reg);
  wire seq_squash = flush_valid && age_younger(seq_age_reg, flush_age);
  wire seq_kill = seq_stop_reg || (STORE == 0 && (seq_stop_hit || seq_squash));
  wire seq_drop = STORE != 0 && seq_valid_reg && (seq_squash || seq_dead_reg);
  wire seq_segment = seq_nf_reg != 3'd0;
  wire [3:0] seq_fields = {1'b0, seq_nf_reg} + 4'd1;
  wire [VL_W-1:0] seq_group = {{VL_W - 1{1'b0}}, 1'b1} << seq_group_log_reg;
  wire [S_W-1:0] seq_pos_next = {1'b0, seq_pos_reg} + (seq_segment ? {{S_W - 1{1'b0}}, 1'b1} : {1'b0, seq_group});
  wire [3:0] seq_field_end = {1'b0, seq_field_reg} + N[3:0];
  wire seq_seg_end = !seq_segment || seq_field_end >= seq_fields;
  wire seq_last = seq_kill || seq_end_only_reg || (seq_seg_end && seq_pos_next >= {1'b0, seq_evl_reg});
  wire seq_rows_ok = (!seq_masked_reg || mask_head_valid) && (!seq_indexed_reg || index_head_valid);
  wire seq_short = seq_kill || seq_end_only_reg;
  wire seq_go = seq_valid_reg && !seq_drop && a1_accept && (seq_short || seq_rows_ok);
  assign seq_done = (seq_go && seq_last) || seq_drop;
  assign seq_take = s0_valid_reg && s0_prep_done && (!seq_valid_reg || seq_done);

  // a row is popped when the next group starts in the next row
  wire [S_W-1:0] seq_mask_next = seq_pos_next;
  wire seq_mask_cross = seq_seg_end && seq_mask_next[LOG_DW-1:0] == {LOG_DW{1'b0}};
  wire [S_W+3-1:0] seq_index_bytes = {3'b000, seq_pos_next} << seq_ieew_reg;
  wire seq_index_cross = seq_seg_end && seq_index_bytes[ROWB_LOG-1:0] == {ROWB_LOG{1'b0}};
  assign mask_pop  = seq_go && !seq_last && !seq_short && seq_masked_reg && seq_mask_cross;
  assign index_pop = seq_go && !seq_last && !seq_short && seq_indexed_reg && seq_index_cross;

  always @(posedge clk) begin
    if (rst) begin
      seq_valid_reg <= 1'b0;
      seq_stop_reg  <= 1'b0;
      seq_dead_reg  <= 1'b0;
    end else if (seq_take) begin
      seq_valid_reg <= 1'b1;
      seq_stop_reg  <= s0_stop_reg || (STORE == 0 && s0_squash);
      seq_dead_reg  <= s0_stop_reg || s0_squash;
    end else begin
      if (seq_done) seq_valid_reg <= 1'b0;
      if (seq_kill) seq_stop_reg <= 1'b1;
      if (seq_squash) seq_dead_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (seq_take) begin
      seq_first_reg <= 1'b1;
      seq_age_reg <= s0_age_reg;
      seq_tag_reg <= s0_tag_reg;
      seq_nf_reg <= s0_nf_reg;
      seq_eew_reg <= s0_eew_reg;
      seq_ieew_reg <= s0_ieew_reg;
      seq_indexed_reg <= s0_indexed_reg;
      seq_masked_reg <= s0_masked_reg;
      seq_end_only_reg <= s0_end_only_reg;
      seq_group_log_reg <= s0_group_log_reg;
      seq_pos_reg <= s0_first_reg;
      seq_field_reg <= 3'd0;
      seq_flat_reg <= s0_flat_first[VL_W-1:0];
      seq_vstart_reg <= s0_vstart_reg;
      seq_evl_reg <= s0_evl_reg;
      seq_flat_end_reg <= s0_flat_end_reg;
      seq_base_reg <= s0_base_reg;
      seq_acc_reg <= s0_acc_reg;
      seq_stride_reg <= s0_stride_reg;
      seq_step_reg <= (s0_nf_reg != 3'd0) ? s0_stride_reg : s0_stride_reg << s0_group_log_reg;
      seq_triple_reg <= s0_triple_reg;
    end else if (seq_go) begin
      seq_first_reg <= 1'b0;
      if (seq_seg_end) begin
        seq_pos_reg <= seq_pos_next[VL_W-1:0];
        seq_field_reg <= 3'd0;
        seq_acc_reg <= add_split(seq_acc_reg, seq_step_reg);
        seq_flat_reg  <= seq_flat_reg + (seq_segment ? {{VL_W - 4{1'b0}}, seq_fields - {1'b0, seq_field_reg}} : seq_group);
      end else begin
        seq_field_reg <= seq_field_reg + N[2:0];
        seq_flat_reg  <= seq_flat_reg + N[VL_W-1:0];
      end
    end
  end

  // group contents: presence, mask bits and address operands
  wire [DATA_W-1:0] mask_window = mask_head >> seq_pos_reg[LOG_DW-1:0];
  wire [FLAT_W-1:0] index_bytes = {3'b000, seq_pos_reg} << seq_ieew_reg;
  wire [ WIN_W-1:0] index_wide;
  wire [ WIN_W-1:0] index_window = index_wide >> {index_bytes[ROWB_LOG-1:0], 3'b000};

  generate
    if (WIN_W > DATA_W) begin : g_index_pad
      assign index_wide = {{WIN_W - DATA_W{1'b0}}, index_head};
    end else begin : g_index_fit
      assign index_wide = index_head;
    end
  endgenerate

  reg [N-1:0] grp_present;
  reg [N-1:0] grp_mask;
  reg [N*64-1:0] grp_p;
  reg [N*64-1:0] grp_q;
  integer i;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin : group_build
      reg [VL_W:0] elem_pos;
      reg [3:0] field;
      reg [63:0] field_ofs;
      reg [63:0] index;
      reg [63:0] multiple;
      reg [1:0] pick;
      elem_pos = {1'b0, seq_pos_reg} + i[VL_W:0];
      field = {1'b0, seq_field_reg} + i[3:0];
      field_ofs = {60'd0, field} << seq_eew_reg;
      pick = seq_segment ? 2'd0 : i[1:0];
      index = 64'd0;
      case (seq_ieew_reg)
        2'd0: index[7:0] = index_window[pick*8+:8];
        2'd1: index[15:0] = index_window[pick*16+:16];
        2'd2: index[31:0] = index_window[pick*32+:32];
        default: index = index_window[pick*64+:64];
      endcase
      case (i[1:0])
        2'd0: multiple = 64'd0;
        2'd1: multiple = seq_stride_reg;
        2'd2: multiple = seq_stride_reg << 1;
        default: multiple = seq_triple_reg;
      endcase
      if (seq_segment) begin
        grp_present[i] = field < seq_fields;
        grp_mask[i] = mask_window[0];
      end else begin
        grp_present[i] = i < seq_group && elem_pos >= {1'b0, seq_vstart_reg} && elem_pos < {1'b0, seq_evl_reg};
        grp_mask[i] = mask_window[i];
      end
      if (seq_short) grp_present[i] = 1'b0;
      if (!seq_masked_reg) grp_mask[i] = 1'b1;
      if (seq_indexed_reg) begin
        grp_p[i*64+:64] = seq_segment ? seq_base_reg + field_ofs : seq_base_reg;
        grp_q[i*64+:64] = index;
      end else begin
        grp_p[i*64+:64] = seq_acc_reg;
        grp_q[i*64+:64] = seq_segment ? field_ofs : multiple;
      end
    end
  end

  // stage a1: address operands
  reg a1_valid_reg;
  reg a1_first_reg;
  reg a1_last_reg;
  reg a1_kill_reg;
  reg a1_dead_reg;
  reg [AGE_W-1:0] a1_age_reg;
  reg [TAG_W-1:0] a1_tag_reg;
  reg [1:0] a1_eew_reg;
  reg [VL_W-1:0] a1_flat_reg;
  reg [VL_W-1:0] a1_flat_end_reg;
  reg [N-1:0] a1_active_reg;
  reg [N*64-1:0] a1_p_reg;
  reg [N*64-1:0] a1_q_reg;

  wire a2_accept;
  wire a1_flushed = flush_valid && age_younger(a1_age_reg, flush_age);
  assign a1_accept = !a1_valid_reg || a2_accept;

  always @(posedge clk) begin
    if (rst) a1_valid_reg <= 1'b0;
    else if (a1_accept) a1_valid_reg <= seq_go;
  end

  always @(posedge clk) begin
    if (a1_accept && seq_go) begin
      a1_first_reg <= seq_first_reg;
      a1_last_reg <= seq_last;
      a1_kill_reg <= seq_kill;
      a1_dead_reg <= seq_dead_reg || seq_squash;
      a1_age_reg <= seq_age_reg;
      a1_tag_reg <= seq_tag_reg;
      a1_eew_reg <= seq_eew_reg;
      a1_flat_reg <= seq_flat_reg;
      a1_flat_end_reg <= seq_flat_end_reg;
      a1_active_reg <= grp_present & grp_mask;
      a1_p_reg <= grp_p;
      a1_q_reg <= grp_q;
    end else if (a1_flushed) begin
      a1_dead_reg <= 1'b1;
    end
  end

  // stage a2: element addresses
  reg a2_valid_reg;
  reg a2_first_reg;
  reg a2_last_reg;
  reg a2_kill_reg;
  reg a2_dead_reg;
  reg [AGE_W-1:0] a2_age_reg;
  reg [TAG_W-1:0] a2_tag_reg;
  reg [1:0] a2_eew_reg;
  reg [VL_W-1:0] a2_flat_reg;
  reg [VL_W-1:0] a2_flat_end_reg;
  reg [N-1:0] a2_active_reg;
  reg [N*64-1:0] a2_addr_reg;

  reg [N*64-1:0] a1_addr;
  always @* begin
    for (i = 0; i < N; i = i + 1) a1_addr[i*64+:64] = add_split(a1_p_reg[i*64+:64], a1_q_reg[i*64+:64]);
  end

  wire q_room;
  wire a2_flushed = flush_valid && age_younger(a2_age_reg, flush_age);
  wire a2_go = a2_valid_reg && q_room;
  assign a2_accept = !a2_valid_reg || a2_go;

  always @(posedge clk) begin
    if (rst) a2_valid_reg <= 1'b0;
    else if (a2_accept) a2_valid_reg <= a1_valid_reg;
  end

  always @(posedge clk) begin
    if (a2_accept && a1_valid_reg) begin
      a2_first_reg <= a1_first_reg;
      a2_last_reg <= a1_last_reg;
      a2_kill_reg <= a1_kill_reg;
      a2_dead_reg <= a1_dead_reg || a1_flushed;
      a2_age_reg <= a1_age_reg;
      a2_tag_reg <= a1_tag_reg;
      a2_eew_reg <= a1_eew_reg;
      a2_flat_reg <= a1_flat_reg;
      a2_flat_end_reg <= a1_flat_end_reg;
      a2_active_reg <= a1_active_reg;
      a2_addr_reg <= a1_addr;
    end else if (a2_flushed) begin
      a2_dead_reg <= 1'b1;
    end
  end

  // links: an element may follow the previous active element of its op in one run
  reg carry_valid_reg;
  reg [57:0] carry_line_reg;
  reg [5:0] carry_ofs_reg;

  reg [N-1:0] a2_link;
  reg [N-1:0] a2_misalign;
  reg prev_valid;
  reg [57:0] prev_line;
  reg [5:0] prev_ofs;
  wire [6:0] a2_bytes = 7'd1 << a2_eew_reg;
  wire [2:0] a2_low_mask = (3'b001 << a2_eew_reg) - 3'b001;

  always @* begin
    prev_valid = carry_valid_reg && !a2_first_reg;
    prev_line  = carry_line_reg;
    prev_ofs   = carry_ofs_reg;
    for (i = 0; i < N; i = i + 1) begin : link_build
      reg [63:0] addr;
      reg [6:0] prev_end;
      reg order_ok;
      addr = a2_addr_reg[i*64+:64];
      prev_end = {1'b0, prev_ofs} + a2_bytes;
      if (STORE != 0) order_ok = {1'b0, addr[5:0]} >= prev_end;
      else order_ok = ({1'b0, addr[5:0]} >> BEAT_LOG) >= ({1'b0, prev_ofs} >> BEAT_LOG);
      a2_link[i] = prev_valid && addr[63:6] == prev_line && order_ok;
      a2_misalign[i] = (addr[2:0] & a2_low_mask) != 3'd0;
      if (a2_active_reg[i]) begin
        prev_valid = 1'b1;
        prev_line  = addr[63:6];
        prev_ofs   = addr[5:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      carry_valid_reg <= 1'b0;
    end else if (a2_go) begin
      carry_valid_reg <= prev_valid;
    end
  end

  always @(posedge clk) begin
    if (a2_go) begin
      carry_line_reg <= prev_line;
      carry_ofs_reg  <= prev_ofs;
    end
  end

  // group queue ahead of the run builder, two entries so the ready path stays registered
  reg [1:0] q_first_reg;
  reg [1:0] q_last_reg;
  reg [1:0] q_kill_reg;
  reg [1:0] q_dead_reg;
  reg [2*AGE_W-1:0] q_age_reg;
  reg [2*TAG_W-1:0] q_tag_reg;
  reg [3:0] q_eew_reg;
  reg [2*VL_W-1:0] q_flat_reg;
  reg [2*VL_W-1:0] q_flat_end_reg;
  reg [2*N-1:0] q_active_reg;
  reg [2*N-1:0] q_link_reg;
  reg [2*N-1:0] q_misalign_reg;
  reg [2*N*64-1:0] q_addr_reg;
  reg q_head_reg;
  reg q_tail_reg;
  reg [1:0] q_count_reg;
  wire q_pop;
  assign q_room = q_count_reg != 2'd2;

  always @(posedge clk) begin
    if (rst) begin
      q_head_reg  <= 1'b0;
      q_tail_reg  <= 1'b0;
      q_count_reg <= 2'd0;
    end else begin
      if (a2_go) q_tail_reg <= !q_tail_reg;
      if (q_pop) q_head_reg <= !q_head_reg;
      q_count_reg <= q_count_reg + {1'b0, a2_go} - {1'b0, q_pop};
    end
  end

  always @(posedge clk) begin
    if (a2_go) begin
      q_first_reg[q_tail_reg] <= a2_first_reg;
      q_last_reg[q_tail_reg] <= a2_last_reg;
      q_kill_reg[q_tail_reg] <= a2_kill_reg;
      q_age_reg[q_tail_reg*AGE_W+:AGE_W] <= a2_age_reg;
      q_tag_reg[q_tail_reg*TAG_W+:TAG_W] <= a2_tag_reg;
      q_eew_reg[q_tail_reg*2+:2] <= a2_eew_reg;
      q_flat_reg[q_tail_reg*VL_W+:VL_W] <= a2_flat_reg;
      q_flat_end_reg[q_tail_reg*VL_W+:VL_W] <= a2_flat_end_reg;
      q_active_reg[q_tail_reg*N+:N] <= a2_active_reg;
      q_link_reg[q_tail_reg*N+:N] <= a2_link;
      q_misalign_reg[q_tail_reg*N+:N] <= a2_misalign;
      q_addr_reg[q_tail_reg*N*64+:N*64] <= a2_addr_reg;
    end
  end

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      if (a2_go && q_tail_reg == k[0]) q_dead_reg[k] <= a2_dead_reg || a2_flushed;
      else if (flush_valid && age_younger(q_age_reg[k*AGE_W+:AGE_W], flush_age))
        q_dead_reg[k] <= 1'b1;
    end
  end

  wire g_valid = q_count_reg != 2'd0;
  wire g_first = q_first_reg[q_head_reg];
  wire g_last = q_last_reg[q_head_reg];
  wire g_kill = q_kill_reg[q_head_reg];
  wire g_dead = q_dead_reg[q_head_reg];
  wire [AGE_W-1:0] g_age = q_age_reg[q_head_reg*AGE_W+:AGE_W];
  wire [TAG_W-1:0] g_tag = q_tag_reg[q_head_reg*TAG_W+:TAG_W];
  wire [1:0] g_eew = q_eew_reg[q_head_reg*2+:2];
  wire [VL_W-1:0] g_flat = q_flat_reg[q_head_reg*VL_W+:VL_W];
  wire [VL_W-1:0] g_flat_end = q_flat_end_reg[q_head_reg*VL_W+:VL_W];
  wire [N-1:0] g_active = q_active_reg[q_head_reg*N+:N];
  wire [N-1:0] g_link = q_link_reg[q_head_reg*N+:N];
  wire [N-1:0] g_misalign = q_misalign_reg[q_head_reg*N+:N];
  wire [N*64-1:0] g_addr = q_addr_reg[q_head_reg*N*64+:N*64];

  // run builder
  reg cur_done_reg;
  reg cur_stop_reg;
  reg cur_dead_reg;
  reg [AGE_W-1:0] cur_age_reg;
  reg [TAG_W-1:0] cur_tag_reg;
  reg [1:0] cur_eew_reg;
  reg [VL_W-1:0] cur_flat_end_reg;
  reg [P_W-1:0] ptr_reg;

  reg run_valid_reg;
  reg run_misalign_reg;
  reg [VL_W-1:0] run_elem_reg;
  reg [57:0] run_line_reg;
  reg [5:0] run_ofs_reg;
  reg [RMAP_W-1:0] run_map_reg;
  reg [RIDX_W-1:0] run_top_reg;
  reg [5:0] run_top_ofs_reg;

  // op state moves to the head group when it is an op's first
  reg head_started_reg;
  wire g_start = g_valid && g_first && !head_started_reg;
  wire [AGE_W-1:0] op_age_now = g_start ? g_age : cur_age_reg;
  wire [1:0] op_eew_now = g_start ? g_eew : cur_eew_reg;
  wire op_live = !cur_done_reg || g_start;
  wire b_stop_hit = (stop_valid && stop_age == op_age_now) || (stop2_valid && stop2_age == op_age_now);
  wire b_flushed = flush_valid && age_younger(op_age_now, flush_age);
  wire g_mine = g_valid && (g_start || (!cur_done_reg && (!g_first || head_started_reg)));
  wire b_squash = (cur_dead_reg && !cur_done_reg) || b_flushed || (g_mine && g_dead);
  wire b_stop = op_live && ((cur_stop_reg && !cur_done_reg) || b_squash || (STORE == 0 && b_stop_hit) || (g_mine && g_kill));

  wire c_free;

  // break search from the pointer
  reg [N-1:0] cand;
  reg [P_W-1:0] first_active;
  reg any_active;
  reg [63:0] first_addr;
  reg first_addr_misalign;
  reg [VL_W:0] base_elem;
  reg [N-1:0] brk;
  reg [P_W-1:0] cut1;
  reg cut1_found;
  reg [63:0] cut1_addr;
  reg cut1_misalign;
  reg [N-1:0] brk2;
  reg [P_W-1:0] cut2;
  reg cut2_found;
  reg [N*RIDX_W-1:0] entry_index;
  reg [N-1:0] entry_fits;

  always @* begin
    for (i = 0; i < N; i = i + 1) cand[i] = g_active[i] && i >= ptr_reg;
    first_active = N[P_W-1:0];
    any_active = 1'b0;
    first_addr = g_addr[63:0];
    first_addr_misalign = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (cand[i]) begin
        first_active = i[P_W-1:0];
        any_active = 1'b1;
        first_addr = g_addr[i*64+:64];
        first_addr_misalign = g_misalign[i];
      end
    end
    base_elem = run_valid_reg ? {1'b0, run_elem_reg} : {1'b0, g_flat} + {{VL_W + 1 - P_W{1'b0}}, first_active};
    for (i = 0; i < N; i = i + 1) begin : fit_build
      reg [VL_W:0] distance;
      distance = {1'b0, g_flat} + i[VL_W:0] - base_elem;
      entry_index[i*RIDX_W+:RIDX_W] = distance[RIDX_W-1:0];
      entry_fits[i] = distance[VL_W:RIDX_W] == {VL_W + 1 - RIDX_W{1'b0}};
      brk[i] = cand[i] && (run_valid_reg || i[P_W-1:0] != first_active)
          && !(g_link[i] && !g_misalign[i] && entry_fits[i]);
    end
    cut1 = N[P_W-1:0];
    cut1_found = 1'b0;
    cut1_addr = g_addr[63:0];
    cut1_misalign = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (brk[i]) begin
        cut1 = i[P_W-1:0];
        cut1_found = 1'b1;
        cut1_addr = g_addr[i*64+:64];
        cut1_misalign = g_misalign[i];
      end
    end
    for (i = 0; i < N; i = i + 1) brk2[i] = cand[i] && i > cut1 && !(g_link[i] && !g_misalign[i]);
    cut2 = N[P_W-1:0];
    cut2_found = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (brk2[i]) begin
        cut2 = i[P_W-1:0];
        cut2_found = 1'b1;
      end
    end
  end

  // the run closed at the first break, and the run opened from it
  reg [RMAP_W-1:0] close_map;
  reg [RIDX_W-1:0] close_top;
  reg [5:0] close_top_ofs;
  reg [VL_W-1:0] close_elem;
  reg [57:0] close_line;
  reg [5:0] close_ofs;
  reg [RMAP_W-1:0] open_map;
  reg [RIDX_W-1:0] open_top;
  reg [5:0] open_top_ofs;
  reg [VL_W-1:0] open_elem;

  always @* begin
    close_map = run_valid_reg ? run_map_reg : {RMAP_W{1'b0}};
    close_top = run_valid_reg ? run_top_reg : {RIDX_W{1'b0}};
    close_top_ofs = run_top_ofs_reg;
    close_elem = base_elem[VL_W-1:0];
    close_line = run_valid_reg ? run_line_reg : first_addr[63:6];
    close_ofs = run_valid_reg ? run_ofs_reg : first_addr[5:0];
    for (i = 0; i < N; i = i + 1) begin
      if (cand[i] && i < cut1) begin
        close_map[entry_index[i*RIDX_W+:RIDX_W]*ENTRY_W+:ENTRY_W] = {1'b1, g_addr[i*64+:6]};
        close_top = entry_index[i*RIDX_W+:RIDX_W];
        close_top_ofs = g_addr[i*64+:6];
      end
    end
    open_elem = g_flat + {{VL_W - P_W{1'b0}}, cut1};
    open_map = {RMAP_W{1'b0}};
    open_top = {RIDX_W{1'b0}};
    open_top_ofs = cut1_addr[5:0];
    for (i = 0; i < N; i = i + 1) begin : open_build
      reg [RIDX_W-1:0] slot;
      slot = i[RIDX_W-1:0] - cut1[RIDX_W-1:0];
      if (cand[i] && i >= cut1 && i < cut2) begin
        open_map[slot[RIDX_W-1:0]*ENTRY_W+:ENTRY_W] = {1'b1, g_addr[i*64+:6]};
        open_top = slot[RIDX_W-1:0];
        open_top_ofs = g_addr[i*64+:6];
      end
    end
  end

  // actions of the run builder
  wire open_misalign = cut1_found && cut1_misalign;
  wire start_misalign = !run_valid_reg && any_active && first_addr_misalign;
  wire close_any = run_valid_reg || any_active;
  wire normal = g_mine && !b_stop && !run_misalign_reg;

  // emit: a closed run, the op's final run or end marker, a pending misalign, or the end of a stopped op
  wire emit_stop = b_stop && STORE == 0;
  wire emit_misalign = op_live && !b_stop && (run_misalign_reg || (normal && start_misalign));
  wire emit_cut = normal && !start_misalign && cut1_found && close_any;
  wire emit_final = normal && !start_misalign && !cut1_found && g_last;
  wire emit = emit_stop || emit_misalign || emit_cut || emit_final;
  wire b_go = !emit || c_free;

  // the group leaves when the search reaches its end with nothing left to emit, or the op is over
  wire g_drop = g_valid && !g_mine;
  wire g_retire_normal = normal && !start_misalign && (cut1_found ? (!cut2_found && !g_last) : 1'b1);
  wire g_retire_misalign = g_mine && (start_misalign || open_misalign) && !b_stop;
  assign q_pop = b_go && (g_drop || (g_mine && b_stop) || g_retire_normal || g_retire_misalign);

  always @(posedge clk) begin
    if (rst) begin
      cur_done_reg <= 1'b1;
      cur_stop_reg <= 1'b0;
      cur_dead_reg <= 1'b0;
      run_valid_reg <= 1'b0;
      run_misalign_reg <= 1'b0;
      ptr_reg <= {P_W{1'b0}};
      head_started_reg <= 1'b0;
    end else begin
      if (b_go && g_start) head_started_reg <= 1'b1;
      if (q_pop) head_started_reg <= 1'b0;
      if (b_go && g_start) begin
        cur_done_reg <= 1'b0;
        cur_stop_reg <= 1'b0;
        cur_dead_reg <= 1'b0;
      end
      if (op_live && b_flushed) cur_dead_reg <= 1'b1;
      if (op_live && STORE == 0 && b_stop_hit) cur_stop_reg <= 1'b1;
      if (b_go) begin
        if (b_stop || emit_misalign || (normal && !cut1_found && g_last)) begin
          cur_done_reg <= 1'b1;
          run_valid_reg <= 1'b0;
          run_misalign_reg <= 1'b0;
        end else if (normal && !start_misalign) begin
          run_valid_reg <= cut1_found ? !open_misalign : close_any;
          run_misalign_reg <= open_misalign;
        end
        if (q_pop) ptr_reg <= {P_W{1'b0}};
        else if (normal && cut1_found) ptr_reg <= cut2;
      end
    end
  end

  always @(posedge clk) begin
    if (b_go && g_start) begin
      cur_age_reg <= g_age;
      cur_tag_reg <= g_tag;
      cur_eew_reg <= g_eew;
      cur_flat_end_reg <= g_flat_end;
    end
    if (b_go && normal) begin
      if (cut1_found) begin
        run_elem_reg <= open_elem;
        run_line_reg <= cut1_addr[63:6];
        run_ofs_reg <= cut1_addr[5:0];
        run_map_reg <= open_map;
        run_top_reg <= open_top;
        run_top_ofs_reg <= open_top_ofs;
      end else if (!g_last) begin
        run_elem_reg <= close_elem;
        run_line_reg <= close_line;
        run_ofs_reg <= close_ofs;
        run_map_reg <= close_map;
        run_top_reg <= close_top;
        run_top_ofs_reg <= close_top_ofs;
      end
    end
  end

  // request register
  reg c_valid_reg;
  reg c_dead_reg;
  reg [AGE_W-1:0] c_age_reg;
  reg [TAG_W-1:0] c_tag_reg;
  reg [`DVL_REQ_W-1:0] c_kind_reg;
  reg c_last_reg;
  reg [63:0] c_vaddr_reg;
  reg [63:0] c_vend_reg;
  reg [VL_W-1:0] c_elem_reg;
  reg [5:0] c_ofs_reg;
  reg [RMAP_W-1:0] c_map_reg;
  reg [COUNT_W-1:0] c_count_reg;
  reg [1:0] c_eew_reg;

  wire c_flushed = flush_valid && age_younger(c_age_reg, flush_age);
  wire c_leave = c_valid_reg && req_ready;
  assign c_free = !c_valid_reg || c_leave;
  wire emit_go = emit && c_free;
  wire emit_live = !(STORE != 0 && b_squash);
  wire [2:0] eew_bytes_less = (3'b001 << op_eew_now) - 3'b001;

  always @(posedge clk) begin
    if (rst) c_valid_reg <= 1'b0;
    else if (emit_go) c_valid_reg <= emit_live;
    else if (c_leave || (STORE != 0 && c_flushed)) c_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (emit_go) begin
      c_dead_reg <= b_squash;
      c_age_reg  <= op_age_now;
      c_tag_reg  <= g_start ? g_tag : cur_tag_reg;
      c_eew_reg  <= op_eew_now;
      if (emit_stop || (emit_final && !close_any)) begin
        c_kind_reg  <= `DVL_REQ_END;
        c_last_reg  <= 1'b1;
        c_vaddr_reg <= 64'd0;
        c_vend_reg  <= 64'd0;
        c_elem_reg  <= g_start ? g_flat_end : cur_flat_end_reg;
        c_ofs_reg   <= 6'd0;
        c_map_reg   <= {RMAP_W{1'b0}};
        c_count_reg <= {COUNT_W{1'b0}};
      end else if (emit_misalign) begin
        c_kind_reg  <= `DVL_REQ_MISALIGN;
        c_last_reg  <= 1'b1;
        c_vaddr_reg <= run_misalign_reg ? {run_line_reg, run_ofs_reg} : {close_line, close_ofs};
        c_vend_reg  <= run_misalign_reg ? {run_line_reg, run_ofs_reg} : {close_line, close_ofs};
        c_elem_reg  <= run_misalign_reg ? run_elem_reg : close_elem;
        c_ofs_reg   <= run_misalign_reg ? run_ofs_reg : close_ofs;
        c_map_reg   <= {RMAP_W{1'b0}};
        c_count_reg <= {{COUNT_W - 1{1'b0}}, 1'b1};
      end else begin
        c_kind_reg  <= `DVL_REQ_LINE;
        c_last_reg  <= emit_final;
        c_vaddr_reg <= {close_line, close_ofs};
        c_vend_reg  <= {close_line, close_top_ofs | {3'b000, eew_bytes_less}};
        c_elem_reg  <= close_elem;
        c_ofs_reg   <= close_ofs;
        c_map_reg   <= close_map;
        c_count_reg <= {{COUNT_W - RIDX_W - 1{1'b0}}, {1'b0, close_top} + 1'b1};
      end
    end else if (c_flushed) begin
      c_dead_reg <= 1'b1;
    end
  end

  assign req_valid = c_valid_reg;
  assign req_age = c_age_reg;
  assign req_tag = c_tag_reg;
  assign req_kind = c_kind_reg;
  assign req_last = c_last_reg;
  assign req_dead = c_dead_reg || c_flushed;
  assign req_vaddr = c_vaddr_reg;
  assign req_vend = c_vend_reg;
  assign req_elem = c_elem_reg;
  assign req_ofs = c_ofs_reg;
  assign req_map = {{MAP_W - RMAP_W{1'b0}}, c_map_reg};
  assign req_count = c_count_reg;
  assign req_eew = c_eew_reg;

  assign busy = s0_valid_reg || seq_valid_reg || a1_valid_reg || a2_valid_reg || g_valid || run_valid_reg
      || run_misalign_reg || c_valid_reg || rdq_valid_reg || rows_held != {HELD_W{1'b0}};

  wire unused_bits = &{1'b0, in_row_log, in_flat_end[FLAT_W-1:VL_W], in_mask_first[FLAT_W-1:GROW_W], in_mask_last[FLAT_W-1:GROW_W],
                       in_index_first[FLAT_W-1:GROW_W], in_index_last[FLAT_W-1:GROW_W], s0_flat_first[FLAT_W-1:VL_W], seq_index_bytes, index_bytes, mask_window, seq_mask_next, base_elem[VL_W]};

endmodule
