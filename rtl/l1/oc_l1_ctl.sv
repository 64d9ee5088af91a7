// ============================================================================
// oc_l1_ctl.sv : m2 moves, resource pushes and L1 status
// ============================================================================

module oc_l1_ctl
  import oc_pkg::*;
  import oc_l1_pkg::*;
#(
    parameter int unsigned SET_W = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // ---- request in m2 ----
    input  logic                             port_ctl_valid_m2,
    input  oc_l1_kind_e                      port_ctl_kind_m2,
    input  oc_cta_t                          port_ctl_cta_m2,
    input  oc_sc_t                           port_ctl_sc_m2,
    input  oc_wslot_t                        port_ctl_wslot_m2,
    input  oc_seq_t                          port_ctl_seq_m2,
    input  logic          [       SET_W-1:0] port_ctl_set_m2,
    input  logic          [OC_CTA_SLOTS-1:0] lc_ctl_kill_l,
    input  oc_rec_t       [OC_CTA_SLOTS-1:0] lc_ctl_rec_l,
    // ---- decision ----
    input  logic                             lk_ctl_ok_m2,
    input  logic                             lk_ctl_park_m2,
    input  logic                             lk_ctl_defer_m2,
    input  logic                             lk_ctl_hit_m2,
    input  logic          [             1:0] lk_ctl_hit_way_m2,
    input  logic                             lk_ctl_alloc_m2,
    input  logic                             lk_ctl_merge_m2,
    input  logic                             lk_ctl_store_m2,
    input  logic                             lk_ctl_atom_read_m2,
    input  logic                             lk_ctl_atom_write_m2,
    input  logic                             lk_ctl_probe_m2,
    input  logic                             lk_ctl_drop_fill_m2,
    input  oc_l1_access_e                    lk_ctl_access_m2,
    input  logic          [             1:0] tag_ctl_victim_m2,
    output logic                             ctl_l1_kill_m2,
    output logic                             ctl_l1_kept_m2,
    output logic                             ctl_l1_go_m2,
    output logic                             ctl_l1_park_m2,
    output logic                             ctl_l1_defer_m2,
    // ---- m3 ----
    input  logic                             acc_ctl_m3_valid_m3,
    input  logic                             acc_ctl_m3_go_m3,
    // ---- park queue hints to the lookup ----
    input  logic                             pk_ctl_line_parked_m2,
    input  logic                             pk_ctl_store_parked_m2,
    input  logic                             pk_ctl_reentry_m2,
    input  logic                             pk_ctl_reentry_mshr_m2,
    input  logic                             pk_ctl_mshr_wait_m,
    output logic                             ctl_lk_order_m2,
    output logic                             ctl_lk_store_order_m2,
    output logic                             ctl_lk_alloc_turn_m2,
    // ---- tag updates ----
    input  logic                             sv_ctl_install_m,
    input  logic          [       SET_W-1:0] sv_ctl_set_m,
    input  logic                             wr_ctl_inv_a,
    input  logic          [       SET_W-1:0] wr_ctl_inv_set_a,
    input  logic          [             1:0] wr_ctl_inv_way_a,
    output logic                             ctl_tag_alloc_m2,
    output logic                             ctl_tag_touch_m2,
    output logic          [             1:0] ctl_tag_way_m2,
    output logic                             ctl_tag_install_m,
    output logic                             ctl_tag_inv_a,
    output logic          [       SET_W-1:0] ctl_tag_inv_set_a,
    output logic          [             1:0] ctl_tag_inv_way_a,
    // ---- pushes ----
    output logic                             ctl_mshr_alloc_m2,
    output logic                             ctl_mshr_merge_m2,
    output logic                             ctl_mshr_drop_m2,
    output logic                             ctl_wr_push_m2,
    output logic                             ctl_wr_hit_m2,
    output logic                             ctl_pr_push_m2,
    output logic                             ctl_ex_push_m2,
    // ---- park queue wake on a fill's last beat ----
    input  logic                             mshr_ctl_fill_valid_a,
    input  logic                             m_axi_rlast,
    output logic                             ctl_pk_fill_last_a,
    // ---- status ----
    input  logic                             lc_l1_inval_req_l,
    input  logic                             port_ctl_busy_m,
    input  logic                             acc_ctl_busy_m,
    input  logic                             rsp_ctl_busy_m,
    input  logic                             mshr_ctl_busy_m,
    input  logic                             sv_ctl_busy_m,
    input  logic                             wr_ctl_busy_m,
    input  logic                             ex_ctl_busy_m,
    input  logic                             pk_ctl_busy_m,
    input  logic                             pr_ctl_busy_m,
    output logic                             l1_lc_inval_done_m,
    output logic                             l1_lc_idle_m,
    output logic                             l1_lc_hit_m,
    output logic                             l1_lc_miss_m
);

  logic m2_go;
  logic atom_inv;
  logic inval_done_q;
  logic hit_q;
  logic miss_q;

  // ---- m2 moves ----
  assign ctl_l1_kill_m2 = lc_ctl_kill_l[port_ctl_cta_m2];
  assign ctl_l1_kept_m2 = lc_ctl_kill_l[port_ctl_cta_m2] && oc_rec_kept(
      lc_ctl_rec_l[port_ctl_cta_m2], port_ctl_sc_m2, port_ctl_wslot_m2, port_ctl_seq_m2
  );
  assign m2_go = port_ctl_valid_m2 && lk_ctl_ok_m2 && (!acc_ctl_m3_valid_m3 || acc_ctl_m3_go_m3);
  assign ctl_l1_go_m2 = m2_go;
  assign ctl_l1_park_m2 = port_ctl_valid_m2 && lk_ctl_park_m2;
  assign ctl_l1_defer_m2 = port_ctl_valid_m2 && lk_ctl_defer_m2;

  // ---- park queue hints ----
  assign ctl_lk_order_m2 = pk_ctl_line_parked_m2 && !pk_ctl_reentry_m2;
  assign ctl_lk_store_order_m2 = pk_ctl_store_parked_m2 && !pk_ctl_reentry_m2;
  assign ctl_lk_alloc_turn_m2 = pk_ctl_reentry_mshr_m2 || !pk_ctl_mshr_wait_m;
  assign ctl_pk_fill_last_a = mshr_ctl_fill_valid_a && m_axi_rlast;

  // ---- tag updates ----
  // A store written past a fill in the cycle that the serve installs its line
  // stops the install, as the MSHR's mark comes a cycle late.
  assign atom_inv = m2_go && (lk_ctl_atom_read_m2 || lk_ctl_atom_write_m2) && lk_ctl_hit_m2;
  assign ctl_tag_alloc_m2 = m2_go && lk_ctl_alloc_m2;
  assign ctl_tag_touch_m2 = m2_go && lk_ctl_hit_m2 && (lk_ctl_access_m2 != ACC_NONE);
  assign ctl_tag_way_m2 = lk_ctl_alloc_m2 ? tag_ctl_victim_m2 : lk_ctl_hit_way_m2;
  assign ctl_tag_install_m = sv_ctl_install_m
                          && !(m2_go && lk_ctl_drop_fill_m2 && (port_ctl_set_m2 == sv_ctl_set_m));
  assign ctl_tag_inv_a = wr_ctl_inv_a || atom_inv;
  assign ctl_tag_inv_set_a = wr_ctl_inv_a ? wr_ctl_inv_set_a : port_ctl_set_m2;
  assign ctl_tag_inv_way_a = wr_ctl_inv_a ? wr_ctl_inv_way_a : lk_ctl_hit_way_m2;

  // ---- pushes ----
  assign ctl_mshr_alloc_m2 = m2_go && lk_ctl_alloc_m2;
  assign ctl_mshr_merge_m2 = m2_go && lk_ctl_merge_m2;
  assign ctl_mshr_drop_m2 = m2_go && lk_ctl_drop_fill_m2;
  assign ctl_wr_push_m2 = m2_go && lk_ctl_store_m2;
  assign ctl_wr_hit_m2 = lk_ctl_hit_m2 && !lk_ctl_atom_write_m2;
  assign ctl_pr_push_m2 = m2_go && lk_ctl_probe_m2;
  assign ctl_ex_push_m2 = m2_go && lk_ctl_atom_read_m2;

  // ---- status ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_done_q <= 1'b0;
      hit_q        <= 1'b0;
      miss_q       <= 1'b0;
    end else begin
      inval_done_q <= lc_l1_inval_req_l;
      hit_q        <= m2_go && port_ctl_kind_m2 == OC_L1_LOAD && lk_ctl_hit_m2;
      miss_q       <= m2_go && port_ctl_kind_m2 == OC_L1_LOAD && !lk_ctl_hit_m2;
    end
  end

  assign l1_lc_inval_done_m = inval_done_q;
  assign l1_lc_hit_m = hit_q;
  assign l1_lc_miss_m = miss_q;
  assign l1_lc_idle_m = !port_ctl_busy_m && !port_ctl_valid_m2 && !acc_ctl_busy_m && !rsp_ctl_busy_m
                      && !mshr_ctl_busy_m && !sv_ctl_busy_m && !wr_ctl_busy_m && !ex_ctl_busy_m
                      && !pk_ctl_busy_m && !pr_ctl_busy_m;

endmodule
