// ============================================================================
// oc_launch_chk.sv : launch and containment handshake and state assertions
// ============================================================================

module oc_launch_chk
  import oc_pkg::*;
  import oc_launch_pkg::*;
#(
    parameter  int unsigned NUM_SUBCORES = 4,
    parameter  int unsigned WARP_SLOTS   = 16,
    localparam int unsigned NUM_WARPS    = NUM_SUBCORES * WARP_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic                                      s_axis_cta_tready,
    input logic                                      m_axis_done_tvalid,
    input logic                                      m_axis_done_tready,
    input logic        [         OC_AXIS_DATA_W-1:0] m_axis_done_tdata,
    input logic                                      s_apb_pready,
    input logic        [           OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input logic                                      lc_all_cta_cfg_valid_l,
    input oc_cta_t                                   lc_all_cta_cfg_slot_l,
    input logic        [           NUM_SUBCORES-1:0] lc_sc_warp_init_valid_l,
    input logic        [           NUM_SUBCORES-1:0] lc_sc_warp_free_valid_l,
    input logic        [           NUM_SUBCORES-1:0] lc_sc_rf_zero_valid_l,
    input oc_rf_zero_t [           NUM_SUBCORES-1:0] lc_sc_rf_zero_l,
    input logic        [           NUM_SUBCORES-1:0] sc_lc_rf_zero_ready_w,
    input logic        [NUM_SUBCORES*WARP_SLOTS-1:0] lc_sc_bar_release_l,
    input logic                                      lc_l1_zero_valid_l,
    input logic        [          OC_SMEM_ROW_W-1:0] lc_l1_zero_row_l,
    input logic                                      l1_lc_zero_ready_m,
    input logic        [                        1:0] lc_l1_split_l,
    input logic                                      lc_l1_inval_req_l,
    input logic                                      lc_ic_inval_req_l,

    // internal state
    input oc_cta_state_e [OC_CTA_SLOTS-1:0] al_all_state_l,
    input logic          [   NUM_WARPS-1:0] wp_all_owned_l,
    input logic          [             4:0] al_ap_resident_l
);

  // ---- nothing transfers in reset ----
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axis_cta_tready && !s_apb_pready
      && !m_axis_done_tvalid && (lc_sc_warp_init_valid_l == '0) && (lc_sc_rf_zero_valid_l == '0)
      && !lc_l1_zero_valid_l && !lc_all_cta_cfg_valid_l);

  // ---- ports still closed in the first cycle after reset ----
  logic out_of_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  a_closed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_of_reset_q |-> !s_axis_cta_tready && !s_apb_pready);

  // ---- valid holds its payload until accepted ----
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_done_tvalid && !m_axis_done_tready |=> m_axis_done_tvalid
      && $stable(
      m_axis_done_tdata
  ));

  a_l1_zero_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_l1_zero_valid_l && !l1_lc_zero_ready_m |=> lc_l1_zero_valid_l
      && $stable(
      lc_l1_zero_row_l
  ));

  for (genvar s = 0; s < NUM_SUBCORES; s++) begin : g_sc
    a_rf_zero_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        lc_sc_rf_zero_valid_l[s] && !sc_lc_rf_zero_ready_w[s] |=> lc_sc_rf_zero_valid_l[s]
        && $stable(
        lc_sc_rf_zero_l[s]
    ));
  end

  // ---- kill, release and configuration only for live CTAs and warps ----
  for (genvar c = 0; c < OC_CTA_SLOTS; c++) begin : g_cta
    a_kill_resident :
    assert property (@(posedge clk) disable iff (!rst_n)
        lc_all_kill_l[c] |-> al_all_state_l[c] != OC_CTA_FREE);
  end

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lc_sc_bar_release_l & ~wp_all_owned_l) == '0);

  a_config_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_all_cta_cfg_valid_l |-> al_all_state_l[lc_all_cta_cfg_slot_l] == OC_CTA_SETUP);

  a_no_free_during_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_all_cta_cfg_valid_l |-> (lc_sc_warp_init_valid_l == '0));

  // ---- split changes only with the SM empty, the L1 invalidated after ----
  a_split_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (lc_l1_split_l != $past(
      lc_l1_split_l
  )) |-> ($past(
      al_ap_resident_l
  ) == '0));

  a_split_inval :
  assert property (@(posedge clk) disable iff (!rst_n) (lc_l1_split_l != $past(
      lc_l1_split_l
  )) |-> lc_l1_inval_req_l);

  a_split_legal :
  assert property (@(posedge clk) disable iff (!rst_n) lc_l1_split_l != 2'd0);

  // ---- warps are freed only for a finishing CTA ----
  logic freeing;
  always_comb begin
    freeing = 1'b0;
    for (int c = 0; c < OC_CTA_SLOTS; c++) begin
      if (al_all_state_l[c] == OC_CTA_FREEING) freeing = 1'b1;
    end
  end

  a_free_finishing :
  assert property (@(posedge clk) disable iff (!rst_n) (lc_sc_warp_free_valid_l != '0) |-> freeing);

  a_ic_inval_with_l1 :
  assert property (@(posedge clk) disable iff (!rst_n) lc_ic_inval_req_l && !$past(
      lc_ic_inval_req_l
  ) |-> lc_l1_inval_req_l);

endmodule
