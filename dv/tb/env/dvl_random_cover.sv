// counts of what a random run produced, by op class, field count, width, policy and outcome, and of the
// neighbour behaviour it met; a run fails when a promised count stays at zero
class dvl_random_cover;
  int counts[string];
  string promised[$];

  function void hit(string key);
    if (counts.exists(key)) counts[key]++;
    else counts[key] = 1;
  endfunction

  function void add(string key, int amount);
    if (amount <= 0) return;
    if (counts.exists(key)) counts[key] += amount;
    else counts[key] = amount;
  endfunction

  function int count(string key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  function void promise(string key);
    promised.push_back(key);
  endfunction

  static function string form(dvl_uop op);
    if (dvl_op_util::whole(op)) return "whole";
    if (dvl_op_util::mask_op(op)) return "mask";
    case (op.mop)
      2'b10: return "stride";
      2'b01: return "idxu";
      2'b11: return "idxo";
      default: return (op.umop == 5'b10000) ? "ff" : "unit";
    endcase
  endfunction

  static function bit segment(dvl_uop op);
    return op.nf != 0 && !dvl_op_util::whole(op);
  endfunction

  static function string class_name(dvl_uop op);
    return segment(op) ? {"seg_", form(op)} : form(op);
  endfunction

  // completed ops and their completions
  function void collect_op(dvl_uop op, dvl_cpl cpl, int vlenb);
    string name;
    string direction;
    int evl;
    int eew;
    name = class_name(op);
    direction = op.store ? "store" : "load";
    hit($sformatf("class.%s.%s", name, direction));

    if (segment(op)) hit($sformatf("nf.%s.%0d", form(op), op.nf + 1));
    if (dvl_op_util::whole(op)) hit($sformatf("nf.whole.%0d", op.nf + 1));

    if (!dvl_op_util::mask_op(op)) begin
      eew = dvl_op_util::indexed(op) ? dvl_op_util::width_eew(op.width) : dvl_op_util::data_eew(op);
      hit($sformatf("eew.%s.%0d", form(op), eew));
    end

    if (!dvl_op_util::whole(op) && !dvl_op_util::mask_op(op))
      hit($sformatf("policy.vm%0d_vta%0d_vma%0d", op.vm, op.vta, op.vma));

    evl = dvl_op_util::evl(op, vlenb);
    if (!dvl_op_util::whole(op) && op.vl == 0) hit("start.vl_zero");
    else if (op.vstart > 0 && op.vstart < evl) hit("start.inside");
    else if (op.vstart > 0) hit("start.past_vl");

    case (cpl.status)
      2'd0: hit("status.ok");
      2'd1: begin
        hit("status.trap");
        hit($sformatf("cause.%s.%0d", direction, cpl.cause));
        if (segment(op)) hit("status.segment_trap");
      end
      2'd2: hit("status.trim");
      default: hit("status.reserved");
    endcase
  endfunction

  function void collect(dvl_env env);
    foreach (env.cpl_ops[n]) collect_op(env.cpl_ops[n], env.cpl_log[n], env.cfg.vlenb());
    add("axi.r_slverr", env.r_slverr);
    add("axi.r_decerr", env.r_decerr);
    add("axi.b_slverr", env.b_slverr);
    add("axi.b_decerr", env.b_decerr);
    add("axi.error", env.r_slverr + env.r_decerr + env.b_slverr + env.b_decerr);
    add("axi.r_reordered", env.r_reordered);
    add("axi.r_interleaved", env.r_interleaved);
    add("axi.r_held", env.r_held);
    add("axi.b_held", env.b_held);
    add("issue.flush", env.random_flushes);
    add("issue.trap_flush", env.flushes - env.random_flushes);
    add("issue.sfence", env.sfences);
    add("issue.attr_write", env.apb_writes);
    add("issue.squashed", env.ops_squashed);
    add("ni.access", env.ni.accesses);
    add("walk.leaf_4k", env.walk_leaves[0]);
    add("walk.leaf_2m", env.walk_leaves[1]);
    add("walk.leaf_1g", env.walk_leaves[2]);
    add("walk.leaf_512g", env.walk_leaves[3]);
    add("walk.access", env.walk_access_faults);
    add("walk.page_fault", env.walk_page_faults);
    add("walk.sv48", env.sv48_walks);
    add("issue.asid_change", env.asid_changes);
    add("issue.mode_change", env.mode_changes);
    add("issue.sfence_global", env.sfence_forms[0]);
    add("issue.sfence_addr", env.sfence_forms[1]);
    add("issue.sfence_asid", env.sfence_forms[2]);
    add("issue.sfence_addr_asid", env.sfence_forms[3]);
    add("issue.action_in_flight", env.actions_in_flight);
  endfunction

  // one line per group, then every promised count still at zero
  function void report(dvl_env env, string test);
    string group;
    string key_group;
    string line;
    int missing;
    group = "";
    line = "";
    foreach (counts[key]) begin
      key_group = key.substr(0, key.len() - 1);
      for (int i = 0; i < key.len(); i++)
        if (key[i] == ".") begin
          key_group = key.substr(0, i - 1);
          break;
        end
      if (key_group != group) begin
        if (line != "") $display("%s", line);
        group = key_group;
        line = $sformatf("COVER %s:", group);
      end
      line = $sformatf("%s %s=%0d", line, key.substr(group.len() + 1, key.len() - 1), counts[key]);
    end
    if (line != "") $display("%s", line);
    missing = 0;
    foreach (promised[n])
      if (count(promised[n]) == 0) begin
        missing++;
        $display("COVER MISSING %s", promised[n]);
      end
    $display("COVER SUMMARY %0d counts, %0d promised, %0d missing", counts.size(), promised.size(), missing);
    if (missing > 0) env.fail($sformatf("%s: %0d promised kinds never occurred", test, missing));
  endfunction
endclass
