`include "dvl_defs.vh"

module tb_tlb #(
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
    parameter SEED = 1
);

  `include "dvl_params.vh"
  `include "dvl_func.vh"

  typedef longint unsigned u64;

  // dut signals
  logic clk = 0;
  logic rst = 1;
  logic s_flush_valid = 0;
  logic [AGE_W-1:0] s_flush_age = 0;
  logic s_commit_valid = 0;
  logic [AGE_W-1:0] s_commit_age = 0;
  logic [SLOT_W-1:0] slot_head = 0;
  logic cancel_valid = 0;
  logic [AGE_W-1:0] cancel_age = 0;
  logic ldreq_valid = 0;
  logic ldreq_ready;
  logic [AGE_W-1:0] ldreq_age = 0;
  logic [`DVL_REQ_W-1:0] ldreq_kind = 0;
  logic ldreq_dead = 0;
  logic [63:0] ldreq_vaddr = 0;
  logic [5:0] ldreq_vend_ofs = 0;
  logic [SLOT_W-1:0] ldreq_slot = 0;
  logic ld_fault_valid;
  logic [AGE_W-1:0] ld_fault_age;
  logic tk_valid;
  logic tk_ready = 1;
  logic [AGE_W-1:0] tk_age;
  logic [SLOT_W-1:0] tk_slot;
  logic [`DVL_FILL_W-1:0] tk_fill;
  logic [`DVL_CAUSE_W-1:0] tk_cause;
  logic [LINE_W-1:0] tk_line;
  logic tk_ni;
  logic [SQ_DEPTH-1:0] sq_sig_valid = 0;
  logic [SQ_DEPTH*AGE_W-1:0] sq_sig_age = 0;
  logic [SQ_DEPTH*SIG_W-1:0] sq_sig = 0;
  logic [SQ_DEPTH*SQ_PAGES-1:0] sq_page_valid = 0;
  logic [SQ_DEPTH*SQ_PAGES*(PA_W-12)-1:0] sq_page = 0;
  logic [SQ_DEPTH*SQ_PAGES*12-1:0] sq_page_lo = 0;
  logic [SQ_DEPTH*SQ_PAGES*12-1:0] sq_page_hi = 0;
  logic [SQ_DEPTH-1:0] sq_many = 0;
  logic streq_valid = 0;
  logic streq_ready;
  logic [AGE_W-1:0] streq_age = 0;
  logic [SQ_W-1:0] streq_sq = 0;
  logic streq_pass2 = 0;
  logic [`DVL_REQ_W-1:0] streq_kind = 0;
  logic streq_last = 0;
  logic [63:0] streq_vaddr = 0;
  logic [63:0] streq_vend = 0;
  logic [VL_W-1:0] streq_elem = 0;
  logic [5:0] streq_ofs = 0;
  logic [MAP_W-1:0] streq_map = 0;
  logic [COUNT_W-1:0] streq_count = 0;
  logic [1:0] streq_eew = 0;
  logic streq_emap = 0;
  logic [VL_W-1:0] streq_seg = 0;
  logic [2:0] streq_field = 0;
  logic p1_valid;
  logic [SQ_W-1:0] p1_sq;
  logic p1_last;
  logic p1_fault;
  logic [`DVL_CAUSE_W-1:0] p1_cause;
  logic [VL_W-1:0] p1_elem;
  logic [VL_W-1:0] p1_seg;
  logic [63:0] p1_tval;
  logic [63:0] p1_va_lo;
  logic [63:0] p1_va_hi;
  logic [SIG_IDX_W-1:0] p1_sig_idx;
  logic [LINE_W-1:0] p1_pa_line;
  logic sp_valid;
  logic sp_ready = 1;
  logic [AGE_W-1:0] sp_age;
  logic [`DVL_FILL_W-1:0] sp_fill;
  logic [`DVL_CAUSE_W-1:0] sp_cause;
  logic [LINE_W-1:0] sp_line;
  logic sp_ni;
  logic sp_last;
  logic [VL_W-1:0] sp_elem;
  logic [5:0] sp_ofs;
  logic [MAP_W-1:0] sp_map;
  logic [COUNT_W-1:0] sp_count;
  logic [1:0] sp_eew;
  logic sp_emap;
  logic [VL_W-1:0] sp_seg;
  logic [2:0] sp_field;
  logic [63:0] sp_vaddr;
  logic s_sfence_valid = 0;
  logic s_sfence_ready;
  logic s_sfence_rs1_valid = 0;
  logic [63:0] s_sfence_vaddr = 0;
  logic s_sfence_rs2_valid = 0;
  logic [`DVL_ASID_W-1:0] s_sfence_asid = 0;
  logic [3:0] csr_satp_mode = `DVL_SATP_SV39;
  logic [`DVL_ASID_W-1:0] csr_asid = 1;
  logic [1:0] csr_priv = `DVL_PRIV_S;
  logic csr_sum = 0;
  logic csr_mxr = 0;
  logic m_ptw_req_valid;
  logic m_ptw_req_ready = 1;
  logic [WALK_W-1:0] m_ptw_req_id;
  logic [`DVL_VPN_W-1:0] m_ptw_req_vpn;
  logic m_ptw_rsp_valid = 0;
  logic [WALK_W-1:0] m_ptw_rsp_id = 0;
  logic [1:0] m_ptw_rsp_status = 0;
  logic [63:0] m_ptw_rsp_pte = 0;
  logic [1:0] m_ptw_rsp_level = 0;
  logic s_apb_psel = 0;
  logic s_apb_penable = 0;
  logic s_apb_pwrite = 0;
  logic [`DVL_APB_ADDR_W-1:0] s_apb_paddr = 0;
  logic [31:0] s_apb_pwdata = 0;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic idle;

  dvl_tlb #(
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
  ) dut (.*);

  always #5 clk = ~clk;

  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // page table model

  typedef struct {
    bit [1:0] status;
    u64 pte;
    bit [1:0] level;
  } walk_t;

  u64 table4k[u64];
  u64 table2m[u64];
  u64 table1g[u64];
  bit [1:0] fault4k[u64];

  function automatic u64 make_pte(u64 ppn, bit r, bit w, bit x, bit u, bit g, bit a, bit d);
    return (ppn << 10) | (u64'(d) << 7) | (u64'(a) << 6) | (u64'(g) << 5) | (u64'(u) << 4) | (u64'(x) << 3)
        | (u64'(w) << 2) | (u64'(r) << 1) | 64'd1;
  endfunction

  function automatic walk_t walk_lookup(u64 vpn);
    walk_t result;
    result.status = `DVL_PTW_OK;
    result.pte = 0;
    result.level = 0;
    // a superpage leaf ends the walk above any 4 KB entry or fault drawn inside it
    if (table1g.exists(vpn >> 18)) begin
      result.pte = table1g[vpn>>18];
      result.level = 2;
    end else if (table2m.exists(vpn >> 9)) begin
      result.pte = table2m[vpn>>9];
      result.level = 1;
    end else if (fault4k.exists(vpn)) begin
      result.status = fault4k[vpn];
    end else if (table4k.exists(vpn)) begin
      result.pte = table4k[vpn];
    end else begin
      result.status = `DVL_PTW_PAGE_FAULT;
    end
    return result;
  endfunction

  // attribute regions, reference copy
  bit region_en[8];
  bit region_ni[8];
  bit region_noload[8];
  bit region_nostore[8];
  int region_size[8];
  u64 region_base[8];

  function automatic bit [2:0] ref_attr(u64 pa);
    bit [2:0] bits = 0;
    for (int n = 0; n < 8; n++)
      if (region_en[n] && ((pa >> region_size[n]) == (region_base[n] >> region_size[n])))
        bits |= {region_nostore[n], region_noload[n], region_ni[n]};
    return bits;
  endfunction

  // signature index of a physical line
  function automatic int ref_sig(u64 line);
    int idx = 0;
    u64 rest = line & ((u64'(1) << LINE_W) - 1);
    while (rest != 0) begin
      idx ^= int'(rest & ((u64'(1) << SIG_IDX_W) - 1));
      rest >>= SIG_IDX_W;
    end
    return idx;
  endfunction

  typedef struct {
    bit fault;
    bit [4:0] cause;
    u64 line;
    bit ni;
  } xlate_t;

  function automatic xlate_t ref_translate(u64 va, bit store);
    xlate_t r;
    walk_t walk;
    u64 ppn;
    u64 pa;
    u64 mask;
    bit [2:0] attr;
    bit [4:0] page_cause = store ? `DVL_CAUSE_ST_PAGE : `DVL_CAUSE_LD_PAGE;
    bit [4:0] access_cause = store ? `DVL_CAUSE_ST_ACCESS : `DVL_CAUSE_LD_ACCESS;
    bit r_ok;
    r.fault = 0;
    r.cause = 0;
    r.line = 0;
    r.ni = 0;
    if (csr_satp_mode == `DVL_SATP_BARE || csr_priv == `DVL_PRIV_M) begin
      pa = va;
    end else begin
      longint sva = longint'(va);
      int top = (csr_satp_mode == `DVL_SATP_SV39) ? 39 : 48;
      if (((sva <<< (64 - top)) >>> (64 - top)) != sva) begin
        r.fault = 1;
        r.cause = page_cause;
        return r;
      end
      walk = walk_lookup((va >> 12) & 64'hf_ffff_ffff);
      if (walk.status != `DVL_PTW_OK) begin
        r.fault = 1;
        r.cause = (walk.status == `DVL_PTW_PAGE_FAULT) ? page_cause : access_cause;
        return r;
      end
      if (store) r_ok = walk.pte[2] && walk.pte[1];
      else r_ok = walk.pte[1] || (walk.pte[3] && csr_mxr);
      if (!r_ok || !walk.pte[6] || (store && !walk.pte[7]) || (walk.pte[4] && csr_priv == `DVL_PRIV_S && !csr_sum)
          || (!walk.pte[4] && csr_priv == `DVL_PRIV_U)) begin
        r.fault = 1;
        r.cause = page_cause;
        return r;
      end
      ppn = (walk.pte >> 10) & 64'hfff_ffff_ffff;
      mask = (u64'(1) << (9 * walk.level)) - 1;
      ppn = (ppn & ~mask) | ((va >> 12) & mask);
      pa = (ppn << 12) | (va & 12'hfff);
    end
    if ((pa >> PA_W) != 0) begin
      r.fault = 1;
      r.cause = access_cause;
      return r;
    end
    attr = ref_attr(pa);
    if ((!store && attr[1]) || (store && attr[2])) begin
      r.fault = 1;
      r.cause = access_cause;
      return r;
    end
    r.line = pa >> 6;
    r.ni = attr[0];
    return r;
  endfunction

  // load requests in flight, by slot

  typedef struct {
    bit [AGE_W-1:0] age;
    bit [1:0] kind;
    u64 va;
    int vend_ofs;
    longint kill_cycle;
    bit has_expect;
    u64 expect_line;
    longint sent;
  } load_t;

  load_t ld_todo[$];
  load_t ld_open[int];
  bit slot_used[int];
  // slots in the order their requests were taken; the head is the first not yet answered
  int sent_order[$];
  bit commit_seen = 0;
  bit [AGE_W-1:0] commit_age_model = 0;
  int ni_seen = 0;
  bit commit_hold = 0;
  int loads_done = 0;
  int dead_seen = 0;
  int park_sig_seen = 0;

  function automatic int free_slot();
    int start = $urandom_range(0, NRP - 1);
    for (int i = 0; i < NRP; i++) begin
      int s = (start + i) % NRP;
      if (!slot_used.exists(s)) return s;
    end
    return -1;
  endfunction

  // A line request reads from its first byte to vend_ofs in its line. Without an end given, the
  // span is drawn: the whole rest of the line, one byte, or a random end.
  function automatic int rand_vend(u64 va);
    int first = int'(va & 63);
    int r = $urandom_range(0, 99);
    if (r < 20) return 63;
    if (r < 40) return first;
    return $urandom_range(first, 63);
  endfunction

  function automatic bit push_load(bit [AGE_W-1:0] age, bit [1:0] kind, u64 va, int vend_ofs = -1);
    load_t l;
    int s;
    l.age = age;
    l.kind = kind;
    l.va = va;
    l.vend_ofs = (vend_ofs < 0) ? rand_vend(va) : vend_ofs;
    l.kill_cycle = -1;
    l.has_expect = 0;
    l.expect_line = 0;
    l.sent = -1;
    ld_todo.push_back(l);
    return 1;
  endfunction

  // store requests in order
  typedef struct {
    bit [AGE_W-1:0] age;
    bit pass2;
    bit [1:0] kind;
    u64 va;
    u64 vend;
    int elem;
    int sq;
    bit last;
    bit emap;
    longint kill_cycle;
  } store_t;

  store_t st_todo[$];
  store_t p1_expect[$];
  store_t sp_expect[$];
  int stores_done = 0;

  // fake store queue for signature parking: signature, page records with the page offsets of
  // their lowest and highest byte, and the flag for a store over more pages than it has records
  bit [AGE_W-1:0] sq_age_model[SQ_DEPTH];
  bit [SIG_W-1:0] sq_sig_model[SQ_DEPTH];
  bit sq_page_valid_model[SQ_DEPTH][SQ_PAGES];
  u64 sq_page_model[SQ_DEPTH][SQ_PAGES];
  int sq_lo_model[SQ_DEPTH][SQ_PAGES];
  int sq_hi_model[SQ_DEPTH][SQ_PAGES];
  bit sq_many_model[SQ_DEPTH];
  bit [SQ_DEPTH-1:0] sq_valid_prev = 0;
  int range_pass_seen = 0;
  int byte_pass_seen = 0;
  int park_checked = 0;

  // a record holds a load when some byte of the load's span lies in the record's byte range
  function automatic bit records_hold(int q, u64 line, int first, int last);
    if (sq_many_model[q]) return 1;
    for (int p = 0; p < SQ_PAGES; p++)
      if (sq_page_valid_model[q][p] && sq_page_model[q][p] == (line >> 6)) begin
        for (int b = first; b <= last; b++) if (b >= sq_lo_model[q][p] && b <= sq_hi_model[q][p]) return 1;
      end
    return 0;
  endfunction

  // the same by lines, as the records were compared before they kept bytes
  function automatic bit records_hold_line(int q, u64 line);
    if (sq_many_model[q]) return 1;
    for (int p = 0; p < SQ_PAGES; p++)
      if (sq_page_valid_model[q][p] && sq_page_model[q][p] == (line >> 6) && int'(line & 63) >= sq_lo_model[q][p] / 64
          && int'(line & 63) <= sq_hi_model[q][p] / 64)
        return 1;
    return 0;
  endfunction

  function automatic int span_first(load_t l);
    return int'(l.va & 12'hfff);
  endfunction

  function automatic int span_last(load_t l);
    return int'(l.va & 12'hfc0) + l.vend_ofs;
  endfunction

  // drives the records of store q from the model
  task automatic drive_records(int q);
    sq_many[q] <= sq_many_model[q];
    for (int p = 0; p < SQ_PAGES; p++) begin
      automatic int r = q * SQ_PAGES + p;
      sq_page_valid[r] <= sq_page_valid_model[q][p];
      sq_page[r*(PA_W-12)+:(PA_W-12)] <= (PA_W - 12)'(sq_page_model[q][p]);
      sq_page_lo[r*12+:12] <= 12'(sq_lo_model[q][p]);
      sq_page_hi[r*12+:12] <= 12'(sq_hi_model[q][p]);
    end
  endtask

  // walker model
  typedef struct {
    int id;
    longint due;
    walk_t result;
  } pending_t;

  pending_t walks[$];
  bit walker_hold = 0;
  // responses still allowed while the walker is held
  int walker_allow = 0;
  u64 walk_req_log[$];
  int walk_lat_max = 20;
  int ready_pct = 80;
  int walks_done = 0;

  // tk monitor state
  bit tk_new = 1;
  bit sp_new = 1;
  longint tk_first = 0;
  longint sp_first = 0;
  longint last_table_write = -100;

  always @(posedge clk) if (s_apb_psel && s_apb_penable && s_apb_pwrite) last_table_write = cycle;
  int flushes = 0;
  int multi_flushes = 0;
  int held_lines = 0;

  always @(posedge clk) begin
    if ($test$plusargs("trace") && !rst) begin
      if (ldreq_valid && ldreq_ready) $display("%0d ldreq slot %0d kind %0d va %h age %0d", cycle, ldreq_slot, ldreq_kind, ldreq_vaddr, ldreq_age);
      if (tk_valid && tk_ready) $display("%0d tk slot %0d fill %0d cause %0d line %h", cycle, tk_slot, tk_fill, tk_cause, tk_line);
      if (m_ptw_req_valid && m_ptw_req_ready) $display("%0d walk req id %0d vpn %h", cycle, m_ptw_req_id, m_ptw_req_vpn);
      if (m_ptw_rsp_valid) $display("%0d walk rsp id %0d status %0d pte %h level %0d", cycle, m_ptw_rsp_id, m_ptw_rsp_status, m_ptw_rsp_pte, m_ptw_rsp_level);
      if (dut.u_ld.ld_park) $display("%0d park entry %0d walk %0d id %0d noslot %0d sig %b ready %0d", cycle, dut.u_ld.l2_entry_reg, dut.u_ld.ld_park_walk, dut.u_ld.ld_park_walk_id, dut.u_ld.ld_park_noslot, dut.u_ld.ld_park_sig, dut.u_ld.ld_park_ready);
      if (dut.u_ld.take_release) $display("%0d release entry %0d fault %0d", cycle, dut.u_ld.release_index, dut.u_ld.release_fault);
    end
    cycle <= cycle + 1;
    if (!rst && dut.ld_flush_all) multi_flushes++;
    if (!rst && dut.st_flush_all) multi_flushes++;
    if (!rst && dut.u_st.st_emit && dut.u_st.st_reuse) held_lines++;
  end

  // load driver, acting as agen
  load_t ld_cur;

  function automatic bit load_killed_now(bit [AGE_W-1:0] age);
    return (s_flush_valid && age_younger(age, s_flush_age)) || (cancel_valid && cancel_age == age);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      ldreq_valid <= 0;
    end else begin
      automatic bit open = !ldreq_valid;
      if (ldreq_valid && ldreq_ready) begin
        automatic load_t l = ld_cur;
        if (load_killed_now(l.age)) l.kill_cycle = cycle;
        if (l.kind != `DVL_REQ_PREFETCH) begin
          l.sent = cycle;
          ld_open[int'(ldreq_slot)] = l;
          sent_order.push_back(int'(ldreq_slot));
        end else begin
          slot_used.delete(int'(ldreq_slot));
        end
        open = 1;
      end else if (ldreq_valid && load_killed_now(ld_cur.age)) begin
        slot_used.delete(int'(ldreq_slot));
        open = 1;
      end
      if (open) begin
        automatic int s = free_slot();
        if (ld_todo.size() > 0 && s >= 0 && $urandom_range(0, 99) < 85) begin
          ld_cur = ld_todo.pop_front();
          ldreq_valid <= 1;
          ldreq_age <= ld_cur.age;
          ldreq_kind <= ld_cur.kind;
          ldreq_vaddr <= ld_cur.va;
          ldreq_vend_ofs <= 6'(ld_cur.vend_ofs);
          ldreq_slot <= SLOT_W'(s);
          slot_used[s] = 1;
        end else begin
          ldreq_valid <= 0;
        end
      end
      tk_ready <= ($urandom_range(0, 99) < ready_pct);
      sp_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  // load monitor
  always @(posedge clk) begin
    if (!rst) begin
      if (tk_valid && tk_new) tk_first = cycle;
      if (tk_valid && tk_new) begin
        // first cycle of this output: the t2 decision was last cycle
        if (tk_fill == `DVL_FILL_FAULT && tk_cause != `DVL_CAUSE_LD_MISALIGN) begin
          if (!(ld_fault_valid && ld_fault_age == tk_age)) fail($sformatf("no ld_fault pulse for slot %0d", tk_slot));
        end else if (ld_fault_valid) begin
          fail("ld_fault pulse without a fault output");
        end
        if (tk_fill == `DVL_FILL_LIVE && ld_open.exists(int'(tk_slot))) begin
          automatic load_t l = ld_open[int'(tk_slot)];
          automatic int idx = ref_sig(u64'(tk_line));
          automatic bit passed = 0;
          automatic bit passed_line = 0;
          for (int q = 0; q < SQ_DEPTH; q++)
            if (sq_valid_prev[q] && age_younger(l.age, sq_age_model[q]) && sq_sig_model[q][idx]) begin
              if (records_hold(q, u64'(tk_line), span_first(l), span_last(l)))
                fail($sformatf("slot %0d bytes %h to %h went out past older store %0d on signature %0d", tk_slot,
                               span_first(l), span_last(l), q, idx));
              else passed = 1;
              if (records_hold_line(q, u64'(tk_line))) passed_line = 1;
            end
          if (passed) range_pass_seen++;
          if (passed_line) byte_pass_seen++;
        end
      end else if (ld_fault_valid && !(tk_valid && tk_new)) begin
        fail("ld_fault pulse without a new output");
      end
      if (tk_valid && tk_ready) begin
        automatic int s = int'(tk_slot);
        checks++;
        if (!ld_open.exists(s)) begin
          fail($sformatf("tk output for unknown slot %0d", s));
        end else begin
          automatic load_t l = ld_open[s];
          automatic bit killed = (l.kill_cycle >= 0) && (l.kill_cycle < cycle);
          if (tk_fill == `DVL_FILL_LIVE && tk_ni) begin
            ni_seen++;
            if (sent_order.size() == 0 || sent_order[0] != s)
              fail($sformatf("slot %0d non-idempotent request out before its slot is the head", s));
            if (!commit_seen || age_younger(l.age, commit_age_model))
              fail($sformatf("slot %0d non-idempotent request out before its op is committed", s));
          end
          if (tk_age != l.age) fail($sformatf("slot %0d age %0d, expected %0d", s, tk_age, l.age));
          if (killed) begin
            if (tk_fill != `DVL_FILL_DEAD) fail($sformatf("slot %0d killed at %0d but fill %0d", s, l.kill_cycle, tk_fill));
            dead_seen++;
          end else if (tk_fill == `DVL_FILL_DEAD) begin
            if (l.kill_cycle < 0) fail($sformatf("slot %0d dead without a flush or cancel", s));
            dead_seen++;
          end else if (l.kind == `DVL_REQ_MISALIGN) begin
            if (tk_fill != `DVL_FILL_FAULT || tk_cause != `DVL_CAUSE_LD_MISALIGN)
              fail($sformatf("slot %0d misaligned: fill %0d cause %0d", s, tk_fill, tk_cause));
          end else if (l.kind == `DVL_REQ_END) begin
            if (tk_fill != `DVL_FILL_END) fail($sformatf("slot %0d end: fill %0d", s, tk_fill));
          end else begin
            automatic xlate_t x = ref_translate(l.va, 0);
            if (l.has_expect) begin
              x.fault = 0;
              x.line = l.expect_line;
            end
            if (x.fault) begin
              if (tk_fill != `DVL_FILL_FAULT || tk_cause != x.cause)
                fail($sformatf("slot %0d va %h: fill %0d cause %0d, expected fault %0d", s, l.va, tk_fill, tk_cause,
                               x.cause));
            end else begin
              // a table write may land between the decision and this check
              automatic bit ni_known = !l.has_expect && (tk_first > last_table_write + 1);
              if (tk_fill != `DVL_FILL_LIVE || u64'(tk_line) != x.line || (ni_known && tk_ni != x.ni))
                fail($sformatf("slot %0d va %h: fill %0d line %h ni %0d, expected line %h ni %0d (cause %0d)", s,
                               l.va, tk_fill, tk_line, tk_ni, x.line, x.ni, tk_cause));
            end
          end
          ld_open.delete(s);
          slot_used.delete(s);
          foreach (sent_order[i]) if (sent_order[i] == s) begin
            sent_order.delete(i);
            break;
          end
          loads_done++;
        end
      end
      tk_new <= !tk_valid || tk_ready;
      sq_valid_prev <= sq_sig_valid;
    end else begin
      tk_new <= 1;
    end
  end

  // Every park on stores in t2 is checked against the model: each store it waits on is older,
  // valid, has the signature bit of the line and a record that shares a byte with the request.
  always @(posedge clk) begin
    if (!rst && dut.u_ld.ld_park && dut.u_ld.ld_park_sig != '0) begin
      automatic int s = int'(dut.u_ld.l2_slot_reg);
      if (!ld_open.exists(s)) begin
        fail($sformatf("t2 parks slot %0d on stores with no request open", s));
      end else begin
        automatic load_t l = ld_open[s];
        automatic xlate_t x = ref_translate(l.va, 0);
        if (l.has_expect) begin
          x.fault = 0;
          x.line = l.expect_line;
        end
        if (x.fault) begin
          fail($sformatf("slot %0d va %h parks on stores, but its translation faults", s, l.va));
        end else begin
          for (int q = 0; q < SQ_DEPTH; q++)
            if (dut.u_ld.ld_park_sig[q] && !(sq_sig_valid[q] && age_younger(l.age, sq_age_model[q])
                                             && sq_sig_model[q][ref_sig(x.line)]
                                             && records_hold(q, x.line, span_first(l), span_last(l))))
              fail($sformatf("slot %0d bytes %h to %h of line %h parks on store %0d, which does not hold it", s,
                             span_first(l), span_last(l), x.line, q));
          park_checked++;
        end
      end
    end
  end

  // head slot and commit, as trk and the issue logic give them: the op of the head slot is
  // committed at random, and commit ages never move backwards
  always @(posedge clk) begin
    if (rst) begin
      s_commit_valid <= 0;
      commit_seen = 0;
      sent_order.delete();
    end else begin
      if (sent_order.size() != 0) slot_head <= SLOT_W'(sent_order[0]);
      s_commit_valid <= 0;
      if (sent_order.size() != 0 && !commit_hold && $urandom_range(0, 3) == 0) begin
        automatic bit [AGE_W-1:0] age = ld_open[sent_order[0]].age;
        if (!commit_seen || age_younger(age, commit_age_model)) begin
          s_commit_valid <= 1;
          s_commit_age <= age;
          commit_seen = 1;
          commit_age_model = age;
        end
      end
    end
  end

  // store driver and monitors
  store_t st_cur;

  always @(posedge clk) begin
    if (rst) begin
      streq_valid <= 0;
    end else begin
      begin
        automatic bit open = !streq_valid;
        if (streq_valid && streq_ready) begin
          automatic store_t t = st_cur;
          if (s_flush_valid && age_younger(t.age, s_flush_age)) t.kill_cycle = cycle;
          if (t.pass2) sp_expect.push_back(t);
          else p1_expect.push_back(t);
          open = 1;
        end else if (streq_valid && s_flush_valid && age_younger(st_cur.age, s_flush_age)) begin
          open = 1;
        end
        if (open) begin
          if (st_todo.size() > 0 && $urandom_range(0, 99) < 80) begin
            st_cur = st_todo.pop_front();
            streq_valid <= 1;
            streq_age <= st_cur.age;
            streq_pass2 <= st_cur.pass2;
            streq_kind <= st_cur.kind;
            streq_vaddr <= st_cur.va;
            streq_vend <= st_cur.vend;
            streq_elem <= VL_W'(st_cur.elem);
            streq_sq <= SQ_W'(st_cur.sq);
            streq_last <= st_cur.last;
            streq_ofs <= 6'(st_cur.va);
            streq_map <= {32'(st_cur.elem), 32'(st_cur.va)};
            streq_count <= COUNT_W'(st_cur.elem);
            streq_emap <= st_cur.emap;
            streq_seg <= VL_W'(st_cur.elem / 2);
            streq_field <= 3'(st_cur.elem % 2);
          end else begin
            streq_valid <= 0;
          end
        end
      end

      if (p1_valid) begin
        store_t t;
        xlate_t x;
        while (p1_expect.size() > 0 && p1_expect[0].kill_cycle >= 0 && p1_expect[0].kill_cycle < cycle)
          void'(p1_expect.pop_front());
        checks++;
        if (p1_expect.size() == 0) begin
          fail("p1 result with none expected");
        end else begin
          t = p1_expect.pop_front();
          x = ref_translate(t.va, 1);
          if (t.kind == `DVL_REQ_MISALIGN) begin
            x.fault = 1;
            x.cause = `DVL_CAUSE_ST_MISALIGN;
          end else if (t.kind == `DVL_REQ_END) begin
            x.fault = 0;
          end
          if (p1_elem != VL_W'(t.elem) || p1_tval != t.va || p1_va_lo != t.va || p1_va_hi != t.vend
              || p1_last != t.last || p1_sq != SQ_W'(t.sq) || p1_seg != VL_W'(t.elem / 2))
            fail($sformatf("p1 payload for elem %0d", t.elem));
          if (p1_fault != x.fault || (x.fault && p1_cause != x.cause))
            fail($sformatf("p1 va %h: fault %0d cause %0d, expected %0d %0d", t.va, p1_fault, p1_cause, x.fault, x.cause));
          if (!x.fault && t.kind == `DVL_REQ_LINE && int'(p1_sig_idx) != ref_sig(x.line))
            fail($sformatf("p1 va %h: signature %0d, expected %0d", t.va, p1_sig_idx, ref_sig(x.line)));
          if (!x.fault && t.kind == `DVL_REQ_LINE && u64'(p1_pa_line) != x.line)
            fail($sformatf("p1 va %h: line %h, expected %h", t.va, p1_pa_line, x.line));
          stores_done++;
        end
      end

      if (sp_valid && sp_new) sp_first = cycle;
      sp_new <= !sp_valid || sp_ready;
      if (sp_valid && sp_ready) begin
        store_t t;
        xlate_t x;
        while (sp_expect.size() > 0 && sp_expect[0].kill_cycle >= 0 && sp_expect[0].kill_cycle < cycle)
          void'(sp_expect.pop_front());
        checks++;
        if (sp_expect.size() == 0) begin
          fail("sp line with none expected");
        end else begin
          t = sp_expect.pop_front();
          x = ref_translate(t.va, 1);
          if (t.kind == `DVL_REQ_MISALIGN) begin
            x.fault = 1;
            x.cause = `DVL_CAUSE_ST_MISALIGN;
          end
          if (sp_age != t.age || sp_vaddr != t.va || sp_elem != VL_W'(t.elem) || sp_last != t.last
              || sp_map != {32'(t.elem), 32'(t.va)} || sp_seg != VL_W'(t.elem / 2) || sp_field != 3'(t.elem % 2)
              || sp_emap != t.emap)
            fail($sformatf("sp payload for elem %0d", t.elem));
          if (t.kind == `DVL_REQ_END) begin
            if (sp_fill != `DVL_FILL_END) fail($sformatf("sp end: fill %0d", sp_fill));
          end else if (x.fault) begin
            if (sp_fill != `DVL_FILL_FAULT || sp_cause != x.cause)
              fail($sformatf("sp va %h: fill %0d cause %0d, expected fault %0d", t.va, sp_fill, sp_cause, x.cause));
          end else if (sp_fill != `DVL_FILL_LIVE || u64'(sp_line) != x.line
                       || ((sp_first > last_table_write + 1) && sp_ni != x.ni)) begin
            fail($sformatf("sp va %h: fill %0d line %h ni %0d, expected %h %0d", t.va, sp_fill, sp_line, sp_ni, x.line,
                           x.ni));
          end
          stores_done++;
        end
      end
    end
  end

  // walker
  always @(posedge clk) begin
    if (rst) begin
      m_ptw_rsp_valid <= 0;
      walks.delete();
    end else begin
      m_ptw_rsp_valid <= 0;
      if (m_ptw_req_valid && m_ptw_req_ready) begin
        pending_t p;
        walk_req_log.push_back(u64'(m_ptw_req_vpn));
        p.id = int'(m_ptw_req_id);
        p.due = cycle + $urandom_range(1, walk_lat_max);
        p.result = walk_lookup(u64'(m_ptw_req_vpn));
        walks.push_back(p);
      end
      if ((!walker_hold || walker_allow > 0) && walks.size() > 0) begin
        automatic int ready[$];
        for (int i = 0; i < walks.size(); i++) if (walks[i].due <= cycle) ready.push_back(i);
        if (ready.size() > 0) begin
          automatic int k = ready[$urandom_range(0, ready.size() - 1)];
          if (walker_hold) walker_allow--;
          m_ptw_rsp_valid <= 1;
          m_ptw_rsp_id <= WALK_W'(walks[k].id);
          m_ptw_rsp_status <= walks[k].result.status;
          m_ptw_rsp_pte <= walks[k].result.pte;
          m_ptw_rsp_level <= walks[k].result.level;
          walks.delete(k);
          walks_done++;
        end
      end
      m_ptw_req_ready <= ($urandom_range(0, 99) < 75);
    end
  end

  // stimulus helpers

  bit [AGE_W-1:0] next_age = 8'd20;
  int random_flush = 0;

  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic apb_write(int addr, bit [31:0] data);
    @(posedge clk);
    s_apb_psel <= 1;
    s_apb_penable <= 0;
    s_apb_pwrite <= 1;
    s_apb_paddr <= 12'(addr);
    s_apb_pwdata <= data;
    @(posedge clk);
    s_apb_penable <= 1;
    @(posedge clk);
    s_apb_psel <= 0;
    s_apb_penable <= 0;
    s_apb_pwrite <= 0;
  endtask

  task automatic apb_read(int addr, output bit [31:0] data);
    @(posedge clk);
    s_apb_psel <= 1;
    s_apb_penable <= 0;
    s_apb_pwrite <= 0;
    s_apb_paddr <= 12'(addr);
    @(posedge clk);
    s_apb_penable <= 1;
    @(posedge clk);
    data = s_apb_prdata;
    s_apb_psel <= 0;
    s_apb_penable <= 0;
  endtask

  task automatic set_region(int n, bit en, bit ni, bit nl, bit ns, int size, u64 base);
    bit [31:0] rd;
    apb_write(16 * n + 4, 32'(base) & 32'hffff_f000);
    apb_write(16 * n + 8, 32'(base >> 32) & 32'h0000_ffff);
    apb_write(16 * n, {18'd0, 6'(size), 4'd0, ns, nl, ni, en});
    region_en[n] = en;
    region_ni[n] = ni;
    region_noload[n] = nl;
    region_nostore[n] = ns;
    region_size[n] = size;
    region_base[n] = base & 64'hffff_ffff_f000;
    apb_read(16 * n, rd);
    if (rd != {18'd0, 6'(size), 4'd0, ns, nl, ni, en}) fail($sformatf("region %0d ctrl reads %h", n, rd));
    apb_read(16 * n + 4, rd);
    if (rd != (32'(base) & 32'hffff_f000)) fail($sformatf("region %0d base_lo reads %h", n, rd));
    apb_read(16 * n + 8, rd);
    if (rd != (32'(base >> 32) & 32'hffff)) fail($sformatf("region %0d base_hi reads %h", n, rd));
  endtask

  task automatic wait_quiet(int limit = 20000);
    int n = 0;
    while (n < limit && (ld_todo.size() > 0 || ld_open.size() > 0 || st_todo.size() > 0 || !idle || ldreq_valid
                         || streq_valid || walks.size() > 0)) begin
      step();
      n++;
    end
    step(2);
    if (n >= limit) begin
      fail($sformatf("no progress: todo %0d open %0d stores %0d idle %0d walks %0d", ld_todo.size(), ld_open.size(),
                     st_todo.size(), idle, walks.size()));
      foreach (ld_open[s]) $display("  open slot %0d va %h age %0d kill %0d", s, ld_open[s].va, ld_open[s].age,
                                    ld_open[s].kill_cycle);
      $finish;
    end
    // every store result that was not killed came out
    foreach (p1_expect[i]) if (p1_expect[i].kill_cycle < 0) fail($sformatf("p1 missing for va %h", p1_expect[i].va));
    foreach (sp_expect[i]) if (sp_expect[i].kill_cycle < 0) fail($sformatf("sp missing for va %h", sp_expect[i].va));
    p1_expect.delete();
    sp_expect.delete();
  endtask

  task automatic sfence(bit rs1, u64 va, bit rs2, int asid);
    @(posedge clk);
    s_sfence_valid <= 1;
    s_sfence_rs1_valid <= rs1;
    s_sfence_vaddr <= va;
    s_sfence_rs2_valid <= rs2;
    s_sfence_asid <= 16'(asid);
    @(posedge clk);
    while (!s_sfence_ready) @(posedge clk);
    s_sfence_valid <= 0;
  endtask

  // flush every op younger than age; the killed requests become dead or vanish
  task automatic flush(bit [AGE_W-1:0] age);
    if (commit_seen && age_younger(commit_age_model, age)) age = commit_age_model;
    @(posedge clk);
    s_flush_valid <= 1;
    s_flush_age <= age;
    @(posedge clk);
    s_flush_valid <= 0;
  endtask

  always @(posedge clk) begin
    if (s_flush_valid) begin
      flushes++;
      foreach (ld_open[s]) if (age_younger(ld_open[s].age, s_flush_age) && ld_open[s].kill_cycle < 0) ld_open[s].kill_cycle = cycle;
      foreach (p1_expect[i]) if (age_younger(p1_expect[i].age, s_flush_age) && p1_expect[i].kill_cycle < 0) p1_expect[i].kill_cycle = cycle;
      foreach (sp_expect[i]) if (age_younger(sp_expect[i].age, s_flush_age) && sp_expect[i].kill_cycle < 0) sp_expect[i].kill_cycle = cycle;
      // requests not yet accepted are withdrawn
      for (int i = ld_todo.size() - 1; i >= 0; i--) if (age_younger(ld_todo[i].age, s_flush_age)) ld_todo.delete(i);
      for (int i = st_todo.size() - 1; i >= 0; i--) if (age_younger(st_todo[i].age, s_flush_age)) st_todo.delete(i);
    end
    if (cancel_valid) begin
      foreach (ld_open[s]) if (ld_open[s].age == cancel_age && ld_open[s].kill_cycle < 0) ld_open[s].kill_cycle = cycle;
      for (int i = ld_todo.size() - 1; i >= 0; i--) if (ld_todo[i].age == cancel_age) ld_todo.delete(i);
    end
  end

  // address pools

  u64 vpn_pool[$];
  int pool_pages;

  function automatic u64 rand_ppn();
    u64 r = {$urandom(), $urandom()};
    return r & ((u64'(1) << (PA_W - 12)) - 1);
  endfunction

  function automatic u64 va_of(u64 vpn, int ofs);
    u64 va = (vpn << 12) | u64'(ofs);
    int top = (csr_satp_mode == `DVL_SATP_SV39) ? 39 : 48;
    if (va[top-1]) va |= ~((u64'(1) << top) - 1);
    return va;
  endfunction

  // random page tables over a few clusters of 4 KB pages and superpages
  task automatic build_tables(bit sv39);
    table4k.delete();
    table2m.delete();
    table1g.delete();
    fault4k.delete();
    vpn_pool.delete();
    for (int c = 0; c < 6; c++) begin
      u64 base = (u64'($urandom()) << 6) & (sv39 ? 64'h7ff_fff0 : 64'hf_ffff_fff0);
      for (int i = 0; i < 12; i++) begin
        u64 vpn = base + u64'(i);
        int kind = $urandom_range(0, 99);
        bit r = ($urandom_range(0, 9) < 8);
        bit w = r && ($urandom_range(0, 9) < 7);
        if (kind < 4) fault4k[vpn] = `DVL_PTW_PAGE_FAULT;
        else if (kind < 7) fault4k[vpn] = `DVL_PTW_ACCESS_FAULT;
        else if (kind < 9) ;
        else if (kind < 11) table4k[vpn] = make_pte(rand_ppn() | (u64'(1) << (PA_W - 12)), 1, 1, 0, 0, 0, 1, 1);
        else table4k[vpn] = make_pte(rand_ppn(), r, w, $urandom_range(0, 1), $urandom_range(0, 9) < 2,
                                     $urandom_range(0, 9) < 2, $urandom_range(0, 9) < 9, $urandom_range(0, 9) < 8);
        vpn_pool.push_back(vpn);
      end
    end
    for (int c = 0; c < 3; c++) begin
      u64 vpn2 = (u64'($urandom()) << 9) & (sv39 ? 64'h7ff_fe00 : 64'hf_ffff_fe00);
      table2m[vpn2>>9] = make_pte(rand_ppn() & ~u64'(511), 1, $urandom_range(0, 1), 0, 0, 0, 1, 1);
      for (int i = 0; i < 6; i++) vpn_pool.push_back(vpn2 + u64'($urandom_range(0, 511)));
    end
    begin
      u64 vpn1 = (u64'($urandom()) << 18) & (sv39 ? 64'h7fc_0000 : 64'hf_fffc_0000);
      table1g[vpn1>>18] = make_pte(rand_ppn() & ~u64'(18'h3ffff), 1, 1, 0, 0, 1, 1, 1);
      for (int i = 0; i < 6; i++) vpn_pool.push_back(vpn1 + u64'($urandom_range(0, 262143)));
    end
    for (int i = 0; i < 4; i++) vpn_pool.push_back(u64'($urandom()) & (sv39 ? 64'h7ff_ffff : 64'hf_ffff_ffff));
  endtask

  function automatic u64 rand_va();
    int r = $urandom_range(0, 99);
    u64 vpn = vpn_pool[$urandom_range(0, vpn_pool.size() - 1)];
    u64 va = va_of(vpn, $urandom_range(0, 4095));
    if (r < 3) va ^= u64'(1) << $urandom_range(50, 62);
    return va;
  endfunction

  function automatic bit [AGE_W-1:0] new_age();
    next_age = next_age + 1;
    return next_age;
  endfunction

  // distance from the oldest age in use to the next new age
  function automatic int age_span();
    int span = 0;
    foreach (ld_open[s])
      if (ld_open[s].kill_cycle < 0 && int'(AGE_W'(next_age - ld_open[s].age)) > span)
        span = int'(AGE_W'(next_age - ld_open[s].age));
    foreach (ld_todo[i]) if (int'(AGE_W'(next_age - ld_todo[i].age)) > span) span = int'(AGE_W'(next_age - ld_todo[i].age));
    foreach (st_todo[i]) if (int'(AGE_W'(next_age - st_todo[i].age)) > span) span = int'(AGE_W'(next_age - st_todo[i].age));
    foreach (p1_expect[i])
      if (p1_expect[i].kill_cycle < 0 && int'(AGE_W'(next_age - p1_expect[i].age)) > span)
        span = int'(AGE_W'(next_age - p1_expect[i].age));
    for (int q = 0; q < SQ_DEPTH; q++)
      if (sq_sig_valid[q] && int'(AGE_W'(next_age - sq_age_model[q])) > span) span = int'(AGE_W'(next_age - sq_age_model[q]));
    return span;
  endfunction

  // a random mix on both ports, with flushes, cancels and signature drops
  task automatic random_traffic(int ops);
    for (int op = 0; op < ops; op++) begin
      bit [AGE_W-1:0] age;
      int r;
      // Every age in use stays within the window of the age compare, so a request parked on
      // older stores or a commit holds back new ops once it falls far behind.
      begin
        int waited = 0;
        while (age_span() > (1 << (AGE_W - 1)) - 32) begin
          sq_sig_valid <= 0;
          step();
          waited++;
          if (waited > 20000) begin
            fail($sformatf("ages in use span %0d and do not drain", age_span()));
            $finish;
          end
        end
      end
      age = new_age();
      r = $urandom_range(0, 99);
      if (r < 60) begin
        int n = $urandom_range(1, 6);
        for (int i = 0; i < n; i++) begin
          int k = $urandom_range(0, 99);
          bit [1:0] kind = (k < 80) ? `DVL_REQ_LINE : (k < 87) ? `DVL_REQ_PREFETCH : (k < 92) ? `DVL_REQ_MISALIGN : `DVL_REQ_END;
          void'(push_load(age, kind, rand_va()));
        end
      end else begin
        // a byte-map op walks lines upwards from a start near the end of a page now and then, so
        // its pass 2 crosses pages, and ends in a misaligned or end request at times
        bit emap = $urandom_range(0, 1);
        int n = emap ? $urandom_range(1, 4) : $urandom_range(1, 8);
        bit pass2 = $urandom_range(0, 1);
        u64 line_va = rand_va() & ~u64'(63);
        if (!emap && $urandom_range(0, 3) == 0) line_va |= u64'(64 * $urandom_range(61, 63));
        for (int i = 0; i < n; i++) begin
          store_t t;
          int k = $urandom_range(0, 99);
          t.age = age;
          t.pass2 = pass2;
          t.emap = emap;
          t.kind = (k < 85) ? `DVL_REQ_LINE : (k < 92) ? `DVL_REQ_MISALIGN : `DVL_REQ_END;
          t.va = emap ? rand_va() : line_va + u64'(64 * i) + u64'($urandom_range(0, 63));
          if (!emap && i < n - 1) t.kind = `DVL_REQ_LINE;
          t.vend = t.va + u64'($urandom_range(0, 63));
          t.elem = $urandom_range(0, 255);
          t.sq = $urandom_range(0, SQ_DEPTH - 1);
          t.last = (i == n - 1);
          t.kill_cycle = -1;
          st_todo.push_back(t);
        end
      end
      // bound the requests queued ahead of the ports
      begin
        int waited = 0;
        while (ld_todo.size() + st_todo.size() > 16) begin
          step();
          waited++;
          // the fake stores complete over time
          if ($urandom_range(0, 99) < 2) sq_sig_valid[$urandom_range(0, SQ_DEPTH - 1)] <= 0;
          if (waited > 20000) begin
            fail("load or store port stopped accepting");
            $finish;
          end
        end
      end
      step($urandom_range(0, 2));
      if (random_flush > 0 && $urandom_range(0, 999) < random_flush) begin
        bit [AGE_W-1:0] f = next_age - AGE_W'($urandom_range(0, 6));
        if (commit_seen && age_younger(commit_age_model, f)) f = commit_age_model;
        flush(f);
        next_age = f;
      end
      if (random_flush > 0 && $urandom_range(0, 999) < random_flush && ld_open.size() > 0) begin
        int s;
        void'(ld_open.first(s));
        @(posedge clk);
        cancel_valid <= 1;
        cancel_age <= ld_open[s].age;
        @(posedge clk);
        cancel_valid <= 0;
      end
      if ($urandom_range(0, 99) < 3) begin
        int q = $urandom_range(0, SQ_DEPTH - 1);
        sq_sig_valid[q] <= 0;
      end
    end
    step(200);
    sq_sig_valid <= 0;
    wait_quiet();
  endtask

  // older stores with random signatures, armed while the unit is quiet. A quarter of them cover
  // more pages than they have records, and the others record pages the traffic uses, with random
  // byte ranges.
  task automatic arm_stores(int density);
    for (int q = 0; q < SQ_DEPTH; q++) begin
      sq_age_model[q] = next_age - AGE_W'(q) ;
      for (int b = 0; b < SIG_W; b++) sq_sig_model[q][b] = ($urandom_range(0, 99) < density);
      sq_sig_age[q*AGE_W+:AGE_W] <= sq_age_model[q];
      sq_sig[q*SIG_W+:SIG_W] <= sq_sig_model[q];
      sq_many_model[q] = ($urandom_range(0, 3) == 0);
      for (int p = 0; p < SQ_PAGES; p++) begin
        automatic xlate_t x = ref_translate(rand_va(), 0);
        automatic int a = $urandom_range(0, 4095);
        automatic int b = $urandom_range(0, 4095);
        sq_page_valid_model[q][p] = !x.fault && (p == 0 || sq_page_valid_model[q][p-1]) && ($urandom_range(0, 4) != 0);
        sq_page_model[q][p] = x.line >> 6;
        sq_lo_model[q][p] = (a < b) ? a : b;
        sq_hi_model[q][p] = (a < b) ? b : a;
      end
      drive_records(q);
    end
    sq_sig_valid <= '1;
    next_age = next_age + 2;
    step(2);
  endtask

  // directed cases

  task automatic expect_load(u64 va, bit [AGE_W-1:0] age);
    void'(push_load(age, `DVL_REQ_LINE, va));
  endtask

  task automatic expect_old(u64 va, u64 line);
    load_t l;
    l.age = new_age();
    l.kind = `DVL_REQ_LINE;
    l.va = va;
    l.kill_cycle = -1;
    l.has_expect = 1;
    l.expect_line = line;
    l.sent = -1;
    ld_todo.push_back(l);
  endtask

  task automatic sfence_cases();
    u64 vpn_a = 64'h1234_0;
    u64 vpn_b = 64'h1234_5;
    u64 va_a = vpn_a << 12;
    u64 va_b = vpn_b << 12;
    u64 ppn_old = 64'h111;
    u64 line_old;
    $display("[tb] sfence on resident entries");
    table4k.delete();
    table2m.delete();
    table1g.delete();
    fault4k.delete();
    sfence(0, 0, 0, 0);
    // by address
    table4k[vpn_a] = make_pte(ppn_old, 1, 1, 0, 0, 0, 1, 1);
    table4k[vpn_b] = make_pte(64'h222, 1, 1, 0, 0, 1, 1, 1);
    expect_load(va_a, new_age());
    expect_load(va_b, new_age());
    wait_quiet();
    line_old = (ppn_old << 6);
    table4k[vpn_a] = make_pte(64'h333, 1, 1, 0, 0, 0, 1, 1);
    sfence(1, va_b + 64'h4000, 0, 0);
    expect_old(va_a, line_old);
    wait_quiet();
    sfence(1, va_a, 0, 0);
    expect_load(va_a, new_age());
    wait_quiet();
    // by asid, global entries survive
    table4k[vpn_a] = make_pte(64'h444, 1, 1, 0, 0, 0, 1, 1);
    table4k[vpn_b] = make_pte(64'h555, 1, 1, 0, 0, 1, 1, 1);
    sfence(0, 0, 1, csr_asid);
    expect_load(va_a, new_age());
    expect_old(va_b, u64'(64'h222) << 6);
    wait_quiet();
    // by address and asid on the global entry leaves it, then everything
    sfence(1, va_b, 1, csr_asid);
    expect_old(va_b, u64'(64'h222) << 6);
    wait_quiet();
    sfence(1, va_b, 0, 0);
    expect_load(va_b, new_age());
    wait_quiet();
    table4k[vpn_a] = make_pte(64'h666, 1, 1, 0, 0, 0, 1, 1);
    table4k[vpn_b] = make_pte(64'h777, 1, 1, 0, 0, 1, 1, 1);
    sfence(0, 0, 0, 0);
    expect_load(va_a, new_age());
    expect_load(va_b, new_age());
    wait_quiet();

    $display("[tb] sfence during walks");
    for (int variant = 0; variant < 4; variant++) begin
      u64 vpn = 64'h2345_0 + u64'(variant * 16);
      table4k[vpn] = make_pte(64'h800 + u64'(variant), 1, 1, 0, 0, 0, 1, 1);
      walker_hold = 1;
      expect_load(vpn << 12, new_age());
      begin
        store_t t;
        t.age = new_age();
        t.pass2 = 0;
        t.kind = `DVL_REQ_LINE;
        t.va = (vpn << 12) | 64'h40;
        t.vend = t.va + 7;
        t.elem = 3;
        t.sq = 0;
        t.last = 1;
        t.kill_cycle = -1;
        st_todo.push_back(t);
      end
      step(30);
      if (walks.size() == 0) fail("walk not requested");
      table4k[vpn] = make_pte(64'h900 + u64'(variant), 1, 1, 0, 0, 0, 1, 1);
      sfence(variant[0], vpn << 12, variant[1], csr_asid);
      step(3);
      walker_hold = 0;
      wait_quiet();
    end

    $display("[tb] superpage over resident 4 KB entries");
    begin
      u64 vpn2 = 64'h3456_00 & ~u64'(511);
      int flushes_before = multi_flushes;
      for (int i = 0; i < 4; i++) table4k[vpn2+u64'(i)] = make_pte(64'ha00 + u64'(i), 1, 1, 0, 0, 0, 1, 1);
      for (int i = 0; i < 4; i++) expect_load((vpn2 + u64'(i)) << 12, new_age());
      wait_quiet();
      for (int i = 0; i < 4; i++) table4k.delete(vpn2 + u64'(i));
      table2m[vpn2>>9] = make_pte(64'h40000, 1, 1, 0, 0, 0, 1, 1);
      sfence(1, vpn2 << 12, 0, 0);
      expect_load(vpn2 << 12, new_age());
      wait_quiet();
      for (int i = 1; i < 4; i++) expect_load(((vpn2 + u64'(i)) << 12) | 64'h80, new_age());
      wait_quiet();
      if (multi_flushes == flushes_before) fail("no multi-hit flush seen");
      table2m.delete(vpn2 >> 9);
    end
  endtask

  // A load of the bytes from va to vend_ofs in its line, and one older store with the signature bit
  // of the line, record 0 on the line's page or the next one and record 1 (when valid) on the
  // line's page, each with the byte range given as page offsets. The model decides the park, and
  // a directed case names the outcome it was written for (expect_park below 0 names none). A cold
  // case fences the page first, so the load walks and reaches the store check from the park queue.
  task automatic record_case(u64 va, int vend_ofs, bit other0, int lo0, int hi0, bit valid1, int lo1, int hi1,
                             bit many, int expect_park, bit cold = 0);
    bit [AGE_W-1:0] store_age = new_age();
    bit [AGE_W-1:0] load_age = new_age();
    xlate_t x = ref_translate(va, 0);
    int first = int'(va & 12'hfff);
    int last = int'(va & 12'hfc0) + vend_ofs;
    bit model_park;
    int seen_before;
    sq_age_model[0] = store_age;
    sq_sig_model[0] = '0;
    sq_sig_model[0][ref_sig(x.line)] = 1;
    sq_many_model[0] = many;
    sq_page_valid_model[0][0] = 1;
    sq_page_model[0][0] = (x.line >> 6) ^ u64'(other0);
    sq_lo_model[0][0] = lo0;
    sq_hi_model[0][0] = hi0;
    for (int p = 1; p < SQ_PAGES; p++) begin
      sq_page_valid_model[0][p] = valid1 && p == 1;
      sq_page_model[0][p] = x.line >> 6;
      sq_lo_model[0][p] = lo1;
      sq_hi_model[0][p] = hi1;
    end
    model_park = records_hold(0, x.line, first, last);
    if (expect_park >= 0 && int'(model_park) != expect_park)
      fail($sformatf("record case bytes %h to %h: the model gives park %0d, the case was written for %0d", first, last,
                     model_park, expect_park));
    if (cold) sfence(1, va, 0, 0);
    drive_records(0);
    sq_sig_age[0+:AGE_W] <= store_age;
    sq_sig[0+:SIG_W] <= sq_sig_model[0];
    sq_sig_valid <= 1;
    step(2);
    void'(push_load(load_age, `DVL_REQ_LINE, va, vend_ofs));
    seen_before = loads_done;
    step(cold ? 120 : 60);
    if (model_park && loads_done != seen_before)
      fail($sformatf("load of line %h bytes %h to %h went out past an older store whose records hold it", x.line,
                     first, last));
    else if (!model_park && loads_done == seen_before)
      fail($sformatf("load of line %h bytes %h to %h waits on an older store whose records miss it", x.line, first,
                     last));
    else if (model_park) park_sig_seen++;
    sq_sig_valid <= 0;
    wait_quiet();
  endtask

  // a page offset on or next to either end of a span, or anywhere in the page
  function automatic int near_byte(int first, int last);
    int pick[5] = '{first - 1, first, last, last + 1, $urandom_range(0, 4095)};
    int b = pick[$urandom_range(0, 4)];
    return (b < 0) ? 0 : (b > 4095) ? 4095 : b;
  endfunction

  task automatic park_cases();
    u64 vpn = 64'h4567_0;
    bit [AGE_W-1:0] age;
    $display("[tb] flush and cancel of parked requests");
    table4k[vpn] = make_pte(64'hb00, 1, 1, 0, 0, 0, 1, 1);
    table4k[vpn+1] = make_pte(64'hb01, 1, 1, 0, 0, 0, 1, 1);
    walker_hold = 1;
    age = new_age();
    for (int i = 0; i < 3; i++) void'(push_load(age, `DVL_REQ_LINE, (vpn << 12) | u64'(i * 64)));
    begin
      bit [AGE_W-1:0] young = new_age();
      for (int i = 0; i < 2; i++) void'(push_load(young, `DVL_REQ_LINE, ((vpn + 1) << 12) | u64'(i * 64)));
      step(30);
      flush(age);
    end
    step(10);
    @(posedge clk);
    cancel_valid <= 1;
    cancel_age <= age;
    @(posedge clk);
    cancel_valid <= 0;
    step(5);
    walker_hold = 0;
    wait_quiet();

    $display("[tb] signature parking");
    begin
      xlate_t x;
      int idx;
      bit [AGE_W-1:0] store_age = new_age();
      bit [AGE_W-1:0] load_age = new_age();
      int seen_before;
      table4k[vpn+2] = make_pte(64'hc00, 1, 1, 0, 0, 0, 1, 1);
      x = ref_translate((vpn + 2) << 12, 0);
      idx = ref_sig(x.line);
      sq_age_model[0] = store_age;
      sq_sig_model[0] = '0;
      sq_sig_model[0][idx] = 1;
      sq_many_model[0] = 0;
      sq_page_valid_model[0][0] = 1;
      sq_page_model[0][0] = x.line >> 6;
      sq_lo_model[0][0] = 0;
      sq_hi_model[0][0] = 255;
      for (int p = 1; p < SQ_PAGES; p++) sq_page_valid_model[0][p] = 0;
      drive_records(0);
      sq_sig_age[0+:AGE_W] <= store_age;
      sq_sig[0+:SIG_W] <= sq_sig_model[0];
      sq_sig_valid <= 1;
      step(2);
      void'(push_load(load_age, `DVL_REQ_LINE, (vpn + 2) << 12, 63));
      seen_before = loads_done;
      step(60);
      if (loads_done != seen_before) fail("load went out past an older store with its signature");
      else park_sig_seen++;
      sq_sig_valid <= 0;
      wait_quiet();

      // The same signature bit with records around the load's bytes, 148 to 15f of the page: a park
      // is expected only where a record shares a byte with them, or the store is marked many.
      begin
        u64 va = ((vpn + 2) << 12) | 64'h148;
        u64 one = ((vpn + 2) << 12) | 64'h150;
        u64 top = ((vpn + 2) << 12) | 64'hfc0;
        u64 bottom = (vpn + 2) << 12;
        record_case(va, 31, 1, 0, 4095, 0, 0, 0, 0, 0);
        record_case(va, 31, 0, 'h160, 'h7ff, 0, 0, 0, 0, 0);
        record_case(va, 31, 0, 'h000, 'h147, 0, 0, 0, 0, 0);
        record_case(va, 31, 1, 0, 4095, 1, 'h160, 'hfff, 0, 0);
        record_case(va, 31, 1, 0, 4095, 1, 'h100, 'h147, 0, 0);
        record_case(va, 31, 0, 'h15f, 'h7ff, 0, 0, 0, 0, 1);
        record_case(va, 31, 0, 'h000, 'h148, 0, 0, 0, 0, 1);
        record_case(va, 31, 1, 0, 4095, 1, 'h15f, 'h15f, 0, 1);
        record_case(va, 31, 1, 0, 4095, 1, 'h148, 'h148, 0, 1);
        record_case(va, 31, 1, 0, 4095, 1, 'h150, 'h151, 0, 1);
        record_case(va, 31, 0, 'h100, 'h7ff, 0, 0, 0, 0, 1);
        record_case(va, 31, 1, 0, 4095, 0, 0, 0, 1, 1);
        // one-byte loads
        record_case(one, 16, 0, 'h150, 'h150, 0, 0, 0, 0, 1);
        record_case(one, 16, 0, 'h151, 'hfff, 0, 0, 0, 0, 0);
        record_case(one, 16, 0, 'h000, 'h14f, 0, 0, 0, 0, 0);
        record_case(one, 16, 1, 0, 4095, 1, 'h14f, 'h151, 0, 1);
        // whole lines at either end of the page
        record_case(top, 63, 0, 'hfff, 'hfff, 0, 0, 0, 0, 1);
        record_case(top, 63, 0, 'h000, 'hfbf, 0, 0, 0, 0, 0);
        record_case(bottom, 63, 0, 'h03f, 'h03f, 0, 0, 0, 0, 1);
        record_case(bottom, 63, 0, 'h040, 'hfff, 0, 0, 0, 0, 0);
        // after a walk, from the park queue
        record_case(va, 31, 0, 'h15f, 'h7ff, 0, 0, 0, 0, 1, 1);
        record_case(va, 31, 0, 'h160, 'h7ff, 0, 0, 0, 0, 0, 1);
        record_case(one, 16, 0, 'h151, 'hfff, 0, 0, 0, 0, 0, 1);
        record_case(one, 16, 0, 'h14f, 'h150, 0, 0, 0, 0, 1, 1);
      end

      // random spans against records whose ends fall on or next to the span's first and last byte
      for (int n = 0; n < 120; n++) begin
        int first = $urandom_range(0, 4095);
        u64 va = ((vpn + 2) << 12) | u64'(first);
        int vend_ofs = rand_vend(va);
        int last = (first & 'hfc0) + vend_ofs;
        int lo0 = near_byte(first, last);
        int hi0 = near_byte(first, last);
        int lo1 = near_byte(first, last);
        int hi1 = near_byte(first, last);
        if (hi0 < lo0) begin
          int t = lo0;
          lo0 = hi0;
          hi0 = t;
        end
        if (hi1 < lo1) begin
          int t = lo1;
          lo1 = hi1;
          hi1 = t;
        end
        record_case(va, vend_ofs, $urandom_range(0, 3) == 0, lo0, hi0, $urandom_range(0, 1), lo1, hi1,
                    $urandom_range(0, 7) == 0, -1, $urandom_range(0, 1));
      end
      sq_many_model[0] = 0;
      drive_records(0);
    end
  endtask

  // Requests that find every walk slot busy take the freed slots oldest first. They arrive
  // youngest first, with two of one age, so the lowest park entry is never the oldest.
  task automatic slot_order_cases();
    u64 vpn = 64'h5a5a_0;
    int waiters = (NPARK - NWALK < 4) ? NPARK - NWALK : 4;
    bit [AGE_W-1:0] ages[3];
    int arrival[4] = '{2, 1, 0, 1};
    int expected[4] = '{2, 1, 3, 0};
    $display("[tb] walk slot waiters in age order");
    for (int k = 0; k < 3; k++) ages[k] = new_age();
    walker_hold = 1;
    for (int k = 0; k < NWALK; k++) begin
      table4k[vpn+u64'(k)] = make_pte(64'he00 + u64'(k), 1, 1, 0, 0, 0, 1, 1);
      expect_load((vpn + u64'(k)) << 12, new_age());
    end
    step(40);
    if (walks.size() != NWALK) fail($sformatf("%0d walks held, expected %0d", walks.size(), NWALK));
    for (int k = 0; k < waiters; k++) begin
      u64 page = vpn + 64'h100 + u64'(k);
      table4k[page] = make_pte(64'he80 + u64'(k), 1, 1, 0, 0, 0, 1, 1);
      expect_load(page << 12, ages[arrival[k]]);
    end
    step(40);
    walk_req_log.delete();
    // with fewer than four waiters the expected order keeps only those that arrived
    begin
      int n = 0;
      for (int e = 0; e < 4; e++) begin
        int k = expected[e];
        int waited = 0;
        if (k >= waiters) continue;
        walker_allow = 1;
        while (walk_req_log.size() == n && waited < 300) begin
          step();
          waited++;
        end
        checks++;
        if (walk_req_log.size() == n) fail($sformatf("no walk request after a freed slot (waiter %0d)", k));
        else if (walk_req_log[n] != vpn + 64'h100 + u64'(k))
          fail($sformatf("walk for vpn %h went out where waiter %0d (age %0d, vpn %h) was the oldest",
                         walk_req_log[n], k, ages[arrival[k]], vpn + 64'h100 + u64'(k)));
        n++;
      end
    end
    walker_allow = 0;
    walker_hold = 0;
    wait_quiet();
  endtask

  // More pages of one set and page slot than there are ways, and more superpages than
  // superpage entries, behind short walks. Fills then keep replacing entries that other
  // requests hit in T1.
  task automatic conflict_cases();
    u64 base = 64'h1357_0;
    u64 base2 = 64'h2468_00;
    u64 pages[$];
    $display("[tb] fills over entries hit in the same cycle");
    table4k.delete();
    table2m.delete();
    table1g.delete();
    fault4k.delete();
    sfence(0, 0, 0, 0);
    for (int k = 0; k < 2 * TLB_WAYS + 2; k++) begin
      u64 vpn = base + u64'(k * TLB_SETS * 4);
      table4k[vpn] = make_pte(rand_ppn(), 1, 1, 0, 0, 0, 1, 1);
      pages.push_back(vpn);
    end
    for (int k = 0; k < 2 * TLB_SP + 2; k++) begin
      u64 vpn2 = base2 + u64'(k * 512);
      table2m[vpn2>>9] = make_pte(rand_ppn() & ~u64'(511), 1, 1, 0, 0, 0, 1, 1);
      pages.push_back(vpn2 + u64'(k % 4));
    end
    walk_lat_max = 3;
    ready_pct = 95;
    for (int n = 0; n < 1500; n++) begin
      u64 vpn = pages[$urandom_range(0, pages.size() - 1)];
      void'(push_load(new_age(), `DVL_REQ_LINE, va_of(vpn, $urandom_range(0, 4095))));
      while (ld_todo.size() > 8) step();
    end
    wait_quiet();
    walk_lat_max = 20;
    ready_pct = 80;
    table2m.delete();
  endtask

  // A non-idempotent request waits for its slot to be the head and its op to be committed:
  // element 1 hits a non-idempotent page while element 0 waits for a walk, then a lone
  // request waits for a commit that is held back.
  task automatic ni_cases();
    u64 vpn = 64'h6789_0;
    bit [AGE_W-1:0] age;
    int seen_before;
    $display("[tb] non-idempotent loads");
    table4k[vpn] = make_pte(64'hd00, 1, 1, 0, 0, 0, 1, 1);
    table4k[vpn+1] = make_pte(64'hd01, 1, 1, 0, 0, 0, 1, 1);
    set_region(7, 1, 1, 0, 0, 12, u64'(64'hd01) << 12);
    expect_load((vpn + 1) << 12, new_age());
    wait_quiet();

    walker_hold = 1;
    age = new_age();
    void'(push_load(age, `DVL_REQ_LINE, vpn << 12));
    // element 1 enters with its op already committed
    while (!commit_seen || age_younger(age, commit_age_model)) step();
    void'(push_load(age, `DVL_REQ_LINE, ((vpn + 1) << 12) | 64'h40));
    seen_before = ni_seen;
    step(60);
    if (ni_seen != seen_before) fail("element 1 read its non-idempotent line while element 0 waited for a walk");
    walker_hold = 0;
    wait_quiet();
    if (ni_seen == seen_before) fail("element 1 never went out");

    commit_hold = 1;
    seen_before = ni_seen;
    void'(push_load(new_age(), `DVL_REQ_LINE, ((vpn + 1) << 12) | 64'h80));
    step(60);
    if (ni_seen != seen_before) fail("non-idempotent request went out before its op was committed");
    commit_hold = 0;
    wait_quiet();
    if (ni_seen == seen_before) fail("committed non-idempotent request never went out");
    set_region(7, 0, 0, 0, 0, 12, 0);
  endtask

  // one pass-2 byte-map store line in a page of the op
  task automatic push_store_line(bit [AGE_W-1:0] age, u64 va, bit emap, bit last);
    store_t t;
    t.age = age;
    t.pass2 = 1;
    t.kind = `DVL_REQ_LINE;
    t.va = va;
    t.vend = va + 7;
    t.elem = int'(va[11:6]);
    t.sq = 0;
    t.last = last;
    t.emap = emap;
    t.kill_cycle = -1;
    st_todo.push_back(t);
  endtask

  function automatic int walks_of(u64 vpn);
    int count = 0;
    foreach (walk_req_log[i]) if (walk_req_log[i] == vpn) count++;
    return count;
  endfunction

  task automatic store_page_cases();
    u64 vpn = 64'h4567_00;
    bit [AGE_W-1:0] age;
    $display("[tb] contiguous pass-2 stores translated once per page");
    table4k[vpn] = make_pte(64'hb00, 1, 1, 0, 0, 0, 1, 1);
    table4k[vpn+1] = make_pte(64'hb01, 1, 1, 0, 0, 0, 1, 1);
    // pages of the same set, twice as many as its ways for each of two rounds, which push the
    // first page out of the array whatever the victim and the free ways
    for (int k = 1; k <= 4 * TLB_WAYS; k++)
      table4k[vpn+u64'(k*TLB_SETS*4)] = make_pte(64'hc00 + u64'(k), 1, 1, 0, 0, 0, 1, 1);
    sfence(1, vpn << 12, 0, 0);
    sfence(1, (vpn + 1) << 12, 0, 0);
    walk_req_log.delete();
    age = new_age();
    push_store_line(age, vpn << 12, 0, 0);
    wait_quiet();
    if (walks_of(vpn) != 1) fail($sformatf("first line of the page: %0d walks, expected 1", walks_of(vpn)));
    for (int k = 1; k <= 2 * TLB_WAYS; k++) expect_load((vpn + u64'(k * TLB_SETS * 4)) << 12, new_age());
    wait_quiet();
    for (int i = 1; i < 8; i++) push_store_line(age, (vpn << 12) | u64'(64 * i), 0, 0);
    wait_quiet();
    if (walks_of(vpn) != 1)
      fail($sformatf("later lines of the held page walked again (%0d walks)", walks_of(vpn)));
    // an element-map line and a line of the next page are looked up
    push_store_line(age, (vpn << 12) | 64'h400, 1, 0);
    wait_quiet();
    if (walks_of(vpn) != 2) fail($sformatf("element-map line: %0d walks of its page, expected 2", walks_of(vpn)));
    push_store_line(age, ((vpn + 1) << 12) | 64'h40, 0, 1);
    wait_quiet();
    if (walks_of(vpn + 1) != 1) fail($sformatf("next page: %0d walks, expected 1", walks_of(vpn + 1)));
    // the same age after the last line of the pass starts a new held page
    for (int k = 2 * TLB_WAYS + 1; k <= 4 * TLB_WAYS; k++)
      expect_load((vpn + u64'(k * TLB_SETS * 4)) << 12, new_age());
    wait_quiet();
    push_store_line(age, (vpn << 12) | 64'h80, 0, 1);
    wait_quiet();
    if (walks_of(vpn) != 3) fail($sformatf("a new op of the same age: %0d walks of the page, expected 3", walks_of(vpn)));
    // A flush held over a whole pass drops the stale age of the last held page in the cycle
    // the op sets its own, which must stay held. The flush squashes nothing that is in flight.
    begin
      bit [AGE_W-1:0] live = new_age();
      bit [AGE_W-1:0] young = live + 8;
      int held_before;
      push_store_line(young, ((vpn + 1) << 12) | 64'h100, 0, 0);
      push_store_line(young, ((vpn + 1) << 12) | 64'h140, 0, 1);
      wait_quiet();
      if (commit_seen && age_younger(commit_age_model, live)) fail("commit age younger than the live store");
      held_before = held_lines;
      @(posedge clk);
      s_flush_valid <= 1;
      s_flush_age <= live;
      push_store_line(live, (vpn << 12) | 64'h200, 0, 0);
      push_store_line(live, (vpn << 12) | 64'h240, 0, 1);
      wait_quiet();
      s_flush_valid <= 0;
      if (held_lines != held_before + 1)
        fail($sformatf("under a flush of younger ages: %0d lines took the held page, expected 1", held_lines - held_before));
    end
    table4k.delete(vpn);
    table4k.delete(vpn + 1);
    for (int k = 1; k <= 4 * TLB_WAYS; k++) table4k.delete(vpn + u64'(k * TLB_SETS * 4));
  endtask

  task automatic attribute_cases();
    $display("[tb] attribute regions");
    // a region inside a superpage splits it
    begin
      u64 vpn2 = 64'h5678_00 & ~u64'(511);
      u64 ppn2 = 64'h80000;
      table2m[vpn2>>9] = make_pte(ppn2, 1, 1, 0, 0, 0, 1, 1);
      set_region(0, 1, 1, 0, 0, 12, (ppn2 + 5) << 12);
      set_region(1, 1, 0, 1, 0, 13, (ppn2 + 8) << 12);
      set_region(2, 1, 0, 0, 1, 14, (ppn2 + 12) << 12);
      for (int i = 0; i < 16; i++) expect_load((vpn2 + u64'(i)) << 12, new_age());
      for (int i = 0; i < 16; i++) begin
        store_t t;
        t.age = new_age();
        t.pass2 = i[0];
        t.kind = `DVL_REQ_LINE;
        t.va = ((vpn2 + u64'(i)) << 12) | 64'h100;
        t.vend = t.va + 3;
        t.elem = i;
        t.sq = 1;
        t.last = 1;
        t.kill_cycle = -1;
        st_todo.push_back(t);
      end
      wait_quiet();
      // a split slot goes with any address fence
      table2m[vpn2>>9] = make_pte(ppn2 + 512, 1, 1, 0, 0, 0, 1, 1);
      sfence(1, 64'h7777_0000, 0, 0);
      expect_load((vpn2 + 5) << 12, new_age());
      wait_quiet();
      table2m.delete(vpn2 >> 9);
    end
  endtask

  // test sequence

  initial begin
    int seed = SEED;
    bit [31:0] rd;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[tb] seed %0d", seed);
    for (int n = 0; n < 8; n++) begin
      region_en[n] = 0;
      region_size[n] = 12;
      region_base[n] = 0;
    end
    rst = 1;
    step(4);
    rst <= 0;
    step(2);

    apb_read(12'h0f0, rd);
    if (rd != 0) fail("unmapped offset reads non-zero");
    apb_read(12'h00c, rd);
    if (rd != 0) fail("unmapped offset 0xc reads non-zero");

    $display("[tb] sv39, random traffic");
    csr_satp_mode = `DVL_SATP_SV39;
    build_tables(1);
    set_region(3, 1, 1, 0, 0, 30, 0);
    set_region(4, 1, 0, 1, 0, 24, u64'(3) << 28);
    set_region(5, 1, 0, 0, 1, 16, u64'(5) << 32);
    arm_stores(10);
    random_traffic(400);

    $display("[tb] sv39, flushes and cancels");
    random_flush = 60;
    arm_stores(5);
    random_traffic(400);
    random_flush = 0;

    $display("[tb] sv48, user mode with sum and mxr");
    csr_satp_mode = `DVL_SATP_SV48;
    csr_priv = `DVL_PRIV_U;
    csr_asid = 7;
    step(2);
    build_tables(0);
    sfence(0, 0, 0, 0);
    arm_stores(8);
    random_traffic(300);
    csr_priv = `DVL_PRIV_S;
    csr_sum = 1;
    csr_mxr = 1;
    ready_pct = 40;
    walk_lat_max = 60;
    step(2);
    random_traffic(300);
    ready_pct = 80;
    walk_lat_max = 20;
    csr_sum = 0;
    csr_mxr = 0;

    $display("[tb] bare and machine mode");
    csr_satp_mode = `DVL_SATP_BARE;
    step(2);
    begin
      vpn_pool.delete();
      for (int i = 0; i < 20; i++) vpn_pool.push_back(u64'($urandom()) & ((u64'(1) << (PA_W - 12)) - 1));
      vpn_pool.push_back(u64'(1) << (PA_W - 12));
      vpn_pool.push_back(u64'(3) << 16);
      vpn_pool.push_back(u64'(5) << 20);
      arm_stores(10);
      random_traffic(200);
      csr_satp_mode = `DVL_SATP_SV48;
      csr_priv = `DVL_PRIV_M;
      step(2);
      random_traffic(100);
      csr_priv = `DVL_PRIV_S;
    end

    csr_satp_mode = `DVL_SATP_SV39;
    step(2);
    build_tables(1);
    sfence(0, 0, 0, 0);
    sq_sig_valid <= 0;
    step(2);
    sfence_cases();
    park_cases();
    slot_order_cases();
    conflict_cases();
    ni_cases();
    attribute_cases();
    store_page_cases();

    $display("[tb] table write during traffic");
    build_tables(1);
    sfence(0, 0, 0, 0);
    fork
      random_traffic(200);
      begin
        step(200);
        set_region(6, 1, 1, 0, 0, 40, 0);
        step(200);
        set_region(6, 0, 0, 0, 0, 12, 0);
      end
    join

    step(20);
    $display("[tb] %0d checks, %0d loads, %0d store results, %0d walks, %0d dead, %0d flushes, %0d multi-hit flushes",
             checks, loads_done, stores_done, walks_done, dead_seen, flushes, multi_flushes);
    if (checks < 1000) fail("too few checks");
    if (dead_seen == 0) fail("no dead fill seen");
    $display("[tb] %0d non-idempotent requests", ni_seen);
    if (ni_seen == 0) fail("no non-idempotent request seen");
    $display("[tb] %0d pass-2 lines took the held page of their op", held_lines);
    $display("[tb] %0d loads parked on a store signature, %0d lines went out past a signature hit outside the records",
             park_sig_seen, range_pass_seen);
    $display("[tb] %0d of them passed a record that holds their line but none of their bytes, %0d store parks checked",
             byte_pass_seen, park_checked);
    if (park_sig_seen < 2) fail("a load that should park on a store went out");
    if (range_pass_seen == 0) fail("no load line went out past a signature hit outside the records");
    if (byte_pass_seen == 0) fail("no load line went out past a record that holds its line but not its bytes");
    if (park_checked == 0) fail("no park on a store was checked");
    if (held_lines == 0) fail("no pass-2 line took a held page");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (3_000_000) @(posedge clk);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
