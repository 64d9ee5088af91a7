// ============================================================================
// oc_opcoll.sv : interface stub, body not written yet
// ============================================================================

module oc_opcoll
  import oc_pkg::*;
#(
    parameter int unsigned WARP_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic is_co_issue_valid_i,
    input oc_issue_t is_co_issue_i,
    output logic [OC_CU_CLASSES-1:0] co_is_free_c,
    output logic co_is_reads_done_valid_c,
    output oc_reads_done_t co_is_reads_done_c,
    output logic co_alu_req_valid_c,
    output oc_alu_req_t co_alu_req_c,
    output logic co_sfu_req_valid_c,
    output oc_sfu_req_t co_sfu_req_c,
    input logic sfu_co_req_ready_c,
    output logic co_var_req_valid_c,
    output oc_var_req_t co_var_req_c,
    input logic var_co_req_ready_c,
    output logic co_lsu_req_valid_c,
    output oc_lsu_req_t co_lsu_req_c,
    input logic lsu_co_req_ready_c,
    input logic [OC_RF_BANKS-1:0] wb_rf_wr_valid_w,
    input logic [OC_RF_BANKS-1:0][OC_RF_ROW_W-1:0] wb_rf_wr_row_w,
    input oc_lane_mask_t [OC_RF_BANKS-1:0] wb_rf_wr_mask_w,
    input oc_warp_data_t [OC_RF_BANKS-1:0] wb_rf_wr_data_w
);

  assign co_is_free_c = '0;
  assign co_is_reads_done_valid_c = '0;
  assign co_is_reads_done_c = '0;
  assign co_alu_req_valid_c = '0;
  assign co_alu_req_c = '0;
  assign co_sfu_req_valid_c = '0;
  assign co_sfu_req_c = '0;
  assign co_var_req_valid_c = '0;
  assign co_var_req_c = '0;
  assign co_lsu_req_valid_c = '0;
  assign co_lsu_req_c = '0;

endmodule
