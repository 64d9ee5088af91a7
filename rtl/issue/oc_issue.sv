// ============================================================================
// oc_issue.sv : interface stub, body not written yet
// ============================================================================

module oc_issue
  import oc_pkg::*;
#(
    parameter int unsigned SC_ID = 0,
    parameter int unsigned WARP_SLOTS = 16,
    parameter oc_variant_e VARIANT = OC_BUILD_VARIANT
) (
    input logic clk,
    input logic rst_n,
    input logic lc_all_cta_cfg_valid_l,
    input oc_cta_t lc_all_cta_cfg_slot_l,
    input oc_cta_cfg_t lc_all_cta_cfg_l,
    input logic [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input logic [15:0] lc_all_starve_bound_l,
    input logic lc_sc_warp_init_valid_l,
    input oc_warp_init_t lc_sc_warp_init_l,
    input logic lc_sc_warp_free_valid_l,
    input oc_wslot_t lc_sc_warp_free_wslot_l,
    input logic fe_de_bundle_valid_f1,
    input oc_fetch_bundle_t fe_de_bundle_f1,
    output logic [WARP_SLOTS-1:0][1:0] de_fe_ibuf_free_d,
    output logic is_fe_redirect_valid_i,
    output oc_redirect_t is_fe_redirect_i,
    output logic [WARP_SLOTS-1:0] ss_fe_rpc_valid_i,
    output oc_pc_t [WARP_SLOTS-1:0] ss_fe_rpc_i,
    output logic is_co_issue_valid_i,
    output oc_issue_t is_co_issue_i,
    input logic [OC_CU_CLASSES-1:0] co_is_free_c,
    input logic co_is_reads_done_valid_c,
    input oc_reads_done_t co_is_reads_done_c,
    input logic [OC_RELEASE_PORTS-1:0] wb_is_release_valid_w,
    input oc_sb_release_t [OC_RELEASE_PORTS-1:0] wb_is_release_w,
    input logic wb_is_pred_wr_valid_w,
    input oc_pred_wr_t wb_is_pred_wr_w,
    input logic lsu_sc_event_valid_m,
    input oc_mem_event_t lsu_sc_event_m,
    output logic is_lsu_stack_req_valid_i,
    output oc_lsu_req_t is_lsu_stack_req_i,
    input logic lsu_is_stack_req_ready_i,
    input logic wb_is_fill_valid_w,
    input oc_ld_rsp_t wb_is_fill_w,
    output logic sc_lc_bar_valid_i,
    output oc_bar_arrive_t sc_lc_bar_i,
    input logic [WARP_SLOTS-1:0] lc_sc_bar_release_l,
    output logic sc_lc_fault_valid_i,
    output oc_fault_t sc_lc_fault_i,
    output logic sc_lc_retire_valid_i,
    output oc_wslot_t sc_lc_retire_wslot_i,
    output logic [WARP_SLOTS-1:0] sc_lc_warp_busy_i,
    output logic sc_lc_issued_i
);

  assign de_fe_ibuf_free_d = '0;
  assign is_fe_redirect_valid_i = '0;
  assign is_fe_redirect_i = '0;
  assign ss_fe_rpc_valid_i = '0;
  assign ss_fe_rpc_i = '0;
  assign is_co_issue_valid_i = '0;
  assign is_co_issue_i = '0;
  assign is_lsu_stack_req_valid_i = '0;
  assign is_lsu_stack_req_i = '0;
  assign sc_lc_bar_valid_i = '0;
  assign sc_lc_bar_i = '0;
  assign sc_lc_fault_valid_i = '0;
  assign sc_lc_fault_i = '0;
  assign sc_lc_retire_valid_i = '0;
  assign sc_lc_retire_wslot_i = '0;
  assign sc_lc_warp_busy_i = '0;
  assign sc_lc_issued_i = '0;

endmodule
