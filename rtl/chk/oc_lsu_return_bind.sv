// ============================================================================
// oc_lsu_return_bind.sv : binds the checker to the load returns
// ============================================================================

bind oc_lsu_return oc_lsu_return_chk #(
    .NUM_SUBCORES(NUM_SUBCORES),
    .SLICE       (SLICE),
    .CREDITS     (CREDITS),
    .HELD_MAX    (HELD_MAX),
    .CREDIT_W    (CREDIT_W),
    .OUT_CNT_W   (OUT_CNT_W)
) u_return_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .arb_ret_credit_take_m0(arb_ret_credit_take_m0),
    .ret_arb_credit_ok_m0  (ret_arb_credit_ok_m0),
    .ret_arb_kill_ok_m0    (ret_arb_kill_ok_m0),
    .lsu_sc_ld_rsp_valid_m7(lsu_sc_ld_rsp_valid_m7),
    .sc_lsu_ld_rsp_ready_w (sc_lsu_ld_rsp_ready_w),
    .held_q                (held_q),
    .empty_push            (empty_push),
    .empty_in_ready        (empty_in_ready),
    .empty_count           (empty_count),
    .empty_pop             (empty_pop),
    .out_push              (out_push),
    .out_in_ready          (out_in_ready),
    .out_count             (out_count),
    .out_pop               (out_pop),
    .room_m6               (room_m6),
    .kill_go_m6            (kill_go_m6),
    .go_m6                 (go_m6),
    .read_req_m6           (read_req_m6),
    .read_grant_m6         (read_grant_m6),
    .valid_m7_q            (valid_m7_q),
    .read_m6               (read_m6),
    .read_idx_m6           (read_idx_m6),
    .done_q                (done_q),
    .dead_m6               (dead_m6),
    .done_set_m5           (done_set_m5),
    .ret_ldt_free_m6       (ret_ldt_free_m6),
    .valid_m5_q            (valid_m5_q),
    .fault_m5              (fault_m5),
    .advance_m5            (advance_m5),
    .write_m5              (write_m5),
    .idx_m5_q              (idx_m5_q),
    .write_lanes_m5        (lane_mask_m5),
    .have_q                (have_q)
);
