// ============================================================================
// oc_icache_tb.sv : four-port instruction-cache random testbench
// ============================================================================

module oc_icache_tb
  import oc_pkg::*;
#(
    parameter int unsigned PORTS = OC_IC_PORTS
);

  localparam int unsigned VWARPS = 4;
  localparam int unsigned HOT_SETS = 4;
  localparam int unsigned HOT_TAGS = 8;
  localparam int unsigned COLD_LINES = 16;
  localparam int unsigned POOL = HOT_SETS * HOT_TAGS + COLD_LINES;
  localparam int unsigned WAIT_LIMIT = 20000;
  localparam int unsigned ORPHAN_LIMIT = 2000;
  localparam logic [OC_ADDR_W-1:0] CODE_BASE = 48'h0000_7a30_0000;

  // virtual warp states
  localparam int VW_IDLE = 0;
  localparam int VW_QUEUED = 1;
  localparam int VW_PIPE = 2;
  localparam int VW_WAIT = 3;
  localparam int VW_REPLAY = 4;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  logic               [PORTS-1:0] fe_ic_req_valid_f0;
  oc_ic_req_t         [PORTS-1:0] fe_ic_req_f0;
  logic               [PORTS-1:0] ic_fe_req_ready_f0;
  logic               [PORTS-1:0] ic_fe_rsp_valid_f1;
  oc_ic_rsp_t         [PORTS-1:0] ic_fe_rsp_f1;
  logic                           ic_fe_fill_valid_f1;
  oc_ic_fill_t                    ic_fe_fill_f1;
  logic                           ic_l1_refill_valid_f1;
  oc_ic_refill_req_t              ic_l1_refill_f1;
  logic                           l1_ic_refill_ready_a;
  logic                           l1_ic_beat_valid_a;
  oc_ic_refill_beat_t             l1_ic_beat_a;
  logic                           lc_ic_inval_req_l;
  logic                           ic_lc_inval_done_f1;

  oc_icache #(
      .NUM_PORTS(PORTS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_ic_req_valid_f0   (fe_ic_req_valid_f0),
      .fe_ic_req_f0         (fe_ic_req_f0),
      .ic_fe_req_ready_f0   (ic_fe_req_ready_f0),
      .ic_fe_rsp_valid_f1   (ic_fe_rsp_valid_f1),
      .ic_fe_rsp_f1         (ic_fe_rsp_f1),
      .ic_fe_fill_valid_f1  (ic_fe_fill_valid_f1),
      .ic_fe_fill_f1        (ic_fe_fill_f1),
      .ic_l1_refill_valid_f1(ic_l1_refill_valid_f1),
      .ic_l1_refill_f1      (ic_l1_refill_f1),
      .l1_ic_refill_ready_a (l1_ic_refill_ready_a),
      .l1_ic_beat_valid_a   (l1_ic_beat_valid_a),
      .l1_ic_beat_a         (l1_ic_beat_a),
      .lc_ic_inval_req_l    (lc_ic_inval_req_l),
      .ic_lc_inval_done_f1  (ic_lc_inval_done_f1)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Memory image
  // ==========================================================================

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = x ^ (x >> 30);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 27);
    x = x * 64'h94D0_49BB_1331_11EB;
    x = x ^ (x >> 31);
    return x;
  endfunction

  function automatic logic [OC_SECTOR_W-1:0] image_sector(int unsigned gen, oc_line_addr_t line,
                                                          int unsigned sector);
    logic [OC_SECTOR_W-1:0] data;
    for (int i = 0; i < 4; i++) begin
      data[i*64+:64] = mix64({line, 5'(sector), 2'(i)} ^ (64'(gen) << 50));
    end
    return data;
  endfunction

  oc_line_addr_t pool[POOL];

  initial begin
    for (int s = 0; s < HOT_SETS; s++) begin
      for (int t = 0; t < HOT_TAGS; t++) begin
        pool[s*HOT_TAGS+t] = oc_line_addr_t'(CODE_BASE >> OC_LINE_OFS_W) + oc_line_addr_t'(s) +
            oc_line_addr_t'(t * 64);
      end
    end
    for (int i = 0; i < COLD_LINES; i++) begin
      pool[HOT_SETS*HOT_TAGS+i] = oc_line_addr_t'(CODE_BASE >> OC_LINE_OFS_W) +
          oc_line_addr_t'(10 + i) + oc_line_addr_t'((i % 3) * 64);
    end
  end

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  typedef struct {
    int          vw;
    oc_addr_t    addr;
    int unsigned gen;
    longint      cycle;
  } lookup_t;

  typedef struct {
    int unsigned   entry;
    oc_line_addr_t line;
    int unsigned   gen;
    longint        accept_cycle;
    longint        ready_cycle;
    int unsigned   beats_sent;
    logic          err;
    logic          decerr;
    logic          inject;
    int unsigned   inject_beat;
    logic [1:0]    inject_resp;
  } refill_t;

  typedef struct {
    oc_line_addr_t line;
    logic          err;
    logic          decerr;
  } fill_t;

  longint      cycle;
  int unsigned gen;
  int          errors;
  logic        traffic_on;

  int          vw_state         [PORTS] [VWARPS];
  oc_addr_t    vw_addr          [PORTS] [VWARPS];
  longint      vw_since         [PORTS] [VWARPS];
  logic        vw_orphan        [PORTS] [VWARPS];
  lookup_t     pipe             [PORTS] [     $];
  refill_t     refills          [    $];
  fill_t       fills            [    $];
  int          req_vw           [PORTS];
  logic        req_taken        [PORTS];

  // invalidate driver
  logic        inval_active;
  logic        inval_done_seen;
  longint      inval_start;
  longint      inval_next;
  longint      inval_drop;

  // rates, changed per phase
  int unsigned req_pct;
  int unsigned share_pct;
  int unsigned refill_ready_pct;
  int unsigned beat_pct;
  int unsigned latency_max;
  int unsigned err_pct;

  // statistics
  longint      n_accept;
  longint      n_hit;
  longint      n_miss;
  longint      n_hit_under_miss;
  longint      n_shared;
  longint      n_wait_cycles;
  longint      n_refill;
  longint      n_fill_err;
  longint      n_merge_wake;
  longint      n_inval;
  longint      n_no_way;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic clear_models();
    for (int p = 0; p < PORTS; p++) begin
      pipe[p].delete();
      req_vw[p]    = -1;
      req_taken[p] = 1'b0;
      for (int v = 0; v < VWARPS; v++) vw_state[p][v] = VW_IDLE;
    end
    refills.delete();
    fills.delete();
    inval_active         = 1'b0;
    inval_done_seen      = 1'b0;
    fe_ic_req_valid_f0   = '0;
    fe_ic_req_f0         = '0;
    l1_ic_refill_ready_a = 1'b0;
    l1_ic_beat_valid_a   = 1'b0;
    l1_ic_beat_a         = '0;
    lc_ic_inval_req_l    = 1'b0;
  endtask

  function automatic logic refill_pending(oc_line_addr_t line);
    foreach (refills[i]) if (refills[i].line == line) return 1'b1;
    foreach (fills[i]) if (fills[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic oc_addr_t random_addr();
    oc_line_addr_t line;
    line = pool[$urandom_range(POOL-1)];
    return {line, 2'($urandom_range(3)), 2'($urandom_range(3)), 3'b000};
  endfunction

  // ==========================================================================
  // Drive one cycle
  // ==========================================================================

  task automatic drive();
    // ---- fetch ports ----
    for (int p = 0; p < PORTS; p++) begin
      if (req_taken[p]) fe_ic_req_valid_f0[p] = 1'b0;
      req_taken[p] = 1'b0;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (!fe_ic_req_valid_f0[p] && traffic_on && ($urandom_range(99) < req_pct)) begin
        int pick;
        pick = -1;
        for (int v = 0; v < VWARPS; v++) begin
          if ((pick < 0) && (vw_state[p][v] == VW_REPLAY)) pick = v;
        end
        if (pick < 0) begin
          int start;
          start = $urandom_range(VWARPS - 1);
          for (int k = 0; k < VWARPS; k++) begin
            int v;
            v = (start + k) % VWARPS;
            if ((pick < 0) && (vw_state[p][v] == VW_IDLE)) pick = v;
          end
          if (pick >= 0) begin
            if ((p > 0) && fe_ic_req_valid_f0[0] && ($urandom_range(99) < share_pct)) begin
              vw_addr[p][pick] = {
                fe_ic_req_f0[0].addr[OC_ADDR_W-1:5], 2'($urandom_range(3)), 3'b000
              };
            end else begin
              vw_addr[p][pick] = random_addr();
            end
          end
        end
        if (pick >= 0) begin
          vw_state[p][pick]     = VW_QUEUED;
          req_vw[p]             = pick;
          fe_ic_req_valid_f0[p] = 1'b1;
          fe_ic_req_f0[p].addr  = vw_addr[p][pick];
          fe_ic_req_f0[p].wslot = OC_WSLOT_W'(pick);
        end
      end
    end

    // ---- refill requests and beats ----
    l1_ic_refill_ready_a = ($urandom_range(99) < refill_ready_pct);
    l1_ic_beat_valid_a   = 1'b0;
    l1_ic_beat_a         = '0;
    if ((refills.size() != 0) && ($urandom_range(99) < beat_pct)) begin
      int ready_idx[$];
      for (int i = 0; i < refills.size(); i++) begin
        if (refills[i].ready_cycle <= cycle) ready_idx.push_back(i);
      end
      if (ready_idx.size() != 0) begin
        int i;
        i = ready_idx[$urandom_range(ready_idx.size()-1)];
        l1_ic_beat_valid_a = 1'b1;
        l1_ic_beat_a.entry = OC_IC_MISS_W'(refills[i].entry);
        l1_ic_beat_a.last = (refills[i].beats_sent == OC_AXI_BEATS - 1);
        l1_ic_beat_a.resp = OC_AXI_OKAY;
        if (refills[i].inject && (refills[i].beats_sent == refills[i].inject_beat)) begin
          l1_ic_beat_a.resp = refills[i].inject_resp;
        end
        if (refills[i].inject) begin
          l1_ic_beat_a.data = {8{$urandom()}};
        end else begin
          l1_ic_beat_a.data = image_sector(refills[i].gen, refills[i].line, refills[i].beats_sent);
        end
      end
    end

    // ---- invalidate ----
    if (!inval_active && traffic_on && (cycle >= inval_next)) begin
      inval_active      = 1'b1;
      inval_done_seen   = 1'b0;
      inval_start       = cycle;
      lc_ic_inval_req_l = 1'b1;
      gen++;
      n_inval++;
    end else if (inval_active && inval_done_seen && (cycle >= inval_drop)) begin
      inval_active      = 1'b0;
      lc_ic_inval_req_l = 1'b0;
      inval_next        = cycle + $urandom_range(3000, 800);
    end
  endtask

  // ==========================================================================
  // Sample one cycle
  // ==========================================================================

  task automatic sample ();
    // ---- fill notifications ----
    if (ic_fe_fill_valid_f1) begin
      if (fills.size() == 0) begin
        fail("fill notification without a completed refill");
      end else begin
        fill_t exp;
        exp = fills.pop_front();
        if ((exp.line != ic_fe_fill_f1.line) || (exp.err != ic_fe_fill_f1.err) ||
            (exp.decerr != ic_fe_fill_f1.decerr)) begin
          fail($sformatf(
               "fill line %h err %0d decerr %0d, expected %h %0d %0d",
               ic_fe_fill_f1.line,
               ic_fe_fill_f1.err,
               ic_fe_fill_f1.decerr,
               exp.line,
               exp.err,
               exp.decerr
               ));
        end
      end
      if (ic_fe_fill_f1.err) n_fill_err++;
      for (int p = 0; p < PORTS; p++) begin
        for (int v = 0; v < VWARPS; v++) begin
          if ((vw_state[p][v] == VW_WAIT) && (vw_addr[p][v][OC_ADDR_W-1:OC_LINE_OFS_W] ==
              ic_fe_fill_f1.line)) begin
            vw_state[p][v] = ic_fe_fill_f1.err ? VW_IDLE : VW_REPLAY;
            n_merge_wake++;
          end
        end
      end
    end

    // ---- responses ----
    for (int p = 0; p < PORTS; p++) begin
      if (ic_fe_rsp_valid_f1[p]) begin
        if (pipe[p].size() == 0) begin
          fail($sformatf("port %0d response without a request", p));
        end else begin
          lookup_t lk;
          lk = pipe[p].pop_front();
          if (lk.cycle != cycle - 2)
            fail($sformatf("port %0d response latency %0d", p, cycle - lk.cycle));
          if (ic_fe_rsp_f1[p].wslot != OC_WSLOT_W'(lk.vw))
            fail($sformatf("port %0d wrong warp", p));
          if (ic_fe_rsp_f1[p].hit) begin
            logic [OC_SECTOR_W-1:0] exp;
            exp = image_sector(lk.gen, lk.addr[OC_ADDR_W-1:OC_LINE_OFS_W], lk.addr[6:5]);
            n_hit++;
            if (refills.size() != 0) n_hit_under_miss++;
            if (ic_fe_rsp_f1[p].sector != exp) begin
              fail($sformatf(
                   "port %0d addr %h gen %0d: data %h expected %h",
                   p,
                   lk.addr,
                   lk.gen,
                   ic_fe_rsp_f1[p].sector,
                   exp
                   ));
            end
            vw_state[p][lk.vw] = VW_IDLE;
          end else begin
            n_miss++;
            vw_state[p][lk.vw]  = VW_WAIT;
            vw_since[p][lk.vw]  = cycle;
            vw_orphan[p][lk.vw] = !refill_pending(lk.addr[OC_ADDR_W-1:OC_LINE_OFS_W]);
          end
        end
      end
    end

    // ---- acceptance ----
    for (int p = 0; p < PORTS; p++) begin
      if (fe_ic_req_valid_f0[p] && ic_fe_req_ready_f0[p]) begin
        lookup_t lk;
        lk.vw    = req_vw[p];
        lk.addr  = fe_ic_req_f0[p].addr;
        lk.gen   = gen;
        lk.cycle = cycle;
        pipe[p].push_back(lk);
        vw_state[p][req_vw[p]] = VW_PIPE;
        n_accept++;
        for (int q = 0; q < p; q++) begin
          if (fe_ic_req_valid_f0[q] && ic_fe_req_ready_f0[q] &&
              (fe_ic_req_f0[q].addr[OC_ADDR_W-1:5] == fe_ic_req_f0[p].addr[OC_ADDR_W-1:5])) begin
            n_shared++;
          end
        end
      end else if (fe_ic_req_valid_f0[p]) begin
        n_wait_cycles++;
      end
    end

    // ---- refill requests ----
    if (ic_l1_refill_valid_f1 && l1_ic_refill_ready_a) begin
      refill_t r;
      foreach (refills[i]) begin
        if (refills[i].entry == int'(ic_l1_refill_f1.entry)) fail("refill entry reused in flight");
        if (refills[i].line == ic_l1_refill_f1.line) fail("second refill of a line in flight");
      end
      r.entry        = int'(ic_l1_refill_f1.entry);
      r.line         = ic_l1_refill_f1.line;
      r.gen          = gen;
      r.accept_cycle = cycle;
      r.ready_cycle  = cycle + $urandom_range(latency_max, 1);
      r.beats_sent   = 0;
      r.err          = 1'b0;
      r.decerr       = 1'b0;
      r.inject       = ($urandom_range(99) < err_pct);
      r.inject_beat  = $urandom_range(OC_AXI_BEATS - 1);
      r.inject_resp  = $urandom_range(1) ? OC_AXI_DECERR : OC_AXI_SLVERR;
      refills.push_back(r);
      n_refill++;
      for (int p = 0; p < PORTS; p++) begin
        for (int v = 0; v < VWARPS; v++) begin
          if (vw_addr[p][v][OC_ADDR_W-1:OC_LINE_OFS_W] == r.line) vw_orphan[p][v] = 1'b0;
        end
      end
    end

    // ---- beats ----
    if (l1_ic_beat_valid_a) begin
      foreach (refills[i]) begin
        if (refills[i].entry == int'(l1_ic_beat_a.entry)) begin
          refills[i].beats_sent++;
          if (l1_ic_beat_a.resp[1]) refills[i].err = 1'b1;
          if (l1_ic_beat_a.resp == OC_AXI_DECERR) refills[i].decerr = 1'b1;
          if (l1_ic_beat_a.last) begin
            fill_t f;
            f.line   = refills[i].line;
            f.err    = refills[i].err;
            f.decerr = refills[i].decerr;
            fills.push_back(f);
            refills.delete(i);
          end
          break;
        end
      end
    end

    // ---- invalidate done ----
    if (ic_lc_inval_done_f1) begin
      if (!inval_active || inval_done_seen) fail("unexpected invalidate done");
      foreach (refills[i]) begin
        if (refills[i].accept_cycle < inval_start)
          fail("invalidate done with an old refill in flight");
      end
      inval_done_seen = 1'b1;
      inval_drop      = cycle + $urandom_range(12);
    end

    for (int p = 0; p < PORTS; p++) begin
      if (u_dut.u_miss.lk_alloc_f1[p].alloc && !u_dut.u_miss.lk_alloc_f1[p].has_way) n_no_way++;
    end

    // ---- hang check ----
    // A miss answered while no refill of its line is visible must be followed
    // by a refill request for that line.
    for (int p = 0; p < PORTS; p++) begin
      for (int v = 0; v < VWARPS; v++) begin
        if ((vw_state[p][v] == VW_WAIT) && vw_orphan[p][v] && (cycle - vw_since[p][v] > ORPHAN_LIMIT)) begin
          fail($sformatf(
               "port %0d warp %0d: miss on line %h without a refill",
               p,
               v,
               vw_addr[p][v][OC_ADDR_W-1:OC_LINE_OFS_W]
               ));
          vw_orphan[p][v] = 1'b0;
        end
        if ((vw_state[p][v] == VW_WAIT) && (cycle - vw_since[p][v] > WAIT_LIMIT)) begin
          fail($sformatf(
               "port %0d warp %0d waits for line %h since %0d",
               p,
               v,
               vw_addr[p][v][OC_ADDR_W-1:OC_LINE_OFS_W],
               vw_since[p][v]
               ));
          vw_state[p][v] = VW_IDLE;
        end
      end
    end

    for (int p = 0; p < PORTS; p++) req_taken[p] = fe_ic_req_valid_f0[p] && ic_fe_req_ready_f0[p];
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Inputs change one time unit after the falling edge; outputs, including
  // ready, are sampled one time unit later, before the rising edge.
  task automatic step();
    drive();
    #1;
    sample ();
    cycle++;
    @(negedge clk);
  endtask

  task automatic run_cycles(longint count);
    repeat (count) step();
  endtask

  function automatic logic quiet();
    for (int p = 0; p < PORTS; p++) begin
      if (fe_ic_req_valid_f0[p] || (pipe[p].size() != 0)) return 1'b0;
      for (int v = 0; v < VWARPS; v++) begin
        if (vw_state[p][v] != VW_IDLE) return 1'b0;
      end
    end
    return (refills.size() == 0) && (fills.size() == 0) && !inval_active;
  endfunction

  // Stop new lookups, finish replays and refills, and check that nothing hangs.
  task automatic drain();
    longint start;
    traffic_on = 1'b0;
    start      = cycle;
    while (!quiet()) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int v = 0; v < VWARPS; v++) begin
          if (vw_state[p][v] == VW_REPLAY) vw_state[p][v] = VW_IDLE;
        end
      end
      step();
      if (cycle - start > 2 * WAIT_LIMIT) begin
        fail($sformatf(
             "drain does not finish: refills %0d fills %0d inval %0d",
             refills.size(),
             fills.size(),
             inval_active
             ));
        break;
      end
    end
    traffic_on = 1'b1;
  endtask

  // Reset in the middle of traffic; every port holds a request through the reset.
  task automatic reset_phase(int cycles);
    rst_n = 1'b0;
    clear_models();
    fe_ic_req_valid_f0 = '1;
    for (int p = 0; p < PORTS; p++) begin
      fe_ic_req_f0[p].addr  = random_addr();
      fe_ic_req_f0[p].wslot = '0;
      req_vw[p]             = 0;
      vw_state[p][0]        = VW_QUEUED;
      vw_addr[p][0]         = fe_ic_req_f0[p].addr;
    end
    repeat (cycles) begin
      #1;
      if (ic_fe_req_ready_f0 != '0) fail("ready in reset");
      if (ic_l1_refill_valid_f1 || ic_fe_fill_valid_f1 || (ic_fe_rsp_valid_f1 != '0)) begin
        fail("valid output in reset");
      end
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  task automatic set_rates(int unsigned phase);
    unique case (phase % 3)
      0: begin
        req_pct = 70;
        share_pct = 40;
        refill_ready_pct = 80;
        beat_pct = 70;
        latency_max = 40;
        err_pct = 8;
      end
      1: begin
        req_pct = 95;
        share_pct = 20;
        refill_ready_pct = 30;
        beat_pct = 40;
        latency_max = 200;
        err_pct = 15;
      end
      default: begin
        req_pct = 50;
        share_pct = 60;
        refill_ready_pct = 100;
        beat_pct = 100;
        latency_max = 5;
        err_pct = 4;
      end
    endcase
  endtask

  initial begin
    longint phase_cycles;
    if (!$value$plusargs("cycles=%d", phase_cycles)) phase_cycles = 20000;
    cycle      = 0;
    gen        = 1;
    errors     = 0;
    traffic_on = 1'b1;
    inval_next = 1500;
    rst_n      = 1'b0;
    clear_models();
    set_rates(0);

    @(negedge clk);
    reset_phase(4);
    for (int unsigned phase = 0; phase < 6; phase++) begin
      set_rates(phase);
      run_cycles(phase_cycles);
      if (phase == 2) begin
        reset_phase(3);
      end else begin
        drain();
      end
    end

    $display("accepted %0d hits %0d misses %0d hit-under-miss %0d shared %0d stalls %0d", n_accept,
             n_hit, n_miss, n_hit_under_miss, n_shared, n_wait_cycles);
    $display("refills %0d error fills %0d wakeups %0d invalidates %0d refills without a way %0d",
             n_refill, n_fill_err, n_merge_wake, n_inval, n_no_way);
    if ((n_hit_under_miss == 0) || ((PORTS > 1) && (n_shared == 0)) || (n_fill_err == 0) || (n_inval < 3) ||
        (n_miss <= n_refill)) begin
      fail("a required case was not reached");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS oc_icache_tb");
    $finish;
  end

endmodule
