// ============================================================================
// oc_l1_order_bind.sv : binds the write-order checker to the L1
// ============================================================================

bind oc_l1 oc_l1_order_chk u_l1_order_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lsu_l1_req_valid_m1  (lsu_l1_req_valid_m1),
    .l1_lsu_req_ready_m1  (l1_lsu_req_ready_m1),
    .l1_lsu_kept_ready_m1 (l1_lsu_kept_ready_m1),
    .lsu_l1_req_kind_m1   (lsu_l1_req_m1.kind),
    .lsu_l1_req_line_m1   (lsu_l1_req_m1.line),
    .lsu_l1_req_cta_m1    (lsu_l1_req_m1.cta),
    .m2_cta               (m2_req_q.cta),
    .m2_valid_q           (m2_valid_q),
    .m2_go                (m2_go),
    .m2_alloc             (m2_alloc),
    .m2_store             (m2_store),
    .m2_atom_write        (m2_atom_write),
    .m2_line              (m2_req_q.line),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_arid           (m_axi_arid),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready),
    .m_axi_rlast          (m_axi_rlast),
    .m_axi_rid            (m_axi_rid),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .m_axi_bid            (m_axi_bid),
    .m_axi_bresp          (m_axi_bresp),
    .l1_lsu_wr_rsp_valid_a(l1_lsu_wr_rsp_valid_a),
    .l1_lsu_wr_rsp_a      (l1_lsu_wr_rsp_a),
    .l1_lsu_rsp_valid_m4  (l1_lsu_rsp_valid_m4),
    .l1_lc_idle_m         (l1_lc_idle_m)
);
