// ============================================================================
// oc_drain_bind.sv : binds the drain checker to the top level
// ============================================================================

bind oc_sm oc_drain_chk #(
    .NUM_SUBCORES(NUM_SUBCORES),
    .WARP_SLOTS  (WARP_SLOTS)
) u_drain_chk (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .lc_all_kill_l             (lc_all_kill_l),
    .lc_sc_warp_init_valid_l   (lc_sc_warp_init_valid_l),
    .lc_sc_warp_init_l         (lc_sc_warp_init_l),
    .lc_sc_warp_free_valid_l   (lc_sc_warp_free_valid_l),
    .lc_sc_warp_free_wslot_l   (lc_sc_warp_free_wslot_l),
    .sc_lc_warp_busy_i         (sc_lc_warp_busy_i),
    .lsu_sc_event_valid_m      (lsu_sc_event_valid_m),
    .lsu_sc_event_m            (lsu_sc_event_m),
    .lsu_sc_ld_rsp_valid_m7    (lsu_sc_ld_rsp_valid_m7),
    .lsu_sc_ld_rsp_m7          (lsu_sc_ld_rsp_m7),
    .sc_lsu_ld_rsp_ready_w     (sc_lsu_ld_rsp_ready_w),
    .lsu_l1_req_valid_m1       (lsu_l1_req_valid_m1),
    .l1_lsu_req_ready_m1       (l1_lsu_req_ready_m1),
    .req_kind                  (lsu_l1_req_m1.kind),
    .req_cta                   (lsu_l1_req_m1.cta),
    .req_line                  (lsu_l1_req_m1.line),
    .req_ldt                   (lsu_l1_req_m1.ldt_idx),
    .req_lanes                 (lsu_l1_req_m1.lanes),
    .l1_lsu_rsp_valid_m4       (l1_lsu_rsp_valid_m4),
    .lsu_l1_rsp_ready_m4       (lsu_l1_rsp_ready_m4),
    .rsp_ldt                   (l1_lsu_rsp_m4.ldt_idx),
    .rsp_lanes                 (l1_lsu_rsp_m4.lanes),
    .l1_lsu_atom_rsp_valid_a   (l1_lsu_atom_rsp_valid_a),
    .atom_rsp_ldt              (l1_lsu_atom_rsp_a.ldt_idx),
    .atom_rsp_lanes            (l1_lsu_atom_rsp_a.lanes),
    .l1_lsu_atom_wr_rsp_valid_a(l1_lsu_atom_wr_rsp_valid_a),
    .m_axi_arvalid             (m_axi_arvalid),
    .m_axi_arready             (m_axi_arready),
    .m_axi_arid                (m_axi_arid),
    .ar_line                   (m_axi_araddr[oc_pkg::OC_ADDR_W-1:oc_pkg::OC_LINE_OFS_W]),
    .m_axi_rvalid              (m_axi_rvalid),
    .m_axi_rready              (m_axi_rready),
    .m_axi_rid                 (m_axi_rid),
    .m_axi_bvalid              (m_axi_bvalid),
    .m_axi_bready              (m_axi_bready),
    .m_axi_bid                 (m_axi_bid)
);
