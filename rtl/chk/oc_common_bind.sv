// ============================================================================
// oc_common_bind.sv : binds checkers to the common blocks
// ============================================================================

bind oc_fifo oc_fifo_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);

bind oc_rr_arb oc_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);
