module dvl_tb_axi_mem
  import dvl_tb_pkg::*;
#(
    parameter AXI_DATA_W = 512,
    parameter AXI_ID_W = 6,
    parameter PA_W = 48
) (
    input clk,
    input rst,
    input [63:0] cycle,
    input idle,

    input                   m_axi_awvalid,
    output                  m_axi_awready,
    input  [  AXI_ID_W-1:0] m_axi_awid,
    input  [      PA_W-1:0] m_axi_awaddr,
    input  [           7:0] m_axi_awlen,
    input  [           2:0] m_axi_awsize,
    input  [           1:0] m_axi_awburst,
    input  [           3:0] m_axi_awcache,
    input                   m_axi_wvalid,
    output                  m_axi_wready,
    input  [AXI_DATA_W-1:0] m_axi_wdata,
    input  [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input                   m_axi_wlast,
    output                  m_axi_bvalid,
    input                   m_axi_bready,
    output reg [AXI_ID_W-1:0] m_axi_bid,
    output reg [       1:0] m_axi_bresp,
    input                   m_axi_arvalid,
    output                  m_axi_arready,
    input  [  AXI_ID_W-1:0] m_axi_arid,
    input  [      PA_W-1:0] m_axi_araddr,
    input  [           7:0] m_axi_arlen,
    input  [           2:0] m_axi_arsize,
    input  [           1:0] m_axi_arburst,
    input  [           3:0] m_axi_arcache,
    output                  m_axi_rvalid,
    input                   m_axi_rready,
    output reg [  AXI_ID_W-1:0] m_axi_rid,
    output reg [AXI_DATA_W-1:0] m_axi_rdata,
    output reg [           1:0] m_axi_rresp,
    output reg                  m_axi_rlast
);

  localparam BUS_BYTES = AXI_DATA_W / 8;

  dvl_env env;

  bit arready_q;
  bit rvalid_q;
  bit awready_q;
  bit wready_q;
  bit bvalid_q;
  reg arready_r;
  reg rvalid_r;
  reg awready_r;
  reg wready_r;
  reg bvalid_r;
  reg reset_ready_r = 1'b0;

  dvl_rd_burst reads[$];
  dvl_rd_burst current;

  // write side
  int aw_id[$];
  u64_t aw_addr[$];
  int aw_len[$];
  int aw_size[$];
  bit [AXI_DATA_W-1:0] w_data[$];
  bit [AXI_DATA_W/8-1:0] w_strb[$];
  bit w_last[$];
  int b_id[$];
  bit [1:0] b_resp[$];
  longint b_due[$];
  // WVALID seen since the last AW handshake, and beats taken ahead of their AW
  bit w_seen;
  int w_early;
  bit orphans_reported;
  // beats asked for by the AWs taken, and beats taken, since reset
  longint beats_claimed;
  longint beats_taken;

  assign m_axi_arready = rst ? reset_ready_r : arready_r;
  assign m_axi_rvalid = rvalid_r && !rst;
  assign m_axi_awready = rst ? reset_ready_r : awready_r;
  assign m_axi_wready = rst ? reset_ready_r : wready_r;
  assign m_axi_bvalid = bvalid_r && !rst;

  function automatic void reset_state();
    arready_q = 0;
    rvalid_q = 0;
    awready_q = 0;
    wready_q = 0;
    bvalid_q = 0;
    reads.delete();
    current = null;
    aw_id.delete();
    aw_addr.delete();
    aw_len.delete();
    aw_size.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    b_id.delete();
    b_resp.delete();
    b_due.delete();
    w_seen = 0;
    w_early = 0;
    orphans_reported = 0;
    beats_claimed = 0;
    beats_taken = 0;
    env.w_burst_open = 0;
  endfunction

  function automatic void post(dvl_event_kind_e kind, u64_t pa, int id, bit [7:0] data);
    dvl_event e;
    e = new();
    e.kind = kind;
    e.cycle = longint'(cycle);
    e.pa = pa;
    e.id = id;
    e.data = 64'(data);
    env.post(e);
  endfunction

  function automatic void post_address(dvl_event_kind_e kind, u64_t addr, int len, int size, bit [3:0] cache,
                                       int id);
    dvl_event e;
    e = new();
    e.kind = kind;
    e.cycle = longint'(cycle);
    e.pa = addr;
    e.len = len;
    e.size = size;
    e.cache = cache;
    e.id = id;
    env.post(e);
  endfunction

  // accesses to regions the attribute table marks non-idempotent go to the device-order check
  function automatic void log_device(u64_t addr, int len, int size, bit [3:0] cache, int id, bit write);
    dvl_event e;
    bit [2:0] attr;
    attr = env.model.attributes(addr);
    if (!attr[0]) begin
      if (cache != 4'b0011)
        env.fail($sformatf("cycle %0d: access of idempotent memory at %h (write %0d) with cache %b", cycle,
                           addr, write, cache));
      return;
    end
    e = new();
    e.kind = EV_NI_ACCESS;
    e.cycle = longint'(cycle);
    e.pa = addr;
    e.len = len;
    e.size = size;
    e.cache = cache;
    e.id = id;
    e.write = write;
    env.post(e);
  endfunction

  function automatic u64_t beat_addr(u64_t addr, int size, int beat);
    u64_t aligned;
    aligned = addr & ~((u64_t'(1) << size) - 1);
    if (beat == 0) return addr;
    return aligned + (u64_t'(beat) << size);
  endfunction

  // reads
  function automatic void accept_read();
    dvl_rd_burst b;
    u64_t a;
    u64_t lo;
    b = new();
    b.id = int'(m_axi_arid);
    b.addr = u64_t'(m_axi_araddr);
    b.len = int'(m_axi_arlen);
    b.size = int'(m_axi_arsize);
    b.beat = 0;
    b.accept_cycle = longint'(cycle);
    if (m_axi_arburst != 2'b01)
      env.fail($sformatf("cycle %0d: read burst type %0d at %h", cycle, m_axi_arburst, b.addr));
    if ((1 << b.size) > BUS_BYTES)
      env.fail($sformatf("cycle %0d: read size %0d wider than the port", cycle, b.size));
    foreach (reads[i])
      if (reads[i].id == b.id)
        env.fail($sformatf("cycle %0d: read id %0d reused while outstanding", cycle, b.id));
    for (int beat = 0; beat <= b.len; beat++) begin
      a = beat_addr(b.addr, b.size, beat);
      lo = a & ~((u64_t'(1) << b.size) - 1);
      for (int j = 0; j < BUS_BYTES; j++) begin
        u64_t byte_pa;
        byte_pa = (a & ~u64_t'(BUS_BYTES - 1)) + u64_t'(j);
        if (byte_pa >= lo && byte_pa < lo + (u64_t'(1) << b.size)) b.data.push_back(env.dut_mem.rd8(byte_pa));
        else b.data.push_back(env.rng.byte8());
      end
      b.resp.push_back(env.errs.lookup(a & ~u64_t'(BUS_BYTES - 1)));
    end
    if (env.knobs.fixed_latency > 0) b.due = longint'(cycle) + env.knobs.fixed_latency;
    else b.due = longint'(cycle) + longint'(env.rng.range(env.knobs.rd_lat_min, env.knobs.rd_lat_max));
    if (env.knobs.stall_line_en && !env.stall_hit && (b.addr >> 6) == (env.knobs.stall_line >> 6)) begin
      b.stalled = 1;
      env.stall_hit = 1;
      if (env.knobs.stall_error_once)
        for (int beat = 0; beat <= b.len; beat++)
          env.errs.resp.delete(beat_addr(b.addr, b.size, beat) & ~u64_t'(BUS_BYTES - 1));
      env.stall_hit_cycle = longint'(cycle);
      env.stall_release = 0;
      env.stall_release_cycle = -1;
    end
    log_device(b.addr, b.len, b.size, m_axi_arcache, b.id, 0);
    reads.push_back(b);
    env.reads_served++;
    post_address(EV_AXI_READ, b.addr, b.len, b.size, m_axi_arcache, b.id);
  endfunction

  function automatic bit beat_ready(dvl_rd_burst b);
    if (b.due > longint'(cycle) + 1) return 0;
    if (b.stalled && !env.stall_release && b.beat >= env.knobs.stall_from_beat) return 0;
    return 1;
  endfunction

  function automatic void present_beat(dvl_rd_burst b);
    bit [AXI_DATA_W-1:0] data;
    for (int j = 0; j < BUS_BYTES; j++) data[8*j+:8] = b.data[b.beat*BUS_BYTES+j];
    current = b;
    rvalid_q = 1;
    m_axi_rid <= AXI_ID_W'(b.id);
    m_axi_rdata <= data;
    m_axi_rresp <= b.resp[b.beat];
    m_axi_rlast <= b.beat == b.len;
  endfunction

  function automatic void read_channel();
    int count;
    int choice;
    dvl_rd_burst next;

    // beat taken
    if (rvalid_q && m_axi_rready) begin
      env.r_beats++;
      if (env.r_first_cycle < 0) env.r_first_cycle = longint'(cycle);
      env.r_last_cycle = longint'(cycle);
      if (current.resp[current.beat] == 2'b10) env.r_slverr++;
      if (current.resp[current.beat] == 2'b11) env.r_decerr++;
      current.beat++;
      if (current.beat > current.len) begin
        foreach (reads[i]) if (reads[i] == current) begin
          if (i > 0) env.r_reordered++;
          reads.delete(i);
          break;
        end
        post(EV_AXI_READ_DONE, 0, current.id, 8'd0);
        current = null;
      end
      rvalid_q = 0;
    end
    if (rvalid_q) return;

    // next beat: the burst in progress, or any ready burst when interleaving
    next = null;
    if (env.knobs.fixed_latency > 0) begin
      foreach (reads[i]) if (next == null && beat_ready(reads[i])) next = reads[i];
    end else if (!env.rng.chance(env.knobs.r_valid_pct)) begin
      next = null;
      foreach (reads[i]) if (next == null && beat_ready(reads[i])) next = reads[i];
      if (next != null) env.r_held++;
      next = null;
    end else if (current != null && !env.knobs.rd_interleave) begin
      if (beat_ready(current)) next = current;
    end else begin
      count = 0;
      foreach (reads[i]) if (beat_ready(reads[i])) count++;
      if (count > 0) begin
        choice = env.rng.range(0, count - 1);
        foreach (reads[i]) begin
          if (beat_ready(reads[i])) begin
            if (choice == 0 && next == null) next = reads[i];
            choice--;
          end
        end
      end
    end
    if (next != null) begin
      foreach (reads[i]) if (reads[i] != next && reads[i].beat > 0) env.r_interleaved++;
      present_beat(next);
    end
  endfunction

  // beats still owed to the AWs taken so far
  function automatic int beats_owed();
    int owed;
    owed = -w_data.size();
    foreach (aw_len[n]) owed += aw_len[n] + 1;
    return owed;
  endfunction

  // writes: a burst is performed when its last beat arrives, and not at all on an error
  function automatic void perform_write();
    u64_t addr;
    u64_t a;
    u64_t base;
    u64_t lo;
    int len;
    int size;
    bit [1:0] resp;
    bit [AXI_DATA_W-1:0] data;
    bit [AXI_DATA_W/8-1:0] strb;
    bit last;
    dvl_event e;
    addr = aw_addr.pop_front();
    len = aw_len.pop_front();
    size = aw_size.pop_front();
    b_id.push_back(aw_id.pop_front());
    e = new();
    e.kind = EV_AXI_WDATA;
    e.cycle = longint'(cycle);
    e.pa = addr;
    e.len = len;
    e.size = size;
    resp = 2'b00;
    for (int beat = 0; beat <= len; beat++) begin
      a = beat_addr(addr, size, beat);
      if (env.errs.lookup(a & ~u64_t'(BUS_BYTES - 1)) != 2'b00 && resp == 2'b00)
        resp = env.errs.lookup(a & ~u64_t'(BUS_BYTES - 1));
    end
    for (int beat = 0; beat <= len; beat++) begin
      a = beat_addr(addr, size, beat);
      base = a & ~u64_t'(BUS_BYTES - 1);
      lo = a & ~((u64_t'(1) << size) - 1);
      data = w_data.pop_front();
      strb = w_strb.pop_front();
      last = w_last.pop_front();
      if (last != (beat == len))
        env.fail($sformatf("cycle %0d: wlast %0d on beat %0d of %0d at %h", cycle, last, beat, len + 1, addr));
      for (int j = 0; j < BUS_BYTES; j++) begin
        e.strobe.push_back(strb[j]);
        if (strb[j]) begin
          if (base + u64_t'(j) < lo || base + u64_t'(j) >= lo + (u64_t'(1) << size))
            env.fail($sformatf("cycle %0d: write strobe on byte lane %0d outside beat %0d at %h", cycle, j,
                               beat, a));
          else if (resp == 2'b00) begin
            env.dut_mem.wr8(base + u64_t'(j), data[8*j+:8]);
            post(EV_AXI_WRITE, base + u64_t'(j), 0, data[8*j+:8]);
          end
        end
      end
    end
    env.post(e);
    if (env.knobs.stall_line_en && env.stall_hit && !env.stall_release && resp == 2'b00 &&
        (addr >> 12) == (env.knobs.stall_line >> 12) && (env.knobs.stall_line >> 6) >= (addr >> 6) &&
        (env.knobs.stall_line >> 6) <= (beat_addr(addr, size, len) >> 6) && env.stall_release_cycle < 0)
      env.stall_release_cycle = longint'(cycle) + env.knobs.stall_release_delay;
    b_resp.push_back(resp);
    if (env.knobs.fixed_latency > 0) b_due.push_back(longint'(cycle) + env.knobs.fixed_latency);
    else b_due.push_back(longint'(cycle) + longint'(env.rng.range(env.knobs.b_lat_min, env.knobs.b_lat_max)));
    env.writes_served++;
  endfunction

  // an AW the port may carry: one element at its own alignment, or beats of the full port width from a
  // port-aligned address that stay inside their 4 KB page
  function automatic void check_aw(u64_t addr, int len, int size);
    if (size > $clog2(BUS_BYTES) || (addr & ((u64_t'(1) << size) - 1)) != 0)
      env.fail($sformatf("cycle %0d: write of size %0d at %h is not aligned to its size or is wider than the port",
                         cycle, size, addr));
    else if (size < $clog2(BUS_BYTES) && len != 0)
      env.fail($sformatf("cycle %0d: narrow write of size %0d at %h with %0d beats", cycle, size, addr, len + 1));
    else if ((addr >> 12) != ((addr + (u64_t'(len) << size)) >> 12))
      env.fail($sformatf("cycle %0d: write burst at %h of %0d beats crosses a 4 KB boundary", cycle, addr, len + 1));
  endfunction

  function automatic void write_channels();
    if (m_axi_wvalid && beats_owed() <= 0) w_seen = 1;
    if (awready_q && m_axi_awvalid) begin
      aw_id.push_back(int'(m_axi_awid));
      aw_addr.push_back(u64_t'(m_axi_awaddr));
      aw_len.push_back(int'(m_axi_awlen));
      aw_size.push_back(int'(m_axi_awsize));
      check_aw(u64_t'(m_axi_awaddr), int'(m_axi_awlen), int'(m_axi_awsize));
      beats_claimed += longint'(m_axi_awlen) + 1;
      log_device(u64_t'(m_axi_awaddr), int'(m_axi_awlen), int'(m_axi_awsize), m_axi_awcache, 0, 1);
      post_address(EV_AXI_AW, u64_t'(m_axi_awaddr), int'(m_axi_awlen), int'(m_axi_awsize), m_axi_awcache, 0);
      if (m_axi_awburst != 2'b01)
        env.fail($sformatf("cycle %0d: write burst type %0d at %h", cycle, m_axi_awburst, m_axi_awaddr));
      if (w_early > 0) env.w_ahead_of_aw++;
      if (w_early > int'(m_axi_awlen) + 1)
        env.fail($sformatf("cycle %0d: %0d W beats arrived ahead of an AW of %0d beats at %h", cycle, w_early,
                           int'(m_axi_awlen) + 1, m_axi_awaddr));
      w_early = 0;
      w_seen = 0;
    end

    // a beat no AW has asked for belongs to the next transaction, which may start only once the B of
    // the one before has been taken
    if (wready_q && m_axi_wvalid) begin
      if (beats_owed() <= 0) begin
        if (b_due.size() > 0)
          env.fail($sformatf("cycle %0d: W beat (wlast %0d) of a transaction whose AW is not known while the B of the one before is outstanding",
                             cycle, m_axi_wlast));
        w_early++;
      end
      w_data.push_back(m_axi_wdata);
      w_strb.push_back(m_axi_wstrb);
      w_last.push_back(m_axi_wlast);
      beats_taken++;
      env.w_beats++;
      env.w_bytes += $countones(m_axi_wstrb);
      if (env.w_first_cycle < 0) env.w_first_cycle = longint'(cycle);
      env.w_last_cycle = longint'(cycle);
    end

    // gaps and stalls inside a burst: some beats in and more owed, or beats ahead of their AW
    if (env.w_burst_open) begin
      if (!m_axi_wvalid) env.w_gap_cycles++;
      else if (!wready_q) env.w_stall_cycles++;
    end
    if (aw_len.size() > 0 && w_data.size() >= aw_len[0] + 1) perform_write();
    env.w_burst_open = w_data.size() > 0 && !w_last[$];

    // b
    if (bvalid_q && m_axi_bready) begin
      if (b_resp[0] == 2'b10) env.b_slverr++;
      if (b_resp[0] == 2'b11) env.b_decerr++;
      if (b_resp[0][1]) env.b_error_cycles.push_back(longint'(cycle));
      void'(b_id.pop_front());
      void'(b_resp.pop_front());
      void'(b_due.pop_front());
      bvalid_q = 0;
    end
    if (!bvalid_q && b_due.size() > 0 && b_due[0] <= longint'(cycle) + 1) begin
      if (env.rng.chance(env.knobs.b_valid_pct)) begin
        bvalid_q = 1;
        m_axi_bid <= AXI_ID_W'(b_id[0]);
        m_axi_bresp <= b_resp[0];
      end else env.b_held++;
    end

    // an idle unit has no beat waiting for its AW
    if (idle && (w_data.size() > 0 || beats_taken != beats_claimed) && !orphans_reported) begin
      env.fail($sformatf("cycle %0d: idle with %0d W beats taken and %0d claimed by the AWs since reset", cycle,
                         beats_taken, beats_claimed));
      orphans_reported = 1;
    end
  endfunction

  // state for a watchdog report
  function automatic void dump();
    $display("memory: %0d reads open, %0d write addresses and %0d write beats queued, %0d responses queued",
             reads.size(), aw_len.size(), w_data.size(), b_due.size());
    foreach (reads[i])
      $display("memory:   read id=%0d addr=%h beat %0d of %0d, due %0d, stalled %0d", reads[i].id,
               reads[i].addr, reads[i].beat, reads[i].len + 1, reads[i].due, reads[i].stalled);
  endfunction

  always @(posedge clk) begin
    env = dvl_tb_pkg::g_env;
    if (env != null) begin
      if (rst) begin
        if (env.memory_epoch != env.reset_epoch) reset_state();
        env.memory_epoch = env.reset_epoch;
      end else begin
        if (arready_q && m_axi_arvalid) accept_read();
        read_channel();
        write_channels();

        // reads outstanding over the measured stream
        if (env.r_first_cycle >= 0) env.reads_open_sum += reads.size();
        if (reads.size() > env.reads_open_max) env.reads_open_max = reads.size();

        // directed stall release, by a write to the line or by time
        if (env.stall_hit && !env.stall_release) begin
          if (env.stall_release_cycle >= 0 && longint'(cycle) >= env.stall_release_cycle) begin
            env.stall_release = 1;
            env.stall_released_by_write = 1;
          end
          foreach (reads[i])
            if (reads[i].stalled && longint'(cycle) > reads[i].accept_cycle + env.knobs.stall_max_cycles) begin
              env.stall_release = 1;
              env.stall_timed_out = 1;
              env.stall_release_cycle = longint'(cycle);
            end
        end

        if (env.knobs.fixed_latency > 0) begin
          arready_q = 1;
          awready_q = 1;
          wready_q = 1;
        end else begin
          arready_q = env.rng.chance(env.knobs.ar_ready_pct);
          awready_q = env.rng.chance(env.knobs.aw_ready_pct);
          wready_q = env.rng.chance(env.knobs.w_ready_pct);
        end
        if (env.knobs.aw_wait_w && !w_seen) awready_q = 0;
      end
      arready_r <= arready_q;
      rvalid_r <= rvalid_q;
      awready_r <= awready_q;
      wready_r <= wready_q;
      bvalid_r <= bvalid_q;
      reset_ready_r <= env.knobs.ready_in_reset;
    end
  end

endmodule
