`include "dvl_defs.vh"

module dvl_tlb_array #(
    parameter TLB_SETS = 16,
    parameter TLB_WAYS = 4,
    parameter TLB_SP = 8,
    parameter PA_W = 48,
    parameter SIG_IDX_W = 5,
    parameter SET_W = (TLB_SETS > 1) ? $clog2(TLB_SETS) : 1
) (
    input clk,
    input rst,

    // t1 lookups, load port then store port
    input  [      2*`DVL_VPN_W-1:0] lookup_vpn,
    input  [      `DVL_ASID_W-1:0] lookup_asid,
    output [       2*TLB_WAYS-1:0] lookup_way_hit,
    output [         2*TLB_SP-1:0] lookup_sp_hit,

    // t2 reads
    input  [        2*SET_W-1:0] read_set,
    input  [                3:0] read_page,
    input  [     2*TLB_WAYS-1:0] read_way,
    input  [       2*TLB_SP-1:0] read_sp,
    output [ 2*(PA_W-12)-1:0]    read_ppn,
    output [            2*6-1:0] read_perm,
    output [            2*3-1:0] read_attr,
    output [    2*SIG_IDX_W-1:0] read_sig,
    output [                1:0] read_big,
    output [              2*2-1:0] read_level,

    // fill
    input                     fill_valid,
    input  [ `DVL_VPN_W-1:0]  fill_vpn,
    input  [`DVL_ASID_W-1:0]  fill_asid,
    input                     fill_global,
    input  [            1:0]  fill_level,
    input  [      PA_W-13:0]  fill_ppn,
    input  [            5:0]  fill_perm,
    input  [            2:0]  fill_attr,
    input  [  SIG_IDX_W-1:0]  fill_sig,
    input                     fill_big,
    input                     fill_split,

    // invalidation
    input                     sfence_valid,
    input                     sfence_rs1_valid,
    input  [ `DVL_VPN_W-1:0]  sfence_vpn,
    input                     sfence_rs2_valid,
    input  [`DVL_ASID_W-1:0]  sfence_asid,
    input                     flush_all
);

  localparam WAY_W = (TLB_WAYS > 1) ? $clog2(TLB_WAYS) : 1;
  localparam SP_W = (TLB_SP > 1) ? $clog2(TLB_SP) : 1;
  localparam VPN_W = `DVL_VPN_W;
  localparam ASID_W = `DVL_ASID_W;
  localparam TAG_W = VPN_W - 2 - SET_W;
  localparam PPN_W = PA_W - 12;
  localparam ENTRIES = TLB_SETS * TLB_WAYS;
  localparam SLOTS = ENTRIES * 4;
  localparam PERM_W = 6;
  localparam ATTR_W = 3;
  localparam [31:0] LAST_WAY_INDEX = TLB_WAYS - 1;
  localparam [31:0] LAST_SP_INDEX = TLB_SP - 1;
  localparam [WAY_W-1:0] LAST_WAY = LAST_WAY_INDEX[WAY_W-1:0];
  localparam [SP_W-1:0] LAST_SP = LAST_SP_INDEX[SP_W-1:0];

  // sectored entries, four pte slots each
  reg [ENTRIES*TAG_W-1:0] tag_reg;
  reg [ENTRIES*ASID_W-1:0] asid_reg;
  reg [ENTRIES-1:0] global_reg;
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS*PPN_W-1:0] slot_ppn_reg;
  reg [SLOTS*PERM_W-1:0] slot_perm_reg;
  reg [SLOTS*ATTR_W-1:0] slot_attr_reg;
  reg [SLOTS*SIG_IDX_W-1:0] slot_sig_reg;
  reg [SLOTS-1:0] slot_big_reg;
  reg [SLOTS-1:0] slot_split_reg;
  reg [TLB_SETS*WAY_W-1:0] victim_reg;

  // superpage entries
  reg [TLB_SP-1:0] sp_valid_reg;
  reg [TLB_SP*VPN_W-1:0] sp_vpn_reg;
  reg [TLB_SP*2-1:0] sp_level_reg;
  reg [TLB_SP*ASID_W-1:0] sp_asid_reg;
  reg [TLB_SP-1:0] sp_global_reg;
  reg [TLB_SP*PPN_W-1:0] sp_ppn_reg;
  reg [TLB_SP*PERM_W-1:0] sp_perm_reg;
  reg [TLB_SP*ATTR_W-1:0] sp_attr_reg;
  reg [TLB_SP*SIG_IDX_W-1:0] sp_sig_reg;
  reg [TLB_SP-1:0] sp_big_reg;
  reg [SP_W-1:0] sp_victim_reg;

  // superpage cover test at the coarser of two levels
  function automatic covers;
    input [VPN_W-1:0] a;
    input [VPN_W-1:0] b;
    input [1:0] level;
    begin
      covers = (a[35:27] == b[35:27]) && ((level == 2'd3) || (a[26:18] == b[26:18]))
          && ((level >= 2'd2) || (a[17:9] == b[17:9])) && ((level != 2'd0) || (a[8:0] == b[8:0]));
    end
  endfunction

  // lookups
  genvar port, way, sp;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_lookup
      wire [VPN_W-1:0] vpn = lookup_vpn[port*VPN_W+:VPN_W];
      wire [SET_W-1:0] set = vpn[SET_W+1:2];
      wire [TAG_W-1:0] tag = vpn[VPN_W-1:SET_W+2];
      wire [31:0] page = {30'd0, vpn[1:0]};
      for (way = 0; way < TLB_WAYS; way = way + 1) begin : g_way
        wire [31:0] entry = set * TLB_WAYS + way;
        assign lookup_way_hit[port*TLB_WAYS+way] = (tag_reg[entry*TAG_W+:TAG_W] == tag)
            && slot_valid_reg[entry*4+page]
            && (global_reg[entry] || (asid_reg[entry*ASID_W+:ASID_W] == lookup_asid));
      end
      for (sp = 0; sp < TLB_SP; sp = sp + 1) begin : g_sp
        assign lookup_sp_hit[port*TLB_SP+sp] = sp_valid_reg[sp]
            && covers(sp_vpn_reg[sp*VPN_W+:VPN_W], vpn, sp_level_reg[sp*2+:2])
            && (sp_global_reg[sp] || (sp_asid_reg[sp*ASID_W+:ASID_W] == lookup_asid));
      end
    end
  endgenerate

  // t2 reads, one-hot selects
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_read
      wire [SET_W-1:0] set = read_set[port*SET_W+:SET_W];
      wire [31:0] page = {30'd0, read_page[port*2+:2]};
      reg [PPN_W-1:0] ppn;
      reg [PERM_W-1:0] perm;
      reg [ATTR_W-1:0] attr;
      reg [SIG_IDX_W-1:0] sig;
      reg big;
      reg [1:0] level;
      integer w;
      integer s;
      integer slot;
      always @* begin
        ppn = {PPN_W{1'b0}};
        perm = {PERM_W{1'b0}};
        attr = {ATTR_W{1'b0}};
        sig = {SIG_IDX_W{1'b0}};
        big = 1'b0;
        level = 2'd0;
        for (w = 0; w < TLB_WAYS; w = w + 1) begin
          slot = (set * TLB_WAYS + w) * 4 + page;
          if (read_way[port*TLB_WAYS+w]) begin
            ppn = ppn | slot_ppn_reg[slot*PPN_W+:PPN_W];
            perm = perm | slot_perm_reg[slot*PERM_W+:PERM_W];
            attr = attr | slot_attr_reg[slot*ATTR_W+:ATTR_W];
            sig = sig | slot_sig_reg[slot*SIG_IDX_W+:SIG_IDX_W];
            big = big | slot_big_reg[slot];
          end
        end
        for (s = 0; s < TLB_SP; s = s + 1) begin
          if (read_sp[port*TLB_SP+s]) begin
            ppn = ppn | sp_ppn_reg[s*PPN_W+:PPN_W];
            perm = perm | sp_perm_reg[s*PERM_W+:PERM_W];
            attr = attr | sp_attr_reg[s*ATTR_W+:ATTR_W];
            sig = sig | sp_sig_reg[s*SIG_IDX_W+:SIG_IDX_W];
            big = big | sp_big_reg[s];
            level = level | sp_level_reg[s*2+:2];
          end
        end
      end
      assign read_ppn[port*PPN_W+:PPN_W] = ppn;
      assign read_perm[port*PERM_W+:PERM_W] = perm;
      assign read_attr[port*ATTR_W+:ATTR_W] = attr;
      assign read_sig[port*SIG_IDX_W+:SIG_IDX_W] = sig;
      assign read_big[port] = big;
      assign read_level[port*2+:2] = level;
    end
  endgenerate

  // fill target in the sectored array
  wire [SET_W-1:0] fill_set = fill_vpn[SET_W+1:2];
  wire [TAG_W-1:0] fill_tag = fill_vpn[VPN_W-1:SET_W+2];
  wire [31:0] fill_page = {30'd0, fill_vpn[1:0]};
  wire fill_small = fill_valid && ((fill_level == 2'd0) || fill_split);
  wire fill_super = fill_valid && !fill_small;

  reg [TLB_WAYS-1:0] way_conflict;
  reg [TLB_WAYS-1:0] way_same;
  reg [TLB_WAYS-1:0] way_empty;
  reg [WAY_W-1:0] fill_way;
  wire [31:0] fill_way_index = {{(32 - WAY_W) {1'b0}}, fill_way};
  reg fill_merge;
  reg fill_advance;
  integer fw;
  integer fe;

  always @* begin
    for (fw = 0; fw < TLB_WAYS; fw = fw + 1) begin
      fe = fill_set * TLB_WAYS + fw;
      way_empty[fw] = (slot_valid_reg[fe*4+:4] == 4'd0);
      way_conflict[fw] = !way_empty[fw] && (tag_reg[fe*TAG_W+:TAG_W] == fill_tag)
          && (global_reg[fe] || fill_global || (asid_reg[fe*ASID_W+:ASID_W] == fill_asid));
      way_same[fw] = way_conflict[fw] && (global_reg[fe] == fill_global)
          && (fill_global || (asid_reg[fe*ASID_W+:ASID_W] == fill_asid));
    end
    fill_way = victim_reg[fill_set*WAY_W+:WAY_W];
    fill_merge = 1'b0;
    fill_advance = 1'b1;
    for (fw = TLB_WAYS - 1; fw >= 0; fw = fw - 1) begin
      if (way_empty[fw]) begin
        fill_way = fw[WAY_W-1:0];
        fill_advance = 1'b0;
      end
    end
    for (fw = TLB_WAYS - 1; fw >= 0; fw = fw - 1) begin
      if (way_conflict[fw]) begin
        fill_way = fw[WAY_W-1:0];
        fill_advance = 1'b0;
      end
    end
    for (fw = TLB_WAYS - 1; fw >= 0; fw = fw - 1) begin
      if (way_same[fw]) begin
        fill_way = fw[WAY_W-1:0];
        fill_merge = 1'b1;
      end
    end
  end

  // fill target in the superpage array
  reg [TLB_SP-1:0] sp_overlap;
  reg [TLB_SP-1:0] sp_shadow;
  reg [SP_W-1:0] fill_sp;
  reg fill_sp_advance;
  reg [1:0] coarse_level;
  integer fs;

  always @* begin
    for (fs = 0; fs < TLB_SP; fs = fs + 1) begin
      coarse_level = (sp_level_reg[fs*2+:2] > fill_level) ? sp_level_reg[fs*2+:2] : fill_level;
      sp_overlap[fs] = sp_valid_reg[fs] && covers(sp_vpn_reg[fs*VPN_W+:VPN_W], fill_vpn, coarse_level)
          && (sp_global_reg[fs] || fill_global || (sp_asid_reg[fs*ASID_W+:ASID_W] == fill_asid));
      sp_shadow[fs] = sp_overlap[fs];
    end
    fill_sp = sp_victim_reg;
    fill_sp_advance = 1'b1;
    for (fs = TLB_SP - 1; fs >= 0; fs = fs - 1) begin
      if (!sp_valid_reg[fs]) begin
        fill_sp = fs[SP_W-1:0];
        fill_sp_advance = 1'b0;
      end
    end
    for (fs = TLB_SP - 1; fs >= 0; fs = fs - 1) begin
      if (sp_overlap[fs]) begin
        fill_sp = fs[SP_W-1:0];
        fill_sp_advance = 1'b0;
      end
    end
  end

  // sfence match
  wire [31:0] sfence_set = {{(32 - SET_W) {1'b0}}, sfence_vpn[SET_W+1:2]};
  wire [TAG_W-1:0] sfence_tag = sfence_vpn[VPN_W-1:SET_W+2];
  wire [31:0] sfence_page = {30'd0, sfence_vpn[1:0]};
  reg [SLOTS-1:0] slot_fence;
  reg [TLB_SP-1:0] sp_fence;
  reg asid_ok;
  integer ge;
  integer gp;

  always @* begin
    for (ge = 0; ge < ENTRIES; ge = ge + 1) begin
      asid_ok = !sfence_rs2_valid || (!global_reg[ge] && (asid_reg[ge*ASID_W+:ASID_W] == sfence_asid));
      for (gp = 0; gp < 4; gp = gp + 1) begin
        slot_fence[ge*4+gp] = sfence_valid && asid_ok && (!sfence_rs1_valid || slot_split_reg[ge*4+gp]
            || ((ge / TLB_WAYS == sfence_set) && (tag_reg[ge*TAG_W+:TAG_W] == sfence_tag)
                && (gp == sfence_page)));
      end
    end
    for (fs = 0; fs < TLB_SP; fs = fs + 1) begin
      sp_fence[fs] = sfence_valid
          && (!sfence_rs2_valid || (!sp_global_reg[fs] && (sp_asid_reg[fs*ASID_W+:ASID_W] == sfence_asid)))
          && (!sfence_rs1_valid || covers(sp_vpn_reg[fs*VPN_W+:VPN_W], sfence_vpn, sp_level_reg[fs*2+:2]));
    end
  end

  // valid bits
  reg [SLOTS-1:0] slot_valid_next;
  reg [TLB_SP-1:0] sp_valid_next;
  integer ve;

  always @* begin
    slot_valid_next = slot_valid_reg & ~slot_fence;
    sp_valid_next = sp_valid_reg & ~sp_fence;
    for (ve = 0; ve < TLB_WAYS; ve = ve + 1) begin
      if (fill_small && way_conflict[ve]) slot_valid_next[(fill_set*TLB_WAYS+ve)*4+:4] = 4'd0;
    end
    if (fill_small) begin
      if (fill_merge) slot_valid_next[(fill_set*TLB_WAYS+fill_way_index)*4+:4] =
          slot_valid_reg[(fill_set*TLB_WAYS+fill_way_index)*4+:4];
      else slot_valid_next[(fill_set*TLB_WAYS+fill_way_index)*4+:4] = 4'd0;
      slot_valid_next[(fill_set*TLB_WAYS+fill_way_index)*4+fill_page] = 1'b1;
      sp_valid_next = sp_valid_next & ~sp_shadow;
    end
    if (fill_super) begin
      sp_valid_next = sp_valid_next & ~sp_overlap;
      sp_valid_next[fill_sp] = 1'b1;
    end
    if (flush_all) begin
      slot_valid_next = {SLOTS{1'b0}};
      sp_valid_next = {TLB_SP{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      sp_valid_reg <= {TLB_SP{1'b0}};
      victim_reg <= {TLB_SETS * WAY_W{1'b0}};
      sp_victim_reg <= {SP_W{1'b0}};
    end else begin
      slot_valid_reg <= slot_valid_next;
      sp_valid_reg <= sp_valid_next;
      if (fill_small && fill_advance && !flush_all) begin
        victim_reg[fill_set*WAY_W+:WAY_W] <= (fill_way == LAST_WAY) ? {WAY_W{1'b0}} : fill_way + 1'b1;
      end
      if (fill_super && fill_sp_advance && !flush_all) begin
        sp_victim_reg <= (fill_sp == LAST_SP) ? {SP_W{1'b0}} : fill_sp + 1'b1;
      end
    end
  end

  // entry payloads, no reset
  wire [31:0] fill_entry = fill_set * TLB_WAYS + fill_way_index;
  wire [31:0] fill_slot = fill_entry * 4 + fill_page;

  always @(posedge clk) begin
    if (fill_small) begin
      tag_reg[fill_entry*TAG_W+:TAG_W] <= fill_tag;
      asid_reg[fill_entry*ASID_W+:ASID_W] <= fill_asid;
      global_reg[fill_entry] <= fill_global;
      slot_ppn_reg[fill_slot*PPN_W+:PPN_W] <= fill_ppn;
      slot_perm_reg[fill_slot*PERM_W+:PERM_W] <= fill_perm;
      slot_attr_reg[fill_slot*ATTR_W+:ATTR_W] <= fill_attr;
      slot_sig_reg[fill_slot*SIG_IDX_W+:SIG_IDX_W] <= fill_sig;
      slot_big_reg[fill_slot] <= fill_big;
      slot_split_reg[fill_slot] <= fill_split;
    end
    if (fill_super) begin
      sp_vpn_reg[fill_sp*VPN_W+:VPN_W] <= fill_vpn;
      sp_level_reg[fill_sp*2+:2] <= fill_level;
      sp_asid_reg[fill_sp*ASID_W+:ASID_W] <= fill_asid;
      sp_global_reg[fill_sp] <= fill_global;
      sp_ppn_reg[fill_sp*PPN_W+:PPN_W] <= fill_ppn;
      sp_perm_reg[fill_sp*PERM_W+:PERM_W] <= fill_perm;
      sp_attr_reg[fill_sp*ATTR_W+:ATTR_W] <= fill_attr;
      sp_sig_reg[fill_sp*SIG_IDX_W+:SIG_IDX_W] <= fill_sig;
      sp_big_reg[fill_sp] <= fill_big;
    end
  end

endmodule
