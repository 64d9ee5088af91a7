// ============================================================================
// oc_lsu_wrtrack_bind.sv : binds the store credit checker
// ============================================================================

bind oc_lsu_wrtrack oc_lsu_wrtrack_chk #(
    .NUM_SUBCORES(NUM_SUBCORES),
    .CREDITS_MAX (CREDITS_MAX),
    .CREDIT_W    (CREDIT_W)
) u_wrtrack_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sc_m2         (co_wt_id_m2.sc),
    .kept_m2       (kept_m2),
    .credit_ok_m2  (wt_co_credit_ok_m2),
    .credit_take_m2(co_wt_credit_take_m2),
    .credit_q      (credit_q)
);
