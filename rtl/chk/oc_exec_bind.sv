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
