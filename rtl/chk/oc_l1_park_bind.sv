// ============================================================================
// oc_l1_park_bind.sv : binds the park queue checker to the L1
// ============================================================================

bind oc_l1 oc_l1_park_chk #(
    .ENTRIES    (PARK_ENTRIES),
    .PROBE_DEPTH(PROBE_DEPTH)
) u_l1_park_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .m2_valid_q         (m2_valid_q),
    .m2_req_q           (m2_req_q),
    .m2_go              (m2_go),
    .m2_park            (m2_park),
    .m2_kill            (m2_kill),
    .m2_wait_write      (m2_wait == oc_l1_pkg::WAIT_WRITE),
    .m2_kept            (m2_kept),
    .m2_probe           (m2_probe),
    .m2_load_park       (m2_load_park),
    .pk_reentry         (pk_reentry),
    .pk_store_parked    (pk_store_parked),
    .pk_m2_slot         (u_park.m2_slot_q),
    .pk_free_slot       (u_park.free_slot),
    .pk_pick_slot       (u_park.pick_slot),
    .pk_valid           (u_park.valid_q),
    .pk_leaving         (u_park.leaving),
    .hold_valid_q       (u_port.hold_valid_q),
    .l1_lsu_rsp_valid_m4(l1_lsu_rsp_valid_m4),
    .lsu_l1_rsp_ready_m4(lsu_l1_rsp_ready_m4),
    .l1_lsu_rsp_m4      (l1_lsu_rsp_m4),
    .rsp_pick_probe     (u_rsp.rsp_pick_probe),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rresp        (m_axi_rresp)
);
