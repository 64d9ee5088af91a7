// ============================================================================
// oc_launch_tb_tests.svh : directed and random scenarios of the launch unit
// ============================================================================

// ---- reset of the testbench models ----
function automatic void reset_models();
  foreach (gran_owner[s, g]) gran_owner[s][g] = -1;
  foreach (smem_owner[g]) smem_owner[g] = -1;
  foreach (epoch[s, w]) epoch[s][w] = 0;
  foreach (warp[s, w]) warp[s][w] = '{default: 0};
  foreach (zero_rows[s, r]) zero_rows[s][r] = 0;
  foreach (smem_rows[r]) smem_rows[r] = 0;
  foreach (bar_q[s]) bar_q[s].delete();
  foreach (fault_q[s]) fault_q[s].delete();
  lsu_q.delete();
  expected.delete();
  received.delete();
  pending_inits  = 0;
  split_seen     = 2'd1;
  l1_inval_delay = -1;
  ic_inval_delay = -1;
  foreach (drain_open[c]) begin
    kill_seen[c]  = 1'b0;
    drain_open[c] = 1'b0;
    freed_now[c]  = 1'b0;
  end
endfunction

task automatic idle_inputs();
  s_axis_cta_tvalid = 1'b0;
  s_axis_cta_tdata  = '0;
  s_axis_cta_tlast  = 1'b0;
  s_apb_psel        = 1'b0;
  s_apb_penable     = 1'b0;
  s_apb_pwrite      = 1'b0;
  s_apb_paddr       = '0;
  s_apb_pwdata      = '0;
  s_apb_pstrb       = '0;
  s_apb_pprot       = '0;
endtask

