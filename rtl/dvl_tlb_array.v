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
    input  [2*`DVL_VPN_W-1:0] lookup_vpn,
    input  [ `DVL_ASID_W-1:0] lookup_asid,
    output [  2*TLB_WAYS-1:0] lookup_way_hit,
    output [    2*TLB_SP-1:0] lookup_sp_hit,

    // t2 reads
    input  [    2*SET_W-1:0] read_set,
    input  [            3:0] read_page,
    input  [ 2*TLB_WAYS-1:0] read_way,
    input  [   2*TLB_SP-1:0] read_sp,
    output [2*(PA_W-12)-1:0] read_ppn,
    output [        2*6-1:0] read_perm,
    output [        2*3-1:0] read_attr,
    output [2*SIG_IDX_W-1:0] read_sig,
    output [            1:0] read_big,
    output [        2*2-1:0] read_level,

    // fill
    input                   fill_valid,
    input [ `DVL_VPN_W-1:0] fill_vpn,
    input [`DVL_ASID_W-1:0] fill_asid,
    input                   fill_global,
    input [            1:0] fill_level,
    input [      PA_W-13:0] fill_ppn,
    input [            5:0] fill_perm,
    input [            2:0] fill_attr,
    input [  SIG_IDX_W-1:0] fill_sig,
    input                   fill_big,
    input                   fill_split,

    // invalidation
    input                   sfence_valid,
    input                   sfence_rs1_valid,
    input [ `DVL_VPN_W-1:0] sfence_vpn,
    input                   sfence_rs2_valid,
    input [`DVL_ASID_W-1:0] sfence_asid,
    input                   flush_all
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

  // lookups, the set picked per way before the tag compare
  genvar port, way, sp, set_index, entry, page;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_lookup
      wire [VPN_W-1:0] vpn = lookup_vpn[port*VPN_W+:VPN_W];
      wire [SET_W-1:0] set = vpn[SET_W+1:2];
      wire [TAG_W-1:0] tag = vpn[VPN_W-1:SET_W+2];
      wire [TLB_SETS-1:0] set_hot = {{(TLB_SETS - 1) {1'b0}}, 1'b1} << set;
      wire [3:0] page_hot = 4'd1 << vpn[1:0];
      for (way = 0; way < TLB_WAYS; way = way + 1) begin : g_way
        reg [TAG_W-1:0] way_tag;
        reg [ASID_W-1:0] way_asid;
        reg way_global;
        reg [3:0] way_valid;
        integer ls;
        always @* begin
          way_tag = {TAG_W{1'b0}};
          way_asid = {ASID_W{1'b0}};
          way_global = 1'b0;
          way_valid = 4'd0;
          for (ls = 0; ls < TLB_SETS; ls = ls + 1) begin
            if (set_hot[ls]) begin
              way_tag = way_tag | tag_reg[(ls*TLB_WAYS+way)*TAG_W+:TAG_W];
              way_asid = way_asid | asid_reg[(ls*TLB_WAYS+way)*ASID_W+:ASID_W];
              way_global = way_global | global_reg[ls*TLB_WAYS+way];
              way_valid = way_valid | slot_valid_reg[(ls*TLB_WAYS+way)*4+:4];
            end
          end
        end
        assign lookup_way_hit[port*TLB_WAYS+way] = (way_tag == tag) && ((way_valid & page_hot) != 4'd0)
            && (way_global || (way_asid == lookup_asid));
      end
      for (sp = 0; sp < TLB_SP; sp = sp + 1) begin : g_sp
        assign lookup_sp_hit[port*TLB_SP+sp] = sp_valid_reg[sp] && covers(
            sp_vpn_reg[sp*VPN_W+:VPN_W], vpn, sp_level_reg[sp*2+:2]
        ) && (sp_global_reg[sp] || (sp_asid_reg[sp*ASID_W+:ASID_W] == lookup_asid));
      end
    end
  endgenerate

  // t2 reads, and-or over a one-hot slot select
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_read
      wire [SET_W-1:0] set = read_set[port*SET_W+:SET_W];
      wire [TLB_SETS-1:0] set_hot = {{(TLB_SETS - 1) {1'b0}}, 1'b1} << set;
      wire [3:0] page_hot = 4'd1 << read_page[port*2+:2];
      wire [SLOTS-1:0] slot_hot;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_hot
        assign slot_hot[entry*4+:4] = page_hot
            & {4{set_hot[entry/TLB_WAYS] && read_way[port*TLB_WAYS+entry%TLB_WAYS]}};
      end
      reg [PPN_W-1:0] ppn;
      reg [PERM_W-1:0] perm;
      reg [ATTR_W-1:0] attr;
      reg [SIG_IDX_W-1:0] sig;
      reg big;
      reg [1:0] level;
      integer i;
      integer s;
      always @* begin
        ppn   = {PPN_W{1'b0}};
        perm  = {PERM_W{1'b0}};
        attr  = {ATTR_W{1'b0}};
        sig   = {SIG_IDX_W{1'b0}};
        big   = 1'b0;
        level = 2'd0;
        for (i = 0; i < SLOTS; i = i + 1) begin
          if (slot_hot[i]) begin
            ppn  = ppn | slot_ppn_reg[i*PPN_W+:PPN_W];
            perm = perm | slot_perm_reg[i*PERM_W+:PERM_W];
            attr = attr | slot_attr_reg[i*ATTR_W+:ATTR_W];
            sig  = sig | slot_sig_reg[i*SIG_IDX_W+:SIG_IDX_W];
            big  = big | slot_big_reg[i];
          end
        end
        for (s = 0; s < TLB_SP; s = s + 1) begin
          if (read_sp[port*TLB_SP+s]) begin
            ppn   = ppn | sp_ppn_reg[s*PPN_W+:PPN_W];
            perm  = perm | sp_perm_reg[s*PERM_W+:PERM_W];
            attr  = attr | sp_attr_reg[s*ATTR_W+:ATTR_W];
            sig   = sig | sp_sig_reg[s*SIG_IDX_W+:SIG_IDX_W];
            big   = big | sp_big_reg[s];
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
  wire [TLB_SETS-1:0] fill_set_hot = {{(TLB_SETS - 1) {1'b0}}, 1'b1} << fill_set;
  wire [3:0] fill_page_hot = 4'd1 << fill_vpn[1:0];
  wire fill_small = fill_valid && ((fill_level == 2'd0) || fill_split);
  wire fill_super = fill_valid && !fill_small;

  reg [TLB_WAYS*TAG_W-1:0] fill_set_tag;
  reg [TLB_WAYS*ASID_W-1:0] fill_set_asid;
  reg [TLB_WAYS-1:0] fill_set_global;
  reg [TLB_WAYS*4-1:0] fill_set_valid;
  reg [WAY_W-1:0] fill_set_victim;
  integer fsel;

  always @* begin
    fill_set_tag = {TLB_WAYS * TAG_W{1'b0}};
    fill_set_asid = {TLB_WAYS * ASID_W{1'b0}};
    fill_set_global = {TLB_WAYS{1'b0}};
    fill_set_valid = {TLB_WAYS * 4{1'b0}};
    fill_set_victim = {WAY_W{1'b0}};
    for (fsel = 0; fsel < TLB_SETS; fsel = fsel + 1) begin
      if (fill_set_hot[fsel]) begin
        fill_set_tag = fill_set_tag | tag_reg[fsel*TLB_WAYS*TAG_W+:TLB_WAYS*TAG_W];
        fill_set_asid = fill_set_asid | asid_reg[fsel*TLB_WAYS*ASID_W+:TLB_WAYS*ASID_W];
        fill_set_global = fill_set_global | global_reg[fsel*TLB_WAYS+:TLB_WAYS];
        fill_set_valid = fill_set_valid | slot_valid_reg[fsel*TLB_WAYS*4+:TLB_WAYS*4];
        fill_set_victim = fill_set_victim | victim_reg[fsel*WAY_W+:WAY_W];
      end
    end
  end

  reg [TLB_WAYS-1:0] way_conflict;
  reg [TLB_WAYS-1:0] way_same;
  reg [TLB_WAYS-1:0] way_empty;
  reg [WAY_W-1:0] fill_way;
  reg fill_merge;
  reg fill_advance;
  integer fw;

  always @* begin
    for (fw = 0; fw < TLB_WAYS; fw = fw + 1) begin
      way_empty[fw] = (fill_set_valid[fw*4+:4] == 4'd0);
      way_conflict[fw] = !way_empty[fw] && (fill_set_tag[fw*TAG_W+:TAG_W] == fill_tag)
          && (fill_set_global[fw] || fill_global || (fill_set_asid[fw*ASID_W+:ASID_W] == fill_asid));
      way_same[fw] = way_conflict[fw] && (fill_set_global[fw] == fill_global)
          && (fill_global || (fill_set_asid[fw*ASID_W+:ASID_W] == fill_asid));
    end
    fill_way = fill_set_victim;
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
        fill_way   = fw[WAY_W-1:0];
        fill_merge = 1'b1;
      end
    end
  end

  wire [TLB_WAYS-1:0] fill_way_hot = {{(TLB_WAYS - 1) {1'b0}}, 1'b1} << fill_way;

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
      sp_overlap[fs] = sp_valid_reg[fs] &&
          covers(sp_vpn_reg[fs*VPN_W+:VPN_W], fill_vpn, coarse_level) &&
          (sp_global_reg[fs] || fill_global || (sp_asid_reg[fs*ASID_W+:ASID_W] == fill_asid));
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
  integer gs;

  always @* begin
    for (ge = 0; ge < ENTRIES; ge = ge + 1) begin
      asid_ok = !sfence_rs2_valid || (!global_reg[ge] && (asid_reg[ge*ASID_W+:ASID_W] == sfence_asid));
      for (gp = 0; gp < 4; gp = gp + 1) begin
        slot_fence[ge*4+gp] = sfence_valid && asid_ok && (!sfence_rs1_valid || slot_split_reg[ge*4+gp]
            || ((ge / TLB_WAYS == sfence_set) && (tag_reg[ge*TAG_W+:TAG_W] == sfence_tag)
                && (gp == sfence_page)));
      end
    end
    for (gs = 0; gs < TLB_SP; gs = gs + 1) begin
      sp_fence[gs] = sfence_valid
          && (!sfence_rs2_valid || (!sp_global_reg[gs] && (sp_asid_reg[gs*ASID_W+:ASID_W] == sfence_asid)))
          && (!sfence_rs1_valid || covers(sp_vpn_reg[gs*VPN_W+:VPN_W], sfence_vpn,
                                          sp_level_reg[gs*2+:2]));
    end
  end

  // valid bits and victims, per entry
  reg [TLB_SP-1:0] sp_valid_next;

  always @* begin
    sp_valid_next = sp_valid_reg & ~sp_fence;
    if (fill_small) sp_valid_next = sp_valid_next & ~sp_shadow;
    if (fill_super) begin
      sp_valid_next = sp_valid_next & ~sp_overlap;
      sp_valid_next[fill_sp] = 1'b1;
    end
    if (flush_all) sp_valid_next = {TLB_SP{1'b0}};
  end

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire in_set = fill_small && fill_set_hot[entry/TLB_WAYS];
      wire write = in_set && fill_way_hot[entry%TLB_WAYS];
      wire clear = in_set && way_conflict[entry%TLB_WAYS];
      reg [3:0] valid_next;

      always @* begin
        valid_next = slot_valid_reg[entry*4+:4] & ~slot_fence[entry*4+:4];
        if (clear) valid_next = 4'd0;
        if (write) valid_next = (fill_merge ? slot_valid_reg[entry*4+:4] : 4'd0) | fill_page_hot;
        if (flush_all) valid_next = 4'd0;
      end

      always @(posedge clk) begin
        if (rst) slot_valid_reg[entry*4+:4] <= 4'd0;
        else slot_valid_reg[entry*4+:4] <= valid_next;
      end

      // entry payloads, no reset
      always @(posedge clk) begin
        if (write) begin
          tag_reg[entry*TAG_W+:TAG_W] <= fill_tag;
          asid_reg[entry*ASID_W+:ASID_W] <= fill_asid;
          global_reg[entry] <= fill_global;
        end
      end

      for (page = 0; page < 4; page = page + 1) begin : g_page
        localparam SLOT = entry * 4 + page;
        always @(posedge clk) begin
          if (write && fill_page_hot[page]) begin
            slot_ppn_reg[SLOT*PPN_W+:PPN_W] <= fill_ppn;
            slot_perm_reg[SLOT*PERM_W+:PERM_W] <= fill_perm;
            slot_attr_reg[SLOT*ATTR_W+:ATTR_W] <= fill_attr;
            slot_sig_reg[SLOT*SIG_IDX_W+:SIG_IDX_W] <= fill_sig;
            slot_big_reg[SLOT] <= fill_big;
            slot_split_reg[SLOT] <= fill_split;
          end
        end
      end
    end

    for (set_index = 0; set_index < TLB_SETS; set_index = set_index + 1) begin : g_victim
      always @(posedge clk) begin
        if (rst) begin
          victim_reg[set_index*WAY_W+:WAY_W] <= {WAY_W{1'b0}};
        end else if (fill_small && fill_advance && !flush_all && fill_set_hot[set_index]) begin
          victim_reg[set_index*WAY_W+:WAY_W] <= (fill_way == LAST_WAY) ? {WAY_W{1'b0}} : fill_way + 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      sp_valid_reg  <= {TLB_SP{1'b0}};
      sp_victim_reg <= {SP_W{1'b0}};
    end else begin
      sp_valid_reg <= sp_valid_next;
      if (fill_super && fill_sp_advance && !flush_all) begin
        sp_victim_reg <= (fill_sp == LAST_SP) ? {SP_W{1'b0}} : fill_sp + 1'b1;
      end
    end
  end

  // superpage payloads, no reset
  always @(posedge clk) begin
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
