// ============================================================================
// oc_launch_reset_tb.sv : launch unit reset inside descriptor and APB transfers
// ============================================================================

module oc_launch_reset_tb
  import oc_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned WARP_SLOTS   = 16,
    parameter int unsigned ARRAY_KB     = 128
);

  localparam int CLK_HALF = 5;
  localparam int SAMPLE = CLK_HALF - 1;
  localparam int unsigned MAX_THREADS = (NUM_SUBCORES * WARP_SLOTS * 32 > 256) ? 256 :
      NUM_SUBCORES * WARP_SLOTS * 32;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                                               clk;
  logic                                               rst_n;
  logic                                               s_axis_cta_tvalid;
  logic                                               s_axis_cta_tready;
  logic          [OC_AXIS_DATA_W-1:0]                 s_axis_cta_tdata;
  logic                                               s_axis_cta_tlast;
  logic                                               m_axis_done_tvalid;
  logic                                               m_axis_done_tready;
  logic          [OC_AXIS_DATA_W-1:0]                 m_axis_done_tdata;
  logic                                               s_apb_psel;
  logic                                               s_apb_penable;
  logic                                               s_apb_pwrite;
  logic          [ OC_APB_ADDR_W-1:0]                 s_apb_paddr;
  logic          [ OC_APB_DATA_W-1:0]                 s_apb_pwdata;
  logic          [               3:0]                 s_apb_pstrb;
  logic                                               s_apb_pready;
  logic          [ OC_APB_DATA_W-1:0]                 s_apb_prdata;
  logic                                               s_apb_pslverr;
  logic                                               irq;
  logic                                               lc_all_cta_cfg_valid_l;
  oc_cta_t                                            lc_all_cta_cfg_slot_l;
  oc_cta_cfg_t                                        lc_all_cta_cfg_l;
  logic          [  OC_CTA_SLOTS-1:0]                 lc_all_kill_l;
  logic          [              15:0]                 lc_all_starve_bound_l;
  logic          [               7:0]                 lc_l1_atom_retry_l;
  logic          [  NUM_SUBCORES-1:0]                 lc_sc_warp_init_valid_l;
  oc_warp_init_t [  NUM_SUBCORES-1:0]                 lc_sc_warp_init_l;
  logic          [  NUM_SUBCORES-1:0]                 lc_sc_warp_free_valid_l;
  oc_wslot_t     [  NUM_SUBCORES-1:0]                 lc_sc_warp_free_wslot_l;
  logic          [  NUM_SUBCORES-1:0]                 lc_sc_rf_zero_valid_l;
  oc_rf_zero_t   [  NUM_SUBCORES-1:0]                 lc_sc_rf_zero_l;
  logic          [  NUM_SUBCORES-1:0]                 sc_lc_rf_zero_ready_w;
  logic          [  NUM_SUBCORES-1:0]                 sc_lc_retire_valid_i;
  oc_wslot_t     [  NUM_SUBCORES-1:0]                 sc_lc_retire_wslot_i;
  logic          [  NUM_SUBCORES-1:0][WARP_SLOTS-1:0] sc_lc_warp_busy_i;
  logic          [  NUM_SUBCORES-1:0][WARP_SLOTS-1:0] lc_sc_bar_release_l;
  logic                                               lc_ic_inval_req_l;
  logic                                               ic_lc_inval_done_f1;
  logic                                               lc_l1_zero_valid_l;
  logic          [ OC_SMEM_ROW_W-1:0]                 lc_l1_zero_row_l;
  logic                                               l1_lc_zero_ready_m;
  logic          [               1:0]                 lc_l1_split_l;
  logic                                               lc_l1_inval_req_l;
  logic                                               l1_lc_inval_done_m;

  oc_launch #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .WARP_SLOTS  (WARP_SLOTS),
      .ARRAY_KB    (ARRAY_KB)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axis_cta_tvalid      (s_axis_cta_tvalid),
      .s_axis_cta_tready      (s_axis_cta_tready),
      .s_axis_cta_tdata       (s_axis_cta_tdata),
      .s_axis_cta_tlast       (s_axis_cta_tlast),
      .m_axis_done_tvalid     (m_axis_done_tvalid),
      .m_axis_done_tready     (m_axis_done_tready),
      .m_axis_done_tdata      (m_axis_done_tdata),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pprot            (3'b000),
      .s_apb_pready           (s_apb_pready),
      .s_apb_prdata           (s_apb_prdata),
      .s_apb_pslverr          (s_apb_pslverr),
      .irq                    (irq),
      .lc_all_cta_cfg_valid_l (lc_all_cta_cfg_valid_l),
      .lc_all_cta_cfg_slot_l  (lc_all_cta_cfg_slot_l),
      .lc_all_cta_cfg_l       (lc_all_cta_cfg_l),
      .lc_all_kill_l          (lc_all_kill_l),
      .lc_all_starve_bound_l  (lc_all_starve_bound_l),
      .lc_l1_atom_retry_l     (lc_l1_atom_retry_l),
      .lc_sc_warp_init_valid_l(lc_sc_warp_init_valid_l),
      .lc_sc_warp_init_l      (lc_sc_warp_init_l),
      .lc_sc_warp_free_valid_l(lc_sc_warp_free_valid_l),
      .lc_sc_warp_free_wslot_l(lc_sc_warp_free_wslot_l),
      .lc_sc_rf_zero_valid_l  (lc_sc_rf_zero_valid_l),
      .lc_sc_rf_zero_l        (lc_sc_rf_zero_l),
      .sc_lc_rf_zero_ready_w  (sc_lc_rf_zero_ready_w),
      .sc_lc_retire_valid_i   (sc_lc_retire_valid_i),
      .sc_lc_retire_wslot_i   (sc_lc_retire_wslot_i),
      .sc_lc_warp_busy_i      (sc_lc_warp_busy_i),
      .sc_lc_bar_valid_i      ('0),
      .sc_lc_bar_i            ('0),
      .lc_sc_bar_release_l    (lc_sc_bar_release_l),
      .sc_lc_fault_valid_i    ('0),
      .sc_lc_fault_i          ('0),
      .lsu_lc_fault_valid_m   (1'b0),
      .lsu_lc_fault_m         ('0),
      .sc_lc_issued_i         ('0),
      .sc_lc_fp32_busy_e1     ('0),
      .lsu_lc_smem_pass_m     (1'b0),
      .l1_lc_hit_m            (1'b0),
      .l1_lc_miss_m           (1'b0),
      .lc_ic_inval_req_l      (lc_ic_inval_req_l),
      .ic_lc_inval_done_f1    (ic_lc_inval_done_f1),
      .lc_l1_zero_valid_l     (lc_l1_zero_valid_l),
      .lc_l1_zero_row_l       (lc_l1_zero_row_l),
      .l1_lc_zero_ready_m     (l1_lc_zero_ready_m),
      .lc_l1_split_l          (lc_l1_split_l),
      .lc_l1_inval_req_l      (lc_l1_inval_req_l),
      .l1_lc_inval_done_m     (l1_lc_inval_done_m),
      .l1_lc_idle_m           (1'b1)
  );

  // ==========================================================================
  // Clock, cycle count, error count
  // ==========================================================================

  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // ==========================================================================
  // Descriptors
  // ==========================================================================

  typedef logic [63:0] beats_t[$];

  // Tags sit above every field value, so a beat of another field never
  // carries a tag that the test expects.
  int unsigned next_tag;

  function automatic beats_t rand_beats(int unsigned tag);
    beats_t      b;
    int unsigned threads;
    int unsigned nregs;
    int unsigned code_bytes;
    int unsigned entry_pc;
    threads    = $urandom_range(MAX_THREADS, 1);
    nregs      = $urandom_range(64, 1);
    code_bytes = 8 * $urandom_range(4096, 1);
    entry_pc   = $urandom_range(code_bytes / 8 - 1);
    b          = {};
    b.push_back({12'd0, 2'd1, 7'(nregs), 11'(threads), 32'(tag)});
    b.push_back({16'(entry_pc), 16'd3, 16'd2, 16'd1});
    b.push_back({16'd0, 16'd64, 15'd0, 17'($urandom_range(1024))});
    b.push_back({16'd0, 48'h0000_1000_0000});
    b.push_back({44'd0, 20'(code_bytes)});
    for (int g = 0; g < 4; g++) begin
      b.push_back({14'd0, 1'b1, 1'b1, 48'h0000_2000_0000 + 48'(g) * 48'h100_0000});
      b.push_back({32'd0, 32'h0010_0000});
    end
    b.push_back({16'd0, 48'h0000_3000_0000});
    return b;
  endfunction

  // ==========================================================================
  // Sub-core, L1 and cache stand-ins
  // ==========================================================================

  // Warps retire after a run length set per tag, and both caches report an
  // invalidation done one cycle after the request.
  typedef struct {
    logic   live;
    logic   retired;
    longint retire_at;
  } warp_t;

  warp_t       warp           [NUM_SUBCORES] [WARP_SLOTS];
  int unsigned run_of         [int unsigned];
  int unsigned cfg_tag;
  int          done_ready_pct;

  function automatic void clear_warps();
    foreach (warp[s, w]) warp[s][w] = '{live: 1'b0, retired: 1'b0, retire_at: 0};
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      clear_warps();
      sc_lc_rf_zero_ready_w = '0;
      sc_lc_retire_valid_i  = '0;
      sc_lc_retire_wslot_i  = '0;
      sc_lc_warp_busy_i     = '0;
      m_axis_done_tready    = 1'b0;
      l1_lc_zero_ready_m    = 1'b0;
      l1_lc_inval_done_m    = 1'b0;
      ic_lc_inval_done_f1   = 1'b0;
    end else begin
      // ---- drive ----
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        int pick;
        pick = -1;
        for (int w = 0; w < WARP_SLOTS; w++) begin
          if (pick < 0 && warp[s][w].live && !warp[s][w].retired && cycle >= warp[s][w].retire_at)
            pick = w;
        end
        sc_lc_retire_valid_i[s] = (pick >= 0);
        sc_lc_retire_wslot_i[s] = (pick >= 0) ? OC_WSLOT_W'(pick) : '0;
        if (pick >= 0) warp[s][pick].retired = 1'b1;
        for (int w = 0; w < WARP_SLOTS; w++) begin
          sc_lc_warp_busy_i[s][w] = warp[s][w].live && !warp[s][w].retired;
        end
      end
      sc_lc_rf_zero_ready_w = '1;
      l1_lc_zero_ready_m    = 1'b1;
      m_axis_done_tready    = ($urandom_range(99) < done_ready_pct);
      l1_lc_inval_done_m    = lc_l1_inval_req_l;
      ic_lc_inval_done_f1   = lc_ic_inval_req_l;

      // ---- sample ----
      #1;
      if (lc_all_cta_cfg_valid_l) cfg_tag = lc_all_cta_cfg_l.desc.tag;
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        if (lc_sc_warp_init_valid_l[s]) begin
          int w;
          w = int'(lc_sc_warp_init_l[s].wslot);
          warp[s][w] = '{
              live: 1'b1,
              retired: 1'b0,
              retire_at: cycle + (run_of.exists(cfg_tag) ? run_of[cfg_tag] : 10)
          };
        end
        if (lc_sc_warp_free_valid_l[s]) warp[s][int'(lc_sc_warp_free_wslot_l[s])].live = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Port monitor
  // ==========================================================================

  // Handshakes are sampled one time unit before the rising edge, so a reset
  // asserted inside the cycle is seen with the ready outputs it leaves.
  int          beats_taken;
  int          apb_taken;
  logic [63:0] dones       [$];

  always @(negedge clk) begin
    #(SAMPLE);
    if (!rst_n) begin
      if (s_axis_cta_tready || s_apb_pready || m_axis_done_tvalid) fail("port open in reset");
      if (s_axis_cta_tvalid && s_axis_cta_tready) fail("descriptor beat accepted in reset");
      if (s_apb_psel && s_apb_penable && s_apb_pready) fail("APB transfer accepted in reset");
    end else begin
      if (s_axis_cta_tvalid && s_axis_cta_tready) beats_taken++;
      if (s_apb_psel && s_apb_penable && s_apb_pready) apb_taken++;
      if (m_axis_done_tvalid && m_axis_done_tready) dones.push_back(m_axis_done_tdata);
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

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
  endtask

  // Beats from first to last, each held until it is taken
  task automatic axis_send(beats_t beats, int first, int last);
    for (int i = first; i <= last; i++) begin
      logic accepted;
      repeat ($urandom_range(2)) @(negedge clk);
      s_axis_cta_tvalid = 1'b1;
      s_axis_cta_tdata  = beats[i];
      s_axis_cta_tlast  = (i == beats.size() - 1);
      do begin
        #(SAMPLE);
        accepted = s_axis_cta_tready;
        @(negedge clk);
      end while (!accepted);
      s_axis_cta_tvalid = 1'b0;
      s_axis_cta_tdata  = '0;
      s_axis_cta_tlast  = 1'b0;
    end
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    s_apb_psel    = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = write;
    s_apb_paddr   = addr;
    s_apb_pwdata  = wdata;
    s_apb_pstrb   = 4'hF;
    @(negedge clk);
    s_apb_penable = 1'b1;
    #(SAMPLE);
    if (!s_apb_pready) fail($sformatf("wait state on %h", addr));
    if (s_apb_pslverr) fail($sformatf("pslverr on %h", addr));
    rdata = s_apb_prdata;
    @(negedge clk);
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
  endtask

  task automatic apb_expect(logic [11:0] addr, logic [31:0] want, string name);
    logic [31:0] rdata;
    apb(1'b0, addr, '0, rdata);
    if (rdata !== want) fail($sformatf("%s = %h, want %h", name, rdata, want));
  endtask

  task automatic wait_dones(int count);
    int guard;
    guard = 0;
    while (dones.size() < count) begin
      @(negedge clk);
      if (++guard > 20000) begin
        fail($sformatf("%0d of %0d completions after 20000 cycles", dones.size(), count));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Reset inside a descriptor and an APB transfer
  // ==========================================================================

  // A resident CTA runs, a descriptor is cut after a random number of beats
  // and an APB write is cut in its setup or access phase. Both ports offer
  // transfers for the whole reset. In the cycle in which the reset ends the
  // stream offers its next beat and an APB access starts its setup phase.
  // The stream either starts a whole descriptor or, as a master that was not
  // reset would, continues the cut one.
  task automatic reset_inside_transfers(int round);
    beats_t             resident;
    beats_t             cut;
    beats_t             next;
    int                 cut_at;
    logic               in_access;
    logic               continues;
    logic               first_write;
    logic        [31:0] value;
    logic        [31:0] rdata;
    int unsigned        reject_tag;
    int                 want_dones;
    int                 live_at_reset;

    resident                  = rand_beats(next_tag++);
    cut                       = rand_beats(next_tag++);
    next                      = rand_beats(next_tag++);
    cut_at                    = $urandom_range(OC_DESC_BEATS - 1, 1);
    in_access                 = $urandom_range(1);
    continues                 = ($urandom_range(2) == 0);
    first_write               = $urandom_range(1);
    value                     = 32'($urandom_range(16'hFFFF, 1));
    run_of[resident[0][31:0]] = $urandom_range(600, 300);
    run_of[next[0][31:0]]     = $urandom_range(40, 5);

    // ---- traffic before the reset ----
    axis_send(resident, 0, OC_DESC_BEATS - 1);
    repeat ($urandom_range(60)) @(negedge clk);
    axis_send(cut, 0, cut_at - 1);
    s_apb_psel    = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b1;
    s_apb_paddr   = OC_REG_BAR_WATCHDOG;
    s_apb_pwdata  = value;
    s_apb_pstrb   = 4'hF;
    if (in_access) begin
      @(negedge clk);
      s_apb_penable = 1'b1;
    end
    s_axis_cta_tvalid = 1'b1;
    s_axis_cta_tdata  = cut[cut_at];
    s_axis_cta_tlast  = (cut_at == OC_DESC_BEATS - 1);

    // ---- reset inside the cycle, ports still offered ----
    #2;
    live_at_reset = 0;
    foreach (warp[s, w]) live_at_reset += int'(warp[s][w].live && !warp[s][w].retired);
    rst_n = 1'b0;
    dones.delete();
    repeat ($urandom_range(4, 1)) @(negedge clk);
    beats_taken = 0;
    apb_taken = 0;

    // ---- first cycle after the reset ----
    rst_n = 1'b1;
    if (continues) begin
      s_axis_cta_tdata = cut[cut_at];
      s_axis_cta_tlast = (cut_at == OC_DESC_BEATS - 1);
    end else begin
      s_axis_cta_tdata = next[0];
      s_axis_cta_tlast = 1'b0;
    end
    s_apb_penable = 1'b0;
    s_apb_pwrite  = first_write;
    s_apb_paddr   = first_write ? OC_REG_STARVE_BOUND : OC_REG_ID;
    s_apb_pwdata  = value;
    #(SAMPLE);
    if (s_axis_cta_tready) fail("descriptor port ready in the first cycle after reset");
    if (s_apb_pready) fail("pready high in the first cycle after reset");

    // ---- second cycle: the beat is taken, the access completes ----
    @(negedge clk);
    s_apb_penable = 1'b1;
    #(SAMPLE);
    if (!s_axis_cta_tready) fail("descriptor beat not taken in the second cycle after reset");
    if (!s_apb_pready) fail("wait state in the first APB access after reset");
    if (s_apb_pslverr) fail("pslverr in the first APB access after reset");
    if (!first_write && s_apb_prdata != OC_ID_VALUE)
      fail($sformatf("ID %h in the first access after reset", s_apb_prdata));
    @(negedge clk);
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_axis_cta_tvalid = 1'b0;
    s_axis_cta_tlast  = 1'b0;
    if (beats_taken != 1 || apb_taken != 1)
      fail($sformatf(
           "%0d beats and %0d APB transfers in the first two cycles, want 1 and 1",
           beats_taken,
           apb_taken
           ));

    // ---- rest of the stream ----
    if (continues) begin
      if (cut_at < OC_DESC_BEATS - 1) axis_send(cut, cut_at + 1, OC_DESC_BEATS - 1);
      reject_tag = cut[cut_at][31:0];
      axis_send(next, 0, OC_DESC_BEATS - 1);
      want_dones = 2;
    end else begin
      axis_send(next, 1, OC_DESC_BEATS - 1);
      want_dones = 1;
    end
    wait_dones(want_dones);
    repeat (50) @(negedge clk);

    // ---- completions ----
    if (dones.size() != want_dones) begin
      fail($sformatf("round %0d: %0d completions, want %0d", round, dones.size(), want_dones));
    end else begin
      oc_done_t done;
      if (continues) begin
        done = oc_done_t'(dones.pop_front());
        if (done.tag != reject_tag || done.status != OC_DONE_REJECTED
            || done.cause != OC_CAUSE_REJ_LENGTH)
          fail($sformatf(
               "round %0d: continued beats gave tag %h %s/%0d, want %h REJECTED/%0d",
               round,
               done.tag,
               done.status.name(),
               done.cause,
               reject_tag,
               OC_CAUSE_REJ_LENGTH
               ));
      end
      done = oc_done_t'(dones.pop_front());
      if (done.tag != next[0][31:0] || done.status != OC_DONE_OK || done.cause != OC_CAUSE_NONE)
        fail($sformatf(
             "round %0d: completion tag %h %s/%0d, want %h OK",
             round,
             done.tag,
             done.status.name(),
             done.cause,
             next[0][31:0]
             ));
    end

    // ---- registers: the cut write is lost, the first access took effect ----
    apb_expect(OC_REG_BAR_WATCHDOG, OC_BAR_WATCHDOG_RESET, "BAR_WATCHDOG after a cut write");
    apb_expect(OC_REG_STARVE_BOUND, first_write ? 32'(value[15:0]) : 32'(OC_STARVE_BOUND_RESET),
               "STARVE_BOUND after the first access");
    if (continues) begin
      apb_expect(OC_REG_ERR_COUNT, 32'd1, "ERR_COUNT");
      apb_expect(OC_REG_ERR_TAG, reject_tag, "ERR_TAG");
      apb_expect(OC_REG_ERR_INFO, {19'd0, 5'(OC_CAUSE_REJ_LENGTH), 8'd0}, "ERR_INFO");
      apb_expect(OC_REG_ERR_PC, 32'd0, "ERR_PC");
      apb_expect(OC_REG_ERR_LANES, 32'd0, "ERR_LANES");
      apb(1'b1, OC_REG_ERR_POP, 32'd0, rdata);
    end
    apb_expect(OC_REG_ERR_COUNT, 32'd0, "ERR_COUNT at the end of the round");
    apb_expect(OC_REG_STATUS, 32'd0, "STATUS at the end of the round");
    $display("round %0d: %0d warps running, cut after %0d beats, APB %s phase, %s, first %s",
             round, live_at_reset, cut_at, in_access ? "access" : "setup",
             continues ? "cut descriptor continued" : "whole descriptor",
             first_write ? "write" : "read");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int seed;
    int rounds;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
    void'($urandom(seed));
    next_tag       = 32'hA000_0000;
    cycle          = 0;
    errors         = 0;
    cfg_tag        = 0;
    done_ready_pct = 80;
    beats_taken    = 0;
    apb_taken      = 0;
    clear_warps();
    idle_inputs();

    // An edge on the reset applies it asynchronously from the start.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int round = 0; round < rounds; round++) reset_inside_transfers(round);

    if (errors == 0) $display("PASS oc_launch_reset_tb seed %0d", seed);
    else $display("FAIL oc_launch_reset_tb seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #(CLK_HALF * 2 * 2000000);
    $display("FAIL oc_launch_reset_tb: timeout");
    $finish;
  end

endmodule
