module dvl_tb_top
  import dvl_tb_pkg::*;
#(
    parameter VLEN = 1024,
    parameter NLANES = 8,
    parameter AXI_DATA_W = 512,
    parameter NTRK = 64,
    parameter LQ_DEPTH = 8,
    parameter SQ_DEPTH = 8,
    parameter WBQ_DEPTH = 8,
    parameter NRP = 128,
    parameter TLB_SETS = 16,
    parameter TLB_WAYS = 4,
    parameter TLB_SP = 8,
    parameter NWALK = 2,
    parameter NADDR = 4,
    parameter NPARK = 8,
    parameter PA_W = 48,
    parameter AGE_W = 8,
    parameter PREG_W = 6,
    parameter SIG_W = 32,
    parameter VL_W = $clog2(VLEN) + 1,
    parameter ROW_W = (VLEN / (64 * NLANES) > 1) ? $clog2(VLEN / (64 * NLANES)) : 1,
    parameter AXI_ID_W = (NTRK > 1) ? $clog2(NTRK) : 1,
    parameter WALK_ID_W = (NWALK > 1) ? $clog2(NWALK) : 1
) ();

  reg clk;
  reg rst;
  reg [63:0] cycle;

  // micro-ops
  wire s_uop_valid;
  wire s_uop_ready;
  wire [AGE_W-1:0] s_uop_age;
  wire s_uop_store;
  wire [1:0] s_uop_mop;
  wire [4:0] s_uop_umop;
  wire [2:0] s_uop_nf;
  wire [2:0] s_uop_width;
  wire s_uop_vm;
  wire [2:0] s_uop_vsew;
  wire [2:0] s_uop_vlmul;
  wire s_uop_vta;
  wire s_uop_vma;
  wire [VL_W-1:0] s_uop_vl;
  wire [VL_W-1:0] s_uop_vstart;
  wire [63:0] s_uop_rs1;
  wire [63:0] s_uop_rs2;
  wire [PREG_W-1:0] s_uop_vd;
  wire [PREG_W-1:0] s_uop_vs2;
  wire [PREG_W-1:0] s_uop_v0;

  // commit, flush and completion
  wire s_commit_valid;
  wire [AGE_W-1:0] s_commit_age;
  wire s_flush_valid;
  wire [AGE_W-1:0] s_flush_age;
  wire m_cpl_valid;
  wire m_cpl_ready;
  wire [AGE_W-1:0] m_cpl_age;
  wire m_cpl_store;
  wire [1:0] m_cpl_status;
  wire [4:0] m_cpl_cause;
  wire [VL_W-1:0] m_cpl_vstart;
  wire [63:0] m_cpl_tval;
  wire [VL_W-1:0] m_cpl_vl;

  // sfence.vma and translation control
  wire s_sfence_valid;
  wire s_sfence_ready;
  wire s_sfence_rs1_valid;
  wire [63:0] s_sfence_vaddr;
  wire s_sfence_rs2_valid;
  wire [15:0] s_sfence_asid;
  wire [3:0] csr_satp_mode;
  wire [15:0] csr_asid;
  wire [1:0] csr_priv;
  wire csr_sum;
  wire csr_mxr;
  wire idle;

  // lanes
  wire m_lrda_valid;
  wire m_lrda_ready;
  wire [PREG_W-1:0] m_lrda_preg;
  wire [ROW_W-1:0] m_lrda_row;
  wire m_lrda_rvalid;
  wire [64*NLANES-1:0] m_lrda_rdata;
  wire m_lrdd_valid;
  wire m_lrdd_ready;
  wire [PREG_W-1:0] m_lrdd_preg;
  wire [ROW_W-1:0] m_lrdd_row;
  wire m_lrdd_rvalid;
  wire [64*NLANES-1:0] m_lrdd_rdata;
  wire [NLANES-1:0] m_lwr_valid;
  wire m_lwr_ready;
  wire [NLANES*PREG_W-1:0] m_lwr_preg;
  wire [NLANES*ROW_W-1:0] m_lwr_row;
  wire [64*NLANES-1:0] m_lwr_data;
  wire [8*NLANES-1:0] m_lwr_be;

  // walker
  wire m_ptw_req_valid;
  wire m_ptw_req_ready;
  wire [WALK_ID_W-1:0] m_ptw_req_id;
  wire [35:0] m_ptw_req_vpn;
  wire m_ptw_rsp_valid;
  wire [WALK_ID_W-1:0] m_ptw_rsp_id;
  wire [1:0] m_ptw_rsp_status;
  wire [63:0] m_ptw_rsp_pte;
  wire [1:0] m_ptw_rsp_level;

  // axi
  wire m_axi_awvalid;
  wire m_axi_awready;
  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [PA_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire m_axi_wvalid;
  wire m_axi_wready;
  wire [AXI_DATA_W-1:0] m_axi_wdata;
  wire [AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bvalid;
  wire m_axi_bready;
  wire [AXI_ID_W-1:0] m_axi_bid;
  wire [1:0] m_axi_bresp;
  wire m_axi_arvalid;
  wire m_axi_arready;
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire m_axi_rvalid;
  wire m_axi_rready;
  wire [AXI_ID_W-1:0] m_axi_rid;
  wire [AXI_DATA_W-1:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;

  // apb, driven by the issue model between ops
  wire s_apb_psel;
  wire s_apb_penable;
  wire s_apb_pwrite;
  wire [11:0] s_apb_paddr;
  wire [31:0] s_apb_pwdata;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  wire done;

  dvl_top #(
      .VLEN(VLEN),
      .NLANES(NLANES),
      .AXI_DATA_W(AXI_DATA_W),
      .NTRK(NTRK),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH),
      .WBQ_DEPTH(WBQ_DEPTH),
      .NRP(NRP),
      .TLB_SETS(TLB_SETS),
      .TLB_WAYS(TLB_WAYS),
      .TLB_SP(TLB_SP),
      .NWALK(NWALK),
      .NADDR(NADDR),
      .NPARK(NPARK),
      .PA_W(PA_W),
      .AGE_W(AGE_W),
      .PREG_W(PREG_W),
      .SIG_W(SIG_W)
  ) u_dut (.*);

  dvl_tb_issue #(
      .AGE_W(AGE_W),
      .PREG_W(PREG_W),
      .VL_W(VL_W)
  ) u_issue (.*);

  dvl_tb_lanes #(
      .NLANES(NLANES),
      .PREG_W(PREG_W),
      .ROW_W(ROW_W)
  ) u_lanes (.*);

  dvl_tb_ptw #(
      .WALK_ID_W(WALK_ID_W),
      .NWALK(NWALK),
      .PA_W(PA_W)
  ) u_ptw (.*);

  dvl_tb_axi_mem #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ID_W(AXI_ID_W),
      .PA_W(PA_W)
  ) u_mem (.*);

  dvl_env env;
  dvl_test_base test;
  string test_name;
  u64_t seed;

  // clock, and the cycle count the models share
  initial begin
    clk = 0;
    cycle = 0;
    forever begin
      #5 clk = 1;
      cycle <= cycle + 1;
      #5 clk = 0;
    end
  end

  // scoreboard calls of the cycle that just ended
  always @(negedge clk)
    if (env != null && env.sb != null) begin
      env.drain_events(longint'(cycle) - 1);
      if (!rst) env.sb.settle(longint'(cycle) - 1);
    end

  // squashed and faulted loads may read until the unit next goes idle
  reg idle_seen;
  always @(posedge clk) begin
    if (rst) idle_seen <= 0;
    else begin
      idle_seen <= idle;
      if (idle && !idle_seen && env != null) begin
        dvl_event e;
        e = new();
        e.kind = EV_IDLE;
        e.cycle = longint'(cycle);
        env.post(e);
      end
    end
  end

  // reset cycles with every neighbour ready high and every valid low, counted per reset
  int ready_run = 0;
  always @(posedge clk) begin
    if (rst && env != null) begin
      if (m_axi_arready && m_axi_awready && m_axi_wready && m_lrda_ready && m_lrdd_ready && m_lwr_ready &&
          m_ptw_req_ready && m_cpl_ready && !s_uop_valid && !s_sfence_valid && !s_commit_valid && !s_flush_valid &&
          !m_lrda_rvalid && !m_lrdd_rvalid && !m_ptw_rsp_valid && !m_axi_rvalid && !m_axi_bvalid)
        ready_run <= ready_run + 1;
    end else begin
      if (ready_run >= 2 && env != null) env.ready_resets++;
      ready_run <= 0;
    end
  end

  function automatic void finish_test();
    int errors;
    errors = env.total_errors();
    $display("SUMMARY test=%s seed=%0d cycles=%0d dispatched=%0d completed=%0d squashed=%0d flushes=%0d sfences=%0d traps=%0d trims=%0d walks=%0d reads=%0d writes=%0d lane_writes=%0d resets=%0d",
             test_name, seed, cycle, env.ops_dispatched, env.ops_completed, env.ops_squashed,
             env.flushes, env.sfences, env.traps, env.trims, env.walks_served, env.reads_served,
             env.writes_served, env.lane_writes, env.resets);
    $display("ERRORS testbench=%0d scoreboard=%0d", env.errors,
             env.sb_errors_before_reset + (env.sb != null ? env.sb.errors : 0));
    if (env.addr != null && env.addr.errors > 0) $display("ERRORS address=%0d", env.addr.errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "TEST FAILED");
    end
  endfunction

  // the configuration name, recognised from its sizes
  function automatic string build_name();
    string name;
    if ($value$plusargs("BUILD=%s", name)) return name;
    if (VLEN == 1024 && NLANES == 8 && AXI_DATA_W == 512 && NTRK == 64) return "server";
    if (VLEN == 256 && NLANES == 2 && AXI_DATA_W == 128 && NTRK == 16) return "edge";
    if (VLEN == 128 && NLANES == 1 && AXI_DATA_W == 64 && NTRK == 4) return "x_small";
    if (VLEN == 2048 && NLANES == 8 && AXI_DATA_W == 512 && NTRK == 64) return "x_large";
    if (VLEN == 2048 && NLANES == 1 && AXI_DATA_W == 512 && NTRK == 4) return "x_wide";
    if (VLEN == 128 && NLANES == 2 && AXI_DATA_W == 64 && NTRK == 64) return "x_narrow";
    return $sformatf("vlen%0d_lanes%0d_port%0d_trk%0d", VLEN, NLANES, AXI_DATA_W, NTRK);
  endfunction

  // knob overrides for reproducing a failure
  function automatic void knob_plusargs();
    int value;
    if ($value$plusargs("FLUSH_PERMILLE=%d", value)) env.knobs.flush_permille = value;
    if ($value$plusargs("SFENCE_PCT=%d", value)) env.knobs.sfence_after_flush_pct = value;
    if ($value$plusargs("AGE_REUSE_PCT=%d", value)) env.knobs.age_reuse_pct = value;
    if ($value$plusargs("REDISPATCH=%d", value)) env.knobs.redispatch = value != 0;
    if ($value$plusargs("RD_INTERLEAVE=%d", value)) env.knobs.rd_interleave = value != 0;
    if ($value$plusargs("MAX_CYCLES=%d", value)) env.knobs.max_cycles = value;
    if ($value$plusargs("STALL_LIMIT=%d", value)) env.knobs.stall_limit = value;
    if ($value$plusargs("AW_WAIT_W=%d", value)) env.knobs.aw_wait_w = value != 0;
  endfunction

  // wait for the end of the program, or fail on the watchdogs
  task automatic run_until_done();
    while (!(done && idle)) begin
      @(posedge clk);
      if (longint'(cycle) > env.knobs.max_cycles) begin
        env.fail($sformatf("watchdog: %0d cycles without finishing the program", cycle));
        u_issue.dump();
        u_mem.dump();
        $display("walker: %0d walks outstanding", env.walks_outstanding);
        return;
      end
      if (longint'(cycle) - env.last_progress > env.knobs.stall_limit) begin
        env.fail($sformatf("watchdog: no dispatch or completion for %0d cycles at cycle %0d",
                           env.knobs.stall_limit, cycle));
        u_issue.dump();
        u_mem.dump();
        $display("walker: %0d walks outstanding", env.walks_outstanding);
        return;
      end
    end
  endtask

  function automatic bit reset_moment();
    if (env.knobs.reset_mid_burst) return env.w_burst_open;
    return env.walks_outstanding > 0;
  endfunction

  task automatic reset_in_traffic();
    while (!(reset_moment() && longint'(cycle) >= env.knobs.reset_min_cycle)) begin
      @(posedge clk);
      if (done || longint'(cycle) > env.knobs.reset_min_cycle + 20000) begin
        env.fail($sformatf("%s: no %s while the program ran", test_name,
                           env.knobs.reset_mid_burst ? "write burst was part-way through its beats" :
                                                       "walk was outstanding"));
        return;
      end
    end
    $display("cycle %0d: reset with %0d walks outstanding and %0d W beats taken of an open burst", cycle,
             env.walks_outstanding, env.w_burst_open ? u_mem.w_data.size() : 0);
    env.issue_hold = 1;
    env.reset_epoch++;
    rst <= 1;
    repeat (env.rng.range(1, env.knobs.reset_cycles)) @(posedge clk);
    env.resync_after_reset();
    test.after_reset(env);
    env.issue_hold = 0;
    env.resets++;
    repeat (2) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    env.first_cycle_offer = s_uop_valid;
    env.last_progress = longint'(cycle);
  endtask

  initial begin
    dvl_cfg cfg;
    rst = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "us_load";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(int'(seed)));

    cfg = new();
    cfg.vlen = VLEN;
    cfg.nlanes = NLANES;
    cfg.axi_data_w = AXI_DATA_W;
    cfg.ntrk = NTRK;
    cfg.nrp = NRP;
    cfg.pa_w = PA_W;
    cfg.age_w = AGE_W;
    cfg.npreg = 1 << PREG_W;
    cfg.sq_depth = SQ_DEPTH;
    cfg.tlb_sets = TLB_SETS;
    cfg.tlb_ways = TLB_WAYS;
    cfg.tlb_sp = TLB_SP;
    env = new(cfg, seed);
    env.test_name = test_name;
    env.build_name = build_name();
    env.trace = $test$plusargs("TRACE");
    env.tlb_reach_bytes = TLB_SETS * TLB_WAYS * 4 * 4096;
    env.randomize_vrf();
    g_env = env;

    test = dvl_make_test(test_name);
    if (test == null) begin
      env.fail($sformatf("unknown test %s", test_name));
      env.start_model();
      finish_test();
    end
    test.configure(env);
    knob_plusargs();
    env.start_model();
    $display("test %s seed %0d: %0d program steps, vlen %0d, %0d lanes, %0d-bit port, %0d trackers",
             test_name, seed, env.steps.size(), VLEN, NLANES, AXI_DATA_W, NTRK);

    env.reset_epoch = 1;
    repeat (5) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    env.last_progress = longint'(cycle);

    if (env.knobs.reset_mid)
      for (int n = 0; n < env.knobs.reset_count; n++) begin
        if (n > 0) env.knobs.reset_min_cycle = longint'(cycle) + env.knobs.reset_min_cycle;
        reset_in_traffic();
      end
    run_until_done();

    repeat (20) @(posedge clk);
    if (!idle) env.fail("idle is low after every op completed");
    env.drain_events(64'h7fff_ffff_ffff_ffff);
    env.sb.check_final(env.dut_mem, env.dut_vrf);
    env.ni.check_final();
    env.addr.check_final();
    test.final_check(env);
    finish_test();
  end

endmodule
