typedef class dvl_test_cases;

// one piece of the memory window, at a virtual and a physical address
class dvl_case_window;
  u64_t va;
  u64_t pa;
  bit [7:0] old_bytes[$];
  bit [7:0] new_bytes[$];
endclass

// one qemu expectation file: the op, its inputs and what qemu left behind
class dvl_case_file;
  string name;
  string path;
  int vlen;
  bit paged;
  bit store;
  int umop;
  int nf;
  int width;
  int vm;
  int vsew;
  int vlmul;
  int vta;
  int vma;
  int vstart;
  u64_t rs1;
  u64_t fault_from;
  bit [7:0] v0[$];
  bit [7:0] vd_before[$];
  bit [7:0] vd_after[$];
  dvl_case_window windows[$];
  int vl;
  int traps;
  int mcause;
  u64_t mtval;
  int trap_vstart;
  int vl_after;

  static string FIELDS[] = '{"case", "vlen", "mode", "store", "umop", "nf", "width", "vm", "vsew", "vlmul",
      "vta", "vma", "vstart", "rs1", "fault_from", "v0", "vd_before", "mem_before", "vl", "traps", "mcause",
      "mtval", "trap_vstart", "vl_after", "vd_after", "mem_after", "end"};

  static function int nibble(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    return -1;
  endfunction

  static function bit hex64(string text, output u64_t value);
    value = 0;
    if (text.len() != 18 || text.substr(0, 1) != "0x") return 0;
    for (int i = 2; i < text.len(); i++) begin
      if (nibble(text[i]) < 0) return 0;
      value = (value << 4) | u64_t'(nibble(text[i]));
    end
    return 1;
  endfunction

  static function bit hex_bytes(string text, ref bit [7:0] data[$]);
    int high;
    int low;
    data.delete();
    if (text.len() % 2 != 0) return 0;
    for (int i = 0; i < text.len(); i += 2) begin
      high = nibble(text[i]);
      low = nibble(text[i+1]);
      if (high < 0 || low < 0) return 0;
      data.push_back(8'(high * 16 + low));
    end
    return 1;
  endfunction

  // every line must parse and every field must be present, or the file is refused
  function string load(string file_path);
    int fd;
    string line;
    string key;
    string text;
    string va_text;
    string pa_text;
    bit seen[string];
    dvl_case_window window;
    path = file_path;
    fd = $fopen(path, "r");
    if (fd == 0) return $sformatf("cannot open %s", path);
    while ($fgets(line, fd) > 0) begin
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s", key) != 1) continue;
      text = "";
      if (key != "end" && $sscanf(line, "%s %s", key, text) != 2) return $sformatf("%s: no value on line '%s'", path, key);
      seen[key] = 1;
      case (key)
        "case": name = text;
        "vlen": vlen = text.atoi();
        "mode": begin
          if (text != "sv39" && text != "bare") return $sformatf("%s: unknown mode %s", path, text);
          paged = text == "sv39";
        end
        "store": store = text.atoi() != 0;
        "umop": umop = text.atoi();
        "nf": nf = text.atoi();
        "width": width = text.atoi();
        "vm": vm = text.atoi();
        "vsew": vsew = text.atoi();
        "vlmul": vlmul = text.atoi();
        "vta": vta = text.atoi();
        "vma": vma = text.atoi();
        "vstart": vstart = text.atoi();
        "rs1": if (!hex64(text, rs1)) return $sformatf("%s: bad rs1 line", path);
        "fault_from": if (!hex64(text, fault_from)) return $sformatf("%s: bad fault_from line", path);
        "v0": if (!hex_bytes(text, v0)) return $sformatf("%s: bad v0 line", path);
        "vd_before": if (!hex_bytes(text, vd_before)) return $sformatf("%s: bad vd_before line", path);
        "vd_after": if (!hex_bytes(text, vd_after)) return $sformatf("%s: bad vd_after line", path);
        "mem_before", "mem_after": begin
          bit [7:0] data[$];
          u64_t va;
          u64_t pa;
          if ($sscanf(line, "%s %s %s %s", key, va_text, pa_text, text) != 4 || !hex64(va_text, va) ||
              !hex64(pa_text, pa) || !hex_bytes(text, data))
            return $sformatf("%s: bad %s line", path, key);
          window = null;
          foreach (windows[n]) if (windows[n].va == va) window = windows[n];
          if (window == null) begin
            window = new();
            window.va = va;
            window.pa = pa;
            windows.push_back(window);
          end else if (window.pa != pa) return $sformatf("%s: window at %h has two addresses", path, va);
          if (key == "mem_before") window.old_bytes = data;
          else window.new_bytes = data;
        end
        "vl": vl = text.atoi();
        "traps": traps = text.atoi();
        "mcause": mcause = text.atoi();
        "mtval": if (!hex64(text, mtval)) return $sformatf("%s: bad mtval line", path);
        "trap_vstart": trap_vstart = text.atoi();
        "vl_after": vl_after = text.atoi();
        "end": ;
        default: return $sformatf("%s: unknown line '%s'", path, key);
      endcase
    end
    $fclose(fd);
    foreach (FIELDS[n]) if (!seen.exists(FIELDS[n])) return $sformatf("%s: no %s line", path, FIELDS[n]);
    if (vd_before.size() != 8 * (vlen / 8) || vd_after.size() != vd_before.size() || v0.size() != vlen / 8)
      return $sformatf("%s: register dumps of the wrong size", path);
    foreach (windows[n])
    if (windows[n].old_bytes.size() == 0 || windows[n].new_bytes.size() != windows[n].old_bytes.size())
      return $sformatf("%s: memory window at %h is incomplete", path, windows[n].va);
    foreach (vd_before[b])
    if (vd_before[b] != vd_before[b % (vlen / 8)])
      return $sformatf("%s: vd_before is not the same in every register", path);
    if (traps > 1) return $sformatf("%s: qemu trapped %0d times", path, traps);
    return "";
  endfunction

  function dvl_uop op();
    dvl_uop u;
    u = new();
    u.store = store;
    u.mop = 2'b00;
    u.umop = 5'(umop);
    u.nf = 3'(nf);
    u.width = 3'(width);
    u.vm = vm != 0;
    u.vsew = 3'(vsew);
    u.vlmul = 3'(vlmul);
    u.vta = vta != 0;
    u.vma = vma != 0;
    u.vl = vl;
    u.vstart = vstart;
    u.rs1 = rs1;
    u.rs2 = 0;
    u.vd = -1;
    u.vs2 = -1;
    u.v0 = -1;
    return u;
  endfunction

  // the completion the unit owes, read from what qemu did
  function dvl_cpl expected();
    dvl_cpl c;
    c = new();
    c.store = store;
    if (traps > 0) begin
      c.status = 2'd1;
      c.cause = 5'(mcause);
      c.vstart = trap_vstart;
      c.tval = mtval;
    end else if (umop == 16 && vl_after < vl) begin
      c.status = 2'd2;
      c.vl = vl_after;
    end
    return c;
  endfunction
endclass

// set up one case in both images while the unit is idle, after checking the case before it
class dvl_case_step extends dvl_action;
  dvl_test_cases test;
  int index;

  virtual function void apply(dvl_env env);
    if (index > 0) test.check(env, index - 1);
    if (index < test.files.size()) test.prepare(env, index);
  endfunction
endclass

// bare-metal programs run on qemu, replayed through the unit and compared with qemu's result
class dvl_test_cases extends dvl_test_base;
  dvl_case_file files[$];
  int checked;
  int excluded_bytes;
  u64_t table_pa = 64'h0010_0000;
  u64_t root_ppn;

  function void check(dvl_env env, int index);
    dvl_case_file f;
    dvl_cpl want;
    dvl_cpl got;
    dvl_uop op;
    int regs;
    int field_bytes;
    int element_bytes;
    int bad;
    int skipped;
    string first;
    bit [7:0] value;
    f = files[index];
    checked++;
    if (env.cpl_log.size() <= index) begin
      env.fail($sformatf("cases: %s has no completion", f.name));
      return;
    end
    got = env.cpl_log[index];
    op = env.cpl_ops[index];
    if (op.rs1 != f.rs1 || op.store != f.store || op.vstart != f.vstart) begin
      env.fail($sformatf("cases: completion %0d belongs to %s, not to %s", index, op.sprint(), f.name));
      return;
    end
    want = f.expected();
    if (got.status != want.status || got.cause != want.cause || got.vstart != want.vstart ||
        got.tval != want.tval || got.vl != want.vl)
      env.fail($sformatf("cases: %s completion status=%0d cause=%0d vstart=%0d tval=%h vl=%0d, qemu gives status=%0d cause=%0d vstart=%0d tval=%h vl=%0d",
                         f.name, got.status, got.cause, got.vstart, got.tval, got.vl, want.status,
                         want.cause, want.vstart, want.tval, want.vl));

    // destination group, but for the bytes past a trimmed vl, which qemu writes with ones
    if (!f.store) begin
      regs = dvl_op_util::data_regs(op);
      field_bytes = regs / (f.nf + 1) * env.cfg.vlenb();
      element_bytes = dvl_op_util::width_eew(op.width) / 8;
      bad = 0;
      skipped = 0;
      first = "";
      for (int j = 0; j < regs * env.cfg.vlenb(); j++) begin
        if (want.status == 2'd2 && f.vta != 0 && j % field_bytes >= want.vl * element_bytes) begin
          skipped++;
          continue;
        end
        value = env.dut_vrf.rd8(op.vd + j / env.cfg.vlenb(), j % env.cfg.vlenb());
        if (value != f.vd_after[j]) begin
          if (bad == 0) first = $sformatf("group byte %0d is %h, qemu gives %h", j, value, f.vd_after[j]);
          bad++;
        end
      end
      excluded_bytes += skipped;
      if (bad > 0) env.fail($sformatf("cases: %s destination differs in %0d bytes, first %s", f.name, bad, first));
    end

    // memory window
    bad = 0;
    first = "";
    foreach (f.windows[n])
    foreach (f.windows[n].new_bytes[i]) begin
      value = env.dut_mem.rd8(f.windows[n].pa + u64_t'(i));
      if (value != f.windows[n].new_bytes[i]) begin
        if (bad == 0)
          first = $sformatf("va %h is %h, qemu gives %h", f.windows[n].va + u64_t'(i), value, f.windows[n].new_bytes[i]);
        bad++;
      end
    end
    if (bad > 0) env.fail($sformatf("cases: %s memory differs in %0d bytes, first %s", f.name, bad, first));
    $display("cases: %s checked, status %0d", f.name, got.status);
  endfunction

  // memory window and every register in both images, so the unit and the model start as qemu did
  function void prepare(dvl_env env, int index);
    dvl_case_file f;
    f = files[index];
    foreach (f.windows[n])
    foreach (f.windows[n].old_bytes[i]) begin
      env.dut_mem.wr8(f.windows[n].pa + u64_t'(i), f.windows[n].old_bytes[i]);
      env.model_mem.wr8(f.windows[n].pa + u64_t'(i), f.windows[n].old_bytes[i]);
    end
    for (int r = 0; r < env.cfg.npreg; r++)
    for (int b = 0; b < env.cfg.vlenb(); b++) begin
      env.dut_vrf.wr8(r, b, f.vd_before[b]);
      env.model_vrf.wr8(r, b, f.vd_before[b]);
    end
  endfunction

  function void add_step(dvl_env env, int index);
    dvl_case_step step;
    dvl_op_item item;
    step = new();
    step.test = this;
    step.index = index;
    item = new();
    item.kind = ITEM_ACTION;
    item.action = step;
    env.add(item);
  endfunction

  function void add_mode(dvl_env env, bit paged);
    dvl_op_item csr;
    csr = new();
    csr.kind = ITEM_CSR;
    csr.satp_mode = paged ? 4'd8 : 4'd0;
    csr.root_ppn = root_ppn;
    csr.asid = 16'd1;
    csr.priv = paged ? 2'd1 : 2'd3;
    env.add(csr);
  endfunction

  virtual function void configure(dvl_env env);
    string folder;
    string list_path;
    string list_name;
    string name;
    string message;
    string line;
    int fd;
    dvl_case_file f;
    dvl_op_item item;
    bit paged;
    apply_plusargs();
    mild_backpressure(env);
    if (!$value$plusargs("CASES=%s", folder)) folder = "dv/tests/cases/expected";

    if (!$value$plusargs("CASE_LIST=%s", list_name)) list_name = "cases.txt";
    list_path = {folder, "/", list_name};
    fd = $fopen(list_path, "r");
    if (fd == 0) begin
      env.fail($sformatf("cases: cannot open %s", list_path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%s", name) != 1 || name[0] == "#") continue;
      f = new();
      message = f.load($sformatf("%s/%s.vlen%0d.txt", folder, name, env.cfg.vlen));
      if (message != "") begin
        env.fail({"cases: ", message});
        continue;
      end
      if (f.vlen != env.cfg.vlen) env.fail($sformatf("cases: %s was run at vlen %0d", f.path, f.vlen));
      files.push_back(f);
    end
    $fclose(fd);
    if (files.size() == 0) begin
      env.fail($sformatf("cases: no case in %s", list_path));
      return;
    end

    // sv39 tables for the paged cases, and decode errors past the end of qemu's ram for the others
    pt = new(env.dut_mem, 4'd8, table_pa);
    root_ppn = pt.root_ppn();
    foreach (files[n]) begin
      if (files[n].paged) foreach (files[n].windows[w]) pt.map(files[n].windows[w].va, files[n].windows[w].pa, 0, FLAGS_RW);
      else
        for (u64_t a = files[n].fault_from; a < files[n].fault_from + 64'h1000; a += u64_t'(env.cfg.beat_bytes()))
          env.errs.resp[a] = 2'b11;
    end

    paged = !files[0].paged;
    foreach (files[n]) begin
      if (n == 0 || files[n].paged != paged) begin
        paged = files[n].paged;
        add_mode(env, paged);
      end
      add_step(env, n);
      item = item_of(files[n].op());
      if (!files[n].vm) item.v0_data = files[n].v0;
      if (files[n].store)
        for (int b = 0; b < dvl_op_util::data_regs(item.op) * env.cfg.vlenb(); b++)
          item.vs3_data.push_back(files[n].vd_before[b]);
      env.add(item);
    end
    add_step(env, files.size());
  endfunction

  virtual function void final_check(dvl_env env);
    if (checked != files.size() || files.size() == 0)
      env.fail($sformatf("cases: %0d of %0d cases checked", checked, files.size()));
    if (env.cpl_log.size() != files.size())
      env.fail($sformatf("cases: %0d completions for %0d cases", env.cpl_log.size(), files.size()));
    $display("cases: %0d cases, %0d destination bytes past a trimmed vl left out", checked, excluded_bytes);
  endfunction
endclass
