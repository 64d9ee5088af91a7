// ============================================================================
// oc_fetch.sv : interface stub, body not written yet
// ============================================================================

module oc_fetch
  import oc_pkg::*;
#(
    parameter int unsigned WARP_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic lc_all_cta_cfg_valid_l,
    input oc_cta_t lc_all_cta_cfg_slot_l,
    input oc_cta_cfg_t lc_all_cta_cfg_l,
    input logic [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input logic lc_sc_warp_init_valid_l,
    input oc_warp_init_t lc_sc_warp_init_l,
    input logic lc_sc_warp_free_valid_l,
    input oc_wslot_t lc_sc_warp_free_wslot_l,
    output logic fe_ic_req_valid_f0,
    output oc_ic_req_t fe_ic_req_f0,
    input logic ic_fe_req_ready_f0,
    input logic ic_fe_rsp_valid_f1,
    input oc_ic_rsp_t ic_fe_rsp_f1,
    input logic ic_fe_fill_valid_f1,
    input oc_ic_fill_t ic_fe_fill_f1,
    output logic fe_de_bundle_valid_f1,
    output oc_fetch_bundle_t fe_de_bundle_f1,
    input logic [WARP_SLOTS-1:0][1:0] de_fe_ibuf_free_d,
    input logic is_fe_redirect_valid_i,
    input oc_redirect_t is_fe_redirect_i,
    input logic [WARP_SLOTS-1:0] ss_fe_rpc_valid_i,
    input oc_pc_t [WARP_SLOTS-1:0] ss_fe_rpc_i
);

  assign fe_ic_req_valid_f0 = '0;
  assign fe_ic_req_f0 = '0;
  assign fe_de_bundle_valid_f1 = '0;
  assign fe_de_bundle_f1 = '0;

endmodule
