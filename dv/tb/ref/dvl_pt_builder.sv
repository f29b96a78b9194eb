class dvl_pt_builder;
  dvl_mem mems[$];
  bit [3:0] mode;
  u64_t next_page;
  u64_t root;
  int levels;

  function new(dvl_mem mem, bit [3:0] mode, u64_t pt_base_pa);
    mems.push_back(mem);
    this.mode = mode;
    levels = (mode == `DVL_SATP_SV48) ? 4 : 3;
    next_page = (pt_base_pa + 64'hfff) & ~64'hfff;
    root = new_table();
  endfunction

  // every later table write also goes to this image
  function void mirror(dvl_mem other);
    for (u64_t pa = root; pa < next_page; pa++) other.wr8(pa, mems[0].rd8(pa));
    mems.push_back(other);
  endfunction

  function u64_t root_ppn();
    return root >> 12;
  endfunction

  // first address above the tables built so far
  function u64_t top();
    return next_page;
  endfunction

  protected function void write_pte(u64_t pa, u64_t pte);
    foreach (mems[n]) mems[n].wr64(pa, pte);
  endfunction

  protected function u64_t new_table();
    u64_t page;
    page = next_page;
    next_page += 64'h1000;
    for (int n = 0; n < 512; n++) write_pte(page + u64_t'(8 * n), 0);
    return page;
  endfunction

  protected function u64_t pte_addr(u64_t table_pa, u64_t va, int level);
    return table_pa + ((va >> (12 + 9 * level)) & 64'h1ff) * 8;
  endfunction

  // address of the pte for va at level, or 0 when the path is missing
  protected function u64_t find(u64_t va, int level, bit create);
    u64_t table_pa;
    u64_t entry;
    u64_t pte;
    table_pa = root;
    for (int walk_level = levels - 1; walk_level > level; walk_level--) begin
      entry = pte_addr(table_pa, va, walk_level);
      pte = mems[0].rd64(entry);
      if (pte[`DVL_PTE_V] && !pte[`DVL_PTE_R] && !pte[`DVL_PTE_W] && !pte[`DVL_PTE_X]) begin
        table_pa = ((pte >> 10) & 64'h0fff_ffff_ffff) << 12;
      end else if (create) begin
        table_pa = new_table();
        write_pte(entry, ((table_pa >> 12) << 10) | 64'h1);
      end else begin
        return 0;
      end
    end
    return pte_addr(table_pa, va, level);
  endfunction

  // a leaf at level replaces whatever the entry held, including a pointer to a lower table
  function void map(u64_t va, u64_t pa, int level, bit [7:0] flags);
    u64_t entry;
    if (level >= levels) $fatal(1, "pt builder: level %0d does not exist in this mode", level);
    entry = find(va, level, 1);
    write_pte(entry, ((pa >> 12) << 10) | u64_t'(flags));
  endfunction

  // a raw pte, for malformed entries
  function void set_pte(u64_t va, int level, u64_t pte);
    u64_t entry;
    entry = find(va, level, 1);
    write_pte(entry, pte);
  endfunction

  function void unmap(u64_t va, int level);
    u64_t entry;
    entry = find(va, level, 0);
    if (entry != 0) write_pte(entry, 0);
  endfunction

  // address of the pte for va at level, 0 when the path is missing
  function u64_t pte_pa(u64_t va, int level);
    return find(va, level, 0);
  endfunction

  function void set_flags(u64_t va, int level, bit [7:0] flags);
    u64_t entry;
    u64_t pte;
    entry = find(va, level, 0);
    if (entry == 0) return;
    pte = mems[0].rd64(entry);
    pte[7:0] = flags;
    write_pte(entry, pte);
  endfunction
endclass

// per-page walker behaviour set by a directed test
class dvl_walk_ctl;
  static dvl_walk_ctl current;

  // fixed latency of every walk of a page
  int latency[u64_t];

  // the next walk requested for a page answers with this leaf after stale_latency cycles, as a walk
  // that read the table before a change; stale_open holds the pages whose stale walk is in flight
  u64_t stale_pte[u64_t];
  int stale_level[u64_t];
  int stale_latency = 2600;
  bit stale_open[u64_t];
  // cycle of the stale walk's request handshake, and the cycle its response is seen by the unit
  longint stale_requested[u64_t];
  longint stale_answered[u64_t];

  // walk requests and responses seen per page, by cycle
  int requests[u64_t];
  longint last_request[u64_t];
  longint last_answer[u64_t];
  int most_outstanding;
endclass
