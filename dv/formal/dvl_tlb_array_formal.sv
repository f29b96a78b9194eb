`include "dvl_defs.vh"

module dvl_tlb_array_formal (
    input        clk,
    input        rst,
    input [71:0] lookup_vpn,
    input [15:0] lookup_asid,
    input [ 1:0] read_set,
    input [ 3:0] read_page,
    input [ 3:0] read_way,
    input [ 3:0] read_sp,
    input        fill_valid,
    input [35:0] fill_vpn,
    input [15:0] fill_asid,
    input        fill_global,
    input [ 1:0] fill_level,
    input [27:0] fill_ppn,
    input [ 5:0] fill_perm,
    input [ 2:0] fill_attr,
    input [ 4:0] fill_sig,
    input        fill_big,
    input        fill_split,
    input        sfence_valid,
    input        sfence_rs1_valid,
    input [35:0] sfence_vpn,
    input        sfence_rs2_valid,
    input [15:0] sfence_asid,
    input        flush_all
);

  localparam TLB_SETS = 2;
  localparam TLB_WAYS = 2;
  localparam TLB_SP = 2;
  localparam PA_W = 40;
  localparam SIG_IDX_W = 5;
  localparam SET_W = 1;
  localparam VPN_W = 36;
  localparam ASID_W = 16;
  localparam TAG_W = VPN_W - 2 - SET_W;
  localparam ENTRIES = TLB_SETS * TLB_WAYS;

  wire [2*TLB_WAYS-1:0] lookup_way_hit;
  wire [2*TLB_SP-1:0] lookup_sp_hit;
  wire [2*(PA_W-12)-1:0] read_ppn;
  wire [11:0] read_perm;
  wire [5:0] read_attr;
  wire [2*SIG_IDX_W-1:0] read_sig;
  wire [1:0] read_big;
  wire [3:0] read_level;

  dvl_tlb_array #(
      .TLB_SETS(TLB_SETS),
      .TLB_WAYS(TLB_WAYS),
      .TLB_SP(TLB_SP),
      .PA_W(PA_W),
      .SIG_IDX_W(SIG_IDX_W),
      .SET_W(SET_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .lookup_vpn(lookup_vpn),
      .lookup_asid(lookup_asid),
      .lookup_way_hit(lookup_way_hit),
      .lookup_sp_hit(lookup_sp_hit),
      .read_set(read_set),
      .read_page(read_page),
      .read_way(read_way),
      .read_sp(read_sp),
      .read_ppn(read_ppn),
      .read_perm(read_perm),
      .read_attr(read_attr),
      .read_sig(read_sig),
      .read_big(read_big),
      .read_level(read_level),
      .fill_valid(fill_valid),
      .fill_vpn(fill_vpn),
      .fill_asid(fill_asid),
      .fill_global(fill_global),
      .fill_level(fill_level),
      .fill_ppn(fill_ppn),
      .fill_perm(fill_perm),
      .fill_attr(fill_attr),
      .fill_sig(fill_sig),
      .fill_big(fill_big),
      .fill_split(fill_split),
      .sfence_valid(sfence_valid),
      .sfence_rs1_valid(sfence_rs1_valid),
      .sfence_vpn(sfence_vpn),
      .sfence_rs2_valid(sfence_rs2_valid),
      .sfence_asid(sfence_asid),
      .flush_all(flush_all)
  );

  // reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire check = started && !rst;

  always @* begin
    if (!started) assume (rst);
  end

  // dvl_tlb holds s_sfence_ready low while f1 holds a walk response
  always @* begin
    if (check) assume (!(fill_valid && sfence_valid));
  end

  // the watched page and address space, fixed but free
  reg [ VPN_W-1:0] watch_vpn;
  reg [ASID_W-1:0] watch_asid;

  always @(posedge clk) begin
    watch_vpn  <= watch_vpn;
    watch_asid <= watch_asid;
  end

  function automatic covers;
    input [VPN_W-1:0] a;
    input [VPN_W-1:0] b;
    input [1:0] level;
    begin
      covers = (a[35:27] == b[35:27]) && ((level == 2'd3) || (a[26:18] == b[26:18]))
          && ((level >= 2'd2) || (a[17:9] == b[17:9])) && ((level != 2'd0) || (a[8:0] == b[8:0]));
    end
  endfunction

  // translations of the watched page that may still be held, by global bit and level: a fill
  // that can hit the page sets its bit, and a fence or flush that must remove it clears it
  reg [7:0] held_reg;
  reg [7:0] held_next;
  integer kind;

  wire fill_small = fill_valid && ((fill_level == 2'd0) || fill_split);
  wire fill_asid_ok = fill_global || (fill_asid == watch_asid);

  always @* begin
    held_next = held_reg;
    for (kind = 0; kind < 8; kind = kind + 1) begin
      if (sfence_valid && (kind >= 4 ? !sfence_rs2_valid : (!sfence_rs2_valid || (sfence_asid == watch_asid)))
          && (!sfence_rs1_valid || covers(
              watch_vpn, sfence_vpn, kind[1:0]
          )))
        held_next[kind] = 1'b0;
    end
    if (flush_all) held_next = 8'd0;
    if (fill_small && fill_asid_ok && (fill_vpn == watch_vpn))
      held_next[{fill_global, 2'd0}] = 1'b1;
    if (fill_valid && !fill_small && fill_asid_ok && covers(fill_vpn, watch_vpn, fill_level))
      held_next[{fill_global, fill_level}] = 1'b1;
  end

  always @(posedge clk) begin
    if (rst) held_reg <= 8'd0;
    else held_reg <= held_next;
  end

  // last cycle's fence and flush
  reg past_fence;
  reg past_rs1;
  reg past_rs2;
  reg [VPN_W-1:0] past_fence_vpn;
  reg [ASID_W-1:0] past_fence_asid;
  reg past_flush;
  reg [4*ENTRIES-1:0] past_slot_valid;
  reg [TLB_SP-1:0] past_sp_valid;

  always @(posedge clk) begin
    past_fence <= check && sfence_valid;
    past_rs1 <= sfence_rs1_valid;
    past_rs2 <= sfence_rs2_valid;
    past_fence_vpn <= sfence_vpn;
    past_fence_asid <= sfence_asid;
    past_flush <= check && flush_all;
    past_slot_valid <= dut.slot_valid_reg;
    past_sp_valid <= dut.sp_valid_reg;
  end

  // lookups of the watched page
  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port
      wire watched = (lookup_vpn[port*VPN_W+:VPN_W] == watch_vpn) && (lookup_asid == watch_asid);
      wire way_hit = lookup_way_hit[port*TLB_WAYS+:TLB_WAYS] != {TLB_WAYS{1'b0}};
      wire sp_hit = lookup_sp_hit[port*TLB_SP+:TLB_SP] != {TLB_SP{1'b0}};

      always @(posedge clk) begin
        if (check && watched) begin
          if (way_hit) small_hit_held : assert (held_reg[0] || held_reg[4]);
          if (sp_hit) super_hit_held : assert (held_reg[3:1] != 3'd0 || held_reg[7:5] != 3'd0);
        end
        if (check && past_flush) flushed_no_hit : assert (!way_hit && !sp_hit);
      end
    end
  endgenerate

  // per entry: a valid entry of the watched page is held, a fenced entry is gone, a global
  // entry survives a fence by asid, and a flush empties the arrays
  genvar entry, page, sp;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [TAG_W-1:0] tag = dut.tag_reg[entry*TAG_W+:TAG_W];
      wire [ASID_W-1:0] asid = dut.asid_reg[entry*ASID_W+:ASID_W];
      wire global_bit = dut.global_reg[entry];
      wire watched = (entry / TLB_WAYS == watch_vpn[SET_W+1:2]) && (tag == watch_vpn[VPN_W-1:SET_W+2])
          && (global_bit || (asid == watch_asid));
      wire fence_asid = !past_rs2 || (!global_bit && (asid == past_fence_asid));
      for (page = 0; page < 4; page = page + 1) begin : g_page
        wire valid = dut.slot_valid_reg[entry*4+page];
        wire fence_page = (entry / TLB_WAYS == past_fence_vpn[SET_W+1:2])
            && (tag == past_fence_vpn[VPN_W-1:SET_W+2]) && (page == past_fence_vpn[1:0]);
        wire split = dut.slot_split_reg[entry*4+page];

        always @(posedge clk) begin
          if (check) begin
            if (valid && watched && (page == watch_vpn[1:0]))
              small_entry_held : assert (held_reg[{global_bit, 2'd0}]);
            if (past_fence && fence_asid && (!past_rs1 || split || fence_page))
              small_fenced : assert (!valid);
            if (past_fence && past_rs2 && past_slot_valid[entry*4+page] && global_bit && !past_flush)
              small_global_kept : assert (valid);
            if (past_flush) small_flushed : assert (!valid);
          end
        end
      end
    end

    for (sp = 0; sp < TLB_SP; sp = sp + 1) begin : g_sp
      wire valid = dut.sp_valid_reg[sp];
      wire [VPN_W-1:0] vpn = dut.sp_vpn_reg[sp*VPN_W+:VPN_W];
      wire [1:0] level = dut.sp_level_reg[sp*2+:2];
      wire [ASID_W-1:0] asid = dut.sp_asid_reg[sp*ASID_W+:ASID_W];
      wire global_bit = dut.sp_global_reg[sp];
      wire watched = covers(vpn, watch_vpn, level) && (global_bit || (asid == watch_asid));
      wire fence_asid = !past_rs2 || (!global_bit && (asid == past_fence_asid));

      always @(posedge clk) begin
        if (check) begin
          if (valid) super_level : assert (level != 2'd0);
          if (valid && watched) super_entry_held : assert (held_reg[{global_bit, level}]);
          if (past_fence && fence_asid && (!past_rs1 || covers(vpn, past_fence_vpn, level)))
            super_fenced : assert (!valid);
          if (past_fence && past_rs2 && past_sp_valid[sp] && global_bit && !past_flush)
            super_global_kept : assert (valid);
          if (past_flush) super_flushed : assert (!valid);
        end
      end
    end
  endgenerate

endmodule
