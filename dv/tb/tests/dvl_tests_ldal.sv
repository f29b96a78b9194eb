// non-idempotent loads with several elements in a failing beat: unit-stride, negative-stride and
// indexed with distinct indices in a shuffled order, so the element that fails need not be the
// first one of its slot or the lowest offset of its beat
class dvl_test_ni_error_beat extends dvl_test_fault_base;

  function u64_t map_ni_page();
    u64_t va;
    va = next_va;
    pt.map(va, ni_page(), 0, FLAGS_RW);
    next_va = va + 64'h2000;
    return va;
  endfunction

  function u64_t page_pa(u64_t va);
    return ni_pa + (u64_t'(ni_pages - 1) << 12) + (va & 64'hfff);
  endfunction

  function void fail_beat(dvl_env env, u64_t pa);
    env.errs.resp[pa&~u64_t'(env.cfg.beat_bytes()-1)] = env.rng.chance(70) ? 2'b10 : 2'b11;
  endfunction

  function void masked(dvl_env env, dvl_op_item item);
    item.op.vm = 0;
    item.v0_data.delete();
    repeat (env.cfg.vlenb()) item.v0_data.push_back(env.rng.byte8());
  endfunction

  virtual function void configure(dvl_env env);
    dvl_op_item item;
    dvl_uop op;
    u64_t va;
    u64_t pa;
    int eb;
    int vl;
    int middle;
    int order[$];
    apply_plusargs();
    setup(env);
    dvl_attr_steps::region(env, 1, ni_pa, 22, 1, 0, 0, 1);
    mild_backpressure(env);
    env.knobs.commit_pct = 40;

    for (int n = 0; n < op_count / 3; n++) begin
      eb = 1 << env.rng.range(0, 3);
      va = map_ni_page();
      case (n % 3)
        // unit-stride, one element per read
        0: begin
          vl = env.rng.range(4, 16);
          op = unit_op(0, 8 * eb, 8 * eb, 3, vl, 0, va + u64_t'(env.rng.range(0, 100) * eb));
          middle = env.rng.range(1, vl - 1);
          fail_beat(env, page_pa(op.rs1 + u64_t'(middle * eb)));
          item = item_of(op);
        end

        // negative stride, so the elements of a beat are read from its top down
        1: begin
          vl = env.rng.range(4, 16);
          op = unit_op(0, 8 * eb, 8 * eb, 3, vl, 0, va + 64'h800 + u64_t'(env.rng.range(0, 15) * eb));
          op.mop = 2'b10;
          op.rs2 = env.rng.chance(50) ? -u64_t'(eb) : -u64_t'(2 * eb);
          middle = env.rng.range(1, vl - 1);
          fail_beat(env, page_pa(op.rs1 + op.rs2 * u64_t'(middle)));
          item = item_of(op);
        end

        // indexed with distinct indices in a random order
        default: begin
          op = unit_op(0, 8 * eb, 8 * eb, 0, env.rng.range(4, 16), 0, va + u64_t'(env.rng.range(0, 7) * 64));
          op.mop = env.rng.chance(50) ? 2'b01 : 2'b11;
          op.width = 3'b101;
          if (op.vl > dvl_op_util::vlmax(op, env.cfg.vlen)) op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
          order.delete();
          for (int i = 0; i < 16; i++) order.push_back(i);
          for (int i = 15; i > 0; i--) begin
            int j;
            int swap;
            j = env.rng.range(0, i);
            swap = order[i];
            order[i] = order[j];
            order[j] = swap;
          end
          item = item_of(op);
          for (int i = 0; i < dvl_op_util::index_regs(op) * env.cfg.vlenb() / 2; i++) begin
            bit [15:0] index;
            index = i < 16 ? 16'(order[i] * eb) : 16'd0;
            item.vs2_data.push_back(index[7:0]);
            item.vs2_data.push_back(index[15:8]);
          end
          middle = op.vl > 1 ? env.rng.range(1, op.vl - 1) : 0;
          fail_beat(env, page_pa(op.rs1 + u64_t'(order[middle] * eb)));
        end
      endcase
      if (op.vl > dvl_op_util::vlmax(op, env.cfg.vlen)) op.vl = dvl_op_util::vlmax(op, env.cfg.vlen);
      if (env.rng.chance(25)) masked(env, item);
      env.add(item);

      // an ordinary load between them
      pa = good_page();
      pt.map(next_va, pa, 0, FLAGS_RW);
      env.add(item_of(unit_op(0, 64, 64, 3, env.rng.range(1, 8), 0, next_va)));
      next_va += 64'h2000;
    end
  endfunction

  virtual function void final_check(dvl_env env);
    if (env.ni.accesses == 0) env.fail("ni_error_beat: no access reached a non-idempotent region");
  endfunction
endclass
