// ============================================================================
// oc_issue_bind.sv : binds checkers to the issue unit
// ============================================================================

bind oc_decode oc_decode_chk u_decode_chk (
    .fe_de_cause_d(fe_de_cause_d),
    .de_ib_instr_d(de_ib_instr_d)
);

bind oc_scoreboard oc_scoreboard_chk #(
    .WARP_SLOTS(WARP_SLOTS),
    .ENTRY_W   ($bits(sb_entry_t))
) u_scoreboard_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .entry_q                 (entry_q),
    .release_hit             (release_hit),
    .is_sb_alloc_valid_i     (is_sb_alloc_valid_i),
    .is_sb_alloc_wslot_i     (is_sb_alloc_wslot_i),
    .sb_is_has_free_i        (sb_is_has_free_i),
    .is_sb_coll_valid_i      (is_sb_coll_valid_i),
    .is_sb_coll_wslot_i      (is_sb_coll_wslot_i),
    .is_sb_alloc_instr_i     (is_sb_alloc_instr_i),
    .reads_q                 (reads_q),
    .co_is_reads_done_valid_c(co_is_reads_done_valid_c),
    .co_is_reads_done_c      (co_is_reads_done_c)
);

bind oc_simt_stack oc_simt_stack_chk #(
    .WARP_SLOTS(WARP_SLOTS),
    .SP_W      (SP_W),
    .GRP_W     (GRP_W),
    .GROUP     (GROUP),
    .RAM_ADDR_W(RAM_ADDR_W)
) u_simt_stack_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .is_ss_op_valid_i   (is_ss_op_valid_i),
    .is_ss_op_i         (is_ss_op_i),
    .is_ss_op_wslot_i   (is_ss_op_wslot_i),
    .op_split           (op_split),
    .op_active          (op_active),
    .op_taken           (op_taken),
    .op_not_taken       (op_not_taken),
    .op_plan            (op_plan),
    .op_sp              (op_sp),
    .op_deep            (op_deep),
    .op_spill           (op_spill),
    .room               (room),
    .op_wr_en           (op_wr_en),
    .op_wr_data         (op_wr_data),
    .fill_wr_en         (fill_wr_en),
    .split_wr_en_q      (split_wr_en_q),
    .split_wr_addr_q    (split_wr_addr_q),
    .ram_rd_en          (ram_rd_en),
    .ram_rd_addr        (ram_rd_addr),
    .fill_wr_row        (u_spill.fill_wr_row),
    .fill_wr_data       (fill_wr_data),
    .fill_done          (fill_done),
    .fill_wslot         (fill_wslot),
    .lc_ss_init_valid_l (lc_ss_init_valid_l),
    .lc_ss_init_wslot_l (lc_ss_init_wslot_l),
    .ss_lsu_req_valid_i (ss_lsu_req_valid_i),
    .ss_lsu_req_i       (ss_lsu_req_i),
    .lsu_ss_req_ready_i (lsu_ss_req_ready_i),
    .wb_ss_fill_valid_w (wb_ss_fill_valid_w),
    .fill_out_q         (u_spill.fill_out_q),
    .is_ss_flush_i      (is_ss_flush_i),
    .spill_pend_q       (spill_pend_q),
    .fill_wait_q        (fill_wait_q),
    .groups_q           (groups_q),
    .ss_is_busy_i       (ss_is_busy_i),
    .live_q             (live_q),
    .tos_mask_q         (tos_mask_q),
    .sp_q               (sp_q),
    .pop_busy_q         (pop_busy_q),
    .pop_pend_q         (pop_pend_q),
    .bar_wait_q         (bar_wait_q),
    .pop_go             (pop_go),
    .pop_wslot          (pop_wslot),
    .is_ss_cta_warp_i   (is_ss_cta_warp_i),
    .is_ss_stack_bytes_i(is_ss_stack_bytes_i),
    .fill_rsp           (u_spill.fill_rsp),
    .fill_ok            (u_spill.fill_ok),
    .fill_dead_q        (u_spill.fill_dead_q),
    .fill_wslot_q       (u_spill.fill_wslot_q),
    .wb_ss_fill_w       (wb_ss_fill_w)
);

bind oc_issue oc_issue_chk #(
    .WARP_SLOTS(WARP_SLOTS)
) u_issue_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .grant                (grant),
    .candidate            (candidate),
    .killed               (killed),
    .active_q             (u_warp_sched.active_q),
    .pick_coll            (pick_coll),
    .pick_instr           (pick_instr),
    .pick_exec            (pick_exec),
    .coll_q               (coll_q),
    .class_q              (class_q),
    .issue_valid_q        (issue_valid_q),
    .issue_wslot_q        (issue_wslot_q),
    .pick_valid           (pick_valid),
    .head                 (head),
    .exec                 (exec),
    .to_coll              (to_coll),
    .faulting             (faulting),
    .stack_ovf            (stack_ovf),
    .pick_fault_q         (pick_fault_q),
    .pick_ovf_q           (pick_ovf_q),
    .pick_coll_q          (pick_coll_q),
    .issue_grant_q        (issue_grant_q),
    .ss_wslot_q           (ss_wslot_q),
    .live                 (live),
    .flush                (flush),
    .head_valid           (head_valid),
    .co_is_freed_c        (co_is_freed_c),
    .fe_de_bundle_valid_f1(fe_de_bundle_valid_f1),
    .fe_de_bundle_f1      (fe_de_bundle_f1),
    .de_fe_ibuf_free_d    (de_fe_ibuf_free_d),
    .is_co_issue_valid_i  (is_co_issue_valid_i),
    .is_co_issue_i        (is_co_issue_i),
    .sc_lc_bar_valid_i    (sc_lc_bar_valid_i),
    .sc_lc_bar_i          (sc_lc_bar_i),
    .sc_lc_fault_valid_i  (sc_lc_fault_valid_i),
    .sc_lc_fault_i        (sc_lc_fault_i)
);

bind oc_warp_sched oc_warp_sched_chk #(
    .WARP_SLOTS(WARP_SLOTS)
) u_warp_sched_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .starving         (starving),
    .is_ws_candidate_i(is_ws_candidate_i),
    .turn_grant       (turn_grant),
    .turn_pick        (turn_pick),
    .ws_is_grant_i    (ws_is_grant_i)
);
