// ============================================================================
// oc_writeback.sv : interface stub, body not written yet
// ============================================================================

module oc_writeback
  import oc_pkg::*;
#(
    parameter int unsigned WARP_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic lc_sc_warp_init_valid_l,
    input oc_warp_init_t lc_sc_warp_init_l,
    input logic lc_sc_warp_free_valid_l,
    input oc_wslot_t lc_sc_warp_free_wslot_l,
    input logic alu_wb_rsp_valid_e4,
    input oc_alu_rsp_t alu_wb_rsp_e4,
    input logic sfu_wb_rsp_valid_e8,
    input oc_sfu_rsp_t sfu_wb_rsp_e8,
    output logic wb_sfu_rsp_ready_w,
    input logic var_wb_rsp_valid_e8,
    input oc_var_rsp_t var_wb_rsp_e8,
    output logic wb_var_rsp_ready_w,
    input logic lsu_sc_ld_rsp_valid_m7,
    input oc_ld_rsp_t lsu_sc_ld_rsp_m7,
    output logic sc_lsu_ld_rsp_ready_w,
    input logic lc_sc_rf_zero_valid_l,
    input oc_rf_zero_t lc_sc_rf_zero_l,
    output logic sc_lc_rf_zero_ready_w,
    output logic [OC_RF_BANKS-1:0] wb_rf_wr_valid_w,
    output logic [OC_RF_BANKS-1:0][OC_RF_ROW_W-1:0] wb_rf_wr_row_w,
    output oc_lane_mask_t [OC_RF_BANKS-1:0] wb_rf_wr_mask_w,
    output oc_warp_data_t [OC_RF_BANKS-1:0] wb_rf_wr_data_w,
    output logic [OC_RELEASE_PORTS-1:0] wb_is_release_valid_w,
    output oc_sb_release_t [OC_RELEASE_PORTS-1:0] wb_is_release_w,
    output logic wb_is_pred_wr_valid_w,
    output oc_pred_wr_t wb_is_pred_wr_w,
    output logic wb_is_fill_valid_w,
    output oc_ld_rsp_t wb_is_fill_w
);

  assign wb_sfu_rsp_ready_w = '0;
  assign wb_var_rsp_ready_w = '0;
  assign sc_lsu_ld_rsp_ready_w = '0;
  assign sc_lc_rf_zero_ready_w = '0;
  assign wb_rf_wr_valid_w = '0;
  assign wb_rf_wr_row_w = '0;
  assign wb_rf_wr_mask_w = '0;
  assign wb_rf_wr_data_w = '0;
  assign wb_is_release_valid_w = '0;
  assign wb_is_release_w = '0;
  assign wb_is_pred_wr_valid_w = '0;
  assign wb_is_pred_wr_w = '0;
  assign wb_is_fill_valid_w = '0;
  assign wb_is_fill_w = '0;

endmodule
