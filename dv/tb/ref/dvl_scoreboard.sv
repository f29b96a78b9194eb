class dvl_sb_op;
  dvl_uop op;
  dvl_cpl expected;
  dvl_ref_effects fx;
  bit committed;
  bit completed;
  bit squashed;
  bit resolved;
  longint commit_cycle = -1;
  longint cpl_cycle = -1;
  longint first_lane_cycle = -1;

  // expected destination group after the op, for the group check
  bit [7:0] group_image[];

  // lane writes taken for this load
  bit [7:0] seen_lane[int];

  function bit in_group(int preg);
    return preg >= fx.group_first && preg < fx.group_first + fx.group_regs;
  endfunction
endclass

typedef struct {
  u64_t pa;
  bit [7:0] data;
  longint cycle;
} dvl_sb_write_t;

class dvl_scoreboard;
  dvl_cfg cfg;
  dvl_ref_model model;
  dvl_mem model_mem;
  dvl_vrf model_vrf;
  dvl_vrf dut_vrf;

  int errors;
  int retired;

  // completed ops, not squashed afterwards, whose expected completion is a trap or a trim
  int expected_faults;

  // retired ops whose expected completion is a trap or a trim, in program order
  dvl_sb_op faulted[$];
  int max_messages = 200;

  // ops not yet retired, in program order
  dvl_sb_op ops[$];

  // loads by seq, for group checks after retirement
  dvl_sb_op loads[int];

  // completed loads whose lane writes are checked once their completion cycle has passed
  dvl_sb_op unresolved[$];

  // squashed loads that may still write in the flush cycle, and squashed ops that may complete in it
  dvl_sb_op squashed_loads[$];
  dvl_sb_op recent_squash[$];
  longint flush_cycle = -1;

  // write channel bytes not yet given to a store
  dvl_sb_write_t pending_writes[$];

  // reads in flight by id and by line
  u64_t read_line[int];
  int read_owner[u64_t];

  longint now = -1;

  function new(dvl_cfg cfg, dvl_ref_model model, dvl_mem model_mem, dvl_vrf model_vrf);
    this.cfg = cfg;
    this.model = model;
    this.model_mem = model_mem;
    this.model_vrf = model_vrf;
  endfunction

  // with the unit's register file attached, every load's group is checked once it resolves
  function void attach_dut_vrf(dvl_vrf vrf);
    dut_vrf = vrf;
  endfunction

  protected function void error(string text);
    errors++;
    if (errors <= max_messages) $display("SB ERROR %s", text);
    else if (errors == max_messages + 1) $display("SB ERROR further messages suppressed");
  endfunction

  // callbacks arrive in cycle order; a new cycle settles the loads that completed before it
  protected function void clock(longint cycle);
    dvl_sb_op entry;
    if (cycle <= now) return;
    now = cycle;
    while (unresolved.size() > 0 && unresolved[0].cpl_cycle < now) begin
      entry = unresolved.pop_front();
      resolve(entry);
      if (dut_vrf != null) check_group(entry.op, dut_vrf);
    end
    if (now > flush_cycle) begin
      squashed_loads.delete();
      recent_squash.delete();
    end
    retire_front();
  endfunction

  // called once a cycle after that cycle's calls, so that a load's group is checked even when the
  // unit is quiet for longer than the issue logic keeps the group's registers
  function void settle(longint cycle);
    clock(cycle);
  endfunction

  protected function dvl_sb_op oldest_live(bit store);
    foreach (ops[n]) if (ops[n].op.store == store && !ops[n].completed) return ops[n];
    return null;
  endfunction

  protected function void retire_front();
    while (ops.size() > 0 && ops[0].completed && ops[0].committed &&
           (ops[0].op.store || ops[0].resolved)) begin
      if (ops[0].expected.status != `DVL_CPL_OK) faulted.push_back(ops[0]);
      void'(ops.pop_front());
    end
  endfunction

  protected function string key_text(int key);
    return $sformatf("preg=%0d byte=%0d", key / cfg.vlenb(), key % cfg.vlenb());
  endfunction

  // issue side

  function void on_dispatch(dvl_uop op);
    dvl_sb_op entry;
    int key;
    entry = new();
    entry.op = op;
    entry.expected = model.execute(op, model_mem, model_vrf);
    entry.fx = model.fx;
    if (!op.store) begin
      entry.group_image = new[entry.fx.group_regs * cfg.vlenb()];
      foreach (entry.group_image[n]) begin
        key = model.reg_key(op.vd, n);
        entry.group_image[n] = model_vrf.rd8(key / cfg.vlenb(), key % cfg.vlenb());
      end
      loads[op.seq] = entry;
    end
    ops.push_back(entry);
  endfunction

  // cycle is the one in which the unit sees the commit, counted as the other callbacks count
  function void on_commit(bit [31:0] age, longint cycle = -1);
    foreach (ops[n])
    if (!ops[n].committed && !cfg.younger(ops[n].op.age, age)) begin
      ops[n].committed = 1;
      ops[n].commit_cycle = (cycle >= 0) ? cycle : now;
    end
    retire_front();
  endfunction

  // cycle is the one in which the unit sees the flush; writes and completions of squashed ops
  // reported for that cycle are accepted
  function void on_flush(bit [31:0] age, longint cycle = -1);
    int first;
    dvl_sb_op store_head;

    flush_cycle = (cycle >= 0) ? cycle : now + 1;
    squashed_loads.delete();
    recent_squash.delete();

    first = ops.size();
    while (first > 0 && cfg.younger(ops[first-1].op.age, age)) first--;
    if (first == ops.size()) return;
    for (int n = first; n < ops.size(); n++)
    if (ops[n].committed)
      error($sformatf("flush of a committed op: flush age=%0d %s", age & cfg.age_mask(),
                      ops[n].op.sprint()));

    store_head = oldest_live(1);
    if (store_head != null && cfg.younger(store_head.op.age, age) && pending_writes.size() > 0) begin
      error($sformatf("squashed store put %0d bytes on the write channel, first pa=%h cycle=%0d: %s",
                      pending_writes.size(), pending_writes[0].pa, pending_writes[0].cycle,
                      store_head.op.sprint()));
      pending_writes.delete();
    end

    // take the squashed ops back, youngest first
    for (int n = ops.size() - 1; n >= first; n--) model.undo(ops[n].fx, model_mem, model_vrf);

    // lane writes taken before the flush stay in the unit's registers, so the model keeps them
    for (int n = first; n < ops.size(); n++) begin
      ops[n].squashed = 1;
      if (ops[n].completed && ops[n].expected.status != `DVL_CPL_OK) expected_faults--;
      if (ops[n].op.store) continue;
      foreach (ops[n].seen_lane[key])
      model_vrf.wr8(key / cfg.vlenb(), key % cfg.vlenb(), ops[n].seen_lane[key]);
      squashed_loads.push_back(ops[n]);
      if (!ops[n].completed) recent_squash.push_back(ops[n]);
    end
    for (int n = first; n < ops.size(); n++)
    if (ops[n].op.store && !ops[n].completed) recent_squash.push_back(ops[n]);
    for (int n = unresolved.size() - 1; n >= 0; n--) if (unresolved[n].squashed) unresolved.delete(n);
    while (ops.size() > first) void'(ops.pop_back());
    retire_front();
  endfunction

  // completions

  protected function string cpl_text(dvl_cpl c);
    return $sformatf("status=%0d cause=%0d vstart=%0d tval=%h vl=%0d", c.status, c.cause,
                     c.vstart, c.tval, c.vl);
  endfunction

  function void on_cpl(dvl_cpl c, longint cycle);
    dvl_sb_op entry;
    clock(cycle);
    entry = oldest_live(c.store);

    if (entry == null || !cfg.same_age(entry.op.age, c.age)) begin
      foreach (recent_squash[n])
      if (recent_squash[n].op.store == c.store && cfg.same_age(recent_squash[n].op.age, c.age)) begin
        if (cycle > flush_cycle)
          error($sformatf("squashed op completed after the flush cycle %0d: cycle=%0d %s",
                          flush_cycle, cycle, recent_squash[n].op.sprint()));
        recent_squash.delete(n);
        return;
      end
      if (entry == null) begin
        error($sformatf("completion with no %s outstanding: %s cycle=%0d",
                        c.store ? "store" : "load", c.sprint(), cycle));
        return;
      end
      error($sformatf("completion out of program order: expected age=%0d, got %s cycle=%0d (%s)",
                      entry.op.age & cfg.age_mask(), c.sprint(), cycle, entry.op.sprint()));
      entry = null;
      foreach (ops[n])
      if (entry == null && ops[n].op.store == c.store && !ops[n].completed &&
          cfg.same_age(ops[n].op.age, c.age))
        entry = ops[n];
      if (entry == null) return;
    end

    entry.completed = 1;
    entry.cpl_cycle = cycle;
    retired++;
    if (entry.expected.status != `DVL_CPL_OK) expected_faults++;
    if (c.status != entry.expected.status || c.cause != entry.expected.cause ||
        c.vstart != entry.expected.vstart || c.tval != entry.expected.tval ||
        c.vl != entry.expected.vl)
      error($sformatf("completion mismatch: %s expected %s observed %s cycle=%0d",
                      entry.op.sprint(), cpl_text(entry.expected), cpl_text(c), cycle));

    if (c.store) begin
      if (!entry.committed)
        error($sformatf("store completed before commit: %s cycle=%0d", entry.op.sprint(), cycle));
      claim_store_writes(entry, cycle);
    end else begin
      // a younger load may write its group while this completion is on its way, because each
      // write is attributed by its destination register
      unresolved.push_back(entry);
    end
    retire_front();
  endfunction

  // invariant 1: the bytes a load wrote are exactly the model's
  protected function void resolve(dvl_sb_op entry);
    int missing;
    int extra;
    int wrong;
    string detail;
    if (entry.resolved) return;
    entry.resolved = 1;
    missing = 0;
    extra = 0;
    wrong = 0;
    detail = "";
    foreach (entry.fx.lane[key]) begin
      if (!entry.seen_lane.exists(key)) begin
        if (missing == 0)
          detail = {detail, $sformatf(" first missing %s expected=%h", key_text(key),
                                      entry.fx.lane[key])};
        missing++;
      end else if (entry.seen_lane[key] != entry.fx.lane[key]) begin
        if (wrong == 0)
          detail = {detail, $sformatf(" first wrong %s expected=%h observed=%h", key_text(key),
                                      entry.fx.lane[key], entry.seen_lane[key])};
        wrong++;
      end
    end
    foreach (entry.seen_lane[key])
    if (!entry.fx.lane.exists(key)) begin
      if (extra == 0)
        detail = {detail, $sformatf(" first extra %s observed=%h", key_text(key),
                                    entry.seen_lane[key])};
      extra++;
    end
    if (missing + extra + wrong > 0)
      error($sformatf("load lane writes: %s expected %0d bytes, %0d missing %0d extra %0d wrong:%s",
                      entry.op.sprint(), entry.fx.lane.size(), missing, extra, wrong, detail));
  endfunction

  protected function bit same_writes(dvl_mem_write_t expected[$], dvl_mem_write_t observed[$],
                                     output string where);
    bit [7:0] seq_expected[u64_t][$];
    bit [7:0] seq_observed[u64_t][$];
    where = "";
    foreach (expected[n]) seq_expected[expected[n].pa].push_back(expected[n].data);
    foreach (observed[n]) seq_observed[observed[n].pa].push_back(observed[n].data);
    foreach (seq_expected[pa])
    if (!seq_observed.exists(pa) || seq_expected[pa] != seq_observed[pa]) begin
      where = $sformatf("pa=%h expected %p observed %s", pa, seq_expected[pa],
                        seq_observed.exists(pa) ? $sformatf("%p", seq_observed[pa]) : "nothing");
      return 0;
    end
    foreach (seq_observed[pa])
    if (!seq_expected.exists(pa)) begin
      where = $sformatf("pa=%h not expected, observed %p", pa, seq_observed[pa]);
      return 0;
    end
    return 1;
  endfunction

  // invariant 2: a store's bytes are on the port after its commit and before its completion, and
  // are exactly the model's in order per address
  protected function void claim_store_writes(dvl_sb_op entry, longint cycle);
    dvl_mem_write_t observed[$];
    dvl_mem_write_t with_failed[$];
    dvl_mem_write_t write;
    bit early;
    string where;
    string ignored;
    early = 0;
    while (pending_writes.size() > 0 && pending_writes[0].cycle < cycle) begin
      if (!early && pending_writes[0].cycle < entry.commit_cycle) begin
        error($sformatf("write before commit: %s pa=%h write cycle=%0d commit cycle=%0d",
                        entry.op.sprint(), pending_writes[0].pa, pending_writes[0].cycle,
                        entry.commit_cycle));
        early = 1;
      end
      write.pa = pending_writes[0].pa;
      write.data = pending_writes[0].data;
      observed.push_back(write);
      void'(pending_writes.pop_front());
    end

    if (same_writes(entry.fx.writes, observed, where)) return;
    if (entry.fx.fail_writes.size() > 0) begin
      with_failed = entry.fx.writes;
      foreach (entry.fx.fail_writes[n]) with_failed.push_back(entry.fx.fail_writes[n]);
      if (same_writes(with_failed, observed, ignored)) return;
    end
    error($sformatf("store writes: %s expected %0d bytes observed %0d, first difference %s",
                    entry.op.sprint(), entry.fx.writes.size(), observed.size(), where));
  endfunction

  // unit outputs

  function void on_lane_write(int preg, int row, int lane, bit [63:0] data, bit [7:0] be,
                              longint cycle);
    dvl_sb_op owner;
    int key;
    int offset;
    clock(cycle);

    // the oldest unsettled load whose group holds the register
    owner = null;
    foreach (ops[n])
    if (owner == null && !ops[n].op.store && !ops[n].resolved && ops[n].in_group(preg))
      owner = ops[n];

    if (owner == null) begin
      foreach (squashed_loads[n])
      if (owner == null && squashed_loads[n].in_group(preg) && cycle <= flush_cycle)
        owner = squashed_loads[n];
      if (owner == null) begin
        error($sformatf("lane write outside every outstanding load's group: preg=%0d row=%0d lane=%0d be=%h cycle=%0d",
                        preg, row, lane, be, cycle));
        return;
      end
    end

    if (owner.first_lane_cycle < 0) owner.first_lane_cycle = cycle;
    for (int b = 0; b < 8; b++) begin
      if (!be[b]) continue;
      offset = (row * cfg.nlanes + lane) * 8 + b;
      key = model.reg_key(preg, offset);
      if (owner.seen_lane.exists(key))
        error($sformatf("byte written twice: %s %s cycle=%0d", owner.op.sprint(), key_text(key),
                        cycle));
      owner.seen_lane[key] = data[8*b+:8];

      // a squashed load's write is checked alone and kept in the model's registers
      if (owner.squashed) begin
        if (!owner.fx.lane.exists(key) || owner.fx.lane[key] != data[8*b+:8])
          error($sformatf("lane write of a squashed load in the flush cycle: %s %s data=%h cycle=%0d",
                          owner.op.sprint(), key_text(key), data[8*b+:8], cycle));
        model_vrf.wr8(preg, offset, data[8*b+:8]);
      end
    end
  endfunction

  function void on_axi_write(u64_t pa, bit [7:0] data, longint cycle);
    dvl_sb_write_t write;
    clock(cycle);
    if (oldest_live(1) == null)
      error($sformatf("write with no store outstanding: pa=%h data=%h cycle=%0d", pa, data, cycle));
    write.pa = pa;
    write.data = data;
    write.cycle = cycle;
    pending_writes.push_back(write);
  endfunction

  // invariant 3: one outstanding read per line
  function void on_axi_read(u64_t line_pa, int id, longint cycle);
    u64_t line;
    clock(cycle);
    line = line_pa & ~64'h3f;
    if (read_line.exists(id))
      error($sformatf("read id %0d reused while in flight: line=%h cycle=%0d", id, line, cycle));
    if (read_owner.exists(line))
      error($sformatf("line %h read by id %0d while id %0d holds it, cycle=%0d", line, id,
                      read_owner[line], cycle));
    read_line[id] = line;
    read_owner[line] = id;
  endfunction

  function void on_axi_read_done(int id, longint cycle);
    clock(cycle);
    if (!read_line.exists(id)) begin
      error($sformatf("read done for idle id %0d, cycle=%0d", id, cycle));
      return;
    end
    if (read_owner.exists(read_line[id]) && read_owner[read_line[id]] == id)
      read_owner.delete(read_line[id]);
    read_line.delete(id);
  endfunction

  // checks of whole images

  // bytes the load wrote are taken from its lane writes, because the register file image may not
  // yet hold the writes of the completion cycle
  function void check_group(dvl_uop op, dvl_vrf dut_vrf);
    dvl_sb_op entry;
    int key;
    bit [7:0] observed;
    int bad;
    string first;
    if (op.store) return;
    if (!loads.exists(op.seq) || loads[op.seq].op != op) begin
      error($sformatf("group check of a load that is not outstanding: %s", op.sprint()));
      return;
    end
    entry = loads[op.seq];
    if (!entry.completed) begin
      error($sformatf("group check of a load that has not completed: %s", op.sprint()));
      return;
    end
    if (!entry.resolved) begin
      foreach (unresolved[n]) if (unresolved[n] == entry) unresolved.delete(n);
      resolve(entry);
    end
    bad = 0;
    first = "";
    foreach (entry.group_image[n]) begin
      key = model.reg_key(op.vd, n);
      observed = entry.seen_lane.exists(key) ? entry.seen_lane[key] :
          dut_vrf.rd8(key / cfg.vlenb(), key % cfg.vlenb());
      if (observed != entry.group_image[n]) begin
        if (bad == 0)
          first = $sformatf("%s expected=%h observed=%h", key_text(key), entry.group_image[n],
                            observed);
        bad++;
      end
    end
    if (bad > 0)
      error($sformatf("destination group: %s %0d bytes differ, first %s", op.sprint(), bad, first));
    retire_front();
  endfunction

  function void check_final(dvl_mem dut_mem, dvl_vrf dut_vrf);
    int bad;
    while (unresolved.size() > 0) resolve(unresolved.pop_front());
    retire_front();
    foreach (ops[n])
    if (!ops[n].completed) error($sformatf("op never completed: %s", ops[n].op.sprint()));
    if (pending_writes.size() > 0)
      error($sformatf("%0d written bytes belong to no completed store, first pa=%h cycle=%0d",
                      pending_writes.size(), pending_writes[0].pa, pending_writes[0].cycle));
    foreach (read_line[id]) error($sformatf("read id %0d still in flight at the end", id));

    bad = 0;
    foreach (dut_mem.bytes[pa])
    if (dut_mem.bytes[pa] != model_mem.rd8(pa)) begin
      if (bad < 8)
        error($sformatf("final memory pa=%h expected=%h observed=%h", pa, model_mem.rd8(pa),
                        dut_mem.bytes[pa]));
      bad++;
    end
    foreach (model_mem.bytes[pa])
    if (!dut_mem.bytes.exists(pa) && model_mem.bytes[pa] != dut_mem.rd8(pa)) begin
      if (bad < 8)
        error($sformatf("final memory pa=%h expected=%h observed=%h", pa, model_mem.bytes[pa],
                        dut_mem.rd8(pa)));
      bad++;
    end
    if (bad > 8) error($sformatf("final memory: %0d bytes differ in all", bad));

    bad = 0;
    if (dut_vrf.npreg != model_vrf.npreg)
      error($sformatf("final registers: %0d in the unit's image, %0d in the model's",
                      dut_vrf.npreg, model_vrf.npreg));
    for (int preg = 0; preg < model_vrf.npreg && preg < dut_vrf.npreg; preg++)
    for (int b = 0; b < cfg.vlenb(); b++)
    if (dut_vrf.rd8(preg, b) != model_vrf.rd8(preg, b)) begin
      if (bad < 8)
        error($sformatf("final register %s expected=%h observed=%h",
                        key_text(model.reg_key(preg, b)), model_vrf.rd8(preg, b),
                        dut_vrf.rd8(preg, b)));
      bad++;
    end
    if (bad > 8) error($sformatf("final registers: %0d bytes differ in all", bad));
    $display("SB SUMMARY retired=%0d errors=%0d", retired, errors);
  endfunction
endclass
