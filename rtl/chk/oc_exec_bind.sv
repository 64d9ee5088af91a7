// ============================================================================
// oc_exec_bind.sv : binds checkers to the execution units
// ============================================================================

bind oc_alu oc_exec_alu_chk u_exec_alu_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .co_alu_req_valid_c (co_alu_req_valid_c),
    .co_alu_req_c       (co_alu_req_c),
    .alu_wb_rsp_valid_e4(alu_wb_rsp_valid_e4),
    .alu_wb_rsp_e4      (alu_wb_rsp_e4),
    .alu_lc_fp32_busy_e1(alu_lc_fp32_busy_e1)
);

bind oc_variant oc_exec_hs_chk #(
    .WIDTH($bits(oc_pkg::oc_var_rsp_t))
) u_exec_var_hs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (co_var_req_valid_c),
    .req_ready  (var_co_req_ready_c),
    .rsp_valid  (var_wb_rsp_valid_e8),
    .rsp_ready  (wb_var_rsp_ready_w),
    .rsp_payload(var_wb_rsp_e8)
);

bind oc_sfu oc_exec_hs_chk #(
    .WIDTH($bits(oc_pkg::oc_sfu_rsp_t))
) u_exec_sfu_hs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (co_sfu_req_valid_c),
    .req_ready  (sfu_co_req_ready_c),
    .rsp_valid  (sfu_wb_rsp_valid_e8),
    .rsp_ready  (wb_sfu_rsp_ready_w),
    .rsp_payload(sfu_wb_rsp_e8)
);

bind oc_result_queue oc_result_queue_chk u_result_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(valid_q[LATENCY-1]),
    .push_ready(queue_in_ready)
);
