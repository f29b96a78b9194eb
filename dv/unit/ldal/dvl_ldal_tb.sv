`include "dvl_defs.vh"

module dvl_ldal_tb #(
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
);

  `include "dvl_params.vh"

  localparam int BB = BEAT_BYTES;
  localparam int NGROUPS = (1 << PREG_W) / 8;
  localparam int STALL_LIMIT = 20000;

  // dut ports
  logic                     clk = 1'b0;
  logic                     rst;
  logic                     s_flush_valid;
  logic [        AGE_W-1:0] s_flush_age;
  logic                     ld_start;
  logic                     wbq_ready;
  logic [        AGE_W-1:0] ld_op_age;
  logic [  `DVL_MODE_W-1:0] ld_op_mode;
  logic [              2:0] ld_op_nf;
  logic [              1:0] ld_op_eew;
  logic [              1:0] ld_op_emul;
  logic                     ld_op_vm;
  logic                     ld_op_vta;
  logic                     ld_op_vma;
  logic [         VL_W-1:0] ld_op_evl;
  logic [         VL_W-1:0] ld_op_vstart;
  logic [       PREG_W-1:0] ld_op_vd;
  logic                     wb_valid;
  logic                     wb_ready;
  logic [  `DVL_FILL_W-1:0] wb_fill;
  logic                     wb_err;
  logic [ `DVL_CAUSE_W-1:0] wb_cause;
  logic [       BEAT_W-1:0] wb_beat;
  logic [              5:0] wb_err_ofs;
  logic                     wb_err_single;
  logic                     wb_beat_last;
  logic [   AXI_DATA_W-1:0] wb_data;
  logic                     wb_pl_last;
  logic [   `DVL_REQ_W-1:0] wb_pl_kind;
  logic [         VL_W-1:0] wb_pl_elem;
  logic [              5:0] wb_pl_ofs;
  logic [        MAP_W-1:0] wb_pl_map;
  logic [      COUNT_W-1:0] wb_pl_count;
  logic [             63:6] wb_pl_vline;
  logic [         VL_W-1:0] wb_pl_seg;
  logic [              2:0] wb_pl_field;
  logic                     cancel_valid;
  logic [        AGE_W-1:0] cancel_age;
  logic                     ld_cpl_valid;
  logic                     ld_cpl_ready;
  logic [        AGE_W-1:0] ld_cpl_age;
  logic [              1:0] ld_cpl_status;
  logic [ `DVL_CAUSE_W-1:0] ld_cpl_cause;
  logic [         VL_W-1:0] ld_cpl_vstart;
  logic [             63:0] ld_cpl_tval;
  logic [         VL_W-1:0] ld_cpl_vl;
  logic [       NLANES-1:0] m_lwr_valid;
  logic                     m_lwr_ready;
  logic [NLANES*PREG_W-1:0] m_lwr_preg;
  logic [ NLANES*ROW_W-1:0] m_lwr_row;
  logic [    64*NLANES-1:0] m_lwr_data;
  logic [     8*NLANES-1:0] m_lwr_be;
  logic                     idle;

  dvl_ldal #(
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
      .ld_start(ld_start),
      .wbq_ready(wbq_ready),
      .ld_op_age(ld_op_age),
      .ld_op_mode(ld_op_mode),
      .ld_op_nf(ld_op_nf),
      .ld_op_eew(ld_op_eew),
      .ld_op_emul(ld_op_emul),
      .ld_op_vm(ld_op_vm),
      .ld_op_vta(ld_op_vta),
      .ld_op_vma(ld_op_vma),
      .ld_op_evl(ld_op_evl),
      .ld_op_vstart(ld_op_vstart),
      .ld_op_vd(ld_op_vd),
      .wb_valid(wb_valid),
      .wb_ready(wb_ready),
      .wb_fill(wb_fill),
      .wb_err(wb_err),
      .wb_cause(wb_cause),
      .wb_beat(wb_beat),
      .wb_err_ofs(wb_err_ofs),
      .wb_err_single(wb_err_single),
      .wb_beat_last(wb_beat_last),
      .wb_data(wb_data),
      .wb_pl_last(wb_pl_last),
      .wb_pl_kind(wb_pl_kind),
      .wb_pl_elem(wb_pl_elem),
      .wb_pl_ofs(wb_pl_ofs),
      .wb_pl_map(wb_pl_map),
      .wb_pl_count(wb_pl_count),
      .wb_pl_vline(wb_pl_vline),
      .wb_pl_seg(wb_pl_seg),
      .wb_pl_field(wb_pl_field),
      .cancel_valid(cancel_valid),
      .cancel_age(cancel_age),
      .ld_cpl_valid(ld_cpl_valid),
      .ld_cpl_ready(ld_cpl_ready),
      .ld_cpl_age(ld_cpl_age),
      .ld_cpl_status(ld_cpl_status),
      .ld_cpl_cause(ld_cpl_cause),
      .ld_cpl_vstart(ld_cpl_vstart),
      .ld_cpl_tval(ld_cpl_tval),
      .ld_cpl_vl(ld_cpl_vl),
      .m_lwr_valid(m_lwr_valid),
      .m_lwr_ready(m_lwr_ready),
      .m_lwr_preg(m_lwr_preg),
      .m_lwr_row(m_lwr_row),
      .m_lwr_data(m_lwr_data),
      .m_lwr_be(m_lwr_be),
      .idle(idle)
  );

  always #5 clk = ~clk;

  // model records

  typedef struct {
    logic last;
    bit bytemap;
    logic [`DVL_REQ_W-1:0] kind;
    logic [`DVL_FILL_W-1:0] fill;
    logic [`DVL_CAUSE_W-1:0] cause;
    int elem;
    int count;
    logic [5:0] ofs;
    logic [MAP_W-1:0] map;
    longint vline;
    int err_beat;
    logic [5:0] err_ofs;
    bit err_single;
  } slot_t;

  typedef struct {
    logic [AGE_W-1:0] age;
    logic [`DVL_MODE_W-1:0] mode;
    int nf;
    int eew;
    int emul_log;
    bit vm;
    bit vta;
    bit vma;
    int evl;
    int vstart;
    int vd;
    int regs;
    int fault_k;
    logic [`DVL_CAUSE_W-1:0] cause;
    logic [63:0] tval;
    byte unsigned expect_bytes[];
  } op_t;

  // lane register file and memory image
  byte unsigned rf[(1<<PREG_W)][VLENB];
  byte unsigned mem_line[longint][64];

  op_t ops[$];
  slot_t slots[$][$];
  int errors = 0;
  int ops_started = 0;
  int ops_done = 0;
  int faults_seen = 0;
  int misaligned_seen = 0;
  int error_items = 0;
  int single_errors = 0;
  longint cycle = 0;
  int ready_pct = 80;
  int valid_pct = 80;
  int cpl_pct = 80;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors > 10) begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  endfunction

  function automatic byte unsigned mem_byte(longint line, int ofs);
    if (!mem_line.exists(line)) begin
      for (int b = 0; b < 64; b++) mem_line[line][b] = 8'($urandom);
    end
    return mem_line[line][ofs];
  endfunction

  // op generation, and the expected destination group from the rules of the specification

  function automatic bit slot_beat_used(slot_t s, int beat);
    if (s.bytemap) return s.map[beat*BB+:BB] != '0;
    for (int e = 0; e < RUN_MAX; e++) begin
      if (s.map[7*e+6] && int'(s.map[7*e+:6]) / BB == beat) return 1;
    end
    return 0;
  endfunction

  function automatic void make_op(input int index, input logic [`DVL_MODE_W-1:0] mode, input int nf, input int eew,
                                  input int emul_log, input bit vm, input int mask_pct, input bit vma, input bit vta,
                                  input int evl, input int vstart, input longint stride, input int index_span,
                                  input int run_cut_pct, input int fault_pct);
    op_t op;
    slot_t run;
    slot_t list[$];
    bit run_open;
    int eb = 1 << eew;
    int fields = nf + 1;
    int flats = evl * fields;
    bit bytemap = mode == `DVL_MODE_UNIT && (vm || nf == 0);
    int last_beat;
    bit active[];
    longint addr[];
    longint base;
    longint seg_base;
    int kind;
    int pick;
    int field_bytes;
    int group_bytes;
    int k_flat;
    int k_seg;
    int pick_entry;
    int group_slot = index % NGROUPS;

    op.age = AGE_W'(index);
    op.mode = mode;
    op.nf = nf;
    op.eew = eew;
    op.emul_log = emul_log;
    op.vm = vm;
    op.vta = vta;
    op.vma = vma;
    op.evl = evl;
    op.vstart = vstart;
    field_bytes = (emul_log > 0 ? 1 << emul_log : 1) * VLENB;
    op.regs = fields * (emul_log > 0 ? 1 << emul_log : 1);
    op.vd = group_slot * 8;
    op.fault_k = -1;
    op.cause = 0;
    op.tval = 0;
    k_flat = -1;

    // old contents of the group
    group_bytes = op.regs * VLENB;
    for (int r = 0; r < op.regs; r++) begin
      for (int b = 0; b < VLENB; b++) rf[op.vd+r][b] = 8'($urandom);
    end

    // element addresses by flat index, one mask bit a segment
    active = new[flats];
    addr   = new[flats];
    base   = {$urandom, $urandom} & ~longint'(eb - 1);
    for (int sg = 0; sg < evl; sg++) begin
      bit on = sg >= vstart && (vm || $urandom_range(99) >= mask_pct);
      if (mode == `DVL_MODE_STRIDE) seg_base = base + sg * stride;
      else if (mode == `DVL_MODE_UNIT) seg_base = base + sg * fields * eb;
      else seg_base = base + eb * $urandom_range(index_span);
      for (int f = 0; f < fields; f++) begin
        active[sg*fields+f] = on;
        addr[sg*fields+f]   = seg_base + f * eb;
      end
    end

    // slots: a byte map a line, or runs of consecutive flat elements in one line in non-decreasing beat order
    run_open  = 0;
    last_beat = 0;
    for (int i = vstart * fields; i < flats; i++) begin
      longint line = addr[i] >>> 6;
      int ofs = int'(addr[i] & 63);
      int beat = ofs / BB;
      if (!active[i]) continue;
      if (run_open && (line != run.vline || (!bytemap && (beat < last_beat || i - run.elem >= RUN_MAX || $urandom_range(
              99
          ) < run_cut_pct)))) begin
        list.push_back(run);
        run_open = 0;
      end
      if (!run_open) begin
        run = '{
            last: 0,
            bytemap: bytemap,
            kind: `DVL_REQ_LINE,
            fill: `DVL_FILL_LIVE,
            cause: 0,
            elem: i,
            count: 0,
            ofs: 6'(ofs),
            map: '0,
            vline: line,
            err_beat: -1,
            err_ofs: 0,
            err_single: 0
        };
        run_open = 1;
      end
      if (bytemap) begin
        for (int b = 0; b < eb; b++) run.map[ofs+b] = 1'b1;
      end else begin
        run.map[7*(i-run.elem)+:7] = {1'b1, 6'(ofs)};
      end
      run.count = i - run.elem + 1;
      last_beat = beat;
    end
    if (run_open) list.push_back(run);

    // one fault at most: a FAULT slot, an error beat or a misaligned element
    kind = $urandom_range(99) < fault_pct ? $urandom_range(1, 3) : 0;
    if (kind == 3 && eb == 1) kind = 1;
    if (list.size() == 0) kind = 0;
    pick = list.size() > 0 ? $urandom_range(list.size() - 1) : 0;
    if (kind == 1) begin
      int first_entry = 0;
      list[pick].fill  = `DVL_FILL_FAULT;
      list[pick].cause = $urandom_range(1) ? `DVL_CAUSE_LD_PAGE : `DVL_CAUSE_LD_ACCESS;
      if (bytemap) begin
        k_flat  = list[pick].elem;
        op.tval = {list[pick].vline[57:0], list[pick].ofs};
      end else begin
        while (!list[pick].map[7*first_entry+6]) first_entry++;
        k_flat  = list[pick].elem + first_entry;
        op.tval = {list[pick].vline[57:0], list[pick].map[7*first_entry+:6]};
      end
      op.cause = list[pick].cause;
    end else if (kind == 2) begin
      // a line read fails from its beat start. A single-element read, which only a slot without a
      // repeated offset can make, fails at one element after the earlier ones of the slot were read.
      int beats[$];
      int starts[$];
      int fail_ofs;
      bit repeated = 0;
      for (int b = 0; b < BEATS; b++) if (slot_beat_used(list[pick], b)) beats.push_back(b);
      list[pick].err_beat = beats[$urandom_range(beats.size()-1)];
      if (bytemap) begin
        for (int o = list[pick].err_beat * BB; o < (list[pick].err_beat + 1) * BB; o += eb) begin
          if (list[pick].map[o]) starts.push_back(o);
        end
      end else begin
        for (int e = 0; e < RUN_MAX; e++) begin
          if (list[pick].map[7*e+6] && int'(list[pick].map[7*e+:6]) / BB == list[pick].err_beat) starts.push_back(e);
          for (int d = 0; d < e; d++) begin
            if (list[pick].map[7*e+6] && list[pick].map[7*d+6] && list[pick].map[7*d+:6] == list[pick].map[7*e+:6])
              repeated = 1;
          end
        end
      end
      list[pick].err_single = !repeated && $urandom_range(1);
      pick_entry = list[pick].err_single ? starts[$urandom_range(starts.size()-1)] : starts[0];
      fail_ofs = bytemap ? pick_entry : int'(list[pick].map[7*pick_entry+:6]);
      list[pick].err_ofs = list[pick].err_single ? 6'(fail_ofs) : 6'(list[pick].err_beat * BB);
      k_flat = list[pick].elem + (bytemap ? (fail_ofs - int'(list[pick].ofs)) / eb : pick_entry);
      op.tval = {list[pick].vline[57:0], 6'(fail_ofs)};
      if (list[pick].err_single) single_errors++;
      op.cause = `DVL_CAUSE_LD_ACCESS;
    end else if (kind == 3) begin
      // misaligned element: generation ends there with a MISALIGN slot
      int m;
      int top;
      int candidates[$];
      for (int i = list[pick].elem; i < list[pick].elem + list[pick].count; i++) begin
        if (active[i] && (bytemap || list[pick].map[7*(i-list[pick].elem)+6])) candidates.push_back(i);
      end
      m = candidates[$urandom_range(candidates.size()-1)];
      list = list[0:pick];
      if (bytemap) begin
        for (int b = int'(addr[m] & 63); b < 64; b++) list[pick].map[b] = 1'b0;
      end else begin
        for (int e = m - list[pick].elem; e < RUN_MAX; e++) list[pick].map[7*e+:7] = 7'd0;
      end
      if (list[pick].map == '0) list.pop_back();
      else list[pick].count = m - list[pick].elem;
      run = '{
          last: 1,
          bytemap: bytemap,
          kind: `DVL_REQ_MISALIGN,
          fill: `DVL_FILL_FAULT,
          cause: `DVL_CAUSE_LD_MISALIGN,
          elem: m,
          count: 1,
          ofs: 6'(int'(addr[m] & 63) | 1),
          map: '0,
          vline: addr[m] >>> 6,
          err_beat: -1,
          err_ofs: 0,
          err_single: 0
      };
      list.push_back(run);
      k_flat   = m;
      op.cause = `DVL_CAUSE_LD_MISALIGN;
      op.tval  = {run.vline[57:0], run.ofs};
      misaligned_seen++;
    end

    // after a fault the rest of the op drains, live or dead, or agen closes it with an end marker
    if (kind == 1 || kind == 2) begin
      if ($urandom_range(1)) list = list[0:pick];
      for (int sl = pick + 1; sl < list.size(); sl++) begin
        if ($urandom_range(1)) list[sl].fill = `DVL_FILL_DEAD;
      end
    end

    // the last slot: a line carries the flag or an end marker follows
    if (kind != 3) begin
      if (list.size() > 0 && list[$].fill == `DVL_FILL_LIVE && $urandom_range(1)) begin
        list[$].last = 1;
      end else begin
        run = '{
            last: 1,
            bytemap: bytemap,
            kind: `DVL_REQ_END,
            fill: `DVL_FILL_END,
            cause: 0,
            elem: flats,
            count: 0,
            ofs: 0,
            map: '0,
            vline: 0,
            err_beat: -1,
            err_ofs: 0,
            err_single: 0
        };
        list.push_back(run);
      end
    end

    // expected destination group: field f of segment s at f x field bytes + s x EB
    k_seg = k_flat >= 0 ? k_flat / fields : -1;
    op.fault_k = k_seg;
    op.expect_bytes = new[group_bytes];
    for (int g = 0; g < group_bytes; g++) op.expect_bytes[g] = rf[op.vd+g/VLENB][g%VLENB];
    if (vstart < evl) begin
      int seg_end = k_seg >= 0 ? k_seg : evl;
      for (int sg = vstart; sg < seg_end; sg++) begin
        for (int f = 0; f < fields; f++) begin
          int flat = sg * fields + f;
          for (int b = 0; b < eb; b++) begin
            int g = f * field_bytes + sg * eb + b;
            if (active[flat]) op.expect_bytes[g] = mem_byte(addr[flat] >>> 6, int'(addr[flat] & 63) + b);
            else if (vma && !vm) op.expect_bytes[g] = 8'hff;
          end
        end
      end
      if (k_seg < 0 && vta) begin
        for (int f = 0; f < fields; f++) begin
          for (int g = evl * eb; g < field_bytes; g++) op.expect_bytes[f*field_bytes+g] = 8'hff;
        end
      end
    end

    ops.push_back(op);
    slots.push_back(list);
  endfunction

  // random legal op of a strided, indexed or segment class
  function automatic void random_op(input int index, input int fault_pct, input int segment_pct);
    int eew = $urandom_range(3);
    int emul_log = $urandom_range(6) - 3;
    int nf = $urandom_range(99) < segment_pct ? $urandom_range(1, 7) : 0;
    int vlmax;
    int evl;
    int vstart;
    longint stride;
    logic [`DVL_MODE_W-1:0] mode;
    int eb = 1 << eew;
    while (VLENB * (emul_log >= 0 ? (1 << emul_log) : 1) / (emul_log >= 0 ? 1 : (1 << -emul_log)) < eb) emul_log++;
    while ((nf + 1) * (emul_log > 0 ? 1 << emul_log : 1) > 8) begin
      if (emul_log > 0) emul_log--;
      else nf--;
    end
    vlmax = emul_log >= 0 ? (VLENB << emul_log) / eb : (VLENB >> -emul_log) / eb;
    evl = $urandom_range(3) == 0 ? vlmax : $urandom_range(vlmax);
    vstart = $urandom_range(3) == 0 ? $urandom_range(evl + 2) : 0;
    case ($urandom_range(
        3
    ))
      0: mode = `DVL_MODE_STRIDE;
      1: mode = `DVL_MODE_IDXU;
      2: mode = `DVL_MODE_IDXO;
      default: mode = nf > 0 || $urandom_range(1) ? `DVL_MODE_UNIT : `DVL_MODE_STRIDE;
    endcase
    case ($urandom_range(
        7
    ))
      0: stride = 0;
      1: stride = eb;
      2: stride = 2 * eb;
      3: stride = -eb;
      4: stride = 64;
      5: stride = 24 & ~(eb - 1);
      6: stride = -72;
      default: stride = eb * $urandom_range(1, 40);
    endcase
    if (stride == 0 && $urandom_range(1)) stride = eb;
    make_op(index, mode, nf, eew, emul_log, $urandom_range(1), $urandom_range(80), $urandom_range(1), $urandom_range(1),
            evl, vstart, stride, $urandom_range(3) == 0 ? 0 : $urandom_range(8, 400), $urandom_range(30), fault_pct);
  endfunction

  // descriptor pushes, in op order
  int next_start = 0;
  int started = 0;
  int item_op = 0;
  int item_slot = 0;
  int item_beat = -1;

  always @(negedge clk) begin
    if (!rst) begin
      ld_start <= 1'b0;
      if (next_start < ops.size() && wbq_ready && $urandom_range(99) < valid_pct) begin
        op_t op;
        op = ops[next_start];
        ld_start <= 1'b1;
        ld_op_age <= op.age;
        ld_op_mode <= op.mode;
        ld_op_nf <= 3'(op.nf);
        ld_op_eew <= 2'(op.eew);
        ld_op_emul <= 2'(op.emul_log > 0 ? op.emul_log : 0);
        ld_op_vm <= op.vm;
        ld_op_vta <= op.vta;
        ld_op_vma <= op.vma;
        ld_op_evl <= VL_W'(op.evl);
        ld_op_vstart <= VL_W'(op.vstart);
        ld_op_vd <= PREG_W'(op.vd);
        next_start++;
      end
    end
  end

  // head items: one per beat with an entry for a LIVE slot, one for any other fill
  function automatic int next_beat(slot_t s, int after);
    for (int b = after + 1; b < BEATS; b++) if (slot_beat_used(s, b)) return b;
    return BEATS;
  endfunction

  task automatic present_item();
    slot_t s = slots[item_op][item_slot];
    int fields = ops[item_op].mode == `DVL_MODE_WHOLE ? 1 : ops[item_op].nf + 1;
    int beat = 0;
    bit beat_last = 1;
    if (s.fill == `DVL_FILL_LIVE) begin
      beat = next_beat(s, item_beat);
      beat_last = next_beat(s, beat) >= BEATS;
    end
    wb_valid <= 1'b1;
    wb_fill <= s.fill;
    wb_cause <= s.cause;
    wb_err <= s.fill == `DVL_FILL_LIVE && beat == s.err_beat;
    wb_err_ofs <= s.err_ofs;
    wb_err_single <= s.err_single && beat == s.err_beat;
    wb_beat <= BEAT_W'(beat);
    wb_beat_last <= beat_last;
    for (int q = 0; q < BB; q++) wb_data[8*q+:8] <= mem_byte(s.vline, beat * BB + q);
    wb_pl_last  <= s.last;
    wb_pl_kind  <= s.kind;
    wb_pl_elem  <= VL_W'(s.elem);
    wb_pl_ofs   <= s.ofs;
    wb_pl_map   <= s.map;
    wb_pl_count <= COUNT_W'(s.count);
    wb_pl_vline <= s.vline[57:0];
    wb_pl_seg   <= VL_W'(s.elem / fields);
    wb_pl_field <= 3'(s.elem % fields);
  endtask

  bit item_shown = 0;
  int item_shown_beat = 0;
  longint items_taken = 0;

  always @(negedge clk) begin
    if (!rst) begin
      if (item_shown && wb_valid && wb_ready_seen) begin
        slot_t s;
        s = slots[item_op][item_slot];
        items_taken++;
        if (wb_err) error_items++;
        item_shown = 0;
        if (s.fill != `DVL_FILL_LIVE || next_beat(s, item_shown_beat) >= BEATS) begin
          item_beat = -1;
          item_slot++;
          if (item_slot == slots[item_op].size()) begin
            item_slot = 0;
            item_op++;
          end
        end else begin
          item_beat = item_shown_beat;
        end
        wb_valid <= 1'b0;
      end
      if (!item_shown && item_op < started && $urandom_range(99) < valid_pct) begin
        slot_t s;
        s = slots[item_op][item_slot];
        present_item();
        item_shown = 1;
        item_shown_beat = s.fill == `DVL_FILL_LIVE ? next_beat(s, item_beat) : 0;
      end
    end
  end

  bit wb_ready_seen;

  always @(posedge clk) wb_ready_seen <= wb_ready;

  always @(posedge clk) begin
    if (rst) started <= 0;
    else if (ld_start) started <= started + 1;
  end

  // lane writes and completions
  always @(negedge clk) begin
    if (!rst) begin
      m_lwr_ready  <= $urandom_range(99) < ready_pct;
      ld_cpl_ready <= $urandom_range(99) < cpl_pct;
    end
  end

  always @(posedge clk) begin
    if (!rst && |m_lwr_valid && m_lwr_ready) begin
      for (int l = 0; l < NLANES; l++) begin
        if (m_lwr_valid[l]) begin
          int preg;
          int row;
          preg = int'(m_lwr_preg[PREG_W*l+:PREG_W]);
          row  = ROWS > 1 ? int'(m_lwr_row[ROW_W*l+:ROW_W]) : 0;
          for (int b = 0; b < 8; b++) begin
            if (m_lwr_be[8*l+b]) rf[preg][row*ROW_BYTES+8*l+b] = m_lwr_data[64*l+8*b+:8];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && ld_cpl_valid && ld_cpl_ready) begin
      op_t op;
      logic [1:0] status;
      op = ops[ops_done];
      status = op.fault_k >= 0 ? `DVL_CPL_TRAP : `DVL_CPL_OK;
      if (ld_cpl_age != op.age) fail($sformatf("op %0d: completion age %0d", ops_done, ld_cpl_age));
      if (ld_cpl_status != status || ld_cpl_vl != 0
          || (status == `DVL_CPL_TRAP && (ld_cpl_vstart != VL_W'(op.fault_k) || ld_cpl_cause != op.cause
          || ld_cpl_tval != op.tval)))
        fail($sformatf(
             "op %0d: completion %0d vstart %0d cause %0d tval %h, expected %0d %0d %0d %h",
             ops_done,
             ld_cpl_status,
             ld_cpl_vstart,
             ld_cpl_cause,
             ld_cpl_tval,
             status,
             op.fault_k,
             op.cause,
             op.tval
             ));
      if (status == `DVL_CPL_TRAP) faults_seen++;
      for (int g = 0; g < op.regs * VLENB; g++) begin
        if (rf[op.vd+g/VLENB][g%VLENB] != op.expect_bytes[g]) begin
          fail($sformatf(
               "op %0d (mode %0d eew %0d emul %0d vm %0d vma %0d vta %0d evl %0d vstart %0d): group byte %0d is %h, expected %h",
               ops_done,
               op.mode,
               op.eew,
               op.emul_log,
               op.vm,
               op.vma,
               op.vta,
               op.evl,
               op.vstart,
               g,
               rf[op.vd+g/VLENB][g%VLENB],
               op.expect_bytes[g]
               ));
          break;
        end
      end
      ops_done++;
    end
  end

  task automatic drain(string phase);
    int waited = 0;
    while ((ops_done < ops.size() || !idle) && waited < STALL_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= STALL_LIMIT) fail($sformatf("%s: stalled with %0d of %0d ops done", phase, ops_done, ops.size()));
  endtask

  // ops are added only while their destination group is free
  task automatic phase_random(int count, int fault_pct, int segment_pct);
    for (int n = 0; n < count; n++) begin
      while (ops.size() - ops_done >= NGROUPS - 1) @(posedge clk);
      random_op(ops.size(), fault_pct, segment_pct);
    end
    drain("random");
  endtask

  // gathers of one element a slot with every handshake open, counted in items a cycle
  task automatic phase_stream(int nf, int eew, int stride, string name, real bound);
    int first = ops.size();
    longint start_items;
    longint start_cycle;
    int eb = 1 << eew;
    int emul_log = nf == 0 ? 3 : nf == 1 ? 2 : nf < 4 ? 1 : 0;
    int vlmax = (VLENB << emul_log) / eb;
    real rate;
    int elements = 0;
    ready_pct = 100;
    valid_pct = 100;
    cpl_pct   = 100;
    drain("before stream");
    for (int n = 0; n < 6; n++) begin
      make_op(ops.size(), stride < 0 ? `DVL_MODE_UNIT : stride == 0 ? `DVL_MODE_IDXU : `DVL_MODE_STRIDE, nf, eew,
              emul_log, 1, 0, 0, 0, vlmax, 0, longint'(stride), 4096, 0, 0);
      elements += vlmax * (nf + 1);
    end
    wait (item_op == first && item_slot == 0 && item_shown);
    start_items = items_taken;
    start_cycle = cycle;
    wait (item_op == ops.size());
    rate = real'(items_taken - start_items) / real'(cycle - start_cycle);
    $display("PERF %s: %0d items, %0d elements in %0d cycles, %0.3f items per cycle, %0.2f elements per cycle", name,
             items_taken - start_items, elements, cycle - start_cycle, rate,
             real'(elements) / real'(cycle - start_cycle));
    if (rate < bound) fail($sformatf("%s: %0.3f items per cycle, below %0.2f", name, rate, bound));
    drain(name);
    ready_pct = 80;
    valid_pct = 80;
    cpl_pct   = 80;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    rst = 1;
    s_flush_valid = 1'b0;
    s_flush_age = '0;
    ld_start = 1'b0;
    wb_valid = 1'b0;
    wb_err_single = 1'b0;
    m_lwr_ready = 1'b0;
    ld_cpl_ready = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 0;

    phase_random(300, 0, 0);
    phase_random(600, 40, 0);
    phase_stream(0, 2, 0, "gather32", 0.95);
    phase_stream(0, 3, 0, "gather64", 0.95);
    phase_stream(0, 2, 4, "dense32", 0.0);
    phase_random(600, 20, 0);
    phase_random(600, 0, 100);
    phase_random(1000, 40, 60);
    phase_stream(1, 0, -1, "segment2_e8", 0.0);
    phase_stream(2, 2, -1, "segment3_e32", 0.0);
    phase_stream(7, 3, 72, "segment8_e64_strided", 0.0);

    $display("ops %0d, traps %0d, misaligned %0d, error items %0d, single-element errors %0d", ops_done, faults_seen,
             misaligned_seen, error_items, single_errors);
    if (faults_seen == 0 || misaligned_seen == 0 || error_items == 0 || single_errors == 0)
      fail("a fault kind was never seen");
    if (errors != 0) begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
