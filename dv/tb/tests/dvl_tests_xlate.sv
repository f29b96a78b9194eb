// a page moved to a frame that holds the same bytes, with no fence while the tlb still holds the old
// translation; loads before the fence may read the old frame, which the address monitor accepts as a
// stale read, and every access after the fence must use the new frame once the old one has changed
class dvl_test_stale_xlate extends dvl_test_corner_base;
  dvl_random_cover coverage;
  u64_t pages[$];
  u64_t old_frames[$];
  u64_t new_frames[$];

  virtual function void configure(dvl_env env);
    u64_t window;
    u64_t va;
    int rounds;
    start(env);
    rounds = op_count < 80 ? 4 : 8;
    for (int round = 0; round < rounds; round++) begin
      window = new_window();
      void'(map_page(env, window));
      va = window + 64'h1000;
      pages.push_back(va);
      old_frames.push_back(map_page(env, va));
      void'(map_page(env, window + 64'h2000));
      new_frames.push_back(next_pa);
      next_pa += 64'h1000;

      env.add(item_of(line_load(env, va, 256)));
      add_action(env, 2 * round, 0);
      for (int n = 0; n < 3; n++) env.add(item_of(line_load(env, va + u64_t'(64 * env.rng.range(0, 56)), 256)));
      case (round % 4)
        0: add_sfence(env, 1, va + u64_t'(env.rng.range(0, 4095)), 0, 0);
        1: add_sfence(env, 0, 0, 1, env.xcfg.asid);
        2: add_sfence(env, 1, va, 1, env.xcfg.asid);
        default: add_sfence(env, 0, 0, 0, 0);
      endcase
      add_action(env, 2 * round + 1, 0);
      env.add(item_of(line_load(env, va, 512)));
      env.add(item_of(fit(env, unit_op(1, 32, 32, 1, 16, 0, va + 64'h400))));
      env.add(item_of(line_load(env, va + 64'h3c0, 128)));
    end
  endfunction

  // even steps copy the page and remap it, odd steps overwrite the old frame after the fence
  virtual function void act(dvl_env env, int step);
    int round;
    bit [7:0] value;
    round = step / 2;
    if (pt.mems.size() == 1) pt.mirror(env.model_mem);
    for (int b = 0; b < 4096; b++) begin
      if (step % 2 == 0) value = env.dut_mem.rd8(old_frames[round] + u64_t'(b));
      else value = env.rng.byte8();
      env.dut_mem.wr8((step % 2 == 0 ? new_frames[round] : old_frames[round]) + u64_t'(b), value);
      env.model_mem.wr8((step % 2 == 0 ? new_frames[round] : old_frames[round]) + u64_t'(b), value);
    end
    if (step % 2 == 0) pt.map(pages[round], new_frames[round], 0, FLAGS_RW);
  endfunction

  virtual function void final_check(dvl_env env);
    $display("stale_xlate: %0d reads through translations the tlb still held, over %0d rounds",
             env.addr.stale_reads, pages.size());
    if (env.addr.stale_reads == 0)
      env.fail("stale_xlate: no read used the old translation before the fence, so the stale path was not taken");
    coverage = new();
    coverage.add("xlate.stale_read", env.addr.stale_reads);
    coverage.promise("xlate.stale_read");
    coverage.report(env, "stale_xlate");
  endfunction
endclass

// a load whose range meets the oldest and the youngest store of a full store queue; the oldest drains,
// and younger stores, one of them over the load's bytes, take its entry while the load still waits
class dvl_test_sq_recycle extends dvl_test_corner_base;
  // a store accepted this long after the load found the queue full, because writes answer after 120
  // cycles or more
  localparam int ENTRY_WAIT = 40;

  u64_t load_base[$];
  u64_t first_base[$];
  u64_t younger_base[$];

  // the first dispatch or completion of the op with this base and direction
  function longint cycle_of(dvl_env env, bit completion, u64_t base, bit store);
    if (completion) begin
      foreach (env.cpl_ops[n])
      if (env.cpl_ops[n].rs1 == base && env.cpl_ops[n].store == store) return env.cpl_cycles[n];
    end else begin
      foreach (env.dispatch_ops[n])
      if (env.dispatch_ops[n].rs1 == base && env.dispatch_ops[n].store == store) return env.dispatch_cycles[n];
    end
    return -1;
  endfunction

  virtual function void configure(dvl_env env);
    u64_t window;
    u64_t x;
    dvl_uop load_op;
    int span;
    int depth;
    start(env);
    env.knobs.commit_pct = 100;
    env.knobs.dispatch_pct = 100;
    env.knobs.b_lat_min = 120;
    env.knobs.b_lat_max = 200;
    depth = env.cfg.sq_depth;
    for (int round = 0; round < 6; round++) begin
      window = new_window();
      map_range(env, window, window + 64'h3fff);
      x = window;
      load_op = line_load(env, x, 512);
      span = load_op.vl;

      // a full queue: the oldest and the youngest meet the load, the others lie on the next page
      env.add(item_of(fit(env, unit_op(1, 64, 64, 0, 4, 0, x))));
      for (int k = 1; k < depth - 1; k++)
        env.add(item_of(fit(env, unit_op(1, 64, 64, 0, 4, 0, x + 64'h1000 + u64_t'(64 * k)))));
      env.add(item_of(fit(env, unit_op(1, 64, 64, 0, 4, 0, x + u64_t'(span - 32)))));
      env.add(item_of(load_op));
      load_base.push_back(x);
      first_base.push_back(x);

      // younger stores, the first over the load's first bytes, then a load that must see it
      env.add(item_of(fit(env, unit_op(1, 64, 64, 0, 4, 0, x + 64'h8))));
      younger_base.push_back(x + 64'h8);
      for (int k = 1; k < depth; k++)
        env.add(item_of(fit(env, unit_op(1, 64, 64, 0, 4, 0, x + 64'h2000 + u64_t'(64 * k)))));
      env.add(item_of(line_load(env, x + 64'h2, 64)));
    end
  endfunction

  // the load must have been waiting when the oldest store completed, and the younger store must have
  // waited for a free entry and been accepted before the load completed
  virtual function void final_check(dvl_env env);
    longint load_in;
    longint load_out;
    longint first_out;
    longint younger_in;
    int recycled;
    recycled = 0;
    foreach (load_base[n]) begin
      load_in = cycle_of(env, 0, load_base[n], 0);
      load_out = cycle_of(env, 1, load_base[n], 0);
      first_out = cycle_of(env, 1, first_base[n], 1);
      younger_in = cycle_of(env, 0, younger_base[n], 1);
      if (load_in < 0 || load_out < 0 || first_out < 0 || younger_in < 0) begin
        env.fail($sformatf("sq_recycle: round %0d lost an op (load %0d to %0d, oldest store done %0d, younger store in %0d)",
                           n, load_in, load_out, first_out, younger_in));
        continue;
      end
      if (load_in < first_out && younger_in > load_in + ENTRY_WAIT && younger_in < load_out) recycled++;
      $display("sq_recycle: round %0d load in %0d out %0d, oldest store done %0d, younger store in %0d", n,
               load_in, load_out, first_out, younger_in);
    end
    $display("sq_recycle: %0d of %0d rounds recycled a store entry while the load waited", recycled,
             load_base.size());
    if (2 * recycled < load_base.size())
      env.fail($sformatf("sq_recycle: only %0d of %0d rounds took a freed store entry while the load waited",
                         recycled, load_base.size()));
  endfunction
endclass
