class dvl_addr_load;
  dvl_uop op;
  dvl_ref_effects fx;
  int fence_seq;
  bit lingering;
endclass

class dvl_addr_store;
  dvl_uop op;
  dvl_ref_effects fx;
  int next;
  bit committed;
endclass

// a translation the tlb may hold, from a walk that no fence discarded
class dvl_addr_xlate;
  u64_t vpn;
  int level;
  u64_t pte;
  bit [15:0] asid;
  int removed_seq;
endclass

class dvl_addr_walk;
  u64_t vpn;
  bit [15:0] asid;
  int fence_seq;
endclass

// ar and aw addresses against the lines the reference model allows for the ops in flight
class dvl_addr_monitor;
  dvl_cfg cfg;
  dvl_xlate_cfg xcfg;
  dvl_ref_model model;

  int errors;
  int reads;
  int element_reads;
  int stale_reads;
  int writes;
  int multi_line;
  int longest_burst;
  // beats of a transaction with every strobe low
  int empty_beats;

  // write transactions whose beats have not all arrived, in AW order, with the store and index the
  // model gave them (null when the AW matched none)
  dvl_addr_store w_owner[$];
  int w_index[$];

  dvl_addr_load loads[$];
  dvl_addr_store stores[$];
  int line_count[u64_t];

  dvl_addr_walk walks[int];
  dvl_addr_xlate xlates[$];
  int fence_seq;
  int walks_discarded;

  function new(dvl_cfg cfg, dvl_xlate_cfg xcfg, dvl_ref_model model);
    this.cfg = cfg;
    this.xcfg = xcfg;
    this.model = model;
  endfunction

  protected function void error(string text);
    errors++;
    if (errors <= 50) $display("ADDR ERROR %s", text);
  endfunction

  protected function void drop_load(int index);
    foreach (loads[index].fx.read_lines[line]) begin
      line_count[line]--;
      if (line_count[line] == 0) line_count.delete(line);
    end
    loads.delete(index);
  endfunction

  // issue side

  function void on_dispatch(dvl_uop op, dvl_ref_effects fx);
    dvl_addr_load load;
    dvl_addr_store store;
    if (op.store) begin
      store = new();
      store.op = op;
      store.fx = fx;
      stores.push_back(store);
      return;
    end
    load = new();
    load.op = op;
    load.fx = fx;
    load.fence_seq = fence_seq;
    loads.push_back(load);
    foreach (fx.read_lines[line]) begin
      if (line_count.exists(line)) line_count[line]++;
      else line_count[line] = 1;
    end
  endfunction

  function void on_commit(bit [31:0] age);
    foreach (stores[n]) if (!cfg.younger(stores[n].op.age, age)) stores[n].committed = 1;
  endfunction

  // squashed loads may still read until their requests drain, which idle shows
  function void on_flush(bit [31:0] age);
    foreach (loads[n]) if (cfg.younger(loads[n].op.age, age)) loads[n].lingering = 1;
    for (int n = stores.size() - 1; n >= 0; n--)
    if (cfg.younger(stores[n].op.age, age)) begin
      if (stores[n].next > 0)
        error($sformatf("squashed store had %0d write transactions: %s", stores[n].next,
                        stores[n].op.sprint()));
      stores.delete(n);
    end
  endfunction

  // reads above a fault or a trim point may still be issued after the completion
  function void on_cpl(dvl_cpl c, longint cycle);
    int index;
    if (c.store) begin
      index = -1;
      foreach (stores[n]) if (index < 0 && cfg.same_age(stores[n].op.age, c.age)) index = n;
      if (index < 0) return;
      if (stores[index].next != stores[index].fx.txn_addr.size())
        error($sformatf("store completed after %0d of its %0d write transactions, cycle=%0d: %s",
                        stores[index].next, stores[index].fx.txn_addr.size(), cycle,
                        stores[index].op.sprint()));
      stores.delete(index);
      return;
    end
    foreach (loads[n])
    if (!loads[n].lingering && cfg.same_age(loads[n].op.age, c.age)) begin
      if (c.status == `DVL_CPL_OK) drop_load(n);
      else loads[n].lingering = 1;
      return;
    end
  endfunction

  function void on_idle();
    for (int n = loads.size() - 1; n >= 0; n--) if (loads[n].lingering) drop_load(n);
  endfunction

  // translation side

  function void on_walk_request(int slot, u64_t vpn, bit [15:0] asid);
    dvl_addr_walk walk;
    walk = new();
    walk.vpn = vpn;
    walk.asid = asid;
    walk.fence_seq = fence_seq;
    walks[slot] = walk;
  endfunction

  function void on_walk_response(int slot, bit [1:0] status, u64_t pte, int level);
    dvl_addr_xlate xlate;
    if (!walks.exists(slot)) return;
    if (walks[slot].fence_seq != fence_seq) walks_discarded++;
    else if (status == 2'd0) begin
      xlate = new();
      xlate.vpn = walks[slot].vpn;
      xlate.level = level;
      xlate.pte = pte;
      xlate.asid = walks[slot].asid;
      xlates.push_back(xlate);
    end
    walks.delete(slot);
  endfunction

  protected function bit covers(dvl_addr_xlate xlate, u64_t vpn);
    int shift;
    shift = 9 * xlate.level;
    return ((xlate.vpn ^ vpn) & 64'hf_ffff_ffff) >> shift == 0;
  endfunction

  function void on_sfence(bit rs1_valid, u64_t vaddr, bit rs2_valid, bit [15:0] asid);
    fence_seq++;
    foreach (xlates[n]) begin
      if (xlates[n].removed_seq != 0) continue;
      if (rs1_valid && !covers(xlates[n], vaddr >> 12)) continue;
      if (rs2_valid && (xlates[n].pte[`DVL_PTE_G] || xlates[n].asid != asid)) continue;
      xlates[n].removed_seq = fence_seq;
    end
  endfunction

  // load permission of a leaf, as the unit checks it
  protected function bit load_allowed(u64_t pte);
    if (!pte[`DVL_PTE_R] && !(pte[`DVL_PTE_X] && xcfg.mxr)) return 0;
    if (!pte[`DVL_PTE_A]) return 0;
    if (xcfg.priv == `DVL_PRIV_U && !pte[`DVL_PTE_U]) return 0;
    if (xcfg.priv == `DVL_PRIV_S && pte[`DVL_PTE_U] && !xcfg.sum) return 0;
    return 1;
  endfunction

  // a line that no op's translation at dispatch reaches may come from a translation the tlb still
  // holds, for an op accepted before any fence that removed it
  protected function bit stale_line(u64_t line);
    u64_t ppn;
    u64_t base;
    u64_t span;
    u64_t vline;
    bit [2:0] attr;
    ppn = line >> 12;
    attr = model.attributes(line);
    if (attr[0] || attr[1]) return 0;
    foreach (xlates[t]) begin
      if (xlates[t].asid != xcfg.asid && !xlates[t].pte[`DVL_PTE_G]) continue;
      if (!load_allowed(xlates[t].pte)) continue;
      span = u64_t'(1) << (9 * xlates[t].level);
      base = ((xlates[t].pte >> 10) & 64'h0fff_ffff_ffff) & ~(span - 1);
      if (ppn < base || ppn - base >= span) continue;
      vline = (((xlates[t].vpn & ~(span - 1)) | (ppn - base)) << 12 | (line & 64'hfc0)) & 64'hffff_ffff_ffc0;
      foreach (loads[n])
      if (loads[n].fx.translated && loads[n].fx.read_vlines.exists(vline) &&
          (xlates[t].removed_seq == 0 || xlates[t].removed_seq > loads[n].fence_seq))
        return 1;
    end
    return 0;
  endfunction

  // port side

  function void on_read(u64_t addr, int len, int size, bit [3:0] cache, longint cycle);
    int beats;
    string what;
    reads++;
    what = $sformatf("addr=%h len=%0d size=%0d cache=%b cycle=%0d", addr, len, size, cache, cycle);

    // device element reads are matched to their op by the non-idempotent check
    if (cache == 4'b0000) begin
      element_reads++;
      if (len != 0) error($sformatf("element read of more than one beat: %s", what));
      return;
    end

    beats = 64 / cfg.beat_bytes();
    if (addr[5:0] != 0 || len != beats - 1 || (1 << size) != cfg.beat_bytes())
      error($sformatf("line read is not one whole-line burst of %0d beats: %s", beats, what));
    if (line_count.exists(addr & ~64'h3f)) return;
    if (stale_line(addr & ~64'h3f)) begin
      stale_reads++;
      return;
    end
    error($sformatf("read of a line that no active element of a load in flight translates to: %s, %0d loads in flight",
                    what, loads.size()));
    foreach (loads[n]) $display("ADDR   %s%s", loads[n].lingering ? "lingering " : "", loads[n].op.sprint());
  endfunction

  function void on_write(u64_t addr, int len, int size, bit [3:0] cache, longint cycle);
    dvl_addr_store owner;
    string what;
    writes++;
    what = $sformatf("addr=%h len=%0d size=%0d cache=%b cycle=%0d", addr, len, size, cache, cycle);
    if (len + 1 > 64 / cfg.beat_bytes()) multi_line++;
    if (len + 1 > longest_burst) longest_burst = len + 1;

    owner = null;
    foreach (stores[n]) if (owner == null && stores[n].next < stores[n].fx.txn_addr.size()) owner = stores[n];

    // a write before the next store's commit belongs to the store ahead of it, which has issued
    // more transactions than the model expects
    if (stores.size() > 0 && stores[0] != owner && (owner == null || !owner.committed)) begin
      error($sformatf("write transaction beyond the %0d the model expects: %s, %s", stores[0].fx.txn_addr.size(),
                      what, stores[0].op.sprint()));
      stores[0].next++;
      w_owner.push_back(null);
      w_index.push_back(0);
      return;
    end
    if (owner == null) begin
      error($sformatf("write transaction that no store in flight has left: %s", what));
      w_owner.push_back(null);
      w_index.push_back(0);
      return;
    end
    if (!owner.committed) error($sformatf("write transaction before commit: %s, %s", what, owner.op.sprint()));

    if (addr != owner.fx.txn_addr[owner.next] || len != owner.fx.txn_len[owner.next] ||
        size != owner.fx.txn_size[owner.next] || cache != (owner.fx.txn_ni[owner.next] ? 4'b0000 : 4'b0011)) begin
      error($sformatf("write transaction %0d of %0d: expected addr=%h len=%0d size=%0d cache=%s, observed %s, %s",
                      owner.next, owner.fx.txn_addr.size(), owner.fx.txn_addr[owner.next],
                      owner.fx.txn_len[owner.next], owner.fx.txn_size[owner.next],
                      owner.fx.txn_ni[owner.next] ? "0000" : "0011", what, owner.op.sprint()));
      w_owner.push_back(null);
      w_index.push_back(0);
    end else begin
      w_owner.push_back(owner);
      w_index.push_back(owner.next);
    end
    owner.next++;
  endfunction

  // the beats of the oldest open transaction, strobes beat by beat and lane by lane; a transaction
  // whose AW was already wrong is not compared again
  function void on_wdata(u64_t addr, int len, int size, bit strobe[$], longint cycle);
    dvl_addr_store owner;
    dvl_txn_bytes want;
    u64_t beat_base;
    u64_t pa;
    int index;
    int bad;
    string first;
    int beat_bytes;
    bit empty;
    if (w_owner.size() == 0) begin
      error($sformatf("write data at addr=%h cycle=%0d for no write transaction seen", addr, cycle));
      return;
    end
    owner = w_owner.pop_front();
    index = w_index.pop_front();
    if (owner == null) return;
    want = owner.fx.txn_strobes[index];
    beat_bytes = cfg.beat_bytes();
    bad = 0;
    first = "";
    for (int beat = 0; beat <= len; beat++) begin
      beat_base = (beat == 0 ? addr : (addr & ~((u64_t'(1) << size) - 1)) + (u64_t'(beat) << size)) &
          ~u64_t'(beat_bytes - 1);
      empty = 1;
      for (int lane = 0; lane < beat_bytes; lane++) if (strobe[beat*beat_bytes+lane]) empty = 0;
      if (empty) empty_beats++;
      for (int lane = 0; lane < beat_bytes; lane++) begin
        pa = beat_base + u64_t'(lane);
        if (strobe[beat*beat_bytes+lane] != want.high.exists(pa)) begin
          if (bad == 0)
            first = $sformatf("beat %0d lane %0d (pa=%h) strobe %0d, expected %0d", beat, lane, pa,
                              strobe[beat*beat_bytes+lane], want.high.exists(pa));
          bad++;
        end
      end
    end
    if (bad > 0)
      error($sformatf("write strobes of transaction %0d at addr=%h len=%0d, cycle=%0d: %0d differ, first %s, %s",
                      index, addr, len, cycle, bad, first, owner.op.sprint()));
  endfunction

  function void check_final();
    foreach (stores[n])
    if (stores[n].next != stores[n].fx.txn_addr.size())
      error($sformatf("store left %0d write transactions at the end: %s",
                      stores[n].fx.txn_addr.size() - stores[n].next, stores[n].op.sprint()));
    $display("ADDR SUMMARY reads=%0d element_reads=%0d stale_reads=%0d writes=%0d multi_line=%0d longest=%0d empty_beats=%0d walks_discarded=%0d errors=%0d",
             reads, element_reads, stale_reads, writes, multi_line, longest_burst, empty_beats, walks_discarded, errors);
  endfunction
endclass
