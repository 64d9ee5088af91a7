// ============================================================================
// oc_launch.sv : launch and containment unit
// ============================================================================

module oc_launch
  import oc_pkg::*;
  import oc_launch_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned WARP_SLOTS = 16,
    parameter int unsigned ARRAY_KB = 128,
    parameter oc_variant_e VARIANT = OC_BUILD_VARIANT
) (
    input logic clk,
    input logic rst_n,
    input logic s_axis_cta_tvalid,
    output logic s_axis_cta_tready,
    input logic [OC_AXIS_DATA_W-1:0] s_axis_cta_tdata,
    input logic s_axis_cta_tlast,
    output logic m_axis_done_tvalid,
    input logic m_axis_done_tready,
    output logic [OC_AXIS_DATA_W-1:0] m_axis_done_tdata,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [OC_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [OC_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes do not restrict any register.
    input logic [2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic s_apb_pready,
    output logic [OC_APB_DATA_W-1:0] s_apb_prdata,
    output logic s_apb_pslverr,
    output logic irq,
    output logic lc_all_cta_cfg_valid_l,
    output oc_cta_t lc_all_cta_cfg_slot_l,
    output oc_cta_cfg_t lc_all_cta_cfg_l,
    output logic [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    output oc_rec_t [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    output logic [15:0] lc_all_starve_bound_l,
    output logic [7:0] lc_l1_atom_retry_l,
    output logic [NUM_SUBCORES-1:0] lc_sc_warp_init_valid_l,
    output oc_warp_init_t [NUM_SUBCORES-1:0] lc_sc_warp_init_l,
    output logic [NUM_SUBCORES-1:0] lc_sc_warp_free_valid_l,
    output oc_wslot_t [NUM_SUBCORES-1:0] lc_sc_warp_free_wslot_l,
    output logic [NUM_SUBCORES-1:0] lc_sc_rf_zero_valid_l,
    output oc_rf_zero_t [NUM_SUBCORES-1:0] lc_sc_rf_zero_l,
    input logic [NUM_SUBCORES-1:0] sc_lc_rf_zero_ready_w,
    input logic [NUM_SUBCORES-1:0] sc_lc_retire_valid_i,
    input oc_wslot_t [NUM_SUBCORES-1:0] sc_lc_retire_wslot_i,
    input logic [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] sc_lc_warp_busy_i,
    input logic [NUM_SUBCORES-1:0] sc_lc_bar_valid_i,
    input oc_bar_arrive_t [NUM_SUBCORES-1:0] sc_lc_bar_i,
    output logic [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] lc_sc_bar_release_l,
    input logic [NUM_SUBCORES-1:0] sc_lc_fault_valid_i,
    input oc_fault_t [NUM_SUBCORES-1:0] sc_lc_fault_i,
    input logic lsu_lc_fault_valid_m,
    input oc_fault_t lsu_lc_fault_m,
    input logic [NUM_SUBCORES-1:0] sc_lc_issued_i,
    input logic [NUM_SUBCORES-1:0] sc_lc_fp32_busy_e1,
    input logic lsu_lc_smem_pass_m,
    input logic l1_lc_hit_m,
    input logic l1_lc_miss_m,
    output logic lc_ic_inval_req_l,
    input logic ic_lc_inval_done_f1,
    output logic lc_l1_zero_valid_l,
    output logic [OC_SMEM_ROW_W-1:0] lc_l1_zero_row_l,
    input logic l1_lc_zero_ready_m,
    output logic [1:0] lc_l1_split_l,
    output logic lc_l1_inval_req_l,
    input logic l1_lc_inval_done_m,
    input logic l1_lc_idle_m
);

  localparam int unsigned NUM_WARPS = NUM_SUBCORES * WARP_SLOTS;
  localparam int unsigned GRAN_W = $clog2(3 * ARRAY_KB / 4 + 1);
  localparam int unsigned NUM_SOURCES = 2 * NUM_SUBCORES + 2;
  localparam int unsigned RECORD_DEPTH = 16;
  localparam int unsigned RECORD_CNT_W = $clog2(RECORD_DEPTH + 1);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // intake and admission
  logic                                                         in_al_desc_valid_l;
  oc_desc_t                                                     in_al_desc_l;
  logic           [             3:0]                            in_al_granules_l;
  logic           [             7:0]                            in_al_smem_granules_l;
  logic           [NUM_SUBCORES-1:0][                      5:0] in_al_sc_warps_l;
  logic           [NUM_SUBCORES-1:0][                      8:0] in_al_sc_granules_l;
  logic                                                         al_in_desc_take_l;
  logic                                                         in_dn_rej_valid_l;
  logic           [            31:0]                            in_dn_rej_tag_l;
  oc_cause_e                                                    in_dn_rej_cause_l;
  logic                                                         dn_in_rej_ack_l;

  // warp engines
  logic                                                         al_wp_setup_start_l;
  oc_cta_t                                                      al_wp_setup_cta_l;
  logic                                                         al_wp_init_start_l;
  logic                                                         al_wp_abort_l;
  logic                                                         al_wp_free_start_l;
  oc_cta_t                                                      al_wp_free_cta_l;
  logic           [NUM_SUBCORES-1:0]                            wp_al_setup_busy_l;
  logic           [NUM_SUBCORES-1:0]                            wp_al_init_busy_l;
  logic           [NUM_SUBCORES-1:0]                            wp_al_free_busy_l;
  logic           [NUM_SUBCORES-1:0][ $clog2(WARP_SLOTS+1)-1:0] wp_al_free_slots_l;
  logic           [NUM_SUBCORES-1:0][$clog2(OC_GRANULES+1)-1:0] wp_al_free_granules_l;
  logic           [NUM_SUBCORES-1:0][           WARP_SLOTS-1:0] wp_owned_l;
  logic           [NUM_SUBCORES-1:0][           WARP_SLOTS-1:0] wp_alive_l;
  oc_cta_t        [NUM_SUBCORES-1:0][           WARP_SLOTS-1:0] wp_cta_l;
  oc_cta_warp_t   [NUM_SUBCORES-1:0][           WARP_SLOTS-1:0] wp_cta_warp_l;
  logic           [   NUM_WARPS-1:0]                            wp_all_owned_l;
  logic           [   NUM_WARPS-1:0]                            wp_all_alive_l;
  oc_cta_t        [   NUM_WARPS-1:0]                            wp_all_cta_l;
  oc_cta_warp_t   [   NUM_WARPS-1:0]                            wp_all_cta_warp_l;
  logic           [   NUM_WARPS-1:0]                            warp_busy_l;
  logic           [OC_CTA_SLOTS-1:0][            NUM_WARPS-1:0] cta_member_l;

  // shared memory
  logic           [             1:0]                            al_sm_split_l;
  logic                                                         al_sm_scan_start_l;
  logic           [      GRAN_W-1:0]                            al_sm_scan_need_l;
  logic                                                         sm_al_scan_busy_l;
  logic                                                         sm_al_scan_found_l;
  logic           [      GRAN_W-1:0]                            sm_al_scan_base_l;
  logic                                                         al_sm_alloc_l;
  logic                                                         al_sm_abort_l;
  logic                                                         sm_al_zero_busy_l;
  logic                                                         al_sm_free_valid_l;
  logic           [      GRAN_W-1:0]                            al_sm_free_base_l;
  logic           [      GRAN_W-1:0]                            al_sm_free_count_l;

  // CTA table and containment
  oc_cta_state_e  [OC_CTA_SLOTS-1:0]                            al_all_state_l;
  logic           [OC_CTA_SLOTS-1:0][                     31:0] al_all_tag_l;
  logic           [OC_CTA_SLOTS-1:0][         OC_THREADS_W-1:0] al_all_threads_l;
  logic           [OC_CTA_SLOTS-1:0]                            al_all_admit_l;
  logic           [OC_CTA_SLOTS-1:0]                            ct_al_settled_l;
  oc_lc_record_t  [OC_CTA_SLOTS-1:0]                            ct_dn_record_l;
  logic           [OC_CTA_SLOTS-1:0]                            al_dn_push_req_l;
  logic           [OC_CTA_SLOTS-1:0]                            dn_al_push_ack_l;
  logic           [ NUM_SOURCES-1:0]                            src_valid_l;
  oc_lc_fault_t   [ NUM_SOURCES-1:0]                            src_fault_l;
  logic           [NUM_SUBCORES-1:0]                            bw_ct_mismatch_valid_l;
  oc_lc_fault_t   [NUM_SUBCORES-1:0]                            bw_ct_mismatch_l;
  logic                                                         bw_ct_timeout_valid_l;
  oc_lc_fault_t                                                 bw_ct_timeout_l;

  // registers and records
  logic                                                         ap_ct_kill_valid_l;
  logic           [            31:0]                            ap_ct_kill_tag_l;
  logic                                                         ap_al_inval_set_l;
  logic                                                         ap_dn_rec_pop_l;
  logic           [            31:0]                            ap_bw_watchdog_l;
  logic                                                         al_ap_inval_busy_l;
  logic                                                         al_ap_desc_wait_l;
  logic           [             4:0]                            al_ap_resident_l;
  logic                                                         dn_ap_rec_valid_l;
  oc_err_record_t                                               dn_ap_rec_head_l;
  logic           [RECORD_CNT_W-1:0]                            dn_ap_rec_count_l;
  logic                                                         dn_ap_rec_pushed_l;
  logic                                                         dn_ap_rejected_l;

  // ==========================================================================
  // Descriptor intake
  // ==========================================================================

  oc_launch_intake #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .WARP_SLOTS  (WARP_SLOTS),
      .ARRAY_KB    (ARRAY_KB)
  ) u_intake (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axis_cta_tvalid    (s_axis_cta_tvalid),
      .s_axis_cta_tready    (s_axis_cta_tready),
      .s_axis_cta_tdata     (s_axis_cta_tdata),
      .s_axis_cta_tlast     (s_axis_cta_tlast),
      .in_al_desc_valid_l   (in_al_desc_valid_l),
      .in_al_desc_l         (in_al_desc_l),
      .in_al_granules_l     (in_al_granules_l),
      .in_al_smem_granules_l(in_al_smem_granules_l),
      .in_al_sc_warps_l     (in_al_sc_warps_l),
      .in_al_sc_granules_l  (in_al_sc_granules_l),
      .al_in_desc_take_l    (al_in_desc_take_l),
      .in_dn_rej_valid_l    (in_dn_rej_valid_l),
      .in_dn_rej_tag_l      (in_dn_rej_tag_l),
      .in_dn_rej_cause_l    (in_dn_rej_cause_l),
      .dn_in_rej_ack_l      (dn_in_rej_ack_l)
  );

  // ==========================================================================
  // Admission and release
  // ==========================================================================

  oc_launch_alloc #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .WARP_SLOTS  (WARP_SLOTS),
      .ARRAY_KB    (ARRAY_KB)
  ) u_alloc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .in_al_desc_valid_l    (in_al_desc_valid_l),
      .in_al_desc_l          (in_al_desc_l),
      .in_al_smem_granules_l (in_al_smem_granules_l),
      .in_al_sc_warps_l      (in_al_sc_warps_l),
      .in_al_sc_granules_l   (in_al_sc_granules_l),
      .al_in_desc_take_l     (al_in_desc_take_l),
      .al_wp_setup_start_l   (al_wp_setup_start_l),
      .al_wp_setup_cta_l     (al_wp_setup_cta_l),
      .al_wp_init_start_l    (al_wp_init_start_l),
      .al_wp_abort_l         (al_wp_abort_l),
      .al_wp_free_start_l    (al_wp_free_start_l),
      .al_wp_free_cta_l      (al_wp_free_cta_l),
      .wp_al_setup_busy_l    (wp_al_setup_busy_l),
      .wp_al_init_busy_l     (wp_al_init_busy_l),
      .wp_al_free_busy_l     (wp_al_free_busy_l),
      .wp_al_free_slots_l    (wp_al_free_slots_l),
      .wp_al_free_granules_l (wp_al_free_granules_l),
      .al_sm_split_l         (al_sm_split_l),
      .al_sm_scan_start_l    (al_sm_scan_start_l),
      .al_sm_scan_need_l     (al_sm_scan_need_l),
      .sm_al_scan_busy_l     (sm_al_scan_busy_l),
      .sm_al_scan_found_l    (sm_al_scan_found_l),
      .sm_al_scan_base_l     (sm_al_scan_base_l),
      .al_sm_alloc_l         (al_sm_alloc_l),
      .al_sm_abort_l         (al_sm_abort_l),
      .sm_al_zero_busy_l     (sm_al_zero_busy_l),
      .al_sm_free_valid_l    (al_sm_free_valid_l),
      .al_sm_free_base_l     (al_sm_free_base_l),
      .al_sm_free_count_l    (al_sm_free_count_l),
      .cta_member_l          (cta_member_l),
      .wp_all_alive_l        (wp_all_alive_l),
      .sc_lc_warp_busy_i     (warp_busy_l),
      .ct_al_killed_l        (lc_all_kill_l),
      .ct_al_settled_l       (ct_al_settled_l),
      .al_all_admit_l        (al_all_admit_l),
      .al_dn_push_req_l      (al_dn_push_req_l),
      .dn_al_push_ack_l      (dn_al_push_ack_l),
      .al_all_state_l        (al_all_state_l),
      .al_all_tag_l          (al_all_tag_l),
      .al_all_threads_l      (al_all_threads_l),
      .lc_all_cta_cfg_valid_l(lc_all_cta_cfg_valid_l),
      .lc_all_cta_cfg_slot_l (lc_all_cta_cfg_slot_l),
      .lc_all_cta_cfg_l      (lc_all_cta_cfg_l),
      .ap_al_inval_set_l     (ap_al_inval_set_l),
      .al_ap_inval_busy_l    (al_ap_inval_busy_l),
      .al_ap_desc_wait_l     (al_ap_desc_wait_l),
      .al_ap_resident_l      (al_ap_resident_l),
      .lc_l1_split_l         (lc_l1_split_l),
      .lc_l1_inval_req_l     (lc_l1_inval_req_l),
      .l1_lc_inval_done_m    (l1_lc_inval_done_m),
      .lc_ic_inval_req_l     (lc_ic_inval_req_l),
      .ic_lc_inval_done_f1   (ic_lc_inval_done_f1),
      .l1_lc_idle_m          (l1_lc_idle_m)
  );

  // ==========================================================================
  // Warp slots and registers, one engine per sub-core
  // ==========================================================================

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_warps
    oc_launch_warps #(
        .SC_ID       (sc),
        .NUM_SUBCORES(NUM_SUBCORES),
        .WARP_SLOTS  (WARP_SLOTS)
    ) u_warps (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .al_wp_setup_start_l    (al_wp_setup_start_l),
        .al_wp_setup_cta_l      (al_wp_setup_cta_l),
        .al_wp_setup_warps_l    (in_al_sc_warps_l[sc]),
        .al_wp_granules_l       (in_al_granules_l),
        .wp_al_setup_busy_l     (wp_al_setup_busy_l[sc]),
        .al_wp_abort_l          (al_wp_abort_l),
        .al_wp_init_start_l     (al_wp_init_start_l),
        .al_wp_init_pc_l        (in_al_desc_l.entry_pc),
        .al_wp_init_threads_l   (in_al_desc_l.threads),
        .al_wp_init_nregs_l     (in_al_desc_l.nregs),
        .wp_al_init_busy_l      (wp_al_init_busy_l[sc]),
        .al_wp_free_start_l     (al_wp_free_start_l),
        .al_wp_free_cta_l       (al_wp_free_cta_l),
        .wp_al_free_busy_l      (wp_al_free_busy_l[sc]),
        .wp_al_free_slots_l     (wp_al_free_slots_l[sc]),
        .wp_al_free_granules_l  (wp_al_free_granules_l[sc]),
        .lc_sc_rf_zero_valid_l  (lc_sc_rf_zero_valid_l[sc]),
        .lc_sc_rf_zero_l        (lc_sc_rf_zero_l[sc]),
        .sc_lc_rf_zero_ready_w  (sc_lc_rf_zero_ready_w[sc]),
        .lc_sc_warp_init_valid_l(lc_sc_warp_init_valid_l[sc]),
        .lc_sc_warp_init_l      (lc_sc_warp_init_l[sc]),
        .lc_sc_warp_free_valid_l(lc_sc_warp_free_valid_l[sc]),
        .lc_sc_warp_free_wslot_l(lc_sc_warp_free_wslot_l[sc]),
        .sc_lc_retire_valid_i   (sc_lc_retire_valid_i[sc]),
        .sc_lc_retire_wslot_i   (sc_lc_retire_wslot_i[sc]),
        .wp_all_owned_l         (wp_owned_l[sc]),
        .wp_all_alive_l         (wp_alive_l[sc]),
        .wp_all_cta_l           (wp_cta_l[sc]),
        .wp_all_cta_warp_l      (wp_cta_warp_l[sc])
    );
  end

  assign wp_all_owned_l    = wp_owned_l;
  assign wp_all_alive_l    = wp_alive_l;
  assign wp_all_cta_l      = wp_cta_l;
  assign wp_all_cta_warp_l = wp_cta_warp_l;
  assign warp_busy_l       = sc_lc_warp_busy_i;

  oc_launch_member #(
      .NUM_WARPS(NUM_WARPS)
  ) u_member (
      .wp_all_owned_l(wp_all_owned_l),
      .wp_all_cta_l  (wp_all_cta_l),
      .cta_member_l  (cta_member_l)
  );

  // ==========================================================================
  // Shared memory
  // ==========================================================================

  oc_launch_smem #(
      .ARRAY_KB(ARRAY_KB)
  ) u_smem (
      .clk               (clk),
      .rst_n             (rst_n),
      .al_sm_split_l     (al_sm_split_l),
      .al_sm_scan_start_l(al_sm_scan_start_l),
      .al_sm_scan_need_l (al_sm_scan_need_l),
      .sm_al_scan_busy_l (sm_al_scan_busy_l),
      .sm_al_scan_found_l(sm_al_scan_found_l),
      .sm_al_scan_base_l (sm_al_scan_base_l),
      .al_sm_alloc_l     (al_sm_alloc_l),
      .al_sm_abort_l     (al_sm_abort_l),
      .sm_al_zero_busy_l (sm_al_zero_busy_l),
      .al_sm_free_valid_l(al_sm_free_valid_l),
      .al_sm_free_base_l (al_sm_free_base_l),
      .al_sm_free_count_l(al_sm_free_count_l),
      .lc_l1_zero_valid_l(lc_l1_zero_valid_l),
      .lc_l1_zero_row_l  (lc_l1_zero_row_l),
      .l1_lc_zero_ready_m(l1_lc_zero_ready_m)
  );

  // ==========================================================================
  // Named barriers and watchdog
  // ==========================================================================

  oc_launch_barrier #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .WARP_SLOTS  (WARP_SLOTS)
  ) u_barrier (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sc_lc_bar_valid_i     (sc_lc_bar_valid_i),
      .sc_lc_bar_i           (sc_lc_bar_i),
      .lc_sc_bar_release_l   (lc_sc_bar_release_l),
      .al_all_state_l        (al_all_state_l),
      .al_all_threads_l      (al_all_threads_l),
      .al_all_admit_l        (al_all_admit_l),
      .lc_all_kill_l         (lc_all_kill_l),
      .cta_member_l          (cta_member_l),
      .wp_all_owned_l        (wp_all_owned_l),
      .wp_all_cta_l          (wp_all_cta_l),
      .wp_all_cta_warp_l     (wp_all_cta_warp_l),
      .ap_bw_watchdog_l      (ap_bw_watchdog_l),
      .bw_ct_mismatch_valid_l(bw_ct_mismatch_valid_l),
      .bw_ct_mismatch_l      (bw_ct_mismatch_l),
      .bw_ct_timeout_valid_l (bw_ct_timeout_valid_l),
      .bw_ct_timeout_l       (bw_ct_timeout_l)
  );

  // ==========================================================================
  // Containment
  // ==========================================================================

  oc_launch_sources #(
      .NUM_SUBCORES(NUM_SUBCORES)
  ) u_sources (
      .sc_lc_fault_valid_i   (sc_lc_fault_valid_i),
      .sc_lc_fault_i         (sc_lc_fault_i),
      .lsu_lc_fault_valid_m  (lsu_lc_fault_valid_m),
      .lsu_lc_fault_m        (lsu_lc_fault_m),
      .bw_ct_mismatch_valid_l(bw_ct_mismatch_valid_l),
      .bw_ct_mismatch_l      (bw_ct_mismatch_l),
      .bw_ct_timeout_valid_l (bw_ct_timeout_valid_l),
      .bw_ct_timeout_l       (bw_ct_timeout_l),
      .src_valid_l           (src_valid_l),
      .src_fault_l           (src_fault_l)
  );

  oc_launch_contain #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .WARP_SLOTS  (WARP_SLOTS),
      .NUM_SOURCES (NUM_SOURCES)
  ) u_contain (
      .clk               (clk),
      .rst_n             (rst_n),
      .src_valid_l       (src_valid_l),
      .src_fault_l       (src_fault_l),
      .ap_ct_kill_valid_l(ap_ct_kill_valid_l),
      .ap_ct_kill_tag_l  (ap_ct_kill_tag_l),
      .al_all_state_l    (al_all_state_l),
      .al_all_tag_l      (al_all_tag_l),
      .wp_all_cta_warp_l (wp_all_cta_warp_l),
      .dn_ct_release_l   (dn_al_push_ack_l),
      .lc_all_kill_l     (lc_all_kill_l),
      .lc_all_rec_l      (lc_all_rec_l),
      .ct_al_settled_l   (ct_al_settled_l),
      .ct_dn_record_l    (ct_dn_record_l)
  );

  // ==========================================================================
  // Completions and error records
  // ==========================================================================

  oc_launch_done #(
      .RECORD_DEPTH(RECORD_DEPTH)
  ) u_done (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_dn_rej_valid_l (in_dn_rej_valid_l),
      .in_dn_rej_tag_l   (in_dn_rej_tag_l),
      .in_dn_rej_cause_l (in_dn_rej_cause_l),
      .dn_in_rej_ack_l   (dn_in_rej_ack_l),
      .al_dn_push_req_l  (al_dn_push_req_l),
      .dn_al_push_ack_l  (dn_al_push_ack_l),
      .lc_all_kill_l     (lc_all_kill_l),
      .al_all_tag_l      (al_all_tag_l),
      .ct_dn_record_l    (ct_dn_record_l),
      .dn_ap_rec_valid_l (dn_ap_rec_valid_l),
      .dn_ap_rec_head_l  (dn_ap_rec_head_l),
      .dn_ap_rec_count_l (dn_ap_rec_count_l),
      .ap_dn_rec_pop_l   (ap_dn_rec_pop_l),
      .dn_ap_rec_pushed_l(dn_ap_rec_pushed_l),
      .dn_ap_rejected_l  (dn_ap_rejected_l),
      .m_axis_done_tvalid(m_axis_done_tvalid),
      .m_axis_done_tready(m_axis_done_tready),
      .m_axis_done_tdata (m_axis_done_tdata)
  );

  // ==========================================================================
  // APB registers and counters
  // ==========================================================================

  oc_launch_apb #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .WARP_SLOTS  (WARP_SLOTS),
      .ARRAY_KB    (ARRAY_KB),
      .VARIANT     (VARIANT),
      .RECORD_CNT_W(RECORD_CNT_W)
  ) u_apb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pready         (s_apb_pready),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pslverr        (s_apb_pslverr),
      .irq                  (irq),
      .lc_all_starve_bound_l(lc_all_starve_bound_l),
      .lc_l1_atom_retry_l   (lc_l1_atom_retry_l),
      .ap_bw_watchdog_l     (ap_bw_watchdog_l),
      .ap_ct_kill_valid_l   (ap_ct_kill_valid_l),
      .ap_ct_kill_tag_l     (ap_ct_kill_tag_l),
      .ap_al_inval_set_l    (ap_al_inval_set_l),
      .ap_dn_rec_pop_l      (ap_dn_rec_pop_l),
      .al_ap_inval_busy_l   (al_ap_inval_busy_l),
      .al_ap_desc_wait_l    (al_ap_desc_wait_l),
      .al_ap_resident_l     (al_ap_resident_l),
      .dn_ap_rec_valid_l    (dn_ap_rec_valid_l),
      .dn_ap_rec_head_l     (dn_ap_rec_head_l),
      .dn_ap_rec_count_l    (dn_ap_rec_count_l),
      .dn_ap_rec_pushed_l   (dn_ap_rec_pushed_l),
      .dn_ap_rejected_l     (dn_ap_rejected_l),
      .sc_lc_issued_i       (sc_lc_issued_i),
      .sc_lc_fp32_busy_e1   (sc_lc_fp32_busy_e1),
      .l1_lc_hit_m          (l1_lc_hit_m),
      .l1_lc_miss_m         (l1_lc_miss_m),
      .lsu_lc_smem_pass_m   (lsu_lc_smem_pass_m)
  );

endmodule