// Reset with a descriptor beat or an APB access waiting. The APB access
// starts in the first cycle after reset and the beat is taken in the second.
task automatic reset_with_traffic(logic apb_first);
  logic   [31:0] rdata;
  beats_t        beats;
  desc_t         d;
  @(negedge clk);
  rst_n = 1'b0;
  reset_models();
  d                 = rand_desc(64, 0, 1);
  beats             = build_beats(d);
  s_axis_cta_tvalid = !apb_first;
  s_axis_cta_tdata  = beats[0];
  repeat (4) begin
    #1;
    if (s_axis_cta_tready || s_apb_pready || m_axis_done_tvalid || (lc_sc_warp_init_valid_l != '0)
          || (lc_sc_rf_zero_valid_l != '0) || lc_l1_zero_valid_l) begin
      fail("port active in reset");
    end
    @(negedge clk);
  end
  rst_n = 1'b1;
  if (apb_first) begin
    #1;
    if (s_apb_pready) fail("pready high in the first cycle after reset");
    apb_read(OC_REG_ID, rdata);
    if (rdata != OC_ID_VALUE) fail("ID in the first access after reset");
  end else begin
    #1;
    if (s_axis_cta_tready) fail("beat accepted in the first cycle after reset");
    @(negedge clk);
    #1;
    if (!s_axis_cta_tready) fail("beat not accepted in the second cycle after reset");
    @(negedge clk);
    s_axis_cta_tvalid = 1'b0;
    beats.pop_front();
    plan[d.tag] = '{auto_retire: 1'b1, run: 20};
    warps_of[d.tag] = (d.threads + 31) / 32;
    expected[d.tag] = '{
        status: OC_DONE_OK,
        cause: OC_CAUSE_NONE,
        has_record: 1'b0,
        warp: 0,
        pc_bytes: 0,
        lanes: 0
    };
    axis_send(beats, 1);
  end
endtask

// ==========================================================================
// Register reset values and access rules
// ==========================================================================

task automatic test_registers();
  logic [31:0] rdata;
  logic        slverr;
  logic [31:0] config_want;
  config_want = {14'd0, 1'b0, 8'(ARRAY_KB), 5'(WARP_SLOTS), 4'(NUM_SUBCORES)};
  apb_expect(OC_REG_ID, OC_ID_VALUE, "ID");
  apb_expect(OC_REG_VERSION, 32'h0001_0000, "VERSION");
  apb_expect(OC_REG_CONFIG, config_want, "CONFIG");
  apb_expect(OC_REG_CTRL, 32'd0, "CTRL");
  apb_expect(OC_REG_STATUS, 32'd0, "STATUS");
  apb_expect(OC_REG_IRQ_STATUS, 32'd0, "IRQ_STATUS");
  apb_expect(OC_REG_IRQ_ENABLE, 32'd0, "IRQ_ENABLE");
  apb_expect(OC_REG_STARVE_BOUND, 32'd64, "STARVE_BOUND");
  apb_expect(OC_REG_BAR_WATCHDOG, 32'd1_000_000, "BAR_WATCHDOG");
  apb_expect(OC_REG_ATOM_RETRY, 32'd16, "ATOM_RETRY");
  apb_expect(OC_REG_ERR_COUNT, 32'd0, "ERR_COUNT");
  apb_expect(OC_REG_ERR_TAG, 32'd0, "ERR_TAG");
  apb_expect(OC_REG_ERR_INFO, 32'd0, "ERR_INFO");
  apb_expect(OC_REG_ERR_PC, 32'd0, "ERR_PC");
  apb_expect(OC_REG_ERR_LANES, 32'd0, "ERR_LANES");
  for (int n = 2; n < OC_NUM_COUNTERS; n++) begin
    if (n == int'(OC_CNT_L1_HIT)) continue;
    apb_expect(OC_REG_CNT_BASE + 12'(8 * n), 32'd0, "counter low");
    apb_expect(OC_REG_CNT_BASE + 12'(8 * n + 4), 32'd0, "counter high");
  end
  if (irq) fail("irq after reset");
  if (lc_all_starve_bound_l != 16'd64 || lc_l1_atom_retry_l != 8'd16) fail("setting outputs");

  // unmapped offsets
  for (int i = 0; i < 7; i++) begin
    logic [11:0] addr;
    logic [11:0] unmapped[7];
    unmapped = '{12'h02C, 12'h03C, 12'h058, 12'h07C, 12'h0B0, 12'hFFC, 12'h002};
    addr = unmapped[i];
    apb(1'b0, addr, '0, rdata, slverr);
    if (!slverr || rdata != 0) fail($sformatf("unmapped read %h", addr));
    apb(1'b1, addr, 32'hFFFF_FFFF, rdata, slverr);
    if (!slverr) fail($sformatf("unmapped write %h", addr));
  end

  // writable registers and read-only ones
  apb_write(OC_REG_STARVE_BOUND, 32'hFFFF_1234);
  apb_expect(OC_REG_STARVE_BOUND, 32'h0000_1234, "STARVE_BOUND written");
  if (lc_all_starve_bound_l != 16'h1234) fail("starve bound output");
  apb_write(OC_REG_ATOM_RETRY, 32'h0000_0105);
  apb_expect(OC_REG_ATOM_RETRY, 32'h0000_0005, "ATOM_RETRY written");
  if (lc_l1_atom_retry_l != 8'd5) fail("atom retry output");
  apb_write(OC_REG_ID, 32'h0);
  apb_expect(OC_REG_ID, OC_ID_VALUE, "ID after write");
  apb(1'b1, OC_REG_VERSION, 32'hFFFF_FFFF, rdata, slverr);
  if (slverr) fail("slverr on write to VERSION");
  apb_expect(OC_REG_VERSION, 32'h0001_0000, "VERSION after write");
  apb_write(OC_REG_STARVE_BOUND, 32'd64);
  apb_write(OC_REG_ATOM_RETRY, 32'd16);
endtask

// ==========================================================================
// Counters
// ==========================================================================

task automatic test_counters();
  logic [31:0] lo, hi, lo2;
  int issued_before;
  int hits_before;
  // The clear and the reads race with the events, so the window is bracketed.
  issued_before = ev_issued;
  hits_before   = ev_hits;
  apb_write(OC_REG_CNT_BASE + 12'(8 * OC_CNT_ISSUED), 32'd0);
  issued_before = ev_issued;
  hits_before   = ev_hits;
  repeat (200) @(negedge clk);
  apb_read(OC_REG_CNT_BASE + 12'(8 * OC_CNT_ISSUED), lo);
  if (int'(lo) < ev_issued - issued_before - 2 || int'(lo) > ev_issued - issued_before + 2) begin
    fail($sformatf("issued counter %0d, events %0d", lo, ev_issued - issued_before));
  end
  apb_read(OC_REG_CNT_BASE + 12'(8 * OC_CNT_L1_HIT), lo);
  if (int'(lo) < ev_hits - hits_before - 4 || int'(lo) > ev_hits - hits_before + 4) begin
    fail($sformatf("hit counter %0d, events %0d", lo, ev_hits - hits_before));
  end
  apb_read(OC_REG_CNT_BASE + 12'(8 * OC_CNT_CYCLES), lo);
  apb_read(OC_REG_CNT_BASE + 12'(8 * OC_CNT_CYCLES) + 12'd4, hi);
  apb_read(OC_REG_CNT_BASE + 12'(8 * OC_CNT_CYCLES), lo2);
  if (hi != 0 || lo < 200 || lo > 230 || lo2 - lo != 4)
    fail($sformatf("cycle counter %0d %0d %0d", hi, lo, lo2));
  apb_expect(OC_REG_CNT_BASE + 12'(8 * OC_CNT_FP32_BUSY), 32'd0, "FP32 busy counter");
endtask

// ==========================================================================
// Good descriptors with random shapes
// ==========================================================================

task automatic test_random_good(int count, int split);
  for (int i = 0; i < count; i++) begin
    desc_t d;
    d = rand_desc(
        (NUM_WARPS * 32 > 1024) ? 1024 : NUM_WARPS * 32,
        (i % 3 == 0) ? 0 : split * QUARTER_BYTES / 2,
        split
    );
    if ((((d.threads + 31) / 32 + NUM_SUBCORES - 1) / NUM_SUBCORES) * ((d.nregs + 7) / 8) > 64) begin
      d.nregs = 8;
    end
    launch_desc(d, 1'b1, $urandom_range(300, 10));
  end
  check_results("random good");
endtask

// ==========================================================================
// Rejections
// ==========================================================================

task automatic test_rejects();
  desc_t         d;
  beats_t        b;
  logic   [31:0] rdata;
  apb_write(OC_REG_IRQ_ENABLE, 32'h3);
  for (int kind = 0; kind < 22; kind++) begin
    d = rand_desc(64, 0, 1);
    b = build_beats(d);
    case (kind)
      0: b[0][63] = 1'b1;
      1: b[0][42:32] = 11'd0;
      2: b[0][42:32] = 11'd1025;
      3: b[0][49:43] = 7'd0;
      4: b[0][49:43] = 7'd65;
      5: b[0][51:50] = 2'd0;
      6: b[1][63:48] = 16'(d.code_bytes / 8);
      7: b[2][20] = 1'b1;
      8: b[2][32] = 1'b1;
      9: b[3][3] = 1'b1;
      10: b[4][19:0] = 20'd524288;
      11: b[4][19:0] = 20'd12;
      12: b[5][50] = 1'b1;
      13: b[7][6] = 1'b1;
      14: begin
        b[9][47:0]  = 48'hFFFF_FFFF_FF80;
        b[10][31:0] = 32'h81;
      end
      15: b[12][40] = 1'b1;
      16: b[13][0] = 1'b1;
      17: b = b[0:4];
      18: begin
        b.push_back(64'h0);
        b.push_back(64'h1);
      end
      19: b[2][16:0] = 17'(QUARTER_BYTES + 1);
      20: begin
        b[0][51:50] = 2'd3;
        b[2][16:0]  = 17'(3 * QUARTER_BYTES + 1);
      end
      21: begin
        b[0][42:32] = 11'((NUM_WARPS * 32 >= 1024) ? 1024 : NUM_WARPS * 32 + 1);
        b[0][49:43] = 7'd1;
      end
      default: ;
    endcase
    if (kind == 21 && NUM_WARPS * 32 >= 1024) begin
      b[0][42:32] = 11'd1024;
      b[0][49:43] = 7'd64;
    end
    launch(b, 1'b1, 10);
    // the record queue holds 16
    if (kind == 11) check_results("rejects, first half");
  end
  // a window that ends exactly at 2^48 is legal
  d = rand_desc(32, 0, 1);
  b = build_beats(d);
  b[5][47:0] = 48'hFFFF_FFFF_FF80;
  b[6][31:0] = 32'h80;
  launch(b, 1'b1, 10);
  wait_all_done();
  apb_read(OC_REG_IRQ_STATUS, rdata);
  if (rdata[1:0] != 2'b11 || !irq) fail("irq status after rejects");
  apb_write(OC_REG_IRQ_STATUS, 32'h2);
  apb_read(OC_REG_IRQ_STATUS, rdata);
  if (rdata[1:0] != 2'b01 || !irq) fail("irq status after clearing bit 1");
  apb_write(OC_REG_IRQ_ENABLE, 32'h2);
  if (irq) fail("irq with its enable clear");
  check_results("rejects");
  apb_write(OC_REG_IRQ_STATUS, 32'h3);
  apb_write(OC_REG_IRQ_ENABLE, 32'h0);
endtask

// ==========================================================================
// A descriptor that fits only after another CTA finishes
// ==========================================================================

task automatic test_wait_for_room();
  desc_t a, b, c;
  logic [31:0] status;
  a      = rand_desc(64, 0, 1);
  a.smem = QUARTER_BYTES;
  launch_desc(a, 1'b0, 0);
  b      = rand_desc(64, 0, 1);
  b.smem = QUARTER_BYTES - 1000;
  launch_desc(b, 1'b0, 0);
  wait_started(a.tag);
  repeat (300) @(negedge clk);
  if (all_started(b.tag)) fail("second CTA started without room");
  apb_read(OC_REG_STATUS, status);
  if (!status[8] || status[4:0] != 5'd1) fail($sformatf("STATUS %h while waiting", status));
  #1;
  if (s_axis_cta_tready) fail("tready high while a descriptor waits");
  @(negedge clk);
  release_cta(a.tag);
  wait_started(b.tag);
  // warp-limited: two CTAs of every warp slot cannot be resident together
  c         = rand_desc(32, 0, 1);
  c.threads = (NUM_WARPS * 32 > 1024) ? 1024 : NUM_WARPS * 32;
  c.nregs   = 8;
  launch_desc(c, 1'b0, 0);
  repeat (200) @(negedge clk);
  if (NUM_WARPS * 32 <= 1024 && all_started(c.tag)) fail("full-size CTA started beside another");
  release_cta(b.tag);
  wait_started(c.tag);
  release_cta(c.tag);
  check_results("wait for room");
endtask

// ==========================================================================
// Faults, record replacement and kill
// ==========================================================================

task automatic test_faults();
  desc_t d1, d2, d3, d4, d5;
  int s0, w0, s1, w1, s2, w2, lowest;
  oc_fault_t f;
  d1 = rand_desc(32, 1024, 1);
  d1.threads = 8 * 32;
  d2 = rand_desc(32, 0, 1);
  d2.threads = 64;
  d3 = rand_desc(32, 0, 1);
  d3.threads = 3 * 32;
  d4 = rand_desc(200, 2048, 1);
  d5 = rand_desc(300, 0, 1);
  if (NUM_WARPS < 16) d1.threads = 3 * 32;
  launch_desc(d1, 1'b0, 0);
  launch_desc(d2, 1'b0, 0);
  launch_desc(d3, 1'b0, 0);
  wait_started(d1.tag);
  wait_started(d2.tag);
  wait_started(d3.tag);

  // older fault of the recorded warp replaces, others do not
  f = make_fault(d1.tag, 5 % ((d1.threads + 31) / 32), 20, OC_CAUSE_ILLEGAL, 7, 32'h0000_00F0);
  fault_q[f.sc].push_back(f);
  repeat (4) @(negedge clk);
  lsu_q.push_back(make_fault(
                  d1.tag, 5 % ((d1.threads + 31) / 32), 18, OC_CAUSE_ADDR_RANGE, 5, 32'h0000_0101));
  repeat (2) @(negedge clk);
  f = make_fault(d1.tag, 5 % ((d1.threads + 31) / 32), 25, OC_CAUSE_MISALIGNED, 9, 32'h1);
  fault_q[f.sc].push_back(f);
  f = make_fault(d1.tag, 0, 1, OC_CAUSE_REG_RANGE, 1, 32'h2);
  fault_q[f.sc].push_back(f);
  expect_fault(d1.tag, OC_CAUSE_ADDR_RANGE, 5 % ((d1.threads + 31) / 32), 5, 32'h0000_0101);

  // sequence numbers wrap
  f = make_fault(d2.tag, 1, 3, OC_CAUSE_PC_RANGE, 100, 32'hFFFF_FFFF);
  fault_q[f.sc].push_back(f);
  repeat (3) @(negedge clk);
  f = make_fault(d2.tag, 1, 250, OC_CAUSE_DECERR, 90, 32'h8000_0000);
  lsu_q.push_back(f);
  expect_fault(d2.tag, OC_CAUSE_DECERR, 1, 90, 32'h8000_0000);

  // several warps in one cycle: lowest sub-core, then lowest slot
  repeat (2) @(negedge clk);
  s0 = find_warp_sc(d3.tag, 0, w0);
  s1 = find_warp_sc(d3.tag, 1, w1);
  s2 = find_warp_sc(d3.tag, 2, w2);
  lowest = 0;
  if ({s1[1:0], w1[3:0]} < {s0[1:0], w0[3:0]}) lowest = 1;
  if ({s2[1:0], w2[3:0]} < ((lowest == 1) ? {s1[1:0], w1[3:0]} : {s0[1:0], w0[3:0]})) lowest = 2;
  if (NUM_SUBCORES > 1) begin
    fault_q[s2].push_back(make_fault(d3.tag, 2, 4, OC_CAUSE_STACK_OVF, 12, 32'h4));
    fault_q[s1].push_back(make_fault(d3.tag, 1, 4, OC_CAUSE_ILLEGAL, 11, 32'h2));
    lsu_q.push_back(make_fault(d3.tag, 0, 4, OC_CAUSE_SLVERR, 10, 32'h1));
  end else begin
    fault_q[0].push_back(make_fault(d3.tag, 2, 4, OC_CAUSE_STACK_OVF, 12, 32'h4));
    lsu_q.push_back(make_fault(d3.tag, 1, 4, OC_CAUSE_SLVERR, 11, 32'h2));
    lowest = 1;
  end
  case (lowest)
    0: expect_fault(d3.tag, OC_CAUSE_SLVERR, 0, 10, 32'h1);
    1: expect_fault(d3.tag, (NUM_SUBCORES > 1) ? OC_CAUSE_ILLEGAL : OC_CAUSE_SLVERR, 1, 11, 32'h2);
    default: expect_fault(d3.tag, OC_CAUSE_STACK_OVF, 2, 12, 32'h4);
  endcase

  check_results("faults");

  // APB kill beside a clean CTA
  launch_desc(d4, 1'b0, 0);
  launch_desc(d5, 1'b1, 100);
  wait_started(d4.tag);
  apb_write(OC_REG_KILL_TAG, d4.tag);
  expect_fault(d4.tag, OC_CAUSE_KILLED, 0, 0, 0);
  check_results("kill");
endtask

// ==========================================================================
// Named barriers and the watchdog
// ==========================================================================

task automatic test_barriers();
  desc_t d1, d2, d3, d4;
  int warps1;
  int rel_before[4];
  d1 = rand_desc(32, 0, 1);
  d1.threads = (NUM_WARPS >= 4) ? 100 : 2 * 32 + 4;
  warps1 = (d1.threads + 31) / 32;
  d2 = rand_desc(32, 0, 1);
  d2.threads = 64;
  d3 = rand_desc(32, 0, 1);
  d3.threads = 64;
  launch_desc(d1, 1'b0, 0);
  launch_desc(d2, 1'b0, 0);
  launch_desc(d3, 1'b0, 0);
  wait_started(d1.tag);
  wait_started(d2.tag);
  wait_started(d3.tag);

  // two phases of barrier 1 with count 0, the last warp partial
  for (int phase = 0; phase < 2; phase++) begin
    for (int i = 0; i < warps1; i++) rel_before[i] = releases_of(d1.tag, i);
    for (int i = 0; i < warps1 - 1; i++) begin
      oc_bar_arrive_t a;
      a = make_arrival(d1.tag, i, 1, 0, 32);
      bar_q[a.sc].push_back(a);
      if (phase == 1) repeat (3) @(negedge clk);
    end
    repeat (10) @(negedge clk);
    for (int i = 0; i < warps1; i++) begin
      if (releases_of(d1.tag, i) != rel_before[i]) fail("barrier released early");
    end
    begin
      oc_bar_arrive_t a;
      a = make_arrival(d1.tag, warps1 - 1, 1, 0, d1.threads % 32);
      bar_q[a.sc].push_back(a);
    end
    repeat (10) @(negedge clk);
    for (int i = 0; i < warps1; i++) begin
      if (releases_of(d1.tag, i) != rel_before[i] + 1)
        fail($sformatf("warp %0d not released once", i));
    end
  end
  release_cta(d1.tag);

  // differing counts in one phase
  begin
    oc_bar_arrive_t a;
    // counts compare as encoded, so 0 and the thread count differ
    a = make_arrival(d2.tag, 0, 2, 0, 32);
    bar_q[a.sc].push_back(a);
    repeat (5) @(negedge clk);
    a = make_arrival(d2.tag, 1, 2, 64, 32);
    bar_q[a.sc].push_back(a);
    expect_fault(d2.tag, OC_CAUSE_BAR_MISMATCH, 1, a.pc, a.lanes);
  end

  // sum above the count
  begin
    oc_bar_arrive_t a;
    a = make_arrival(d3.tag, 0, 0, 48, 32);
    bar_q[a.sc].push_back(a);
    repeat (5) @(negedge clk);
    a = make_arrival(d3.tag, 1, 0, 48, 20);
    bar_q[a.sc].push_back(a);
    expect_fault(d3.tag, OC_CAUSE_BAR_MISMATCH, 1, a.pc, a.lanes);
  end
  check_results("barriers");

  // watchdog names the lowest waiting warp and the kill releases it
  apb_write(OC_REG_BAR_WATCHDOG, 32'd60);
  d4 = rand_desc(32, 0, 1);
  d4.threads = (NUM_WARPS >= 4) ? 128 : 64;
  launch_desc(d4, 1'b0, 0);
  wait_started(d4.tag);
  begin
    oc_bar_arrive_t a;
    int             waiter;
    waiter = (NUM_WARPS >= 4) ? 2 : 1;
    a = make_arrival(d4.tag, waiter + 1 < (d4.threads / 32) ? waiter + 1 : waiter, 0, 0, 32);
    bar_q[a.sc].push_back(a);
    repeat (20) @(negedge clk);
    a = make_arrival(d4.tag, waiter, 0, 0, 24);
    bar_q[a.sc].push_back(a);
    rel_before[0] = releases_of(d4.tag, waiter);
    expect_fault(d4.tag, OC_CAUSE_BAR_TIMEOUT, waiter, a.pc, a.lanes);
    repeat (50) @(negedge clk);
    if (all_started(
            d4.tag
        ) == 0 || lc_all_kill_l != '0 && releases_of(
            d4.tag, waiter
        ) != rel_before[0]) begin
      fail("watchdog fired early");
    end
    repeat (60) @(negedge clk);
    if (releases_of(d4.tag, waiter) >= 0 && releases_of(d4.tag, waiter) != rel_before[0] + 1) begin
      fail("waiting warp not released by the kill");
    end
  end
  check_results("watchdog");
  apb_write(OC_REG_BAR_WATCHDOG, OC_BAR_WATCHDOG_RESET);
endtask

`include "oc_launch_tb_barrier.svh"

// ==========================================================================
// Split change and cache invalidation
// ==========================================================================

task automatic test_split();
  desc_t a, b, c;
  logic [31:0] rdata;
  a = rand_desc(64, 4096, 1);
  launch_desc(a, 1'b0, 0);
  b = rand_desc(64, 2 * QUARTER_BYTES, 2);
  launch_desc(b, 1'b1, 50);
  wait_started(a.tag);
  repeat (100) @(negedge clk);
  if (all_started(b.tag) || lc_l1_split_l != 2'd1) fail("split changed with a CTA resident");
  l1_idle = 1'b0;
  release_cta(a.tag);
  repeat (200) @(negedge clk);
  if (lc_l1_split_l != 2'd1) fail("split changed while the L1 was busy");
  l1_idle = 1'b1;
  wait_started(b.tag);
  if (lc_l1_split_l != 2'd2) fail("split not applied");
  c = rand_desc(64, 3 * QUARTER_BYTES, 3);
  c.smem = 3 * QUARTER_BYTES;
  launch_desc(c, 1'b1, 50);
  check_results("split");

  apb_write(OC_REG_CTRL, 32'h1);
  apb_read(OC_REG_CTRL, rdata);
  if (rdata[0] != 1'b1 && !(lc_ic_inval_req_l || lc_l1_inval_req_l))
    fail("CTRL invalidate not busy");
  repeat (40) @(negedge clk);
  apb_expect(OC_REG_CTRL, 32'h0, "CTRL after invalidate");
  if (lc_ic_inval_req_l || lc_l1_inval_req_l) fail("invalidate request left high");
  // back to split 1 for the next scenarios
  a = rand_desc(64, 1024, 1);
  launch_desc(a, 1'b1, 20);
  check_results("split back");
endtask

// ==========================================================================
// Full queues: completions held and the record queue full
// ==========================================================================

task automatic test_backpressure();
  desc_t              d;
  beats_t             b;
  logic        [31:0] count;
  int unsigned        stuck_tag;
  int unsigned        fault_tag;
  oc_fault_t          f;
  // completion stream held: CTAs finish and queue, slots stay held
  done_ready_pct = 0;
  for (int i = 0; i < 8; i++) begin
    d = rand_desc(64, 1024, 1);
    launch_desc(d, 1'b1, 10);
  end
  repeat (800) @(negedge clk);
  if (received.size() != 0) fail("completion sent while tready low");
  done_ready_pct = 60;
  check_results("completion backpressure");

  // record queue full: 16 rejections fill it
  for (int i = 0; i < 16; i++) begin
    d = rand_desc(64, 0, 1);
    b = build_beats(d);
    b[0][51:50] = 2'd0;
    launch(b, 1'b1, 10);
  end
  wait_all_done();
  apb_read(OC_REG_ERR_COUNT, count);
  if (count != 16) fail($sformatf("ERR_COUNT %0d, want 16", count));

  // a faulting CTA drains and frees its warps, only its slot waits
  d = rand_desc(64, 1024, 1);
  fault_tag = d.tag;
  launch_desc(d, 1'b0, 0);
  wait_started(fault_tag);
  f = make_fault(fault_tag, 0, 7, OC_CAUSE_ILLEGAL, 3, 32'h3);
  fault_q[f.sc].push_back(f);
  expect_fault(fault_tag, OC_CAUSE_ILLEGAL, 0, 3, 32'h3);
  repeat (150) @(negedge clk);
  for (int s = 0; s < NUM_SUBCORES; s++) begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      if (warp[s][w].live && warp[s][w].tag == fault_tag) fail("drained warp not freed");
    end
  end
  if (received.exists(fault_tag)) fail("completion rel_before its record was queued");

  // a rejection waits too
  d = rand_desc(64, 0, 1);
  b = build_beats(d);
  b[0][49:43] = 7'd0;
  stuck_tag = d.tag;
  launch(b, 1'b1, 10);
  repeat (50) @(negedge clk);
  if (received.exists(stuck_tag)) fail("rejection completed with the record queue full");
  apb_write(OC_REG_ERR_POP, 32'h0);
  apb_write(OC_REG_ERR_POP, 32'h0);
  wait_done(stuck_tag);
  wait_done(fault_tag);
  // the two popped records are not compared
  begin
    int popped;
    popped = 0;
    foreach (expected[t]) begin
      if (popped < 2 && expected[t].status == OC_DONE_REJECTED && t != stuck_tag) begin
        expected[t].has_record = 1'b0;
        popped++;
      end
    end
  end
  check_results("record queue full");
endtask

// ==========================================================================
// Slow drains
// ==========================================================================

// Killed warps keep loads, stores, refills and shared atomics in flight for
// up to 400 cycles, beside CTAs that finish cleanly.
task automatic test_drain_slow();
  desc_t     d     [4];
  desc_t     clean;
  oc_fault_t f;
  int        warps;
  slow_drain = 1'b1;
  for (int i = 0; i < 4; i++) begin
    d[i]         = rand_desc(32, 1024, 1);
    d[i].threads = (NUM_WARPS >= 16) ? 8 * 32 : 2 * 32;
    d[i].nregs   = 8;
    launch_desc(d[i], 1'b0, 0);
  end
  clean = rand_desc(128, 1024, 1);
  launch_desc(clean, 1'b1, 300);
  for (int i = 0; i < 4; i++) wait_started(d[i].tag);
  warps = (d[0].threads + 31) / 32;

  // faults from a sub-core, the load-store unit, and two at once
  f = make_fault(d[0].tag, warps - 1, 9, OC_CAUSE_ILLEGAL, 30, 32'h0000_0010);
  fault_q[f.sc].push_back(f);
  expect_fault(d[0].tag, OC_CAUSE_ILLEGAL, warps - 1, 30, 32'h0000_0010);
  repeat ($urandom_range(20)) @(negedge clk);
  lsu_q.push_back(make_fault(d[1].tag, 0, 4, OC_CAUSE_DECERR, 6, 32'hFFFF_0000));
  expect_fault(d[1].tag, OC_CAUSE_DECERR, 0, 6, 32'hFFFF_0000);
  f = make_fault(d[2].tag, 1, 2, OC_CAUSE_MISALIGNED, 12, 32'h0000_0001);
  fault_q[f.sc].push_back(f);
  expect_fault(d[2].tag, OC_CAUSE_MISALIGNED, 1, 12, 32'h0000_0001);
  apb_write(OC_REG_KILL_TAG, d[3].tag);
  expect_fault(d[3].tag, OC_CAUSE_KILLED, 0, 0, 0);
  check_results("slow drain");
  slow_drain = 1'b0;
endtask

// The completion stream is held and the record queue is full while a CTA
// drains. Its warps are freed, and only its slot waits.
task automatic test_drain_blocked();
  desc_t       d;
  beats_t      b;
  int unsigned fault_tag;
  int          popped;
  oc_fault_t   f;
  for (int i = 0; i < 16; i++) begin
    d = rand_desc(64, 0, 1);
    b = build_beats(d);
    b[0][49:43] = 7'd0;
    launch(b, 1'b1, 10);
  end
  wait_all_done();
  apb_expect(OC_REG_ERR_COUNT, 32'd16, "ERR_COUNT with the queue full");
  done_ready_pct = 0;
  slow_drain     = 1'b1;

  d              = rand_desc(96, 2048, 1);
  fault_tag      = d.tag;
  launch_desc(d, 1'b0, 0);
  wait_started(fault_tag);
  f = make_fault(fault_tag, 0, 3, OC_CAUSE_ADDR_RANGE, 8, 32'h0000_0F00);
  lsu_q.push_back(f);
  expect_fault(fault_tag, OC_CAUSE_ADDR_RANGE, 0, 8, 32'h0000_0F00);
  repeat (500) @(negedge clk);
  for (int s = 0; s < NUM_SUBCORES; s++) begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      if (warp[s][w].live && warp[s][w].tag == fault_tag) fail("blocked drain kept a warp");
    end
  end
  foreach (smem_owner[g]) begin
    if (smem_owner[g] >= 0) fail("blocked drain kept its shared memory");
  end
  if (received.exists(fault_tag)) fail("completion sent with the stream held");
  apb_expect(OC_REG_ERR_COUNT, 32'd16, "ERR_COUNT while the slot waits");

  // one record read makes room, then the stream opens
  apb_write(OC_REG_ERR_POP, 32'h0);
  repeat (20) @(negedge clk);
  if (received.exists(fault_tag)) fail("completion sent with the stream held");
  done_ready_pct = 60;
  wait_done(fault_tag);
  slow_drain = 1'b0;
  popped     = 0;
  foreach (expected[t]) begin
    if (popped < 1 && expected[t].status == OC_DONE_REJECTED) begin
      expected[t].has_record = 1'b0;
      popped++;
    end
  end
  check_results("drain with queues full");
endtask

// A CTA that takes every register granule and the whole shared range of the
// split is killed while its rows are being zeroed. It is released within the
// drain bound without starting a warp, and the next CTA of the same size gets
// every slot, granule and shared row back, each zeroed once.
task automatic test_kill_in_setup();
  int unsigned delays[3];
  desc_t       d;
  desc_t       next;
  delays[0] = $urandom_range(120, 80);
  delays[1] = $urandom_range(350, 250);
  delays[2] = $urandom_range(650, 550);
  foreach (delays[i]) begin
    d         = rand_desc(32, 0, 1);
    d.threads = (NUM_WARPS >= 32) ? 1024 : NUM_WARPS * 32;
    d.nregs   = 64;
    d.smem    = QUARTER_BYTES;
    launch_desc(d, 1'b0, 0);
    repeat (delays[i]) @(negedge clk);
    apb_write(OC_REG_KILL_TAG, d.tag);
    expect_fault(d.tag, OC_CAUSE_KILLED, 0, 0, 0);
    next     = d;
    next.tag = next_tag++;
    launch_desc(next, 1'b1, 20);
    wait_started(next.tag);
    check_results($sformatf("kill in setup after %0d cycles", delays[i]));
  end
endtask

// A kill lands while warps wait at a barrier. The waiting warps are released
// once and freed, and the next CTA in the slot finds the barrier empty.
task automatic test_kill_at_barrier();
  desc_t          d;
  desc_t          next;
  oc_bar_arrive_t a;
  int             rel_before[2];
  d         = rand_desc(32, 0, 1);
  d.threads = (NUM_WARPS >= 4) ? 4 * 32 : 2 * 32;
  launch_desc(d, 1'b0, 0);
  wait_started(d.tag);
  for (int i = 0; i < 2; i++) rel_before[i] = releases_of(d.tag, i);
  a = make_arrival(d.tag, 0, 5, 0, 32);
  bar_q[a.sc].push_back(a);
  repeat (6) @(negedge clk);
  if (NUM_WARPS >= 4) begin
    a = make_arrival(d.tag, 1, 5, 0, 32);
    bar_q[a.sc].push_back(a);
    repeat (6) @(negedge clk);
  end
  if (releases_of(d.tag, 0) != rel_before[0]) fail("barrier released before the kill");
  apb_write(OC_REG_KILL_TAG, d.tag);
  expect_fault(d.tag, OC_CAUSE_KILLED, 0, 0, 0);
  repeat (4) @(negedge clk);
  if (releases_of(d.tag, 0) >= 0 && releases_of(d.tag, 0) != rel_before[0] + 1) begin
    fail("waiting warp not released once by the kill");
  end
  check_results("kill at a barrier");

  // same barrier in the next CTA: one phase with every warp
  next         = rand_desc(32, 0, 1);
  next.threads = 2 * 32;
  launch_desc(next, 1'b0, 0);
  wait_started(next.tag);
  for (int i = 0; i < 2; i++) rel_before[i] = releases_of(next.tag, i);
  a = make_arrival(next.tag, 0, 5, 0, 32);
  bar_q[a.sc].push_back(a);
  repeat (6) @(negedge clk);
  if (releases_of(next.tag, 0) != rel_before[0]) fail("stale barrier count after a kill");
  a = make_arrival(next.tag, 1, 5, 0, 32);
  bar_q[a.sc].push_back(a);
  repeat (6) @(negedge clk);
  for (int i = 0; i < 2; i++) begin
    if (releases_of(next.tag, i) != rel_before[i] + 1) fail("barrier after a kill not released");
  end
  release_cta(next.tag);
  check_results("barrier after a kill");
endtask

// ==========================================================================
// Reset in the middle of traffic
// ==========================================================================

task automatic test_reset_mid_traffic();
  logic  [31:0] status;
  desc_t        d;
  for (int i = 0; i < 4; i++) begin
    d = rand_desc(64, 1024, 1);
    launch_desc(d, 1'b0, 0);
  end
  repeat (50) @(negedge clk);
  reset_with_traffic(1'b0);
  check_results("after reset in traffic");
  apb_read(OC_REG_STATUS, status);
  if (status != 0) fail($sformatf("STATUS %h after reset", status));
  reset_with_traffic(1'b1);
  apb_expect(OC_REG_ERR_COUNT, 32'd0, "ERR_COUNT after reset");
endtask

// ==========================================================================
// Sequence
// ==========================================================================

initial begin
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  next_tag = 32'h100;
  cycle    = 0;
  errors   = 0;
  idle_inputs();
  // An edge on the reset applies it asynchronously from the start.
  rst_n = 1'b1;
  #1;
  rst_n = 1'b0;
  repeat (5) @(negedge clk);
  rst_n = 1'b1;
  test_registers();
  test_counters();
  test_random_good(30, 1);
  test_rejects();
  test_wait_for_room();
  test_faults();
  test_barriers();
  test_barrier_same_cycle();
  test_barrier_in_setup();
  test_watchdog_sweep();
  test_split();
  test_backpressure();
  test_drain_slow();
  test_drain_blocked();
  test_kill_in_setup();
  if ($test$plusargs("kill_at_barrier")) test_kill_at_barrier();
  test_random_good(20, 1);
  test_reset_mid_traffic();
  $display("drain max %0d cycles over %0d killed CTAs, last busy warp to last warp freed",
           drain_max, drain_count);
  if (errors == 0) $display("PASS oc_launch_tb seed %0d", seed);
  else $display("FAIL oc_launch_tb seed %0d: %0d errors", seed, errors);
  $finish;
end

initial begin
  #(CLK_HALF * 2 * 400000);
  $display("FAIL oc_launch_tb: timeout");
  $finish;
end
