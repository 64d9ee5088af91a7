// ============================================================================
// oc_lsu_kept_bind.sv : binds the kept-instruction checker
// ============================================================================

bind oc_lsu oc_lsu_kept_chk #(
    .NUM_SUBCORES(NUM_SUBCORES)
) u_lsu_kept_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lc_all_kill_l       (kill_q),
    .rec_l               (rec_q),
    .sc_lsu_req_valid_c  (arb_req_valid_c),
    .port_valid_c        (sc_lsu_req_valid_c),
    .ret_arb_kill_ok_m0  (ret_arb_kill_ok_m0),
    .sc_lsu_req_c        (sc_lsu_req_c),
    .lsu_sc_req_ready_m0 (lsu_sc_req_ready_m0),
    .arb_agu_valid_m1    (arb_agu_valid_m1),
    .arb_agu_m1          (arb_agu_m1),
    .arb_kp_valid_m1     (arb_kp_valid_m1),
    .arb_kp_m1           (arb_kp_m1),
    .agu_side_m2         (agu_side_m2),
    .agu_id_m2           (agu_co_m2.id),
    .co_load_side_m2     (agu_co_valid_m2 && co_agu_ready_m2 && agu_side_m2),
    .kp_busy             (kp_busy),
    .kp_step             (kp_step),
    .kp_ldt_want         (kp_ldt_want),
    .kp_ldt_alloc        (kp_ldt_alloc),
    .ret_ok_m5           (ret_ok_m5),
    .l1_lsu_kept_ready_m1(l1_lsu_kept_ready_m1)
);
