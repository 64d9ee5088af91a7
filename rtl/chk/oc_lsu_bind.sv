// ============================================================================
// oc_lsu_bind.sv : binds the checker to the load-store unit
// ============================================================================

bind oc_lsu oc_lsu_chk #(
    .NUM_SUBCORES(NUM_SUBCORES)
) u_lsu_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .lc_all_kill_l             (kill_q),
    .rec_l                     (rec_q),
    .at_id                     (u_atom.instr_q.id),
    .sc_lsu_req_valid_c        (sc_lsu_req_valid_c),
    .lsu_sc_req_ready_m0       (lsu_sc_req_ready_m0),
    .lsu_sc_ld_rsp_valid_m7    (lsu_sc_ld_rsp_valid_m7),
    .lsu_sc_ld_rsp_m7          (lsu_sc_ld_rsp_m7),
    .sc_lsu_ld_rsp_ready_w     (sc_lsu_ld_rsp_ready_w),
    .lsu_sc_event_valid_m      (lsu_sc_event_valid_m),
    .lsu_sc_event_m            (lsu_sc_event_m),
    .lsu_lc_smem_pass_m        (lsu_lc_smem_pass_m),
    .lsu_l1_req_valid_m1       (lsu_l1_req_valid_m1),
    .lsu_l1_req_m1             (lsu_l1_req_m1),
    .l1_lsu_req_ready_m1       (l1_lsu_req_ready_m1),
    .l1_lsu_kept_ready_m1      (l1_lsu_kept_ready_m1),
    .l1_lsu_rsp_valid_m4       (l1_lsu_rsp_valid_m4),
    .l1_lsu_rsp_m4             (l1_lsu_rsp_m4),
    .lsu_l1_rsp_ready_m4       (lsu_l1_rsp_ready_m4),
    .l1_lsu_wr_rsp_valid_a     (l1_lsu_wr_rsp_valid_a),
    .ldt_busy_q                (ldt_busy_q),
    .wt_head_valid_a           (wt_head_valid_a),
    .wt_done_lost_a            (wt_done_lost_a),
    .agu_co_valid_m2           (agu_co_valid_m2),
    .agu_co_load_m2            (agu_co_m2.load),
    .agu_co_path_m2            (agu_co_m2.path),
    .ldt_co_free_m2            (ldt_co_free_m2),
    .co_ldt_alloc_m2           (co_ldt_alloc_m2),
    .ldt_co_free_idx_m2        (ldt_co_free_idx_m2),
    .l1q_wt_push_m4            (l1q_wt_push_m4),
    .wt_l1q_ready_m4           (wt_l1q_ready_m4),
    .l1_lsu_atom_rsp_valid_a   (l1_lsu_atom_rsp_valid_a),
    .l1_lsu_atom_wr_rsp_valid_a(l1_lsu_atom_wr_rsp_valid_a),
    .at_busy                   (at_busy),
    .at_ret_valid_m4           (at_ret_valid_m4),
    .at_ret_m4                 (at_ret_m4)
);

bind oc_lsu oc_lsu_kill_chk #(
    .NUM_SUBCORES(NUM_SUBCORES),
    .SOURCES     (oc_lsu_pkg::LSU_DROP_SOURCES)
) u_lsu_kill_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .lc_all_kill_l         (kill_q),
    .rec_l                 (rec_q),
    .sc_lsu_req_valid_c    (sc_lsu_req_valid_c),
    .sc_lsu_req_c          (sc_lsu_req_c),
    .lsu_sc_req_ready_m0   (lsu_sc_req_ready_m0),
    .ret_ok_m5             (ret_ok_m5),
    .src_dr_valid          (u_retire.src_dr_valid),
    .src_dr                (u_retire.src_dr),
    .src_dr_stall          (u_retire.src_dr_stall),
    .dr_src_fire           (u_retire.dr_src_fire),
    .dr_ev_valid           (u_retire.dr_ev_valid),
    .dr_ev                 (u_retire.dr_ev),
    .co_dr_valid_m3        (co_dr_valid_m3),
    .co_l1q_m3             (co_l1q_m3),
    .co_l1q_valid_m3       (co_l1q_valid_m3),
    .l1q_co_ready_m3       (l1q_co_ready_m3),
    .lc_all_cta_cfg_valid_l(lc_all_cta_cfg_valid_l),
    .lc_all_cta_cfg_slot_l (lc_all_cta_cfg_slot_l),
    .agu_valid_m2          (u_agu.valid_m2_q),
    .agu_chk_m2            (u_agu.chk_m2),
    .kp_busy               (kp_busy),
    .kp_fault              (kp_fault),
    .lsu_l1_req_valid_m1   (lsu_l1_req_valid_m1),
    .lsu_l1_req_m1         (lsu_l1_req_m1)
);
