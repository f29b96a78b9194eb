  // signature bit of a physical line: the line number cut into SIG_IDX_W-bit
  // chunks from bit 0, XORed together
  function automatic [SIG_IDX_W-1:0] sig_fold;
    input [LINE_W-1:0] line;
    integer i;
    begin
      sig_fold = {SIG_IDX_W{1'b0}};
      for (i = 0; i < LINE_W; i = i + 1) sig_fold[i%SIG_IDX_W] = sig_fold[i%SIG_IDX_W] ^ line[i];
    end
  endfunction

  // folds of the line bits inside a page of each level
  function automatic [FOLDS_W-1:0] page_folds;
    input [38:6] va;
    reg [LINE_W-1:0] line;
    begin
      line = {LINE_W{1'b0}};
      line[5:0] = va[11:6];
      page_folds[0+:SIG_IDX_W] = sig_fold(line);
      line[14:0] = va[20:6];
      page_folds[SIG_IDX_W+:SIG_IDX_W] = sig_fold(line);
      line[23:0] = va[29:6];
      page_folds[2*SIG_IDX_W+:SIG_IDX_W] = sig_fold(line);
      line[32:0] = va[38:6];
      page_folds[3*SIG_IDX_W+:SIG_IDX_W] = sig_fold(line);
    end
  endfunction

  function automatic [VPN_W-1:0] level_mask;
    input [1:0] level;
    begin
      level_mask = {VPN_W{1'b0}};
      case (level)
        2'd1: level_mask[8:0] = {9{1'b1}};
        2'd2: level_mask[17:0] = {18{1'b1}};
        2'd3: level_mask[26:0] = {27{1'b1}};
        default: level_mask = {VPN_W{1'b0}};
      endcase
    end
  endfunction

  // the callers mask the vpn to at most 27 bits, below every ppn width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [PPN_W-1:0] vpn_to_ppn;
    input [VPN_W-1:0] vpn;
    reg [WIDE_W-1:0] wide;
    begin
      wide = {WIDE_W{1'b0}};
      wide[VPN_W-1:0] = vpn;
      vpn_to_ppn = wide[PPN_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic noncanonical;
    input [63:38] va;
    input [3:0] mode;
    begin
      if (mode == `DVL_SATP_SV39) noncanonical = (va[63:38] != {26{1'b0}}) && (va[63:38] != {26{1'b1}});
      else noncanonical = (va[63:47] != {17{1'b0}}) && (va[63:47] != {17{1'b1}});
    end
  endfunction

  function automatic two_or_more;
    input [TLB_WAYS+TLB_SP-1:0] hits;
    integer i;
    reg seen;
    begin
      seen = 1'b0;
      two_or_more = 1'b0;
      for (i = 0; i < TLB_WAYS + TLB_SP; i = i + 1) begin
        two_or_more = two_or_more | (seen & hits[i]);
        seen = seen | hits[i];
      end
    end
  endfunction

  function automatic load_perm_fault;
    input [5:0] perm;
    input [1:0] priv;
    input sum;
    input mxr;
    begin
      load_perm_fault = !(perm[PERM_R] || (perm[PERM_X] && mxr)) || !perm[PERM_A]
          || (perm[PERM_U] && (priv == `DVL_PRIV_S) && !sum) || (!perm[PERM_U] && (priv == `DVL_PRIV_U));
    end
  endfunction

  function automatic store_perm_fault;
    input [5:0] perm;
    input [1:0] priv;
    input sum;
    begin
      store_perm_fault = !perm[PERM_R] || !perm[PERM_W] || !perm[PERM_A] || !perm[PERM_D]
          || (perm[PERM_U] && (priv == `DVL_PRIV_S) && !sum) || (!perm[PERM_U] && (priv == `DVL_PRIV_U));
    end
  endfunction

  function automatic ppn_beyond;
    input [43:0] ppn;
    begin
      ppn_beyond = (({1'b0, ppn} >> PPN_W) != 45'd0);
    end
  endfunction

  function automatic [WALK_W-1:0] first_one_walk;
    input [NWALK-1:0] vector;
    integer i;
    begin
      first_one_walk = {WALK_W{1'b0}};
      for (i = NWALK - 1; i >= 0; i = i - 1) if (vector[i]) first_one_walk = i[WALK_W-1:0];
    end
  endfunction

  function automatic killed_by_flush;
    input [AGE_W-1:0] age;
    input flush_valid;
    input [AGE_W-1:0] flush_age;
    begin
      killed_by_flush = flush_valid && age_younger(age, flush_age);
    end
  endfunction
