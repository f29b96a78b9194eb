typedef class dvl_test_perf;

typedef enum int {
  PERF_PORT,
  PERF_ELEMENTS,
  PERF_WRITE,
  PERF_TRIAD
} dvl_perf_metric_e;

// measurement starts once the warm-up ops have drained
class dvl_perf_restart extends dvl_action;
  dvl_test_perf test;

  virtual function void apply(dvl_env env);
    test.restart(env);
  endfunction
endclass

// fixed 60-cycle memory, 40-cycle walks, no backpressure; a rate below the target fails the test
class dvl_test_perf extends dvl_test_base;
  string metric_name;
  dvl_perf_metric_e metric = PERF_PORT;
  real target;
  bit has_target = 1;
  longint elements;

  // port counts at the start of the measured stream
  int reads_start;
  int walks_start;
  int writes_start;

  function void quiet_memory(dvl_env env);
    no_backpressure(env);
    env.knobs.fixed_latency = 60;
    env.knobs.ptw_lat_min = 40;
    env.knobs.ptw_lat_max = 40;
  endfunction

  // the targets are those of the shipped builds, and the other builds only report
  function void set_target(dvl_env env, real server_rate, real edge_rate);
    has_target = 1;
    if (env.build_name == "server") target = server_rate;
    else if (env.build_name == "edge") target = edge_rate;
    else has_target = 0;
  endfunction

  function void restart(dvl_env env);
    env.restart_traffic();
    reads_start = env.reads_served;
    walks_start = env.walks_served;
    writes_start = env.writes_served;
  endfunction

  function void add_restart(dvl_env env);
    dvl_perf_restart action;
    dvl_op_item item;
    action = new();
    action.test = this;
    item = new();
    item.kind = ITEM_ACTION;
    item.action = action;
    env.add(item);
  endfunction

  function longint lane_bytes(dvl_env env);
    longint total;
    total = 0;
    foreach (env.lw_bytes[i]) total += env.lw_bytes[i];
    return total;
  endfunction

  function void report(dvl_env env, real value, string unit);
    if (has_target)
      $display("PERF %s %s %0.3f %s target %0.2f", metric_name, env.build_name, value, unit, target);
    else $display("PERF %s %s %0.3f %s no target", metric_name, env.build_name, value, unit);
    if (has_target && value < target)
      env.fail($sformatf("%s: %0.3f %s is below the target of %0.2f", metric_name, value, unit, target));
  endfunction

  virtual function void final_check(dvl_env env);
    longint window;
    longint reads;
    real value;

    // where the cycles of the window went, as seen at the ports
    window = env.r_last_cycle - env.r_first_cycle + 1;
    reads = longint'(env.reads_served - reads_start);
    if (env.r_beats > 0)
      $display("perf window %0d cycles: %0d reads (%0.3f a cycle), %0d R beats, %0.1f reads outstanding on average (at most %0d), %0d walks, %0d lane bytes, %0d writes",
               window, reads, real'(reads) / real'(window), env.r_beats, real'(env.reads_open_sum) / real'(window),
               env.reads_open_max, env.walks_served - walks_start, lane_bytes(env), env.writes_served - writes_start);

    case (metric)
      PERF_PORT: begin
        report(env, env.read_bandwidth(), "of the port");
        $display("lane writes %0.3f of the port between 10%% and 90%% of the stream", env.steady_bandwidth());
      end
      PERF_ELEMENTS: begin
        value = env.r_beats > 0 ? real'(elements) / real'(window) : 0.0;
        report(env, value, "elements a cycle");
      end
      PERF_WRITE: begin
        window = env.w_last_cycle - env.w_first_cycle + 1;
        value = env.w_beats > 0 ? real'(env.w_bytes) / real'(window) : 0.0;
        $display("perf write window %0d cycles: %0d transactions, %0d W beats, %0d bytes", window,
                 env.writes_served - writes_start, env.w_beats, env.w_bytes);
        report(env, value, "bytes a cycle");
        metric_name = {metric_name, "_port"};
        report(env, value / real'(env.cfg.beat_bytes()), "of the port");
        if (env.w_beats == 0) env.fail($sformatf("%s: no write reached the port", metric_name));
      end
      PERF_TRIAD: begin
        longint first;
        longint last;
        longint bytes;
        string base;
        first = env.r_first_cycle < env.w_first_cycle || env.w_first_cycle < 0 ? env.r_first_cycle : env.w_first_cycle;
        last = env.r_last_cycle > env.w_last_cycle ? env.r_last_cycle : env.w_last_cycle;
        window = last - first + 1;
        bytes = env.r_beats * longint'(env.cfg.beat_bytes()) + env.w_bytes;
        $display("perf triad window %0d cycles: %0d R beats, %0d W beats, %0d write transactions, %0d bytes read and written",
                 window, env.r_beats, env.w_beats, env.writes_served - writes_start, bytes);
        if (env.r_beats == 0 || env.w_beats == 0 || first < 0) begin
          env.fail($sformatf("%s: the stream did not both read and write", metric_name));
          window = 1;
        end
        value = real'(bytes) / real'(window);
        report(env, value, "bytes a cycle");
        base = metric_name;
        metric_name = {base, "_port"};
        report(env, value / real'(env.cfg.beat_bytes()), "of the port");
        metric_name = {base, "_iteration"};
        report(env, real'(window) / real'(elements), "cycles an iteration");
      end
      default: ;
    endcase
  endfunction
endclass

// lmul = 8 unit-stride load stream, measured in r beats per cycle
class dvl_test_perf_stream extends dvl_test_perf;
  bit misaligned;
  bit small_pages;

  virtual function void configure(dvl_env env);
    dvl_uop op;
    int op_bytes;
    int ops;
    u64_t va;
    u64_t base;
    apply_plusargs();
    quiet_memory(env);
    set_target(env, 0.90, 0.90);
    metric_name = small_pages ? "unit_stride_4k_stream" :
        (misaligned ? "unit_stride_misaligned" : "unit_stride_aligned");
    op_bytes = 8 * env.cfg.vlenb();
    va = 64'h0000_0010_4000_0000;
    if (small_pages) begin
      // a stream past the tlb reach, so every page misses
      ops = (env.tlb_reach_bytes + env.tlb_reach_bytes / 4) / op_bytes;
      start_paging(env, 4'd8, 64'h0010_0000);
      for (int i = 0; i < ops * op_bytes / 4096 + 2; i++)
        pt.map(va + (u64_t'(i) << 12), 64'h0400_0000 + (u64_t'(env.rng.range(0, 65535)) << 12), 0, FLAGS_RW);
    end else begin
      ops = 64;
      start_paging(env, 4'd8, 64'h0010_0000);
      pt.map(va, 64'h4000_0000, 2, FLAGS_RW);
    end
    base = va + (misaligned ? 64'd24 : 64'd0);
    for (int i = 0; i < ops; i++) begin
      op = unit_op(0, 64, 64, 3, 0, 0, base + u64_t'(i * op_bytes));
      op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
      env.add(item_of(op));
    end
  endfunction
endclass

// vluxei gathers of 32-bit elements at random offsets in a 1 MiB window, index eew 32 or 64 per op
class dvl_test_perf_gather extends dvl_test_perf;
  bit tlb_misses;
  int store_every;

  // the window sits in a 2 MB page whose walk is warmed first; stores use its upper half
  localparam u64_t WINDOW_VA = 64'h0000_0010_4000_0000;
  localparam u64_t WINDOW_PA = 64'h0000_0000_0800_0000;
  localparam int WINDOW_BYTES = 1 << 20;
  localparam u64_t STORE_VA = WINDOW_VA + u64_t'(WINDOW_BYTES);

  // missing elements each go to a page of their own, one page per tlb sector, so every one walks
  localparam u64_t COLD_VA = WINDOW_VA + 64'h0100_0000;
  localparam u64_t COLD_PA = 64'h0000_0000_1000_0000;
  localparam int COLD_STRIDE = 16 * 1024;

  int cold_pages;
  u64_t store_next;

  function dvl_op_item gather(dvl_env env, int index_eew, ref int position);
    dvl_uop op;
    dvl_op_item item;
    int index_bytes;
    int miss_at;
    u64_t index;
    op = unit_op(0, 32, 32, index_eew == 32 ? 3 : 2, 0, 0, WINDOW_VA);
    op.mop = 2'b01;
    op.width = dvl_op_util::eew_width(index_eew);
    op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
    item = item_of(op);
    index_bytes = index_eew / 8;
    repeat (dvl_op_util::index_regs(op) * env.cfg.vlenb()) item.vs2_data.push_back(8'h00);
    miss_at = -1;
    for (int i = 0; i < op.vl; i++) begin
      // one element in every 16 of the stream misses
      if (tlb_misses && position % 16 == 0) miss_at = position + env.rng.range(0, 15);
      if (position == miss_at) begin
        index = COLD_VA + u64_t'(cold_pages) * COLD_STRIDE + u64_t'(env.rng.range(0, 1023) * 4) - WINDOW_VA;
        pt.map(COLD_VA + u64_t'(cold_pages) * COLD_STRIDE, COLD_PA + (u64_t'(cold_pages) << 12), 0, FLAGS_RW);
        cold_pages++;
      end else index = u64_t'(env.rng.range(0, WINDOW_BYTES / 4 - 1) * 4);
      for (int b = 0; b < index_bytes; b++) item.vs2_data[i*index_bytes+b] = index[8*b+:8];
      position++;
    end
    elements += op.vl;
    return item;
  endfunction

  function dvl_op_item store(dvl_env env);
    dvl_uop op;
    op = unit_op(1, 32, 32, 0, 0, 0, store_next);
    op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
    store_next += u64_t'(env.cfg.vlenb());
    if (store_next + u64_t'(env.cfg.vlenb()) > STORE_VA + u64_t'(WINDOW_BYTES)) store_next = STORE_VA;
    return item_of(op);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_uop warm;
    int position;
    op_count = 64;
    apply_plusargs();
    quiet_memory(env);
    metric = PERF_ELEMENTS;
    if (store_every > 0) begin
      metric_name = "gather_store_mix";
      has_target = 0;
    end else if (tlb_misses) begin
      metric_name = "gather_tlb_miss";
      set_target(env, 0.6, 0.15);
    end else begin
      metric_name = "gather";
      set_target(env, 0.8, 0.2);
    end
    start_paging(env, 4'd8, 64'h0010_0000);
    pt.map(WINDOW_VA, WINDOW_PA, 1, FLAGS_RW);
    store_next = STORE_VA;

    // warm the walk of the window, then measure
    warm = unit_op(0, 32, 32, 0, 0, 0, WINDOW_VA);
    warm.vl = 1;
    env.add(item_of(warm));
    add_restart(env);

    position = 0;
    for (int i = 0; i < op_count; i++) begin
      env.add(gather(env, env.rng.chance(50) ? 32 : 64, position));
      if (store_every > 0 && i % store_every == store_every - 1) env.add(store(env));
    end
  endfunction

  virtual function void final_check(dvl_env env);
    super.final_check(env);
    // every element reached the lanes: four bytes each, unmasked and tail undisturbed
    if (lane_bytes(env) != 4 * elements)
      env.fail($sformatf("%s: %0d lane bytes written for %0d elements", metric_name, lane_bytes(env), elements));
    if (tlb_misses && env.walks_served - walks_start < cold_pages)
      env.fail($sformatf("%s: %0d walks for %0d elements placed to miss", metric_name,
                         env.walks_served - walks_start, cold_pages));
  endfunction
endclass

// lmul = 8 unit-stride stores over consecutive lines, drained one write transaction at a time
class dvl_test_perf_store extends dvl_test_perf;
  virtual function void configure(dvl_env env);
    dvl_uop op;
    dvl_uop warm;
    int op_bytes;
    u64_t va;
    op_count = 64;
    apply_plusargs();
    quiet_memory(env);
    metric = PERF_WRITE;
    metric_name = "store_drain";
    has_target = 0;
    op_bytes = 8 * env.cfg.vlenb();
    va = 64'h0000_0010_4000_0000;
    start_paging(env, 4'd8, 64'h0010_0000);
    pt.map(va, 64'h4000_0000, 2, FLAGS_RW);

    warm = unit_op(0, 64, 64, 0, 0, 0, va);
    warm.vl = 1;
    env.add(item_of(warm));
    add_restart(env);

    for (int i = 0; i < op_count; i++) begin
      op = unit_op(1, 64, 64, 3, 0, 0, va + u64_t'(i * op_bytes));
      op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
      env.add(item_of(op));
    end
  endfunction
endclass

// between rounds: checks the round that ended and arms the read stall for the next
class dvl_drain_round extends dvl_action;
  u64_t lines[$];
  int round;
  int overlapped;
  longint w_beats_start;

  function void check_round(dvl_env env);
    if (!env.stall_hit) env.fail($sformatf("drain_decerr: round %0d, the read of the error line was never held", round));
    else if (!env.stall_timed_out)
      env.fail($sformatf("drain_decerr: round %0d, the held read was released by a write", round));
    else if (env.w_beats == w_beats_start) env.fail($sformatf("drain_decerr: round %0d, the store wrote nothing", round));
    else if (env.w_last_cycle < env.stall_hit_cycle)
      $display("drain_decerr: round %0d, the read was issued at cycle %0d, after the store had drained, so the case did not arise",
               round, env.stall_hit_cycle);
    else if (env.w_last_cycle >= env.stall_release_cycle)
      env.fail($sformatf("drain_decerr: round %0d, the store drained until cycle %0d, after the read awaiting DECERR was released at cycle %0d",
                         round, env.w_last_cycle, env.stall_release_cycle));
    else begin
      overlapped++;
      $display("drain_decerr: round %0d, read held from cycle %0d, store drained by cycle %0d, read released at cycle %0d",
               round, env.stall_hit_cycle, env.w_last_cycle, env.stall_release_cycle);
    end
  endfunction

  virtual function void apply(dvl_env env);
    if (round > 0) check_round(env);
    round++;
    if (lines.size() == 0) return;
    env.knobs.stall_line = lines.pop_front();
    env.knobs.stall_from_beat = 0;
    env.stall_hit = 0;
    env.stall_release = 0;
    env.stall_released_by_write = 0;
    env.stall_timed_out = 0;
    env.stall_release_cycle = -1;
    w_beats_start = env.w_beats;
  endfunction
endclass

// a store drains while the only read in flight, which is also the oldest, is held in memory and then
// returns DECERR; the store must finish before that read is released
class dvl_test_drain_decerr extends dvl_test_base;
  int rounds = 8;
  dvl_drain_round between;

  function void add_between(dvl_env env);
    dvl_op_item item;
    item = new();
    item.kind = ITEM_ACTION;
    item.action = between;
    env.add(item);
  endfunction

  virtual function void configure(dvl_env env);
    dvl_uop store;
    dvl_uop load;
    u64_t line;
    u64_t store_base;
    apply_plusargs();
    use_bare(env, 64'h0300_0000, 64 * 1024, 0);
    no_backpressure(env);
    env.knobs.stall_line_en = 1;
    env.knobs.stall_max_cycles = 1500;
    // slow write responses keep the store draining long after the load's read is issued
    env.knobs.b_lat_min = 50;
    env.knobs.b_lat_max = 60;
    between = new();
    for (int round = 0; round < rounds; round++) begin
      line = 64'h0380_0000 + u64_t'(round) * 64'h1000 + u64_t'(env.rng.range(0, 63) * 64);
      between.lines.push_back(line);
      for (int beat = 0; beat < 64 / env.cfg.beat_bytes(); beat++)
        env.errs.resp[line+u64_t'(beat*env.cfg.beat_bytes())] = 2'b11;
      add_between(env);
      store_base = region_va + u64_t'(round) * 64'h2000 + u64_t'(env.rng.range(0, 7) * 8);
      env.add(item_of(unit_op(1, 64, 64, 3, 32, 0, store_base)));
      env.add(item_of(unit_op(0, 64, 64, 0, 8, 0, line)));
    end
    add_between(env);
  endfunction

  // a load whose line shares a signature bit with the older store may wait for it, which the
  // specification allows, and such a round does not test the case
  virtual function void final_check(dvl_env env);
    if (between.overlapped < rounds / 2)
      env.fail($sformatf("drain_decerr: the store drained beside the held read in %0d of %0d rounds, fewer than half",
                         between.overlapped, rounds));
  endfunction
endclass

// two lmul = 8 unit-stride loads and one lmul = 8 unit-stride store an iteration over three arrays,
// placed one after another or, with +PLACEMENT=random, at 64 KB-aligned places in the 1 GB page drawn
// from the seed
class dvl_test_perf_triad extends dvl_test_perf;
  localparam int BLOCK = 1 << 16;
  localparam int BLOCKS = (1 << 30) / BLOCK;

  // the places come from a generator of their own, seeded through a multiplying mix, because the
  // xorshift outputs are linear in the seed bits and neighbouring seeds drew related places
  function void random_arrays(dvl_env env, u64_t va, int array_bytes, ref u64_t array[3]);
    dvl_rng places;
    u64_t mixed;
    int span;
    int start[3];
    bit clash;
    mixed = env.seed;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
    places = new(mixed ^ (mixed >> 31));
    span = (array_bytes + BLOCK - 1) / BLOCK;
    for (int n = 0; n < 3; n++) begin
      do begin
        start[n] = places.range(0, BLOCKS - span);
        clash = 0;
        for (int m = 0; m < n; m++) if (start[n] < start[m] + span && start[m] < start[n] + span) clash = 1;
      end while (clash);
      array[n] = va + u64_t'(start[n]) * u64_t'(BLOCK);
    end
  endfunction

  virtual function void configure(dvl_env env);
    dvl_uop op;
    dvl_uop warm;
    int op_bytes;
    u64_t va;
    u64_t array[3];
    string placement;
    op_count = 64;
    apply_plusargs();
    quiet_memory(env);
    metric = PERF_TRIAD;
    metric_name = "triad";
    has_target = 0;
    op_bytes = 8 * env.cfg.vlenb();
    va = 64'h0000_0010_4000_0000;
    start_paging(env, 4'd8, 64'h0010_0000);
    pt.map(va, 64'h4000_0000, 2, FLAGS_RW);
    if (!$value$plusargs("PLACEMENT=%s", placement)) placement = "fixed";
    if (placement == "random") begin
      metric_name = "triad_random";
      random_arrays(env, va, op_count * op_bytes, array);
    end else begin
      if (placement != "fixed") env.fail($sformatf("perf_triad: unknown placement %s", placement));
      foreach (array[n]) array[n] = va + u64_t'(n) * (u64_t'(op_count * op_bytes) + 64'h1_0000);
    end
    $display("perf_triad: %s placement, arrays at %h, %h and %h, %0d bytes each", placement, array[0], array[1],
             array[2], op_count * op_bytes);

    warm = unit_op(0, 64, 64, 0, 0, 0, va);
    warm.vl = 1;
    env.add(item_of(warm));
    add_restart(env);

    for (int i = 0; i < op_count; i++) begin
      for (int n = 0; n < 3; n++) begin
        op = unit_op(n == 2, 64, 64, 3, 0, 0, array[n] + u64_t'(i * op_bytes));
        op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
        env.add(item_of(op));
      end
      elements++;
    end
  endfunction
endclass
