// ============================================================================
// oc_launch_bind.sv : binds the checker to the launch unit
// ============================================================================

bind oc_launch oc_launch_chk #(
    .NUM_SUBCORES(NUM_SUBCORES),
    .WARP_SLOTS  (WARP_SLOTS)
) u_launch_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axis_cta_tready      (s_axis_cta_tready),
    .m_axis_done_tvalid     (m_axis_done_tvalid),
    .m_axis_done_tready     (m_axis_done_tready),
    .m_axis_done_tdata      (m_axis_done_tdata),
    .s_apb_pready           (s_apb_pready),
    .lc_all_kill_l          (lc_all_kill_l),
    .lc_all_cta_cfg_valid_l (lc_all_cta_cfg_valid_l),
    .lc_all_cta_cfg_slot_l  (lc_all_cta_cfg_slot_l),
    .lc_sc_warp_init_valid_l(lc_sc_warp_init_valid_l),
    .lc_sc_warp_free_valid_l(lc_sc_warp_free_valid_l),
    .lc_sc_rf_zero_valid_l  (lc_sc_rf_zero_valid_l),
    .lc_sc_rf_zero_l        (lc_sc_rf_zero_l),
    .sc_lc_rf_zero_ready_w  (sc_lc_rf_zero_ready_w),
    .lc_sc_bar_release_l    (lc_sc_bar_release_l),
    .lc_l1_zero_valid_l     (lc_l1_zero_valid_l),
    .lc_l1_zero_row_l       (lc_l1_zero_row_l),
    .l1_lc_zero_ready_m     (l1_lc_zero_ready_m),
    .lc_l1_split_l          (lc_l1_split_l),
    .lc_l1_inval_req_l      (lc_l1_inval_req_l),
    .lc_ic_inval_req_l      (lc_ic_inval_req_l),
    .al_all_state_l         (al_all_state_l),
    .wp_all_owned_l         (wp_all_owned_l),
    .al_ap_resident_l       (al_ap_resident_l)
);
