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
    parameter INDEX_ROWS = 4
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
    rd_age,
    rsp_valid,
    rsp_data,

    req_valid,
    req_ready,
    req_age,
    req_tag,
    req_kind,
    req_last,
    req_dead,
    req_vaddr,
    req_vend_ofs,
    req_elem,
    req_seg,
    req_field,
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
  output [AGE_W-1:0] rd_age;
  input rsp_valid;
  input [DATA_W-1:0] rsp_data;

  // requests
  output req_valid;
  input req_ready;
  output [AGE_W-1:0] req_age;
  output [TAG_W-1:0] req_tag;
  output [`DVL_REQ_W-1:0] req_kind;
  output req_last;
  output req_dead;
  output [63:0] req_vaddr;
  output [5:0] req_vend_ofs;
  output [VL_W-1:0] req_elem;
  output [VL_W-1:0] req_seg;
  output [2:0] req_field;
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
  reg [VL_W-1:0] s0_flat_first_reg;
  reg [63:0] s0_stride_reg;
  reg [63:0] s0_acc_reg;
  reg [63:0] s0_addend_reg;
  reg [VL_W-1:0] s0_rem_reg;
  reg [63:0] s0_triple_reg;

  wire in_indexed = op_mode == `DVL_MODE_IDXU || op_mode == `DVL_MODE_IDXO;
  wire in_strided = op_mode == `DVL_MODE_STRIDE;
  wire [3:0] in_fields = {1'b0, op_nf} + 4'd1;
  wire [63:0] in_stride = in_strided ? op_stride : {60'd0, in_fields} << op_eew;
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
  // one shift-add serves the flat end at intake and the flat first element in the cycle after, because
  // stage 0 takes no op in that cycle
  wire [FLAT_W-1:0] flat_product = times_fields(s0_fresh_reg ? s0_first_reg : op_evl, s0_fresh_reg ? s0_nf_reg : op_nf);
  wire [VL_W-1:0] in_last = op_evl - 1'b1;

  // row ranges of the op's mask and index elements
  wire [FLAT_W-1:0] in_mask_first = {3'b000, in_first} >> LOG_DW;
  wire [FLAT_W-1:0] in_mask_last = {3'b000, in_last} >> LOG_DW;
  wire [FLAT_W-1:0] in_index_first = ({3'b000, in_first} << op_ieew) >> ROWB_LOG;
  wire [FLAT_W-1:0] in_index_last = ({3'b000, in_last} << op_ieew) >> ROWB_LOG;

  wire seq_take;
  wire s0_prep_done = !s0_fresh_reg && s0_rem_reg == {VL_W{1'b0}};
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
      s0_flat_end_reg <= flat_product[VL_W-1:0];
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
    if (s0_fresh_reg) s0_flat_first_reg <= flat_product[VL_W-1:0];
  end

  // mask and index row streams
  wire rows_next_load = op_take;
  wire mask_need = op_take && !op_vm && !in_end_only;
  wire index_need = op_take && in_indexed && !in_end_only;
  wire seq_done;
  wire seq_stopped;

  wire mask_rd_valid;
  wire mask_rd_ready;
  wire [PREG_W-1:0] mask_rd_preg;
  wire [ROW_W-1:0] mask_rd_row;
  wire mask_rd_next;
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
      .op_stop(seq_stopped),
      .rd_valid(mask_rd_valid),
      .rd_ready(mask_rd_ready),
      .rd_preg(mask_rd_preg),
      .rd_row(mask_rd_row),
      .rd_next(mask_rd_next),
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
  wire index_rd_next;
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
      .op_stop(seq_stopped),
      .rd_valid(index_rd_valid),
      .rd_ready(index_rd_ready),
      .rd_preg(index_rd_preg),
      .rd_row(index_rd_row),
      .rd_next(index_rd_next),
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
  reg [AGE_W-1:0] rdq_age_reg;
  reg [ORDER_DEPTH-1:0] order_reg;
  reg [ORDER_W-1:0] order_head_reg;
  reg [ORDER_W-1:0] order_tail_reg;
  wire rd_take = rd_valid && rd_ready;
  wire rdq_load = !rdq_valid_reg || rd_take;
  wire pick_index = index_rd_valid;
  wire pick_next = pick_index ? index_rd_next : mask_rd_next;

  assign index_rd_ready = rdq_load;
  assign mask_rd_ready = rdq_load && !pick_index;
  assign rd_valid = rdq_valid_reg;
  assign rd_preg = rdq_preg_reg;
  assign rd_row = rdq_row_reg;
  // only a store's held row read is reported by age
  assign rd_age = STORE != 0 ? rdq_age_reg : {AGE_W{1'b0}};
  assign index_rsp_valid = rsp_valid && order_reg[order_head_reg];
  assign mask_rsp_valid = rsp_valid && !order_reg[order_head_reg];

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
  reg [63:0] seq_acc_reg;
  reg [63:0] seq_stride_reg;
  reg [63:0] seq_step_reg;
  reg [63:0] seq_triple_reg;

  wire a1_accept;
  wire stop2_on = STORE == 0 && stop2_valid;
  wire seq_stop_hit = (stop_valid && stop_age == seq_age_reg) || (stop2_on && stop2_age == seq_age_reg);
  wire seq_squash = flush_valid && age_younger(seq_age_reg, flush_age);
  wire seq_kill = seq_stop_reg || seq_stop_hit || (STORE == 0 && seq_squash);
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
  assign seq_stopped = seq_valid_reg && seq_kill;
  assign seq_take = s0_valid_reg && s0_prep_done && (!seq_valid_reg || seq_done);

  // an op is taken while stage 0 is empty or its prepared op surely moves on to an empty sequencer, from
  // registers alone, so the request ready stays off the op queue's start path
  assign op_ready = !rst && (!s0_valid_reg || (s0_prep_done && !seq_valid_reg));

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
      seq_flat_reg <= s0_flat_first_reg;
      seq_vstart_reg <= s0_vstart_reg;
      seq_evl_reg <= s0_evl_reg;
      seq_flat_end_reg <= s0_flat_end_reg;
      seq_acc_reg <= s0_acc_reg;
      seq_stride_reg <= s0_stride_reg;
      seq_step_reg <= (s0_nf_reg != 3'd0) ? s0_stride_reg : s0_stride_reg << s0_group_log_reg;
      seq_triple_reg <= s0_triple_reg;
    end else if (seq_go) begin
      seq_first_reg <= 1'b0;
      if (seq_seg_end) begin
        seq_pos_reg <= seq_pos_next[VL_W-1:0];
        seq_field_reg <= 3'd0;
        seq_flat_reg  <= seq_flat_reg + (seq_segment ? {{VL_W - 4{1'b0}}, seq_fields - {1'b0, seq_field_reg}} : seq_group);
        // an indexed op keeps rs1 in the accumulator as the base of its elements
        if (!seq_indexed_reg) seq_acc_reg <= add_split(seq_acc_reg, seq_step_reg);
      end else begin
        seq_field_reg <= seq_field_reg + N[2:0];
        seq_flat_reg  <= seq_flat_reg + N[VL_W-1:0];
      end
    end
  end

  // a held read names its op, the one in the sequencer or the next
  always @(posedge clk) begin
    if (rdq_load) rdq_age_reg <= pick_next ? s0_age_reg : seq_age_reg;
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
        grp_p[i*64+:64] = seq_segment ? seq_acc_reg + field_ofs : seq_acc_reg;
        grp_q[i*64+:64] = index;
      end else begin
        grp_p[i*64+:64] = seq_acc_reg;
        grp_q[i*64+:64] = seq_segment ? field_ofs : multiple;
      end
    end
  end

  // address stages, run links and run builder
  wire addr_busy;

  dvl_agen_elem_addr #(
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
      .SIG_W(SIG_W),
      .STORE(STORE),
      .TAG_W(TAG_W)
  ) u_addr (
      .clk(clk),
      .rst(rst),
      .flush_valid(flush_valid),
      .flush_age(flush_age),
      .stop_valid(stop_valid),
      .stop_age(stop_age),
      .stop2_valid(stop2_valid),
      .stop2_age(stop2_age),
      .grp_valid(seq_go),
      .grp_ready(a1_accept),
      .grp_first(seq_first_reg),
      .grp_last(seq_last),
      .grp_kill(seq_kill),
      .grp_dead(seq_dead_reg || seq_squash),
      .grp_age(seq_age_reg),
      .grp_tag(seq_tag_reg),
      .grp_eew(seq_eew_reg),
      .grp_flat(seq_flat_reg),
      .grp_flat_end(seq_flat_end_reg),
      .grp_segment(seq_segment),
      .grp_seg(seq_pos_reg),
      .grp_field(seq_field_reg),
      .grp_evl(seq_evl_reg),
      .grp_active(grp_present & grp_mask),
      .grp_p(grp_p),
      .grp_q(grp_q),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_age(req_age),
      .req_tag(req_tag),
      .req_kind(req_kind),
      .req_last(req_last),
      .req_dead(req_dead),
      .req_vaddr(req_vaddr),
      .req_vend_ofs(req_vend_ofs),
      .req_elem(req_elem),
      .req_seg(req_seg),
      .req_field(req_field),
      .req_ofs(req_ofs),
      .req_map(req_map),
      .req_count(req_count),
      .req_eew(req_eew),
      .busy(addr_busy)
  );

  assign busy = s0_valid_reg || seq_valid_reg || addr_busy || rdq_valid_reg || mask_held != {MHELD_W{1'b0}}
      || index_held != {IHELD_W{1'b0}};

  wire unused_bits = &{1'b0, in_row_log, flat_product[FLAT_W-1:VL_W], in_mask_first[FLAT_W-1:GROW_W], in_mask_last[FLAT_W-1:GROW_W],
                       in_index_first[FLAT_W-1:GROW_W], in_index_last[FLAT_W-1:GROW_W], seq_index_bytes, index_bytes, mask_window, seq_mask_next};

endmodule
