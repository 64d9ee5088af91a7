// ============================================================================
// oc_launch_tb.sv : unit testbench of the launch and containment unit
// ============================================================================

module oc_launch_tb
  import oc_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned WARP_SLOTS   = 16,
    parameter int unsigned ARRAY_KB     = 128
);

  localparam int unsigned NUM_WARPS = NUM_SUBCORES * WARP_SLOTS;
  localparam int unsigned QUARTER_BYTES = ARRAY_KB * 256;
  localparam int unsigned ROWS_PER_QUARTER = QUARTER_BYTES / 128;
  localparam int CLK_HALF = 5;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                                                clk;
  logic                                                rst_n;
  logic                                                s_axis_cta_tvalid;
  logic                                                s_axis_cta_tready;
  logic           [OC_AXIS_DATA_W-1:0]                 s_axis_cta_tdata;
  logic                                                s_axis_cta_tlast;
  logic                                                m_axis_done_tvalid;
  logic                                                m_axis_done_tready;
  logic           [OC_AXIS_DATA_W-1:0]                 m_axis_done_tdata;
  logic                                                s_apb_psel;
  logic                                                s_apb_penable;
  logic                                                s_apb_pwrite;
  logic           [ OC_APB_ADDR_W-1:0]                 s_apb_paddr;
  logic           [ OC_APB_DATA_W-1:0]                 s_apb_pwdata;
  logic           [               3:0]                 s_apb_pstrb;
  logic           [               2:0]                 s_apb_pprot;
  logic                                                s_apb_pready;
  logic           [ OC_APB_DATA_W-1:0]                 s_apb_prdata;
  logic                                                s_apb_pslverr;
  logic                                                irq;
  logic                                                lc_all_cta_cfg_valid_l;
  oc_cta_t                                             lc_all_cta_cfg_slot_l;
  oc_cta_cfg_t                                         lc_all_cta_cfg_l;
  logic           [  OC_CTA_SLOTS-1:0]                 lc_all_kill_l;
  logic           [              15:0]                 lc_all_starve_bound_l;
  logic           [               7:0]                 lc_l1_atom_retry_l;
  logic           [  NUM_SUBCORES-1:0]                 lc_sc_warp_init_valid_l;
  oc_warp_init_t  [  NUM_SUBCORES-1:0]                 lc_sc_warp_init_l;
  logic           [  NUM_SUBCORES-1:0]                 lc_sc_warp_free_valid_l;
  oc_wslot_t      [  NUM_SUBCORES-1:0]                 lc_sc_warp_free_wslot_l;
  logic           [  NUM_SUBCORES-1:0]                 lc_sc_rf_zero_valid_l;
  oc_rf_zero_t    [  NUM_SUBCORES-1:0]                 lc_sc_rf_zero_l;
  logic           [  NUM_SUBCORES-1:0]                 sc_lc_rf_zero_ready_w;
  logic           [  NUM_SUBCORES-1:0]                 sc_lc_retire_valid_i;
  oc_wslot_t      [  NUM_SUBCORES-1:0]                 sc_lc_retire_wslot_i;
  logic           [  NUM_SUBCORES-1:0][WARP_SLOTS-1:0] sc_lc_warp_busy_i;
  logic           [  NUM_SUBCORES-1:0]                 sc_lc_bar_valid_i;
  oc_bar_arrive_t [  NUM_SUBCORES-1:0]                 sc_lc_bar_i;
  logic           [  NUM_SUBCORES-1:0][WARP_SLOTS-1:0] lc_sc_bar_release_l;
  logic           [  NUM_SUBCORES-1:0]                 sc_lc_fault_valid_i;
  oc_fault_t      [  NUM_SUBCORES-1:0]                 sc_lc_fault_i;
  logic                                                lsu_lc_fault_valid_m;
  oc_fault_t                                           lsu_lc_fault_m;
  logic           [  NUM_SUBCORES-1:0]                 sc_lc_issued_i;
  logic           [  NUM_SUBCORES-1:0]                 sc_lc_fp32_busy_e1;
  logic                                                lsu_lc_smem_pass_m;
  logic                                                l1_lc_hit_m;
  logic                                                l1_lc_miss_m;
  logic                                                lc_ic_inval_req_l;
  logic                                                ic_lc_inval_done_f1;
  logic                                                lc_l1_zero_valid_l;
  logic           [ OC_SMEM_ROW_W-1:0]                 lc_l1_zero_row_l;
  logic                                                l1_lc_zero_ready_m;
  logic           [               1:0]                 lc_l1_split_l;
  logic                                                lc_l1_inval_req_l;
  logic                                                l1_lc_inval_done_m;
  logic                                                l1_lc_idle_m;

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
      .s_apb_pprot            (s_apb_pprot),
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
      .sc_lc_bar_valid_i      (sc_lc_bar_valid_i),
      .sc_lc_bar_i            (sc_lc_bar_i),
      .lc_sc_bar_release_l    (lc_sc_bar_release_l),
      .sc_lc_fault_valid_i    (sc_lc_fault_valid_i),
      .sc_lc_fault_i          (sc_lc_fault_i),
      .lsu_lc_fault_valid_m   (lsu_lc_fault_valid_m),
      .lsu_lc_fault_m         (lsu_lc_fault_m),
      .sc_lc_issued_i         (sc_lc_issued_i),
      .sc_lc_fp32_busy_e1     (sc_lc_fp32_busy_e1),
      .lsu_lc_smem_pass_m     (lsu_lc_smem_pass_m),
      .l1_lc_hit_m            (l1_lc_hit_m),
      .l1_lc_miss_m           (l1_lc_miss_m),
      .lc_ic_inval_req_l      (lc_ic_inval_req_l),
      .ic_lc_inval_done_f1    (ic_lc_inval_done_f1),
      .lc_l1_zero_valid_l     (lc_l1_zero_valid_l),
      .lc_l1_zero_row_l       (lc_l1_zero_row_l),
      .l1_lc_zero_ready_m     (l1_lc_zero_ready_m),
      .lc_l1_split_l          (lc_l1_split_l),
      .lc_l1_inval_req_l      (lc_l1_inval_req_l),
      .l1_lc_inval_done_m     (l1_lc_inval_done_m),
      .l1_lc_idle_m           (l1_lc_idle_m)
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
  // Descriptor generation and reference checks
  // ==========================================================================

  typedef struct {
    int unsigned tag;
    int unsigned threads;
    int unsigned nregs;
    int unsigned split;
    int unsigned smem;
    int unsigned entry_pc;
    int unsigned code_bytes;
  } desc_t;

  typedef logic [63:0] beats_t[$];

  function automatic beats_t build_beats(desc_t d);
    beats_t b;
    b = {};
    b.push_back({12'd0, 2'(d.split), 7'(d.nregs), 11'(d.threads), 32'(d.tag)});
    b.push_back({16'(d.entry_pc), 16'd3, 16'd2, 16'd1});
    b.push_back({16'd0, 16'd64, 15'd0, 17'(d.smem)});
    b.push_back({16'd0, 48'h0000_1000_0000});
    b.push_back({44'd0, 20'(d.code_bytes)});
    for (int g = 0; g < 4; g++) begin
      b.push_back({14'd0, 1'b1, 1'b1, 48'h0000_2000_0000 + 48'(g) * 48'h100_0000});
      b.push_back({32'd0, 32'h0010_0000});
    end
    b.push_back({16'd0, 48'h0000_3000_0000});
    return b;
  endfunction

  // Independent check of a descriptor in the order of the specification
  function automatic oc_cause_e ref_cause(beats_t b);
    logic bad;
    int unsigned threads, nregs, split, smem, warps, per_sc;
    longint unsigned base;
    if (b.size() != OC_DESC_BEATS) return OC_CAUSE_REJ_LENGTH;
    bad     = 1'b0;
    threads = b[0][42:32];
    nregs   = b[0][49:43];
    split   = b[0][51:50];
    smem    = b[2][16:0];
    bad |= b[0][63:52] != 0 || threads == 0 || threads > 1024 || nregs == 0 || nregs > 64
        || split == 0;
    bad |= b[1][63:48] >= (b[4][19:0] / 8);
    bad |= b[2][31:17] != 0 || b[2][63:48] != 0 || (b[2][47:32] % 32) != 0;
    bad |= b[3][63:48] != 0 || (b[3][47:0] % 128) != 0;
    bad |= b[4][63:20] != 0 || (b[4][19:0] % 8) != 0 || b[4][19:0] < 8 || b[4][19:0] > 524280;
    for (int g = 0; g < 4; g++) begin
      base = b[5+2*g][47:0];
      bad |= b[5+2*g][63:50] != 0 || (base % 128) != 0 || b[6+2*g][63:32] != 0;
      bad |= (base + longint'(b[6+2*g][31:0])) > (64'd1 << 48);
    end
    bad |= b[13][63:48] != 0 || (b[13][47:0] % 128) != 0;
    if (bad) return OC_CAUSE_REJ_FIELD;
    warps  = (threads + 31) / 32;
    per_sc = (warps + NUM_SUBCORES - 1) / NUM_SUBCORES;
    if (warps > NUM_WARPS) return OC_CAUSE_REJ_CAPACITY;
    if (per_sc * ((nregs + 7) / 8) > 64) return OC_CAUSE_REJ_CAPACITY;
    if (smem > split * QUARTER_BYTES) return OC_CAUSE_REJ_CAPACITY;
    return OC_CAUSE_NONE;
  endfunction

  // ==========================================================================
  // Expected results
  // ==========================================================================

  typedef struct {
    oc_done_status_e status;
    oc_cause_e       cause;
    logic            has_record;
    int unsigned     warp;
    int unsigned     pc_bytes;
    int unsigned     lanes;
  } expect_t;

  typedef struct {
    logic        auto_retire;
    int unsigned run;
  } plan_t;

  expect_t     expected [int unsigned];
  plan_t       plan     [int unsigned];
  oc_done_t    received [int unsigned];
  int unsigned warps_of [int unsigned];
  int unsigned next_tag;

  // ==========================================================================
  // Sub-core, L1 and cache models
  // ==========================================================================

  typedef struct {
    logic        live;       // initialized and not freed
    logic        retired;
    int unsigned tag;
    int unsigned cta;
    int unsigned cta_warp;
    longint      retire_at;
    longint      idle_at;    // busy drops after a kill
    logic        released;
  } warp_t;

  warp_t warp[NUM_SUBCORES][WARP_SLOTS];
  int unsigned epoch[NUM_SUBCORES][WARP_SLOTS];
  int gran_owner[NUM_SUBCORES][OC_GRANULES];
  int smem_owner[ARRAY_KB];  // granule to CTA slot, -1 free
  int unsigned cta_tag[OC_CTA_SLOTS];
  int zero_rows[NUM_SUBCORES][OC_RF_BANKS * 128];
  int smem_rows[4096];
  int ready_pct;
  int done_ready_pct;
  logic l1_idle;
  int l1_inval_delay;
  int ic_inval_delay;
  int pending_inits;
  oc_cta_cfg_t last_cfg;
  int last_cfg_slot;
  int inits_seen;
  int bar_release_count[NUM_SUBCORES][WARP_SLOTS];
  logic [1:0] split_seen;

  // scenario-driven queues
  oc_bar_arrive_t bar_q[NUM_SUBCORES][$];
  longint bar_sent_at[NUM_SUBCORES];
  oc_fault_t fault_q[NUM_SUBCORES][$];
  oc_fault_t lsu_q[$];

  int ev_issued;
  int ev_hits;

  // drain of killed CTAs
  localparam int DRAIN_LIMIT = 64;
  logic   slow_drain;
  logic   kill_seen      [OC_CTA_SLOTS];
  logic   drain_open     [OC_CTA_SLOTS];
  logic   freed_now      [OC_CTA_SLOTS];
  longint drain_start    [OC_CTA_SLOTS];
  int     drain_max;
  int     drain_count;

  // CTAs killed before all their warps started
  logic   admit_killed   [OC_CTA_SLOTS];
  int     unstarted_frees[OC_CTA_SLOTS];
  longint last_free      [OC_CTA_SLOTS];

  initial begin
    foreach (gran_owner[s, g]) gran_owner[s][g] = -1;
    foreach (smem_owner[g]) smem_owner[g] = -1;
    foreach (epoch[s, w]) epoch[s][w] = 0;
    foreach (warp[s, w]) warp[s][w] = '{default: 0};
    foreach (zero_rows[s, r]) zero_rows[s][r] = 0;
    foreach (smem_rows[r]) smem_rows[r] = 0;
    foreach (bar_release_count[s, w]) bar_release_count[s][w] = 0;
    ready_pct      = 70;
    done_ready_pct = 80;
    l1_idle        = 1'b1;
    l1_inval_delay = -1;
    ic_inval_delay = -1;
    inits_seen     = 0;
    split_seen     = 2'd1;
    ev_issued      = 0;
    ev_hits        = 0;
    slow_drain     = 1'b0;
    drain_max      = 0;
    drain_count    = 0;
    foreach (kill_seen[c]) begin
      kill_seen[c]       = 1'b0;
      drain_open[c]      = 1'b0;
      freed_now[c]       = 1'b0;
      drain_start[c]     = 0;
      admit_killed[c]    = 1'b0;
      unstarted_frees[c] = 0;
      last_free[c]       = 0;
    end
  end

  // Work that a killed warp still has in flight, standing in for the other
  // units. A shared atomic's remaining passes are aborted, a refill is dropped
  // when it returns, and a load or store waits for its AXI response.
  function automatic int unsigned drain_hold();
    if (!slow_drain) return $urandom_range(40, 1);
    case ($urandom_range(
        4
    ))
      0: return 0;
      1: return $urandom_range(4, 1);
      2: return $urandom_range(400, 200);
      3: return $urandom_range(300, 100);
      default: return $urandom_range(60, 1);
    endcase
  endfunction

  // The drain is timed from the later of the kill and the last cycle in which
  // a warp of the CTA was busy, which stands in for its last AXI response, to
  // the free of its last warp.
  function automatic void sample_drain();
    for (int c = 0; c < OC_CTA_SLOTS; c++) begin
      logic busy_any;
      logic live_any;
      busy_any = 1'b0;
      live_any = 1'b0;
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        for (int w = 0; w < WARP_SLOTS; w++) begin
          if (warp[s][w].live && warp[s][w].cta == c) begin
            live_any = 1'b1;
            if (sc_lc_warp_busy_i[s][w]) busy_any = 1'b1;
          end
        end
      end
      if (lc_all_kill_l[c] && !kill_seen[c]) begin
        drain_open[c]  = 1'b1;
        drain_start[c] = cycle;
        // A kill between configuration and the last warp start leaves the
        // remaining warps unstarted.
        if (c == last_cfg_slot && pending_inits > 0) begin
          pending_inits   = 0;
          admit_killed[c] = 1'b1;
          clear_zero_counts();
        end
      end
      kill_seen[c] = lc_all_kill_l[c];
      if (drain_open[c] && busy_any) drain_start[c] = cycle;
      if (drain_open[c] && freed_now[c] && !live_any && !admit_killed[c]) begin
        int drain;
        drain = int'(cycle - drain_start[c]);
        drain_open[c] = 1'b0;
        drain_count++;
        if (drain > drain_max) drain_max = drain;
        if (drain > DRAIN_LIMIT) fail($sformatf("CTA slot %0d drained in %0d cycles", c, drain));
      end
      freed_now[c] = 1'b0;
    end
  endfunction

  // The drain of a CTA killed in admission ends at its last free, which only
  // its completion marks, because warps that never started are not tracked.
  function automatic void close_admit_drain(int c);
    int drain;
    drain = int'(last_free[c] - drain_start[c]);
    admit_killed[c] = 1'b0;
    drain_open[c] = 1'b0;
    drain_count++;
    if (drain > drain_max) drain_max = drain;
    $display(
        "CTA slot %0d killed in admission: released %0d cycles after its kill, %0d warps freed unstarted",
        c, drain, unstarted_frees[c]);
    if (drain > DRAIN_LIMIT) begin
      fail($sformatf("CTA slot %0d killed in admission drained in %0d cycles", c, drain));
    end
    if (unstarted_frees[c] > int'(warps_of[cta_tag[c]])) fail("unstarted warps freed twice");
  endfunction

  function automatic int find_warp_sc(int unsigned tag, int unsigned cta_warp, output int slot);
    for (int s = 0; s < NUM_SUBCORES; s++) begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if (warp[s][w].live && warp[s][w].tag == tag && warp[s][w].cta_warp == cta_warp) begin
          slot = w;
          return s;
        end
      end
    end
    slot = -1;
    return -1;
  endfunction

  // Inputs are driven at the falling edge and sampled one time unit later, so
  // a sampled handshake is the one that completes at the next rising edge.
  always @(negedge clk) begin
    if (!rst_n) begin
      sc_lc_rf_zero_ready_w = '0;
      sc_lc_retire_valid_i  = '0;
      sc_lc_retire_wslot_i  = '0;
      sc_lc_warp_busy_i     = '0;
      sc_lc_bar_valid_i     = '0;
      sc_lc_fault_valid_i   = '0;
      lsu_lc_fault_valid_m  = 1'b0;
      m_axis_done_tready    = 1'b0;
      l1_lc_zero_ready_m    = 1'b0;
      ic_lc_inval_done_f1   = 1'b0;
      l1_lc_inval_done_m    = 1'b0;
      sc_lc_issued_i        = '0;
      sc_lc_fp32_busy_e1    = '0;
      lsu_lc_smem_pass_m    = 1'b0;
      l1_lc_hit_m           = 1'b0;
      l1_lc_miss_m          = 1'b0;
    end else begin
      // ---- drive ----
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        int pick;
        sc_lc_rf_zero_ready_w[s] = ($urandom_range(99) < ready_pct);
        pick = -1;
        for (int w = 0; w < WARP_SLOTS; w++) begin
          if (pick < 0 && warp[s][w].live && !warp[s][w].retired
              && plan[warp[s][w].tag].auto_retire && cycle >= warp[s][w].retire_at
              && !lc_all_kill_l[warp[s][w].cta])
            pick = w;
        end
        sc_lc_retire_valid_i[s] = (pick >= 0);
        sc_lc_retire_wslot_i[s] = (pick >= 0) ? OC_WSLOT_W'(pick) : '0;
        if (pick >= 0) warp[s][pick].retired = 1'b1;
        for (int w = 0; w < WARP_SLOTS; w++) begin
          sc_lc_warp_busy_i[s][w] = warp[s][w].live && !warp[s][w].retired
              && !(lc_all_kill_l[warp[s][w].cta] && cycle >= warp[s][w].idle_at);
        end
        if (bar_q[s].size() != 0) bar_sent_at[s] = cycle;
        sc_lc_bar_valid_i[s]   = (bar_q[s].size() != 0);
        sc_lc_bar_i[s]         = (bar_q[s].size() != 0) ? bar_q[s].pop_front() : '0;
        sc_lc_fault_valid_i[s] = (fault_q[s].size() != 0);
        sc_lc_fault_i[s]       = (fault_q[s].size() != 0) ? fault_q[s].pop_front() : '0;
        sc_lc_issued_i[s]      = ($urandom_range(3) == 0);
        sc_lc_fp32_busy_e1[s]  = 1'b0;
      end
      lsu_lc_fault_valid_m = (lsu_q.size() != 0);
      lsu_lc_fault_m       = (lsu_q.size() != 0) ? lsu_q.pop_front() : '0;
      l1_lc_hit_m          = ($urandom_range(4) == 0);
      m_axis_done_tready   = ($urandom_range(99) < done_ready_pct);
      l1_lc_zero_ready_m   = ($urandom_range(99) < ready_pct);
      l1_lc_idle_m         = l1_idle;
      l1_lc_inval_done_m   = (l1_inval_delay == 0);
      ic_lc_inval_done_f1  = (ic_inval_delay == 0);
      if (l1_inval_delay >= 0) l1_inval_delay--;
      if (ic_inval_delay >= 0) ic_inval_delay--;

      #1;
      // ---- sample ----
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        if (sc_lc_issued_i[s]) ev_issued++;
        if (lc_sc_rf_zero_valid_l[s] && sc_lc_rf_zero_ready_w[s]) begin
          zero_rows[s][{lc_sc_rf_zero_l[s].loc.bank, lc_sc_rf_zero_l[s].loc.row}]++;
        end
        if (lc_sc_warp_init_valid_l[s]) sample_init(s, lc_sc_warp_init_l[s]);
        if (lc_sc_warp_free_valid_l[s]) sample_free(s, int'(lc_sc_warp_free_wslot_l[s]));
        for (int w = 0; w < WARP_SLOTS; w++) begin
          if (lc_sc_bar_release_l[s][w]) begin
            bar_release_count[s][w]++;
            if (!warp[s][w].live) fail($sformatf("release of free warp %0d.%0d", s, w));
          end
        end
      end
      if (l1_lc_hit_m) ev_hits++;
      if (lc_l1_zero_valid_l && l1_lc_zero_ready_m) smem_rows[lc_l1_zero_row_l]++;
      sample_drain();
      if (lc_all_cta_cfg_valid_l) sample_cfg();
      if (m_axis_done_tvalid && m_axis_done_tready) sample_done(m_axis_done_tdata);
      if (lc_l1_inval_req_l && l1_inval_delay < 0 && !l1_lc_inval_done_m) begin
        l1_inval_delay = $urandom_range(6, 1);
      end
      if (lc_ic_inval_req_l && ic_inval_delay < 0 && !ic_lc_inval_done_f1) begin
        ic_inval_delay = $urandom_range(6, 1);
      end
      if (lc_l1_split_l != split_seen) begin
        for (int s = 0; s < NUM_SUBCORES; s++) begin
          for (int w = 0; w < WARP_SLOTS; w++) begin
            if (warp[s][w].live) fail("split changed while a warp is resident");
          end
        end
        split_seen = lc_l1_split_l;
      end
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        for (int w = 0; w < WARP_SLOTS; w++) begin
          if (warp[s][w].live && lc_all_kill_l[warp[s][w].cta] && warp[s][w].idle_at == 0) begin
            warp[s][w].idle_at = cycle + drain_hold();
          end
        end
      end
    end
  end

  // ---- rows zeroed since the last configuration ----
  function automatic void clear_zero_counts();
    foreach (zero_rows[s, r]) zero_rows[s][r] = 0;
    foreach (smem_rows[r]) smem_rows[r] = 0;
  endfunction

  // ---- configuration broadcast: snapshot and check the zeroed rows ----
  int smem_expect_base;
  int smem_expect_rows;

  function automatic void sample_cfg();
    int slot;
    int base;
    int rows;
    slot = int'(lc_all_cta_cfg_slot_l);
    base = int'(lc_all_cta_cfg_l.smem_row_base);
    rows = int'(lc_all_cta_cfg_l.smem_rows);
    if (pending_inits != 0) fail("configuration before the previous CTA's inits");
    last_cfg              = lc_all_cta_cfg_l;
    last_cfg_slot         = slot;
    cta_tag[slot]         = lc_all_cta_cfg_l.desc.tag;
    pending_inits         = int'(warps_of[lc_all_cta_cfg_l.desc.tag]);
    unstarted_frees[slot] = 0;

    // Killed in setup: its zeroing may be cut short, and no warp starts.
    if (lc_all_kill_l[slot]) begin
      pending_inits      = 0;
      admit_killed[slot] = 1'b1;
      clear_zero_counts();
      for (int g = base / 8; g < (base + rows) / 8; g++) begin
        if (smem_owner[g] >= 0) fail($sformatf("shared granule %0d reused while owned", g));
        smem_owner[g] = slot;
      end
      return;
    end

    if (rows != ((lc_all_cta_cfg_l.desc.smem_bytes + 1023) / 1024) * 8) fail("shared rows");
    if (base + rows > int'(lc_all_cta_cfg_l.desc.split) * ROWS_PER_QUARTER) begin
      fail("shared range beyond the split");
    end
    for (int r = 0; r < 4096; r++) begin
      int want;
      want = (r >= base && r < base + rows) ? 1 : 0;
      if (smem_rows[r] != want) begin
        fail($sformatf("shared row %0d zeroed %0d times, want %0d", r, smem_rows[r], want));
        break;
      end
      smem_rows[r] = 0;
    end
    for (int g = base / 8; g < (base + rows) / 8; g++) begin
      if (smem_owner[g] >= 0) fail($sformatf("shared granule %0d reused while owned", g));
      smem_owner[g] = slot;
    end
  endfunction

  // ---- warp start: placement, map and zeroed rows ----
  function automatic void sample_init(int s, oc_warp_init_t init);
    int                 w;
    int unsigned        threads;
    int unsigned        last;
    int unsigned        granules;
    logic        [31:0] live;
    w        = int'(init.wslot);
    threads  = last_cfg.desc.threads;
    last     = (threads - 1) / 32;
    granules = (last_cfg.desc.nregs + 7) / 8;
    live     = (init.cta_warp == last && threads % 32 != 0) ? (32'd1 << (threads % 32)) - 1 : '1;
    if (admit_killed[last_cfg_slot] && int'(init.cta) == last_cfg_slot) begin
      fail($sformatf("warp %0d.%0d started after its CTA was killed in admission", s, w));
      return;
    end
    if (pending_inits <= 0) fail("warp init without configuration");
    pending_inits--;
    if (w >= WARP_SLOTS) fail("warp slot out of range");
    if (warp[s][w].live) fail($sformatf("init of live warp %0d.%0d", s, w));
    if (int'(init.cta) != last_cfg_slot) fail("init CTA slot");
    if (int'(init.cta_warp) % NUM_SUBCORES != s) fail("warp not round-robin");
    if (init.cta_warp > last) fail("warp index beyond the CTA");
    if (init.pc != last_cfg.desc.entry_pc) fail("init pc");
    if (init.nregs != last_cfg.desc.nregs) fail("init nregs");
    if (init.live != live) fail($sformatf("init live %h want %h", init.live, live));
    if (int'(init.epoch) != epoch[s][w] % 16)
      fail($sformatf("epoch %0d want %0d", init.epoch, epoch[s][w] % 16));
    for (int s2 = 0; s2 < NUM_SUBCORES; s2++) begin
      for (int w2 = 0; w2 < WARP_SLOTS; w2++) begin
        if (warp[s2][w2].live && warp[s2][w2].tag == last_cfg.desc.tag
            && warp[s2][w2].cta_warp == init.cta_warp)
          fail("warp index started twice");
      end
    end
    for (int k = 0; k < int'(granules); k++) begin
      int g;
      g = int'(init.granules[k]);
      if (gran_owner[s][g] >= 0) fail($sformatf("granule %0d.%0d shared", s, g));
      gran_owner[s][g] = s * WARP_SLOTS + w;
      for (int bank = 0; bank < 4; bank++) begin
        for (int half = 0; half < 2; half++) begin
          int idx;
          idx = bank * 128 + 2 * g + half;
          if (zero_rows[s][idx] != 1)
            fail(
                $sformatf(
                "row b%0d r%0d of sc %0d zeroed %0d times", bank, 2 * g + half, s, zero_rows[s][idx]
                ));
          zero_rows[s][idx] = 0;
        end
      end
    end
    warp[s][w] = '{
        live: 1'b1,
        retired: 1'b0,
        tag: last_cfg.desc.tag,
        cta: int'(init.cta),
        cta_warp: int'(init.cta_warp),
        retire_at: cycle + plan[last_cfg.desc.tag].run + $urandom_range(30),
        idle_at: 0,
        released: 1'b0
    };
    inits_seen++;
    if (pending_inits == 0) begin
      for (int s2 = 0; s2 < NUM_SUBCORES; s2++) begin
        for (int r = 0; r < OC_RF_BANKS * 128; r++) begin
          if (zero_rows[s2][r] != 0) begin
            fail($sformatf("row %0d of sc %0d zeroed outside the allocation", r, s2));
            zero_rows[s2][r] = 0;
          end
        end
      end
    end
  endfunction

  function automatic void sample_free(int s, int w);
    if (!warp[s][w].live) begin
      int owner;
      owner = -1;
      for (int c = 0; c < OC_CTA_SLOTS; c++) if (admit_killed[c]) owner = c;
      if (owner < 0) begin
        fail($sformatf("free of idle warp %0d.%0d", s, w));
        return;
      end
      unstarted_frees[owner]++;
      for (int g = 0; g < ARRAY_KB; g++) if (smem_owner[g] == owner) smem_owner[g] = -1;
      last_free[owner] = cycle;
      epoch[s][w]++;
      return;
    end
    last_free[warp[s][w].cta] = cycle;
    for (int g = 0; g < OC_GRANULES; g++)
    if (gran_owner[s][g] == s * WARP_SLOTS + w) gran_owner[s][g] = -1;
    for (int g = 0; g < ARRAY_KB; g++) if (smem_owner[g] == warp[s][w].cta) smem_owner[g] = -1;
    warp[s][w].live = 1'b0;
    freed_now[warp[s][w].cta] = 1'b1;
    epoch[s][w]++;
  endfunction

  function automatic void sample_done(logic [63:0] data);
    oc_done_t d;
    d = data;
    if (received.exists(d.tag)) fail($sformatf("second completion for tag %0d", d.tag));
    received[d.tag] = d;
    for (int c = 0; c < OC_CTA_SLOTS; c++) begin
      if (admit_killed[c] && cta_tag[c] == d.tag) close_admit_drain(c);
    end
    for (int s = 0; s < NUM_SUBCORES; s++) begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if (warp[s][w].live && warp[s][w].tag == d.tag)
          fail("completion before every warp was freed");
      end
    end
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic axis_send(beats_t beats, int gap_max);
    for (int i = 0; i < beats.size(); i++) begin
      logic accepted;
      repeat ($urandom_range(gap_max)) @(negedge clk);
      s_axis_cta_tvalid = 1'b1;
      s_axis_cta_tdata  = beats[i];
      s_axis_cta_tlast  = (i == beats.size() - 1);
      do begin
        #1;
        accepted = s_axis_cta_tready;
        @(negedge clk);
      end while (!accepted);
      s_axis_cta_tvalid = 1'b0;
      s_axis_cta_tdata  = '0;
      s_axis_cta_tlast  = 1'b0;
    end
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic slverr);
    s_apb_psel    = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = write;
    s_apb_paddr   = addr;
    s_apb_pwdata  = wdata;
    s_apb_pstrb   = 4'hF;
    @(negedge clk);
    s_apb_penable = 1'b1;
    #1;
    if (!s_apb_pready) fail("pready low");
    rdata  = s_apb_prdata;
    slverr = s_apb_pslverr;
    @(negedge clk);
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    logic        slverr;
    apb(1'b1, addr, wdata, rdata, slverr);
    if (slverr) fail($sformatf("slverr on write to %h", addr));
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    logic slverr;
    apb(1'b0, addr, '0, rdata, slverr);
    if (slverr) fail($sformatf("slverr on read of %h", addr));
  endtask

  task automatic apb_expect(logic [11:0] addr, logic [31:0] want, string name);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    if (rdata !== want) fail($sformatf("%s = %h, want %h", name, rdata, want));
  endtask

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================

  function automatic desc_t rand_desc(int unsigned max_threads, int unsigned max_smem, int split);
    desc_t d;
    d.tag        = next_tag++;
    d.threads    = $urandom_range(max_threads, 1);
    d.nregs      = $urandom_range(64, 1);
    d.split      = split;
    d.smem       = (max_smem == 0) ? 0 : $urandom_range(max_smem);
    d.code_bytes = 8 * $urandom_range(4096, 1);
    d.entry_pc   = $urandom_range(d.code_bytes / 8 - 1);
    return d;
  endfunction

  // Queue a descriptor with its expected result; good ones use the plan.
  task automatic launch(beats_t beats, logic auto_retire, int unsigned run);
    int unsigned tag;
    oc_cause_e   cause;
    tag = beats[0][31:0];
    cause = ref_cause(beats);
    plan[tag] = '{auto_retire: auto_retire, run: run};
    warps_of[tag] = (int'(beats[0][42:32]) + 31) / 32;
    if (cause == OC_CAUSE_NONE) begin
      expected[tag] = '{
          status: OC_DONE_OK,
          cause: OC_CAUSE_NONE,
          has_record: 1'b0,
          warp: 0,
          pc_bytes: 0,
          lanes: 0
      };
    end else begin
      expected[tag] = '{
          status: OC_DONE_REJECTED,
          cause: cause,
          has_record: 1'b1,
          warp: 0,
          pc_bytes: 0,
          lanes: 0
      };
    end
    axis_send(beats, 2);
  endtask

  task automatic launch_desc(desc_t d, logic auto_retire, int unsigned run);
    launch(build_beats(d), auto_retire, run);
  endtask

  function automatic logic all_started(int unsigned tag);
    int count;
    count = 0;
    for (int s = 0; s < NUM_SUBCORES; s++) begin
      for (int w = 0; w < WARP_SLOTS; w++) if (warp[s][w].live && warp[s][w].tag == tag) count++;
    end
    return count == int'(warps_of[tag]);
  endfunction

  task automatic wait_started(int unsigned tag);
    int guard;
    guard = 0;
    while (!all_started(
        tag
    )) begin
      @(negedge clk);
      if (++guard > 20000) begin
        fail($sformatf("tag %0d never started", tag));
        return;
      end
    end
  endtask

  task automatic wait_done(int unsigned tag);
    int guard;
    guard = 0;
    while (!received.exists(
        tag
    )) begin
      @(negedge clk);
      if (++guard > 50000) begin
        fail($sformatf("tag %0d never completed", tag));
        return;
      end
    end
  endtask

  task automatic wait_all_done();
    foreach (expected[t]) wait_done(t);
  endtask

  // Retire every warp of a held CTA
  function automatic void release_cta(int unsigned tag);
    plan[tag].auto_retire = 1'b1;
    for (int s = 0; s < NUM_SUBCORES; s++) begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if (warp[s][w].live && warp[s][w].tag == tag)
          warp[s][w].retire_at = cycle + $urandom_range(20);
      end
    end
  endfunction

  function automatic oc_fault_t make_fault(int unsigned tag, int unsigned cta_warp, int seq,
                                           oc_cause_e cause, int pc, int lanes);
    oc_fault_t f;
    int        s;
    int        w;
    s = find_warp_sc(tag, cta_warp, w);
    if (s < 0) fail($sformatf("no warp %0d of tag %0d", cta_warp, tag));
    f       = '0;
    f.cta   = OC_CTA_W'(warp[s][w].cta);
    f.sc    = OC_SC_W'(s);
    f.wslot = OC_WSLOT_W'(w);
    f.seq   = OC_SEQ_W'(seq);
    f.pc    = OC_PC_W'(pc);
    f.cause = cause;
    f.lanes = lanes;
    return f;
  endfunction

  function automatic void expect_fault(int unsigned tag, oc_cause_e cause, int unsigned warp_idx,
                                       int unsigned pc, int unsigned lanes);
    expected[tag] = '{
        status: OC_DONE_FAULT,
        cause: cause,
        has_record: 1'b1,
        warp: warp_idx,
        pc_bytes: pc * 8,
        lanes: lanes
    };
  endfunction

  function automatic oc_bar_arrive_t make_arrival(int unsigned tag, int unsigned cta_warp,
                                                  int bar_id, int count, int threads);
    oc_bar_arrive_t a;
    int             s;
    int             w;
    s         = find_warp_sc(tag, cta_warp, w);
    a         = '0;
    a.cta     = OC_CTA_W'(warp[s][w].cta);
    a.sc      = OC_SC_W'(s);
    a.wslot   = OC_WSLOT_W'(w);
    a.bar_id  = OC_BAR_W'(bar_id);
    a.count   = OC_BAR_COUNT_W'(count);
    a.threads = 6'(threads);
    // a BAR PC per warp and barrier, executing lanes from the top down
    a.pc      = oc_pc_t'(16 + 4 * cta_warp + bar_id);
    a.lanes   = (threads >= 32) ? '1 : ~(oc_lane_mask_t'('1) >> threads);
    return a;
  endfunction

  function automatic int releases_of(int unsigned tag, int unsigned cta_warp);
    int s;
    int w;
    s = find_warp_sc(tag, cta_warp, w);
    return (s < 0) ? -1 : bar_release_count[s][w];
  endfunction

  // Compare completions and pop every record through APB
  task automatic check_results(string name);
    expect_t        want_rec[int unsigned];
    logic    [31:0] count;
    wait_all_done();
    foreach (expected[t]) begin
      if (received.exists(t)) begin
        if (received[t].status != expected[t].status || received[t].cause != expected[t].cause) begin
          fail($sformatf(
               "%s: tag %0d completion %s/%0d, want %s/%0d",
               name,
               t,
               received[t].status.name(),
               received[t].cause,
               expected[t].status.name(),
               expected[t].cause
               ));
        end
        if (received[t].reserved != 0 || received[t].reserved_status != 0)
          fail("completion reserved bits");
      end
      if (expected[t].has_record) want_rec[t] = expected[t];
    end
    apb_read(OC_REG_ERR_COUNT, count);
    if (count != want_rec.size())
      fail($sformatf("%s: %0d records, want %0d", name, count, want_rec.size()));
    while (count != 0) begin
      logic [31:0] tag, info, pc, lanes;
      apb_read(OC_REG_ERR_TAG, tag);
      apb_read(OC_REG_ERR_INFO, info);
      apb_read(OC_REG_ERR_PC, pc);
      apb_read(OC_REG_ERR_LANES, lanes);
      apb_write(OC_REG_ERR_POP, 32'd1);
      if (!want_rec.exists(tag)) begin
        fail($sformatf("%s: unexpected record for tag %0d", name, tag));
      end else begin
        if (info[12:8] != want_rec[tag].cause || info[4:0] != want_rec[tag].warp
            || pc != want_rec[tag].pc_bytes || lanes != want_rec[tag].lanes) begin
          fail($sformatf(
               "%s: record tag %0d warp %0d cause %0d pc %h lanes %h, want %0d %0d %h %h",
               name,
               tag,
               info[4:0],
               info[12:8],
               pc,
               lanes,
               want_rec[tag].warp,
               want_rec[tag].cause,
               want_rec[tag].pc_bytes,
               want_rec[tag].lanes
               ));
        end
        if (info[31:13] != 0 || info[7:5] != 0) fail("record info reserved bits");
        want_rec.delete(tag);
      end
      apb_read(OC_REG_ERR_COUNT, count);
    end
    apb_expect(OC_REG_ERR_TAG, 32'd0, "ERR_TAG when empty");
    expected.delete();
    received.delete();
    $display("%s: done at cycle %0d, %0d errors so far", name, cycle, errors);
  endtask

  `include "oc_launch_tb_tests.svh"

endmodule
