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
