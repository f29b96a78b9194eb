`include "dvl_defs.vh"

module dvl_tlb_checker #(
    parameter TLB_SETS = 16,
    parameter TLB_WAYS = 4,
    parameter TLB_SP = 8,
    parameter NWALK = 2,
    parameter NPARK = 8,
    parameter NRP = 128,
    parameter SQ_DEPTH = 8,
    parameter SQ_PAGES = 2,
    parameter SIG_W = 32,
    parameter PA_W = 48,
    parameter AGE_W = 8,
    parameter SLOT_W = 7,
    parameter LINE_W = 42,
    parameter PARK_W = 3,
    parameter WALK_W = 1,
    parameter TAG_W = 30
) (
    input clk,
    input rst,
    input s_flush_valid,
    input cancel_valid,

    input                  ldreq_valid,
    input                  ldreq_ready,
    input [     AGE_W-1:0] ldreq_age,
    input [`DVL_REQ_W-1:0] ldreq_kind,
    input [          63:0] ldreq_vaddr,
    input [           5:0] ldreq_vend_ofs,
    input [    SLOT_W-1:0] ldreq_slot,

    input                   tk_valid,
    input                   tk_ready,
    input [      AGE_W-1:0] tk_age,
    input [     SLOT_W-1:0] tk_slot,
    input [`DVL_FILL_W-1:0] tk_fill,
    input [     LINE_W-1:0] tk_line,
    input                   tk_ni,
    input [     SLOT_W-1:0] slot_head,

    input [SQ_DEPTH-1:0] sq_sig_valid,
    input [SQ_DEPTH*AGE_W-1:0] sq_sig_age,
    input [SQ_DEPTH*SIG_W-1:0] sq_sig,
    input [SQ_DEPTH*SQ_PAGES-1:0] sq_page_valid,
    input [SQ_DEPTH*SQ_PAGES*(LINE_W-6)-1:0] sq_page,
    input [SQ_DEPTH*SQ_PAGES*12-1:0] sq_page_lo,
    input [SQ_DEPTH*SQ_PAGES*12-1:0] sq_page_hi,
    input [SQ_DEPTH-1:0] sq_many,
    input ld_t2_park,
    input [SQ_DEPTH-1:0] ld_t2_park_sig,
    input ld_t2_live,
    input [AGE_W-1:0] ld_t2_age,
    input [LINE_W-1:0] ld_t2_line,
    input                   s_commit_valid,
    input [      AGE_W-1:0] s_commit_age,

    input        streq_valid,
    input        streq_ready,
    input [63:0] streq_vaddr,
    input [AGE_W-1:0] streq_age,
    input [`DVL_REQ_W-1:0] streq_kind,
    input [AGE_W-1:0] s_flush_age,
    input        p1_valid,
    input        p1_fault,

    input                   sp_valid,
    input                   sp_ready,
    input [      AGE_W-1:0] sp_age,
    input [`DVL_FILL_W-1:0] sp_fill,
    input [     LINE_W-1:0] sp_line,
    input                  st_emit,
    input                  st_pass2,
    input                  st_emap,
    input [`DVL_REQ_W-1:0] st_kind,
    input                  st_last,
    input [     AGE_W-1:0] st_age,
    input [          51:0] st_vpage,
    input                  st_reuse,
    input [`DVL_FILL_W-1:0] st_fill,
    input [     LINE_W-1:0] st_line,
    input                  st_fault,
    input [    LINE_W-7:0] st_page,
    input                  st_ni,
    input                  table_write,

    input              s_sfence_valid,
    input              s_sfence_ready,
    input [      63:0] s_sfence_vaddr,
    input [             3:0] csr_satp_mode,
    input [`DVL_ASID_W-1:0] csr_asid,
    input [             1:0] csr_priv,
    input                    csr_sum,
    input                    csr_mxr,
    input              s_apb_psel,
    input              s_apb_penable,
    input              s_apb_pready,

    input                  m_ptw_req_valid,
    input                  m_ptw_req_ready,
    input [    WALK_W-1:0] m_ptw_req_id,
    input [`DVL_VPN_W-1:0] m_ptw_req_vpn,
    input                  m_ptw_rsp_valid,
    input [    WALK_W-1:0] m_ptw_rsp_id,

    input [           NWALK-1:0] walk_busy,
    input [           NWALK-1:0] walk_sent,
    input [           NWALK-1:0] walk_inval,
    input [NWALK*`DVL_VPN_W-1:0] walk_vpn,
    input                        f1_valid,
    input [          WALK_W-1:0] f1_id,

    input              park_alloc,
    input [PARK_W-1:0] park_alloc_index,
    input [ NPARK-1:0] park_own,
    input              park_valid,
    input [PARK_W-1:0] park_index,
    input [ NPARK-1:0] park_parked,

    input                                   fill_valid,
    input [`DVL_VPN_W-1:0]                  fill_vpn,
    input                                   fill_global,
    input [1:0]                             fill_level,
    input                                   fill_split,
    input                                   fence_valid,
    input                                   fence_rs1_valid,
    input [`DVL_VPN_W-1:0]                  fence_vpn,
    input                                   fence_rs2_valid,
    input [`DVL_ASID_W-1:0]                 fence_asid,
    input                                   flush_all,
    input [2*`DVL_VPN_W-1:0]                lookup_vpn,
    input [2*TLB_WAYS-1:0]                  lookup_way_hit,
    input [2*TLB_SP-1:0]                    lookup_sp_hit,
    input [2*TLB_WAYS-1:0]                  read_way,
    input [2*TLB_SP-1:0]                    read_sp,
    input [TLB_SETS*TLB_WAYS*4-1:0]         slot_split,
    input [TLB_SETS*TLB_WAYS*4-1:0]         slot_valid,
    input [TLB_SETS*TLB_WAYS*TAG_W-1:0]     tag,
    input [TLB_SETS*TLB_WAYS-1:0]           global_bit,
    input [TLB_SETS*TLB_WAYS*`DVL_ASID_W-1:0] asid,
    input [TLB_SP-1:0]                      sp_valid_bits,
    input [TLB_SP*`DVL_VPN_W-1:0]           sp_vpn,
    input [TLB_SP*2-1:0]                    sp_level,
    input [TLB_SP-1:0]                      sp_global,
    input [TLB_SP*`DVL_ASID_W-1:0]          sp_asid
);

  `include "dvl_func.vh"

  localparam ENTRIES = TLB_SETS * TLB_WAYS;
  localparam VPN_W = `DVL_VPN_W;
  localparam ASID_W = `DVL_ASID_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // commit point, kept apart from the design
  reg committed_any;
  reg [AGE_W-1:0] committed_age;

  always @(posedge clk) begin
    if (rst) begin
      committed_any <= 1'b0;
    end else if (s_commit_valid) begin
      committed_any <= 1'b1;
      committed_age <= s_commit_age;
    end
  end

  wire [AGE_W-1:0] tk_past_commit = tk_age - committed_age;

  // a non-idempotent request leaves only from the head slot of a committed op
  a_ni_head_committed: assert property (tk_valid && tk_fill == `DVL_FILL_LIVE && tk_ni |-> tk_slot == slot_head
      && committed_any && (tk_past_commit == '0 || tk_past_commit[AGE_W-1]));

  // handshake stability
  a_ldreq_hold: assert property (ldreq_valid && !ldreq_ready && !s_flush_valid && !cancel_valid |=> ldreq_valid
      && $stable(ldreq_age) && $stable(ldreq_kind) && $stable(ldreq_vaddr) && $stable(ldreq_vend_ofs)
      && $stable(ldreq_slot));
  a_streq_hold: assert property (streq_valid && !streq_ready && !s_flush_valid |=> streq_valid
      && $stable(streq_vaddr) && $stable(streq_age));
  a_tk_hold: assert property (tk_valid && !tk_ready |=> tk_valid && $stable(tk_slot) && $stable(tk_age)
      && ($stable(tk_fill) || (tk_fill == `DVL_FILL_DEAD)) && ($stable(tk_line) || (tk_fill == `DVL_FILL_DEAD)));
  a_sp_hold: assert property (sp_valid && !sp_ready && !s_flush_valid |=> sp_valid && $stable(sp_age)
      && $stable(sp_fill) && $stable(sp_line));
  a_ptw_hold: assert property (m_ptw_req_valid && !m_ptw_req_ready |=> m_ptw_req_valid
      && $stable(m_ptw_req_id) && $stable(m_ptw_req_vpn));
  a_sfence_hold: assert property (s_sfence_valid && !s_sfence_ready |=> s_sfence_valid
      && $stable(s_sfence_vaddr));
  a_apb_ready: assert property (s_apb_psel && s_apb_penable |-> s_apb_pready);

  // exactly one tk output per slot-carrying request
  bit [NRP-1:0] slot_open;
  int unsigned requests_in;
  int unsigned fills_out;
  bit [NRP-1:0] open_next;

  always @(posedge clk) begin
    if (rst) begin
      slot_open <= '0;
      requests_in <= 0;
      fills_out <= 0;
    end else begin
      open_next = slot_open;
      if (tk_valid && tk_ready) begin
        a_fill_open: assert (open_next[tk_slot])
        else $error("tk output for slot %0d with no request", tk_slot);
        open_next[tk_slot] = 1'b0;
        fills_out <= fills_out + 1;
      end
      if (ldreq_valid && ldreq_ready && (ldreq_kind != `DVL_REQ_PREFETCH)) begin
        a_slot_unique: assert (!open_next[ldreq_slot])
        else $error("slot %0d requested twice", ldreq_slot);
        open_next[ldreq_slot] = 1'b1;
        requests_in <= requests_in + 1;
      end
      slot_open <= open_next;
    end
  end

  a_fill_count: assert property (fills_out <= requests_in);

  // A line request reads the bytes from ldreq_vaddr[5:0] to ldreq_vend_ofs of its line.
  a_ldreq_span: assert property (ldreq_valid && ldreq_kind == `DVL_REQ_LINE |-> ldreq_vend_ofs >= ldreq_vaddr[5:0])
  else $error("line request %h ends at offset %0d, below its first byte", ldreq_vaddr, ldreq_vend_ofs);

  // byte span of each request in the page, kept by park entry from its acceptance
  logic [NPARK*12-1:0] span_first;
  logic [NPARK*6-1:0] span_end;

  always @(posedge clk) begin
    if (park_alloc) begin
      span_first[park_alloc_index*12+:12] <= ldreq_vaddr[11:0];
      span_end[park_alloc_index*6+:6] <= ldreq_vend_ofs;
    end
  end

  wire [11:0] ld_t2_first = span_first[park_index*12+:12];
  wire [11:0] ld_t2_last = {ld_t2_first[11:6], span_end[park_index*6+:6]};

  // store ordering: a load line waits on an older store only where the store's signature has the
  // line and its page records meet the line's bytes, and leaves only where one of them misses
  localparam PPN_W = LINE_W - 6;
  localparam SIG_IDX_W = $clog2(SIG_W);

  a_t2_line_offset: assert property ((ld_t2_park || ld_t2_live) |-> ld_t2_line[5:0] == ld_t2_first[11:6])
  else $error("load line %h in t2 is not the line of its request at page offset %h", ld_t2_line, ld_t2_first);

  function automatic bit store_records(input bit [PPN_W-1:0] page, input bit [11:0] first, input bit [11:0] last,
                                       input int store);
    if (sq_many[store]) return 1'b1;
    for (int p = 0; p < SQ_PAGES; p++) begin
      int rec = store * SQ_PAGES + p;
      if (sq_page_valid[rec] && sq_page[rec*PPN_W+:PPN_W] == page
          && last >= sq_page_lo[rec*12+:12] && first <= sq_page_hi[rec*12+:12])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int line_sig(input bit [LINE_W-1:0] line);
    int index = 0;
    for (int bit_at = 0; bit_at < LINE_W; bit_at += SIG_IDX_W)
      index ^= int'((line >> bit_at) & ((LINE_W'(1) << SIG_IDX_W) - 1));
    return index;
  endfunction

  function automatic bit store_signature(input bit [LINE_W-1:0] line, input bit [AGE_W-1:0] age, input int store);
    return sq_sig_valid[store] && age_younger(age, sq_sig_age[store*AGE_W+:AGE_W])
        && sq_sig[store*SIG_W+line_sig(line)];
  endfunction

  function automatic bit store_holds(input bit [LINE_W-1:0] line, input bit [11:0] first, input bit [11:0] last,
                                     input bit [AGE_W-1:0] age);
    for (int store = 0; store < SQ_DEPTH; store++)
      if (store_signature(line, age, store) && store_records(line[LINE_W-1:6], first, last, store)) return 1'b1;
    return 1'b0;
  endfunction

  for (genvar store = 0; store < SQ_DEPTH; store++) begin : g_store_park
    a_park_in_records: assert property (ld_t2_park && ld_t2_park_sig[store] |-> store_signature(ld_t2_line,
        ld_t2_age, store) && store_records(ld_t2_line[LINE_W-1:6], ld_t2_first, ld_t2_last, store))
    else $error("load line %h bytes %h to %h parks on store %0d, which does not hold it", ld_t2_line, ld_t2_first,
                ld_t2_last, store);
  end

  a_live_past_store: assert property (ld_t2_live |-> !store_holds(ld_t2_line, ld_t2_first, ld_t2_last, ld_t2_age))
  else $error("load line %h bytes %h to %h age %0d leaves past an older store that holds it", ld_t2_line, ld_t2_first,
              ld_t2_last, ld_t2_age);

  // walk slots
  function automatic bit walk_duplicate(input bit [NWALK-1:0] busy, input bit [NWALK-1:0] inval,
                                        input bit [NWALK*VPN_W-1:0] vpn);
    for (int i = 0; i < NWALK; i++)
      for (int j = i + 1; j < NWALK; j++)
        if (busy[i] && !inval[i] && busy[j] && !inval[j] && (vpn[i*VPN_W+:VPN_W] == vpn[j*VPN_W+:VPN_W]))
          return 1'b1;
    return 1'b0;
  endfunction

  a_walk_unique: assert property (!walk_duplicate(walk_busy, walk_inval, walk_vpn));
  a_walk_rsp_busy: assert property (m_ptw_rsp_valid |-> walk_busy[m_ptw_rsp_id] && walk_sent[m_ptw_rsp_id]
      && !(f1_valid && (f1_id == m_ptw_rsp_id)));
  a_walk_req_busy: assert property (m_ptw_req_valid |-> walk_busy[m_ptw_req_id] && !walk_sent[m_ptw_req_id]);

  // park queue
  a_park_alloc_free: assert property (park_alloc |-> !park_own[park_alloc_index]);
  a_park_owned: assert property (park_valid |-> park_own[park_index] && !park_parked[park_index]);
  a_parked_owned: assert property ((park_parked & ~park_own) == '0);

  // no two entries of one array can match one lookup after a fill
  function automatic bit covers(input bit [VPN_W-1:0] a, input bit [VPN_W-1:0] b, input bit [1:0] level);
    bit [VPN_W-1:0] diff;
    diff = a ^ b;
    if (diff[35:27] != 0) return 1'b0;
    if (level < 3 && diff[26:18] != 0) return 1'b0;
    if (level < 2 && diff[17:9] != 0) return 1'b0;
    if (level < 1 && diff[8:0] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit array_multi();
    for (int set = 0; set < TLB_SETS; set++)
      for (int a = 0; a < TLB_WAYS; a++)
        for (int b = a + 1; b < TLB_WAYS; b++) begin
          int ea = set * TLB_WAYS + a;
          int eb = set * TLB_WAYS + b;
          if ((slot_valid[ea*4+:4] & slot_valid[eb*4+:4]) != 0 && tag[ea*TAG_W+:TAG_W] == tag[eb*TAG_W+:TAG_W]
              && (global_bit[ea] || global_bit[eb] || asid[ea*ASID_W+:ASID_W] == asid[eb*ASID_W+:ASID_W]))
            return 1'b1;
        end
    for (int a = 0; a < TLB_SP; a++)
      for (int b = a + 1; b < TLB_SP; b++) begin
        bit [1:0] level;
        level = (sp_level[a*2+:2] > sp_level[b*2+:2]) ? sp_level[a*2+:2] : sp_level[b*2+:2];
        if (sp_valid_bits[a] && sp_valid_bits[b] && covers(sp_vpn[a*VPN_W+:VPN_W], sp_vpn[b*VPN_W+:VPN_W], level)
            && (sp_global[a] || sp_global[b] || sp_asid[a*ASID_W+:ASID_W] == sp_asid[b*ASID_W+:ASID_W]))
          return 1'b1;
      end
    return 1'b0;
  endfunction

  a_fill_no_multi: assert property (fill_valid |=> !array_multi());

  // Contiguous pass-2 lines are translated once per page of their op. The first line of a page
  // that translates without a fault is recorded here, and every later line of the op in that
  // page must take the recorded translation without a lookup. Only one store is in pass 2 at a
  // time, so the last line of a pass ends every record.
  typedef struct packed {
    bit [LINE_W-7:0] page;
    bit ni;
  } pass2_held_t;

  pass2_held_t pass2_held[bit [AGE_W+51:0]];
  bit [AGE_W+51:0] held_key;
  bit [AGE_W+51:0] held_keys[$];

  always @(posedge clk) begin
    if (rst) begin
      pass2_held.delete();
    end else begin
      held_key = {st_age, st_vpage};
      if (st_emit && st_pass2 && !st_emap && st_kind == `DVL_REQ_LINE) begin
        if (st_reuse) begin
          a_reuse_held: assert (pass2_held.exists(held_key))
          else $error("age %0d page %h: line takes a held translation that no earlier line gave", st_age,
                      st_vpage);
          if (pass2_held.exists(held_key)) begin
            a_reuse_same: assert (!st_fault && st_page == pass2_held[held_key].page
                                  && st_ni == pass2_held[held_key].ni)
            else $error("age %0d page %h: held translation %h ni %0d, line gives %h ni %0d fault %0d", st_age,
                        st_vpage, pass2_held[held_key].page, pass2_held[held_key].ni, st_page, st_ni,
                        st_fault);
          end
        end else begin
          a_reuse_taken: assert (!pass2_held.exists(held_key))
          else $error("age %0d page %h: line looked up again in a page its op already translated", st_age,
                      st_vpage);
          if (!st_fault) pass2_held[held_key] = '{page: st_page, ni: st_ni};
        end
      end
      held_keys.delete();
      foreach (pass2_held[key]) begin
        if ((st_emit && st_pass2 && st_last) || (s_flush_valid && age_younger(key[AGE_W+51:52], s_flush_age))
            || (s_sfence_valid && s_sfence_ready) || table_write)
          held_keys.push_back(key);
      end
      foreach (held_keys[i]) pass2_held.delete(held_keys[i]);
    end
  end

  // testbench inputs of the cycle, taken at the falling edge because a testbench may change them
  // with blocking assignments at the rising edge
  bit [3:0] mode_in;
  bit [ASID_W-1:0] asid_in;
  bit [1:0] priv_in;
  bit sum_in;
  bit mxr_in;
  bit fence_take_in;
  bit walk_ready_in;
  bit answer_in;
  bit [WALK_W-1:0] answer_id_in;
  bit store_take_in;
  bit [AGE_W-1:0] store_age_in;
  bit [`DVL_REQ_W-1:0] store_kind_in;
  bit flush_in;
  bit [AGE_W-1:0] flush_age_in;
  bit tk_ready_in;
  bit sp_ready_in;

  always @(negedge clk) begin
    mode_in <= csr_satp_mode;
    asid_in <= csr_asid;
    priv_in <= csr_priv;
    sum_in <= csr_sum;
    mxr_in <= csr_mxr;
    fence_take_in <= s_sfence_valid && s_sfence_ready;
    walk_ready_in <= m_ptw_req_ready;
    answer_in <= m_ptw_rsp_valid;
    answer_id_in <= m_ptw_rsp_id;
    store_take_in <= streq_valid && streq_ready;
    store_age_in <= streq_age;
    store_kind_in <= streq_kind;
    flush_in <= s_flush_valid;
    flush_age_in <= s_flush_age;
    tk_ready_in <= tk_ready;
    sp_ready_in <= sp_ready;
  end

  // translations a lookup may hit: each fill adds one, and the fences and flushes that must
  // remove it take it out again
  localparam SET_W = VPN_W - 2 - TAG_W;
  localparam KEY_W = 1 + 2 + ASID_W + VPN_W;

  function automatic bit [VPN_W-1:0] above_level(input bit [VPN_W-1:0] vpn, input bit [1:0] level);
    return vpn & ~((VPN_W'(1) << (9 * level)) - 1);
  endfunction

  function automatic bit [KEY_W-1:0] xlate_key(input bit global_entry, input bit [1:0] level,
                                               input bit [ASID_W-1:0] asid_value, input bit [VPN_W-1:0] vpn);
    return {global_entry, level, global_entry ? ASID_W'(0) : asid_value, above_level(vpn, level)};
  endfunction

  bit held[bit [KEY_W-1:0]];
  wire fill_small = (fill_level == 2'd0) || fill_split;

  function automatic bit held_at(input bit [1:0] level, input bit [VPN_W-1:0] vpn, input bit [ASID_W-1:0] asid_value);
    return held.exists(xlate_key(1'b1, level, '0, vpn)) || held.exists(xlate_key(1'b0, level, asid_value, vpn));
  endfunction

  bit [1:0] small_held_q;
  bit [1:0] super_held_q;

  always @(posedge clk) begin
    if (rst) begin
      held.delete();
      small_held_q <= '0;
      super_held_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        small_held_q[port] <= held_at(2'd0, lookup_vpn[port*VPN_W+:VPN_W], asid_in);
        super_held_q[port] <= held_at(2'd1, lookup_vpn[port*VPN_W+:VPN_W], asid_in)
            || held_at(2'd2, lookup_vpn[port*VPN_W+:VPN_W], asid_in)
            || held_at(2'd3, lookup_vpn[port*VPN_W+:VPN_W], asid_in);
      end
      if (fence_valid) begin
        bit [KEY_W-1:0] gone[$];
        bit global_entry;
        bit [1:0] level;
        bit [ASID_W-1:0] asid_value;
        bit [VPN_W-1:0] vpn;
        gone.delete();
        foreach (held[key]) begin
          global_entry = key[KEY_W-1];
          level = key[KEY_W-2-:2];
          asid_value = key[VPN_W+:ASID_W];
          vpn = key[0+:VPN_W];
          if ((global_entry ? !fence_rs2_valid : (!fence_rs2_valid || asid_value == fence_asid))
              && (!fence_rs1_valid || above_level(fence_vpn, level) == vpn))
            gone.push_back(key);
        end
        foreach (gone[i]) held.delete(gone[i]);
      end
      if (flush_all) held.delete();
      if (fill_valid) held[xlate_key(fill_global, fill_small ? 2'd0 : fill_level, asid_in, fill_vpn)] = 1'b1;
    end
  end

  // a lookup hits only a translation that no fence or flush has removed since its fill
  for (genvar port = 0; port < 2; port++) begin : g_lookup
    a_small_hit_held: assert property (lookup_way_hit[port*TLB_WAYS+:TLB_WAYS] != '0 |=> small_held_q[port]);
    a_super_hit_held: assert property (lookup_sp_hit[port*TLB_SP+:TLB_SP] != '0 |=> super_held_q[port]);
  end

  // after a fence no entry it matches is valid, and a global entry outlives a fence by asid
  function automatic bit fence_leaves(input bit rs1, input bit [VPN_W-1:0] vpn, input bit rs2,
                                      input bit [ASID_W-1:0] asid_value);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      bit asid_match = !rs2 || (!global_bit[entry] && asid[entry*ASID_W+:ASID_W] == asid_value);
      for (int page = 0; page < 4; page++) begin
        bit page_match = (entry / TLB_WAYS == int'(vpn[SET_W+1:2])) && (tag[entry*TAG_W+:TAG_W] == vpn[VPN_W-1:SET_W+2])
            && (page == int'(vpn[1:0]));
        if (slot_valid[entry*4+page] && asid_match && (!rs1 || slot_split[entry*4+page] || page_match)) return 1'b1;
      end
    end
    for (int entry = 0; entry < TLB_SP; entry++) begin
      if (sp_valid_bits[entry] && (!rs2 || (!sp_global[entry] && sp_asid[entry*ASID_W+:ASID_W] == asid_value))
          && (!rs1 || covers(sp_vpn[entry*VPN_W+:VPN_W], vpn, sp_level[entry*2+:2])))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  bit [ENTRIES*4-1:0] global_slots;
  bit [TLB_SP-1:0] global_supers;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) global_slots[entry*4+:4] = slot_valid[entry*4+:4] & {4{global_bit[entry]}};
    global_supers = sp_valid_bits & sp_global;
  end

  a_fence_removes: assert property (fence_valid |=> !fence_leaves($past(fence_rs1_valid), $past(fence_vpn),
      $past(fence_rs2_valid), $past(fence_asid)));
  a_fence_keeps_global: assert property (fence_valid && fence_rs2_valid && !flush_all |=>
      ($past(global_slots) & ~global_slots) == '0 && ($past(global_supers) & ~global_supers) == '0);
  a_flush_empties: assert property (flush_all |=> slot_valid == '0 && sp_valid_bits == '0);
  a_fence_fill_apart: assert property (!(fence_valid && fill_valid));

  // walks: a fill installs the answer of last cycle, of a walk that no fence and no change of the
  // translation controls met while it was outstanding
  bit [NWALK-1:0] walk_out;
  bit [NWALK-1:0] walk_old;
  bit [NWALK*VPN_W-1:0] walk_page;
  bit answer_valid;
  bit answer_old;
  bit [VPN_W-1:0] answer_vpn;
  bit [3:0] last_mode;
  bit [ASID_W-1:0] last_asid;
  bit [1:0] last_priv;
  bit last_sum;
  bit last_mxr;

  wire control_change = (csr_satp_mode != last_mode) || (csr_asid != last_asid) || (csr_priv != last_priv)
      || (csr_sum != last_sum) || (csr_mxr != last_mxr);
  wire discard_event = (s_sfence_valid && s_sfence_ready) || control_change;
  wire discard_in = fence_take_in || (mode_in != last_mode) || (asid_in != last_asid) || (priv_in != last_priv)
      || (sum_in != last_sum) || (mxr_in != last_mxr);

  always @(posedge clk) begin
    last_mode <= mode_in;
    last_asid <= asid_in;
    last_priv <= priv_in;
    last_sum  <= sum_in;
    last_mxr  <= mxr_in;
    if (rst) begin
      walk_out <= '0;
      answer_valid <= 1'b0;
    end else begin
      for (int slot = 0; slot < NWALK; slot++) if (discard_in && walk_out[slot]) walk_old[slot] <= 1'b1;
      if (m_ptw_req_valid && walk_ready_in) begin
        walk_out[m_ptw_req_id] <= 1'b1;
        walk_old[m_ptw_req_id] <= discard_in;
        walk_page[m_ptw_req_id*VPN_W+:VPN_W] <= m_ptw_req_vpn;
      end
      answer_valid <= answer_in;
      if (answer_in) begin
        walk_out[answer_id_in] <= 1'b0;
        answer_old <= walk_old[answer_id_in] || discard_in;
        answer_vpn <= walk_page[answer_id_in*VPN_W+:VPN_W];
      end
    end
  end

  a_walk_single: assert property (m_ptw_req_valid |-> !walk_out[m_ptw_req_id]);
  a_fill_answered: assert property (fill_valid |-> answer_valid && fill_vpn == answer_vpn);
  a_fill_fresh: assert property (fill_valid |-> !answer_old && !discard_event);

  // multiple hits: a translated result comes from a lookup that matched one entry, and a page
  // that two resident translations match is flushed before it is walked again
  localparam SEL_W = TLB_WAYS + TLB_SP;

  function automatic bit one_hot(input bit [SEL_W-1:0] select);
    return select != '0 && (select & (select - 1'b1)) == '0;
  endfunction

  function automatic bit [SEL_W-1:0] resident(input bit [VPN_W-1:0] vpn, input bit [ASID_W-1:0] asid_value);
    bit [SEL_W-1:0] found = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry / TLB_WAYS == int'(vpn[SET_W+1:2]) && slot_valid[entry*4+int'(vpn[1:0])]
          && tag[entry*TAG_W+:TAG_W] == vpn[VPN_W-1:SET_W+2]
          && (global_bit[entry] || asid[entry*ASID_W+:ASID_W] == asid_value))
        found[entry%TLB_WAYS] = 1'b1;
    end
    for (int entry = 0; entry < TLB_SP; entry++) begin
      if (sp_valid_bits[entry] && covers(sp_vpn[entry*VPN_W+:VPN_W], vpn, sp_level[entry*2+:2])
          && (sp_global[entry] || sp_asid[entry*ASID_W+:ASID_W] == asid_value))
        found[TLB_WAYS+entry] = 1'b1;
    end
    return found;
  endfunction

  wire bare_mode = (csr_satp_mode == `DVL_SATP_BARE) || (csr_priv == `DVL_PRIV_M);
  bit tk_held;
  bit sp_enter;
  bit sp_enter_live;
  bit sp_reused;
  bit walk_held;
  bit [SEL_W-1:0] load_select;
  bit [SEL_W-1:0] store_select;

  // a pass-2 line counts as a result when it enters the output queue, in the cycle after t2
  always @(posedge clk) begin
    tk_held <= !rst && tk_valid && !tk_ready_in;
    sp_enter <= !rst && st_emit && st_pass2;
    sp_enter_live <= st_fill == `DVL_FILL_LIVE;
    sp_reused <= st_reuse;
    walk_held <= !rst && m_ptw_req_valid && !walk_ready_in;
    load_select <= {read_sp[0+:TLB_SP], read_way[0+:TLB_WAYS]};
    store_select <= {read_sp[TLB_SP+:TLB_SP], read_way[TLB_WAYS+:TLB_WAYS]};
  end

  wire tk_new = tk_valid && !tk_held;
  wire store_out = p1_valid || sp_enter;

  // The pass-2 lines that t2 emits leave on sp_* in order, each until it is taken or a flush
  // kills it, with the fill and line that t2 gave it.
  typedef struct packed {
    bit [AGE_W-1:0] age;
    bit [`DVL_FILL_W-1:0] fill;
    bit [LINE_W-1:0] line;
  } sp_line_t;

  sp_line_t sp_lines[$];
  sp_line_t sp_expect;
  bit sp_expect_valid;

  always @(posedge clk) begin
    if (rst) begin
      sp_lines.delete();
    end else begin
      if (sp_valid && sp_ready_in && sp_lines.size() > 0) void'(sp_lines.pop_front());
      if (flush_in) begin
        sp_line_t kept[$];
        kept.delete();
        foreach (sp_lines[i]) if (!age_younger(sp_lines[i].age, flush_age_in)) kept.push_back(sp_lines[i]);
        sp_lines = kept;
      end
      if (st_emit && st_pass2) sp_lines.push_back('{age: st_age, fill: st_fill, line: st_line});
    end
    sp_expect_valid <= !rst && sp_lines.size() > 0;
    sp_expect <= (sp_lines.size() > 0) ? sp_lines[0] : '0;
  end

  a_sp_order: assert property (sp_valid == sp_expect_valid && (!sp_valid || (sp_age == sp_expect.age
      && sp_fill == sp_expect.fill && sp_line == sp_expect.line)));

  // store requests from acceptance to their result, in order, so that a pass-1 result can be
  // told from an end marker
  typedef struct packed {
    bit [AGE_W-1:0] age;
    bit [`DVL_REQ_W-1:0] kind;
  } store_req_t;

  store_req_t store_reqs[$];
  bit store_head_valid;
  bit store_head_line;

  always @(posedge clk) begin
    if (rst) begin
      store_reqs.delete();
    end else begin
      if (store_out && store_reqs.size() > 0) void'(store_reqs.pop_front());
      if (flush_in) begin
        store_req_t kept[$];
        kept.delete();
        foreach (store_reqs[i]) if (!age_younger(store_reqs[i].age, flush_age_in)) kept.push_back(store_reqs[i]);
        store_reqs = kept;
      end
      if (store_take_in && !(flush_in && age_younger(store_age_in, flush_age_in)))
        store_reqs.push_back('{age: store_age_in, kind: store_kind_in});
    end
    store_head_valid <= !rst && store_reqs.size() > 0;
    store_head_line <= !rst && store_reqs.size() > 0 && store_reqs[0].kind == `DVL_REQ_LINE;
  end

  a_store_owned: assert property (store_out |-> store_head_valid);
  a_load_single: assert property (tk_new && tk_fill == `DVL_FILL_LIVE && !bare_mode |-> one_hot(load_select));
  // a contiguous pass-2 line that takes its op's held page has no lookup of its own
  a_store_single: assert property (sp_enter && sp_enter_live && !bare_mode && !sp_reused
      |-> one_hot(store_select));
  a_pass1_single: assert property (p1_valid && !p1_fault && store_head_line && !bare_mode |-> one_hot(store_select));
  a_walk_after_flush: assert property (m_ptw_req_valid && !walk_held |->
      $countones(resident(m_ptw_req_vpn, csr_asid)) < 2);

endmodule

bind dvl_tlb dvl_tlb_checker #(
    .TLB_SETS(TLB_SETS),
    .TLB_WAYS(TLB_WAYS),
    .TLB_SP(TLB_SP),
    .NWALK(NWALK),
    .NPARK(NPARK),
    .NRP(NRP),
    .SQ_DEPTH(SQ_DEPTH),
    .SQ_PAGES(SQ_PAGES),
    .SIG_W(SIG_W),
    .PA_W(PA_W),
    .AGE_W(AGE_W),
    .SLOT_W(SLOT_W),
    .LINE_W(LINE_W),
    .PARK_W(PARK_W),
    .WALK_W(WALK_W),
    .TAG_W(`DVL_VPN_W - 2 - SET_W)
) u_tlb_checker (
    .clk(clk),
    .rst(rst),
    .s_flush_valid(s_flush_valid),
    .cancel_valid(cancel_valid),
    .ldreq_valid(ldreq_valid),
    .ldreq_ready(ldreq_ready),
    .ldreq_age(ldreq_age),
    .ldreq_kind(ldreq_kind),
    .ldreq_vaddr(ldreq_vaddr),
    .ldreq_vend_ofs(ldreq_vend_ofs),
    .ldreq_slot(ldreq_slot),
    .tk_valid(tk_valid),
    .tk_ready(tk_ready),
    .tk_age(tk_age),
    .tk_slot(tk_slot),
    .tk_fill(tk_fill),
    .tk_line(tk_line),
    .tk_ni(tk_ni),
    .slot_head(slot_head),
    .sq_sig_valid(sq_sig_valid),
    .sq_sig_age(sq_sig_age),
    .sq_sig(sq_sig),
    .sq_page_valid(sq_page_valid),
    .sq_page(sq_page),
    .sq_page_lo(sq_page_lo),
    .sq_page_hi(sq_page_hi),
    .sq_many(sq_many),
    .ld_t2_park(u_ld.ld_park),
    .ld_t2_park_sig(u_ld.ld_park_sig),
    .ld_t2_live(u_ld.ld_emit && u_ld.ld_emit_fill == `DVL_FILL_LIVE),
    .ld_t2_age(u_ld.l2_age_reg),
    .ld_t2_line(u_ld.l2_bare_reg ? u_ld.ld_line_bare : u_ld.ld_line_tr),
    .s_commit_valid(s_commit_valid),
    .s_commit_age(s_commit_age),
    .streq_valid(streq_valid),
    .streq_ready(streq_ready),
    .streq_vaddr(streq_vaddr),
    .streq_age(streq_age),
    .streq_kind(streq_kind),
    .s_flush_age(s_flush_age),
    .p1_valid(p1_valid),
    .p1_fault(p1_fault),
    .sp_valid(sp_valid),
    .sp_ready(sp_ready),
    .sp_age(sp_age),
    .sp_fill(sp_fill),
    .sp_line(sp_line),
    .st_emit(u_st.st_emit),
    .st_pass2(u_st.s2_pass2_reg),
    .st_emap(u_st.s2_emap_reg),
    .st_kind(u_st.s2_kind_reg),
    .st_last(u_st.s2_last_reg),
    .st_age(u_st.s2_age_reg),
    .st_vpage(u_st.s2_vaddr_reg[63:12]),
    .st_reuse(u_st.st_reuse),
    .st_fill(u_st.st_fill),
    .st_line(u_st.st_line),
    .st_fault(u_st.st_fault),
    .st_page(u_st.st_line[LINE_W-1:6]),
    .st_ni(u_st.st_ni),
    .table_write(table_write),
    .s_sfence_valid(s_sfence_valid),
    .s_sfence_ready(s_sfence_ready),
    .s_sfence_vaddr(s_sfence_vaddr),
    .csr_satp_mode(csr_satp_mode),
    .csr_asid(csr_asid),
    .csr_priv(csr_priv),
    .csr_sum(csr_sum),
    .csr_mxr(csr_mxr),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .m_ptw_req_valid(m_ptw_req_valid),
    .m_ptw_req_ready(m_ptw_req_ready),
    .m_ptw_req_id(m_ptw_req_id),
    .m_ptw_req_vpn(m_ptw_req_vpn),
    .m_ptw_rsp_valid(m_ptw_rsp_valid),
    .m_ptw_rsp_id(m_ptw_rsp_id),
    .walk_busy(u_walk.walk_busy_reg),
    .walk_sent(u_walk.walk_sent_reg),
    .walk_inval(u_walk.walk_inval_reg),
    .walk_vpn(u_walk.walk_vpn_reg),
    .f1_valid(u_walk.f1_valid_reg),
    .f1_id(u_walk.f1_id_reg),
    .park_alloc(u_ld.take_new),
    .park_alloc_index(u_ld.park_alloc_index),
    .park_own(u_ld.u_park.own_reg),
    .park_valid(u_ld.ld_park),
    .park_index(u_ld.l2_entry_reg),
    .park_parked(u_ld.u_park.parked_reg),
    .fill_valid(u_array.fill_valid),
    .fill_vpn(u_array.fill_vpn),
    .fill_global(u_array.fill_global),
    .fill_level(u_array.fill_level),
    .fill_split(u_array.fill_split),
    .fence_valid(u_array.sfence_valid),
    .fence_rs1_valid(u_array.sfence_rs1_valid),
    .fence_vpn(u_array.sfence_vpn),
    .fence_rs2_valid(u_array.sfence_rs2_valid),
    .fence_asid(u_array.sfence_asid),
    .flush_all(u_array.flush_all),
    .lookup_vpn(u_array.lookup_vpn),
    .lookup_way_hit(u_array.lookup_way_hit),
    .lookup_sp_hit(u_array.lookup_sp_hit),
    .read_way(u_array.read_way),
    .read_sp(u_array.read_sp),
    .slot_split(u_array.slot_split_reg),
    .slot_valid(u_array.slot_valid_reg),
    .tag(u_array.tag_reg),
    .global_bit(u_array.global_reg),
    .asid(u_array.asid_reg),
    .sp_valid_bits(u_array.sp_valid_reg),
    .sp_vpn(u_array.sp_vpn_reg),
    .sp_level(u_array.sp_level_reg),
    .sp_global(u_array.sp_global_reg),
    .sp_asid(u_array.sp_asid_reg)
);
