// random_faults with masks from none to every element active, and error beats on four times as many
// lines, so that stores meet SLVERR and DECERR responses as often as loads meet them on reads
class dvl_test_random_dense extends dvl_test_random_faults;
  virtual function void tune(dvl_env env, u64_t good[$]);
    u64_t pa;
    mask_kinds = 1;
    error_kinds = 1;
    gen.masked_pct = 50;
    gen.active_pct_set = '{0, 5, 50, 95, 100};
    for (int n = 0; n < 24; n++) begin
      pa = good[env.rng.range(0, good.size() - 1)] + u64_t'(env.rng.range(0, 63) * 64);
      env.errs.resp[pa & ~u64_t'(env.cfg.beat_bytes() - 1)] = env.rng.chance(50) ? 2'b10 : 2'b11;
    end
  endfunction
endclass

typedef class dvl_test_random_xlate;

// one set of page tables of random_xlate: its mode and asid, and the two forms of its fold window
class dvl_xlate_space;
  dvl_pt_builder pt;
  bit [3:0] mode;
  bit [15:0] asid;
  u64_t fold_pa;
  u64_t fold_pointer;
  bit folded;
endclass

typedef enum int {
  XLATE_FOLD,
  XLATE_REMAP,
  XLATE_COPY,
  XLATE_SCRAMBLE
} dvl_xlate_change_e;

// page-table and frame changes of random_xlate, made in both memory images
class dvl_xlate_change extends dvl_action;
  dvl_test_random_xlate test;
  dvl_xlate_change_e kind;
  int space;
  u64_t va;
  u64_t pa;

  virtual function void apply(dvl_env env);
    test.change(env, this);
  endfunction
endclass

// random ops over 4 KB pages, 2 MB, 1 GB and (sv48) 512 GB superpages and pages whose walk fails, in
// four table sets (three sv39, one sv48) switched while idle, the last of which reuses the asid of the
// second. Superpages are folded from and split back into 4 KB pages of the same frames while ops are
// in flight, and pages are remapped to fresh frames ahead of a fence of every form. Read-only pages
// move to a copy of their frame while ops are in flight, and a fence comes ten ops later
class dvl_test_random_xlate extends dvl_test_random_mix;
  localparam u64_t PAGES_VA = 64'h0000_0012_3400_0000;
  localparam u64_t WALK_VA = 64'h0000_0012_8000_0000;
  localparam u64_t READ_VA = 64'h0000_0012_a000_0000;
  localparam u64_t MEGA_VA = 64'h0000_0014_0000_0000;
  localparam u64_t GIGA_VA = 64'h0000_0015_0000_0000;
  localparam u64_t FOLD_VA = 64'h0000_0016_0000_0000;
  localparam u64_t TERA_VA = 64'h0000_0080_0000_0000;
  localparam u64_t GIGA_PA = 64'h4000_0000;
  localparam u64_t GIGA_OFFSET = 64'h1234_0000;
  localparam u64_t TERA_OFFSET = 64'h0c00_0000;
  localparam u64_t MEGA_OFFSET = 64'h0010_0000;
  localparam int PAGES = 24;
  localparam int WINDOW_PAGES = 16;
  localparam int WALK_FAULT_PAGES = 8;
  localparam bit [7:0] FLAGS_GLOBAL = 8'he7;
  localparam bit [7:0] FLAGS_READ = 8'h43;
  localparam int COPY_LAG = 10;

  // weights of the windows an op is drawn from, and program steps every so many ops
  int weight_pages = 3;
  int weight_walk = 1;
  int weight_mega = 1;
  int weight_giga = 1;
  int weight_fold = 1;
  int weight_tera = 1;
  int weight_read = 1;
  int switch_every = 100;
  int fold_every = 45;
  int remap_every = 60;

  dvl_xlate_space spaces[4];
  int current;
  int asid_owner[int];
  int asid_reuses;
  u64_t next_fresh = 64'h0700_0000;
  int folds;
  int remaps;
  int copies;
  u64_t read_frame[4][WINDOW_PAGES];
  u64_t copy_va;
  int copy_space;
  u64_t scramble_frame[$];

  function void add_windows(u64_t va, int weight, int pages);
    repeat (weight) gen.add_window(va, va + (u64_t'(pages) << 12));
  endfunction

  function void use_windows();
    gen.window_low.delete();
    gen.window_high.delete();
    add_windows(PAGES_VA, weight_pages, PAGES);
    add_windows(WALK_VA, weight_walk, WINDOW_PAGES);
    add_windows(MEGA_VA + MEGA_OFFSET, weight_mega, WINDOW_PAGES);
    add_windows(GIGA_VA + GIGA_OFFSET, weight_giga, WINDOW_PAGES);
    add_windows(FOLD_VA, weight_fold, WINDOW_PAGES);
    add_windows(READ_VA, weight_read, WINDOW_PAGES);
    if (spaces[current].mode == 4'd9) add_windows(TERA_VA + TERA_OFFSET, weight_tera, WINDOW_PAGES);
  endfunction

  // every space maps the same virtual windows to frames of its own, except the global gigapage
  function void build_space(dvl_env env, int index, bit [3:0] mode, u64_t table_pa);
    dvl_xlate_space space;
    u64_t pte_pa;
    space = new();
    space.pt = new(env.dut_mem, mode, table_pa);
    space.mode = mode;
    space.asid = 16'(env.rng.range(0, 65535));
    for (int n = 0; n < index; n++) if (spaces[n].asid == space.asid) space.asid ^= 16'h8000 >> n;

    for (int p = 0; p < PAGES; p++)
      space.pt.map(PAGES_VA + (u64_t'(p) << 12), 64'h0400_0000 + (u64_t'(env.rng.range(0, 8191)) << 12), 0,
                   FLAGS_RW);

    // the walk fails on the pte reads of the low pages, whose ptes fill one aligned 64-byte block
    for (int p = 0; p < WINDOW_PAGES; p++)
      space.pt.map(WALK_VA + (u64_t'(p) << 12), 64'h0600_0000 + (u64_t'(index * WINDOW_PAGES + p) << 12), 0,
                   FLAGS_RW);
    pte_pa = space.pt.pte_pa(WALK_VA, 0);
    for (u64_t beat = 0; beat < 8 * WALK_FAULT_PAGES; beat += u64_t'(env.cfg.beat_bytes()))
      env.errs.resp[pte_pa+beat] = env.rng.chance(50) ? 2'b10 : 2'b11;

    for (int p = 0; p < WINDOW_PAGES; p++) begin
      read_frame[index][p] = 64'h0680_0000 + (u64_t'(index * WINDOW_PAGES + p) << 12);
      space.pt.map(READ_VA + (u64_t'(p) << 12), read_frame[index][p], 0, FLAGS_READ);
    end

    space.pt.map(MEGA_VA, 64'h0a00_0000 + (u64_t'(index) << 21), 1, FLAGS_RW);
    space.pt.map(GIGA_VA, GIGA_PA, 2, FLAGS_GLOBAL);
    if (mode == 4'd9) space.pt.map(TERA_VA, 0, 3, FLAGS_RW);

    space.fold_pa = 64'h0c80_0000 + (u64_t'(index) << 21);
    for (int p = 0; p < WINDOW_PAGES; p++)
      space.pt.map(FOLD_VA + (u64_t'(p) << 12), space.fold_pa + (u64_t'(p) << 12), 0, FLAGS_RW);
    space.fold_pointer = env.dut_mem.rd64(space.pt.pte_pa(FOLD_VA, 1));
    spaces[index] = space;
  endfunction

  function void add_csr(dvl_env env, int index);
    dvl_op_item item;
    item = new();
    item.kind = ITEM_CSR;
    item.satp_mode = spaces[index].mode;
    item.root_ppn = spaces[index].pt.root_ppn();
    item.asid = spaces[index].asid;
    item.priv = 2'd1;
    env.add(item);
  endfunction

  function void add_sfence(dvl_env env, int form, u64_t vaddr, bit [15:0] asid);
    dvl_op_item item;
    item = new();
    item.kind = ITEM_SFENCE;
    item.rs1_valid = form[0];
    item.vaddr = vaddr;
    item.rs2_valid = form[1];
    item.sfence_asid = asid;
    env.add(item);
  endfunction

  function u64_t window_page(dvl_env env);
    case (env.rng.range(0, 3))
      0: return PAGES_VA + (u64_t'(env.rng.range(0, PAGES - 1)) << 12);
      1: return MEGA_VA + MEGA_OFFSET + (u64_t'(env.rng.range(0, WINDOW_PAGES - 1)) << 12);
      2: return GIGA_VA + GIGA_OFFSET + (u64_t'(env.rng.range(0, WINDOW_PAGES - 1)) << 12);
      default: return FOLD_VA + (u64_t'(env.rng.range(0, WINDOW_PAGES - 1)) << 12);
    endcase
  endfunction

  // an asid switch needs no fence while each asid keeps its tables, and a mode switch or an asid
  // taken over by other tables takes one
  function void add_switch(dvl_env env, int serial);
    int target;
    int old;
    bit reused;
    old = current;
    case (serial)
      0: target = 2;
      1: target = 1;
      2: target = 3;
      default: target = (current + env.rng.range(1, 3)) % 4;
    endcase
    reused = asid_owner.exists(int'(spaces[target].asid)) && asid_owner[int'(spaces[target].asid)] != target;
    asid_owner[int'(spaces[target].asid)] = target;
    current = target;
    add_csr(env, target);
    if (reused) asid_reuses++;
    if (spaces[old].mode != spaces[target].mode || reused) begin
      if (env.rng.chance(25)) add_sfence(env, 0, 0, 0);
      else add_sfence(env, 2, 0, spaces[target].asid);
    end else begin
      case (serial % 4)
        0: ;
        1: add_sfence(env, 1, window_page(env) + u64_t'(env.rng.range(0, 4095)), 0);
        2: add_sfence(env, 2, 0, env.rng.chance(50) ? spaces[old].asid : spaces[target].asid);
        default: add_sfence(env, 3, window_page(env), spaces[target].asid);
      endcase
    end
    use_windows();
  endfunction

  // a fold or a split keeps every page on its frame, so either translation gives the same result
  function void add_fold(dvl_env env);
    dvl_xlate_change change;
    dvl_op_item item;
    change = new();
    change.test = this;
    change.kind = XLATE_FOLD;
    change.anytime = 1;
    item = new();
    item.kind = ITEM_ACTION;
    item.action = change;
    env.add(item);
  endfunction

  // a page moves to a fresh frame once the older ops have completed, and a fence of the rotating
  // form that covers it follows before any younger op
  function void add_remap(dvl_env env, int serial);
    dvl_xlate_change change;
    dvl_op_item item;
    change = new();
    change.test = this;
    change.kind = XLATE_REMAP;
    change.space = current;
    change.va = PAGES_VA + (u64_t'(env.rng.range(0, PAGES - 1)) << 12);
    change.pa = next_fresh;
    change.busy_ok = 1;
    next_fresh += 64'h1000;
    item = new();
    item.kind = ITEM_ACTION;
    item.action = change;
    env.add(item);
    case (serial % 4)
      0: add_sfence(env, 1, change.va + u64_t'(env.rng.range(0, 4095)), 0);
      1: add_sfence(env, 3, change.va, spaces[current].asid);
      2: add_sfence(env, 2, 0, spaces[current].asid);
      default: add_sfence(env, 0, 0, 0);
    endcase
  endfunction

  // a read-only page moves to a copy of its frame with ops in flight, so loads may use either until
  // the fence, which names the set's asid in case a switch comes between; the old frame then changes
  function void add_copy(dvl_env env, bit fence, int serial);
    dvl_xlate_change change;
    dvl_op_item item;
    int page;
    change = new();
    change.test = this;
    change.space = current;
    if (!fence) begin
      page = env.rng.range(0, WINDOW_PAGES - 1);
      change.kind = XLATE_COPY;
      change.va = READ_VA + (u64_t'(page) << 12);
      change.pa = next_fresh;
      change.anytime = 1;
      next_fresh += 64'h1000;
      copy_va = change.va;
      copy_space = current;
    end else begin
      case (serial % 4)
        0: add_sfence(env, 1, copy_va + u64_t'(env.rng.range(0, 4095)), 0);
        1: add_sfence(env, 3, copy_va, spaces[copy_space].asid);
        2: add_sfence(env, 2, 0, spaces[copy_space].asid);
        default: add_sfence(env, 0, 0, 0);
      endcase
      change.kind = XLATE_SCRAMBLE;
      change.space = copy_space;
      change.va = copy_va;
      change.busy_ok = 1;
    end
    item = new();
    item.kind = ITEM_ACTION;
    item.action = change;
    env.add(item);
  endfunction

  function void mirror_all(dvl_env env);
    foreach (spaces[n]) if (spaces[n].pt.mems.size() == 1) spaces[n].pt.mirror(env.model_mem);
  endfunction

  function void change(dvl_env env, dvl_xlate_change step);
    dvl_xlate_space space;
    int page;
    u64_t old;
    bit [7:0] value;
    mirror_all(env);
    page = int'((step.va - READ_VA) >> 12);
    if (step.kind == XLATE_COPY) begin
      copies++;
      old = read_frame[step.space][page];
      for (int b = 0; b < 4096; b++) begin
        value = env.dut_mem.rd8(old + u64_t'(b));
        env.dut_mem.wr8(step.pa + u64_t'(b), value);
        env.model_mem.wr8(step.pa + u64_t'(b), value);
      end
      spaces[step.space].pt.map(step.va, step.pa, 0, FLAGS_READ);
      scramble_frame.push_back(old);
      read_frame[step.space][page] = step.pa;
      return;
    end
    if (step.kind == XLATE_SCRAMBLE) begin
      old = scramble_frame.pop_front();
      for (int b = 0; b < 4096; b++) begin
        value = env.rng.byte8();
        env.dut_mem.wr8(old + u64_t'(b), value);
        env.model_mem.wr8(old + u64_t'(b), value);
      end
      return;
    end
    if (step.kind == XLATE_FOLD) begin
      folds++;
      foreach (spaces[n]) begin
        space = spaces[n];
        if (space.folded) space.pt.set_pte(FOLD_VA, 1, space.fold_pointer);
        else space.pt.map(FOLD_VA, space.fold_pa, 1, FLAGS_RW);
        space.folded = !space.folded;
      end
      return;
    end
    remaps++;
    spaces[step.space].pt.map(step.va, step.pa, 0, FLAGS_RW);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_uop op;
    dvl_op_item item;
    dvl_op_kind_e kind;
    op_count = 2000;
    apply_plusargs();
    dvl_walk_ctl::current = null;
    build_space(env, 0, 4'd8, 64'h0010_0000);
    build_space(env, 1, 4'd8, 64'h0030_0000);
    build_space(env, 2, 4'd9, 64'h0050_0000);
    build_space(env, 3, 4'd8, 64'h0070_0000);
    spaces[3].asid = spaces[1].asid;
    current = 0;
    asid_owner[int'(spaces[0].asid)] = 0;
    if (op_count < 1000) switch_every = 50;
    pt = spaces[0].pt;
    env.xcfg.satp_mode = spaces[0].mode;
    env.xcfg.root_ppn = spaces[0].pt.root_ppn();
    env.xcfg.asid = spaces[0].asid;
    env.xcfg.priv = 2'd1;
    env.xcfg.sum = 0;
    env.xcfg.mxr = 0;
    region_va = PAGES_VA;
    region_bytes = PAGES * 4096;
    env.fence_va = PAGES_VA;
    env.fence_bytes = region_bytes;

    mild_backpressure(env);
    budget(env);
    env.knobs.flush_permille = 4;
    env.knobs.sfence_after_flush_pct = 25;

    // one no-store page in the first space's megapage, one no-load page in the gigapage and one
    // no-store page under the second space's fold, so none of these is uniform over the table
    dvl_attr_steps::region(env, 0, 64'h0a00_0000 + MEGA_OFFSET + 64'h5000, 12, 0, 0, 1, 1);
    dvl_attr_steps::region(env, 1, GIGA_PA + GIGA_OFFSET + 64'h9000, 12, 0, 1, 0, 1);
    dvl_attr_steps::region(env, 2, spaces[1].fold_pa + 64'h3000, 12, 0, 0, 1, 1);

    gen = new(env.cfg);
    gen.segment_pct = 15;
    gen.index_max = 16 * 1024;
    use_windows();
    for (int i = 0; i < op_count; i++) begin
      if (i % switch_every == switch_every - 1) add_switch(env, i / switch_every);
      if (i % fold_every == fold_every - 1) add_fold(env);
      if (i % remap_every == remap_every - 1) add_remap(env, i / remap_every);
      if (i % remap_every == remap_every / 2) add_copy(env, 0, i / remap_every);
      if (i % remap_every == remap_every / 2 + COPY_LAG) add_copy(env, 1, i / remap_every);
      kind = dvl_op_kind_e'(env.rng.range(0, 7));
      op = null;
      for (int attempt = 0; attempt < 20 && op == null; attempt++) op = gen.gen(kind, env.rng.chance(40));
      if (op == null) continue;
      item = item_of(op);
      take_sources(env, op, item);
      op.vd = -1;
      op.vs2 = -1;
      op.v0 = -1;
      env.add(item);
    end
  endfunction

  virtual function void promise(dvl_random_cover coverage, dvl_env env);
    super.promise(coverage, env);
    coverage.add("xlate.fold", folds);
    coverage.add("xlate.remap", remaps);
    coverage.add("xlate.copy", copies);
    coverage.add("xlate.stale_read", env.addr.stale_reads);
    coverage.add("xlate.asid_reuse", asid_reuses);
    coverage.promise("walk.leaf_4k");
    coverage.promise("walk.leaf_2m");
    coverage.promise("walk.leaf_1g");
    coverage.promise("walk.access");
    coverage.promise("cause.load.5");
    coverage.promise("cause.store.7");
    if (op_count >= fold_every) begin
      coverage.promise("xlate.fold");
      coverage.promise("issue.action_in_flight");
    end
    if (op_count >= 3 * switch_every) coverage.promise("xlate.asid_reuse");
    if (op_count >= switch_every) begin
      coverage.promise("issue.asid_change");
      coverage.promise("issue.mode_change");
      coverage.promise("walk.sv48");
      coverage.promise("walk.leaf_512g");
    end
    if (op_count >= 4 * remap_every) begin
      coverage.promise("xlate.remap");
      coverage.promise("xlate.copy");
      coverage.promise("issue.sfence_global");
      coverage.promise("issue.sfence_addr");
      coverage.promise("issue.sfence_asid");
      coverage.promise("issue.sfence_addr_asid");
    end
  endfunction
endclass
