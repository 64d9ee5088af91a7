// ============================================================================
// oc_collect_bind.sv : binds checkers to the collector and write-back
// ============================================================================

bind oc_bank_arb oc_opcoll_arb_chk #(
    .UNITS         (UNITS),
    .SLOTS         (SLOTS),
    .NARROW_SLOTS  (NARROW_SLOTS),
    .WIDE_UNITS    (WIDE_UNITS),
    .BANKS         (BANKS),
    .BANK_W        (BANK_W),
    .ROW_W         (ROW_W),
    .READS_PER_BANK(NARROW_SLOTS),
    .UNIT_W        (UNIT_W)
) u_arb_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc_valid_i (alloc_valid_i),
    .alloc_unit_i  (alloc_unit_i),
    .alloc_need_i  (alloc_need_i),
    .alloc_bank_i  (alloc_bank_i),
    .alloc_row_i   (alloc_row_i),
    .co_rf_rd_en_c (co_rf_rd_en_c),
    .co_rf_rd_row_c(co_rf_rd_row_c),
    .land_c        (land_c),
    .reads_busy_c  (reads_busy_c),
    .reads_done_c  (reads_done_c)
);

bind oc_opcoll oc_opcoll_chk u_opcoll_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lc_all_kill_l      (lc_all_kill_l),
    .cu_ready_c         (cu_ready_c),
    .alu_ready_q        (u_dispatch.u_ctrl.alu_ready_q),
    .cu_issue_q         (cu_issue_q),
    .is_co_issue_valid_i(is_co_issue_valid_i),
    .is_co_issue_i      (is_co_issue_i),
    .alloc_valid_i      (alloc_valid_i),
    .co_alu_req_valid_c (co_alu_req_valid_c),
    .co_alu_req_c       (co_alu_req_c),
    .co_sfu_req_valid_c (co_sfu_req_valid_c),
    .co_sfu_req_c       (co_sfu_req_c),
    .sfu_co_req_ready_c (sfu_co_req_ready_c),
    .co_var_req_valid_c (co_var_req_valid_c),
    .co_var_req_c       (co_var_req_c),
    .var_co_req_ready_c (var_co_req_ready_c),
    .co_lsu_req_valid_c (co_lsu_req_valid_c),
    .co_lsu_req_c       (co_lsu_req_c),
    .co_lsu_req_killed_c(co_lsu_req_killed_c),
    .lsu_co_req_ready_c (lsu_co_req_ready_c)
);

bind oc_writeback oc_writeback_chk u_writeback_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .alu_wb_rsp_valid_e4   (alu_wb_rsp_valid_e4),
    .alu_wb_rsp_e4         (alu_wb_rsp_e4),
    .alu_alive_w           (alu_alive_w),
    .alu_hold_valid_q      (alu_hold_valid_q),
    .alu_hold_loc_q        (alu_hold_loc_q),
    .sfu_wb_rsp_valid_e8   (sfu_wb_rsp_valid_e8),
    .sfu_wb_rsp_e8         (sfu_wb_rsp_e8),
    .wb_sfu_rsp_ready_w    (wb_sfu_rsp_ready_w),
    .var_wb_rsp_valid_e8   (var_wb_rsp_valid_e8),
    .var_wb_rsp_e8         (var_wb_rsp_e8),
    .wb_var_rsp_ready_w    (wb_var_rsp_ready_w),
    .lsu_sc_ld_rsp_valid_m7(lsu_sc_ld_rsp_valid_m7),
    .lsu_sc_ld_rsp_m7      (lsu_sc_ld_rsp_m7),
    .sc_lsu_ld_rsp_ready_w (sc_lsu_ld_rsp_ready_w),
    .lc_sc_rf_zero_valid_l (lc_sc_rf_zero_valid_l),
    .lc_sc_rf_zero_l       (lc_sc_rf_zero_l),
    .sc_lc_rf_zero_ready_w (sc_lc_rf_zero_ready_w),
    .bank_wr_valid_w       (bank_wr_valid_w),
    .bank_wr_row_w         (bank_wr_row_w),
    .bank_wr_mask_w        (bank_wr_mask_w),
    .wb_rf_wr_valid_w      (wb_rf_wr_valid_w),
    .wb_rf_wr_row_w        (wb_rf_wr_row_w),
    .wb_rf_wr_mask_w       (wb_rf_wr_mask_w),
    .wb_is_release_valid_w (wb_is_release_valid_w),
    .wb_is_pred_wr_valid_w (wb_is_pred_wr_valid_w),
    .head_valid_w          (head_valid_w),
    .head_go_w             (head_go_w)
);

bind oc_opcoll oc_opcoll_credit_chk u_opcoll_credit_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .is_co_issue_valid_i(is_co_issue_valid_i),
    .is_co_issue_i      (is_co_issue_i),
    .co_is_freed_c      (co_is_freed_c),
    .alu_early_free_c   (u_release.alu_early_free_c),
    .cu_release_c       (u_release.cu_release_c)
);

bind oc_rf_bank oc_rf_bank_chk u_rf_bank_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .co_rf_rd_en_c (co_rf_rd_en_c),
    .co_rf_rd_row_c(co_rf_rd_row_c),
    .wb_rf_wr_en_w (wb_rf_wr_en_w),
    .wb_rf_wr_row_w(wb_rf_wr_row_w)
);
