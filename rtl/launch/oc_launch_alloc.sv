// ============================================================================
// oc_launch_alloc.sv : admission, CTA slot table and resource release
// ============================================================================

module oc_launch_alloc
  import oc_pkg::*;
  import oc_launch_pkg::*;
#(
    parameter  int unsigned NUM_SUBCORES = 4,
    parameter  int unsigned WARP_SLOTS   = 16,
    parameter  int unsigned ARRAY_KB     = 128,
    localparam int unsigned GRAN_W       = $clog2(3 * ARRAY_KB / 4 + 1),
    localparam int unsigned NUM_WARPS    = NUM_SUBCORES * WARP_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // parsed descriptor
    input  logic                             in_al_desc_valid_l,
    input  oc_desc_t                         in_al_desc_l,
    input  logic     [             7:0]      in_al_smem_granules_l,
    input  logic     [NUM_SUBCORES-1:0][5:0] in_al_sc_warps_l,
    input  logic     [NUM_SUBCORES-1:0][8:0] in_al_sc_granules_l,
    output logic                             al_in_desc_take_l,

    // per-sub-core warp engines
    output logic                                                  al_wp_setup_start_l,
    output oc_cta_t                                               al_wp_setup_cta_l,
    output logic                                                  al_wp_init_start_l,
    output logic                                                  al_wp_abort_l,
    output logic                                                  al_wp_free_start_l,
    output oc_cta_t                                               al_wp_free_cta_l,
    input  logic    [NUM_SUBCORES-1:0]                            wp_al_setup_busy_l,
    input  logic    [NUM_SUBCORES-1:0]                            wp_al_init_busy_l,
    input  logic    [NUM_SUBCORES-1:0]                            wp_al_free_busy_l,
    input  logic    [NUM_SUBCORES-1:0][ $clog2(WARP_SLOTS+1)-1:0] wp_al_free_slots_l,
    input  logic    [NUM_SUBCORES-1:0][$clog2(OC_GRANULES+1)-1:0] wp_al_free_granules_l,

    // shared memory
    output logic [       1:0] al_sm_split_l,
    output logic              al_sm_scan_start_l,
    output logic [GRAN_W-1:0] al_sm_scan_need_l,
    input  logic              sm_al_scan_busy_l,
    input  logic              sm_al_scan_found_l,
    input  logic [GRAN_W-1:0] sm_al_scan_base_l,
    output logic              al_sm_alloc_l,
    output logic              al_sm_abort_l,
    input  logic              sm_al_zero_busy_l,
    output logic              al_sm_free_valid_l,
    output logic [GRAN_W-1:0] al_sm_free_base_l,
    output logic [GRAN_W-1:0] al_sm_free_count_l,

    // CTA membership and warp state
    input logic [OC_CTA_SLOTS-1:0][NUM_WARPS-1:0] cta_member_l,
    input logic [   NUM_WARPS-1:0]                wp_all_alive_l,
    input logic [   NUM_WARPS-1:0]                sc_lc_warp_busy_i,

    // containment
    input  logic [OC_CTA_SLOTS-1:0] ct_al_killed_l,
    input  logic [OC_CTA_SLOTS-1:0] ct_al_settled_l,
    output logic [OC_CTA_SLOTS-1:0] al_all_admit_l,

    // completion queue
    output logic [OC_CTA_SLOTS-1:0] al_dn_push_req_l,
    input  logic [OC_CTA_SLOTS-1:0] dn_al_push_ack_l,

    // CTA table
    output oc_cta_state_e [OC_CTA_SLOTS-1:0]                   al_all_state_l,
    output logic          [OC_CTA_SLOTS-1:0][            31:0] al_all_tag_l,
    output logic          [OC_CTA_SLOTS-1:0][OC_THREADS_W-1:0] al_all_threads_l,

    // CTA configuration broadcast
    output logic        lc_all_cta_cfg_valid_l,
    output oc_cta_t     lc_all_cta_cfg_slot_l,
    output oc_cta_cfg_t lc_all_cta_cfg_l,

    // cache maintenance
    input  logic       ap_al_inval_set_l,
    output logic       al_ap_inval_busy_l,
    output logic       al_ap_desc_wait_l,
    output logic [4:0] al_ap_resident_l,
    output logic [1:0] lc_l1_split_l,
    output logic       lc_l1_inval_req_l,
    input  logic       l1_lc_inval_done_m,
    output logic       lc_ic_inval_req_l,
    input  logic       ic_lc_inval_done_f1,
    input  logic       l1_lc_idle_m
);

  localparam int unsigned ROWS_PER_GRAN = 1024 / OC_LINE_BYTES;

  typedef enum logic [3:0] {
    AD_IDLE        = 4'd0,
    AD_SPLIT_WAIT  = 4'd1,
    AD_SPLIT_INVAL = 4'd2,
    AD_CHECK       = 4'd3,
    AD_SCAN        = 4'd4,
    AD_BLOCKED     = 4'd5,
    AD_SETUP_START = 4'd6,
    AD_SETUP_WAIT  = 4'd7,
    AD_CONFIG      = 4'd8,
    AD_INIT_START  = 4'd9,
    AD_INIT_WAIT   = 4'd10
  } admit_state_e;

  typedef enum logic [1:0] {
    FR_IDLE  = 2'd0,
    FR_START = 2'd1,
    FR_WAIT  = 2'd2
  } free_state_e;

  // ---- CTA table ----
  oc_cta_state_e [OC_CTA_SLOTS-1:0]                   state_q;
  logic          [OC_CTA_SLOTS-1:0][            31:0] tag_q;
  logic          [OC_CTA_SLOTS-1:0][OC_THREADS_W-1:0] threads_q;
  logic          [OC_CTA_SLOTS-1:0][      GRAN_W-1:0] smem_base_q;
  logic          [OC_CTA_SLOTS-1:0][      GRAN_W-1:0] smem_count_q;

  admit_state_e                                       ad_state_q;
  oc_cta_t                                            ad_cta_q;
  logic                                               ad_freed_q;
  logic                                               ad_abort_q;
  logic          [             1:0]                   split_q;
  logic          [OC_CTA_SLOTS-1:0]                   cta_free;
  logic          [OC_CTA_SLOTS-1:0]                   cta_free_onehot;
  oc_cta_t                                            cta_pick;
  logic                                               fits;

  free_state_e                                        fr_state_q;
  oc_cta_t                                            fr_cta_q;
  logic          [OC_CTA_SLOTS-1:0]                   done_normal;
  logic          [OC_CTA_SLOTS-1:0]                   done_drain;
  logic          [OC_CTA_SLOTS-1:0]                   done_any;
  logic          [OC_CTA_SLOTS-1:0]                   done_onehot;
  oc_cta_t                                            done_pick;
  logic                                               free_event;

  logic                                               inval_active_q;
  logic                                               inval_ic_done_q;
  logic                                               inval_l1_done_q;
  logic                                               inval_pending_q;

  // ---- slot search ----
  always_comb begin
    for (int c = 0; c < OC_CTA_SLOTS; c++) cta_free[c] = (state_q[c] == OC_CTA_FREE);
  end
  assign cta_free_onehot = cta_free & (~cta_free + 1'b1);

  always_comb begin
    cta_pick = '0;
    for (int c = 0; c < OC_CTA_SLOTS; c++) if (cta_free_onehot[c]) cta_pick = OC_CTA_W'(c);
  end

  // ---- fit against free resources ----
  always_comb begin
    fits = (cta_free != '0);
    for (int s = 0; s < NUM_SUBCORES; s++) begin
      fits = fits && (7'(wp_al_free_slots_l[s]) >= 7'(in_al_sc_warps_l[s]))
          && (9'(wp_al_free_granules_l[s]) >= in_al_sc_granules_l[s]);
    end
  end

  // ---- admission ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_state_q <= AD_IDLE;
      ad_cta_q   <= '0;
      split_q    <= 2'd1;
      ad_freed_q <= 1'b0;
    end else begin
      case (ad_state_q)
        AD_IDLE: begin
          if (in_al_desc_valid_l && !inval_pending_q) begin
            if (in_al_desc_l.split != split_q) ad_state_q <= AD_SPLIT_WAIT;
            else ad_state_q <= AD_CHECK;
          end
        end
        AD_SPLIT_WAIT: begin
          if (inval_pending_q) begin
            ad_state_q <= AD_IDLE;
          end else if ((cta_free == '1) && l1_lc_idle_m) begin
            split_q    <= in_al_desc_l.split;
            ad_state_q <= AD_SPLIT_INVAL;
          end
        end
        AD_SPLIT_INVAL: if (l1_lc_inval_done_m) ad_state_q <= AD_CHECK;
        AD_CHECK: begin
          if (inval_pending_q) begin
            ad_state_q <= AD_IDLE;
          end else if (fits) begin
            ad_cta_q   <= cta_pick;
            ad_freed_q <= 1'b0;
            if (in_al_smem_granules_l != '0) ad_state_q <= AD_SCAN;
            else ad_state_q <= AD_SETUP_START;
          end
        end
        AD_SCAN: begin
          if (free_event) ad_freed_q <= 1'b1;
          if (!sm_al_scan_busy_l && !al_sm_scan_start_l) begin
            if (sm_al_scan_found_l) ad_state_q <= AD_SETUP_START;
            else if (ad_freed_q || free_event) ad_state_q <= AD_CHECK;
            else ad_state_q <= AD_BLOCKED;
          end
        end
        AD_BLOCKED: if (free_event || inval_pending_q) ad_state_q <= AD_CHECK;
        AD_SETUP_START: ad_state_q <= AD_SETUP_WAIT;
        AD_SETUP_WAIT: begin
          if ((wp_al_setup_busy_l == '0) && !sm_al_zero_busy_l) ad_state_q <= AD_CONFIG;
        end
        AD_CONFIG: ad_state_q <= AD_INIT_START;
        AD_INIT_START: ad_state_q <= AD_INIT_WAIT;
        AD_INIT_WAIT: if (wp_al_init_busy_l == '0) ad_state_q <= AD_IDLE;
        default: ad_state_q <= AD_IDLE;
      endcase
    end
  end

  // ---- kill during setup ----
  // A kill cuts the zeroing short and starts no further warp, and the CTA
  // then drains in RUN. Rows it left unzeroed are safe, because every
  // admission zeroes all the rows it allocates.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ad_abort_q <= 1'b0;
    else
      ad_abort_q <= ct_al_killed_l[ad_cta_q] && (state_q[ad_cta_q] == OC_CTA_SETUP)
          && !al_in_desc_take_l;
  end

  // ---- scan start, one cycle after the fit ----
  logic scan_first_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_first_q <= 1'b0;
    else
      scan_first_q <= (ad_state_q == AD_CHECK) && fits && !inval_pending_q
        && (in_al_smem_granules_l != '0);
  end

  assign al_sm_scan_start_l     = scan_first_q;
  assign al_sm_scan_need_l      = GRAN_W'(in_al_smem_granules_l);
  assign al_sm_alloc_l          = (ad_state_q == AD_SETUP_START) && (in_al_smem_granules_l != '0);
  assign al_sm_split_l          = split_q;
  assign al_wp_setup_start_l    = (ad_state_q == AD_SETUP_START);
  assign al_wp_setup_cta_l      = ad_cta_q;
  assign al_wp_init_start_l     = (ad_state_q == AD_INIT_START);
  assign al_wp_abort_l          = ad_abort_q;
  assign al_sm_abort_l          = ad_abort_q;
  assign al_in_desc_take_l      = (ad_state_q == AD_INIT_WAIT) && (wp_al_init_busy_l == '0);
  assign al_ap_desc_wait_l      = in_al_desc_valid_l;
  assign lc_l1_split_l          = split_q;

  // ---- configuration broadcast ----
  assign lc_all_cta_cfg_valid_l = (ad_state_q == AD_CONFIG);
  assign lc_all_cta_cfg_slot_l  = ad_cta_q;
  always_comb begin
    lc_all_cta_cfg_l = '0;
    lc_all_cta_cfg_l.desc = in_al_desc_l;
    lc_all_cta_cfg_l.smem_row_base = OC_SMEM_ROW_W'(smem_base_q[ad_cta_q]) * OC_SMEM_ROW_W'(ROWS_PER_GRAN);
    lc_all_cta_cfg_l.smem_rows     = OC_SMEM_ROW_W'(smem_count_q[ad_cta_q]) * OC_SMEM_ROW_W'(ROWS_PER_GRAN);
  end

  always_comb begin
    al_all_admit_l = '0;
    al_all_admit_l[ad_cta_q] = (ad_state_q == AD_CONFIG);
  end

  // ---- completion detection ----
  always_comb begin
    for (int c = 0; c < OC_CTA_SLOTS; c++) begin
      done_normal[c] = (state_q[c] == OC_CTA_RUN) && !ct_al_killed_l[c]
          && ((cta_member_l[c] & wp_all_alive_l) == '0);
      done_drain[c] = (state_q[c] == OC_CTA_RUN) && ct_al_killed_l[c] && ct_al_settled_l[c]
          && ((cta_member_l[c] & sc_lc_warp_busy_i) == '0);
    end
  end

  assign done_any    = done_normal | done_drain;
  assign done_onehot = done_any & (~done_any + 1'b1);

  always_comb begin
    done_pick = '0;
    for (int c = 0; c < OC_CTA_SLOTS; c++) if (done_onehot[c]) done_pick = OC_CTA_W'(c);
  end

  // ---- release of warps, registers and shared memory ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_state_q <= FR_IDLE;
      fr_cta_q   <= '0;
    end else begin
      case (fr_state_q)
        FR_IDLE: begin
          if (done_any != '0) begin
            fr_cta_q   <= done_pick;
            fr_state_q <= FR_START;
          end
        end
        FR_START: fr_state_q <= FR_WAIT;
        FR_WAIT:  if (wp_al_free_busy_l == '0) fr_state_q <= FR_IDLE;
        default:  fr_state_q <= FR_IDLE;
      endcase
    end
  end

  assign al_wp_free_start_l = (fr_state_q == FR_START);
  assign al_wp_free_cta_l   = fr_cta_q;
  assign al_sm_free_valid_l = (fr_state_q == FR_START);
  assign al_sm_free_base_l  = smem_base_q[fr_cta_q];
  assign al_sm_free_count_l = smem_count_q[fr_cta_q];
  assign free_event         = (fr_state_q == FR_WAIT) && (wp_al_free_busy_l == '0);

  // ---- CTA table ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < OC_CTA_SLOTS; c++) state_q[c] <= OC_CTA_FREE;
      tag_q        <= '0;
      threads_q    <= '0;
      smem_base_q  <= '0;
      smem_count_q <= '0;
    end else begin
      if (ad_state_q == AD_SETUP_START) begin
        state_q[ad_cta_q]      <= OC_CTA_SETUP;
        tag_q[ad_cta_q]        <= in_al_desc_l.tag;
        threads_q[ad_cta_q]    <= in_al_desc_l.threads;
        smem_base_q[ad_cta_q]  <= (in_al_smem_granules_l != '0) ? sm_al_scan_base_l : '0;
        smem_count_q[ad_cta_q] <= GRAN_W'(in_al_smem_granules_l);
      end
      if (al_in_desc_take_l) state_q[ad_cta_q] <= OC_CTA_RUN;
      if ((fr_state_q == FR_IDLE) && (done_any != '0)) state_q[done_pick] <= OC_CTA_FREEING;
      if (free_event) state_q[fr_cta_q] <= OC_CTA_PUSH;
      for (int c = 0; c < OC_CTA_SLOTS; c++) begin
        if (dn_al_push_ack_l[c]) state_q[c] <= OC_CTA_FREE;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < OC_CTA_SLOTS; c++) al_dn_push_req_l[c] = (state_q[c] == OC_CTA_PUSH);
  end

  assign al_all_state_l   = state_q;
  assign al_all_tag_l     = tag_q;
  assign al_all_threads_l = threads_q;

  // ---- cache invalidation ----
  // An APB request waits for the admission FSM to rest, so a split change and
  // an invalidation never share the L1 request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_pending_q <= 1'b0;
      inval_active_q  <= 1'b0;
      inval_ic_done_q <= 1'b0;
      inval_l1_done_q <= 1'b0;
    end else begin
      if (ap_al_inval_set_l) inval_pending_q <= 1'b1;
      if (inval_pending_q && !inval_active_q && (ad_state_q == AD_IDLE)) begin
        inval_active_q  <= 1'b1;
        inval_ic_done_q <= 1'b0;
        inval_l1_done_q <= 1'b0;
      end
      if (inval_active_q) begin
        if (ic_lc_inval_done_f1) inval_ic_done_q <= 1'b1;
        if (l1_lc_inval_done_m) inval_l1_done_q <= 1'b1;
        if ((inval_ic_done_q || ic_lc_inval_done_f1) && (inval_l1_done_q || l1_lc_inval_done_m)) begin
          inval_active_q  <= 1'b0;
          inval_pending_q <= ap_al_inval_set_l;
        end
      end
    end
  end

  assign lc_ic_inval_req_l = inval_active_q && !inval_ic_done_q;
  assign lc_l1_inval_req_l = (inval_active_q && !inval_l1_done_q) || (ad_state_q == AD_SPLIT_INVAL);
  assign al_ap_inval_busy_l = inval_pending_q || (ad_state_q == AD_SPLIT_INVAL);
  assign al_ap_resident_l = 5'($countones(~cta_free));

endmodule
