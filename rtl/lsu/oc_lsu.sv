// ============================================================================
// oc_lsu.sv : interface stub, body not written yet
// ============================================================================

module oc_lsu
  import oc_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned ARRAY_KB = 128
) (
    input logic clk,
    input logic rst_n,
    input logic lc_all_cta_cfg_valid_l,
    input oc_cta_t lc_all_cta_cfg_slot_l,
    input oc_cta_cfg_t lc_all_cta_cfg_l,
    input logic [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input logic [NUM_SUBCORES-1:0] sc_lsu_req_valid_c,
    input oc_lsu_req_t [NUM_SUBCORES-1:0] sc_lsu_req_c,
    output logic [NUM_SUBCORES-1:0] lsu_sc_req_ready_m0,
    output logic [NUM_SUBCORES-1:0] lsu_sc_ld_rsp_valid_m7,
    output oc_ld_rsp_t [NUM_SUBCORES-1:0] lsu_sc_ld_rsp_m7,
    input logic [NUM_SUBCORES-1:0] sc_lsu_ld_rsp_ready_w,
    output logic [NUM_SUBCORES-1:0] lsu_sc_event_valid_m,
    output oc_mem_event_t [NUM_SUBCORES-1:0] lsu_sc_event_m,
    output logic lsu_lc_fault_valid_m,
    output oc_fault_t lsu_lc_fault_m,
    output logic lsu_lc_smem_pass_m,
    output logic lsu_l1_req_valid_m1,
    output oc_l1_req_t lsu_l1_req_m1,
    input logic l1_lsu_req_ready_m1,
    input logic l1_lsu_rsp_valid_m4,
    input oc_l1_rsp_t l1_lsu_rsp_m4,
    output logic lsu_l1_rsp_ready_m4,
    input logic l1_lsu_wr_rsp_valid_a,
    input oc_l1_wr_rsp_t l1_lsu_wr_rsp_a
);

  assign lsu_sc_req_ready_m0 = '0;
  assign lsu_sc_ld_rsp_valid_m7 = '0;
  assign lsu_sc_ld_rsp_m7 = '0;
  assign lsu_sc_event_valid_m = '0;
  assign lsu_sc_event_m = '0;
  assign lsu_lc_fault_valid_m = '0;
  assign lsu_lc_fault_m = '0;
  assign lsu_lc_smem_pass_m = '0;
  assign lsu_l1_req_valid_m1 = '0;
  assign lsu_l1_req_m1 = '0;
  assign lsu_l1_rsp_ready_m4 = '0;

endmodule
