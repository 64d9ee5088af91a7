// ============================================================================
// oc_launch.sv : interface stub, body not written yet
// ============================================================================

module oc_launch
  import oc_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned WARP_SLOTS = 16,
    parameter int unsigned ARRAY_KB = 128,
    parameter oc_variant_e VARIANT = OC_BUILD_VARIANT
) (
    input logic clk,
    input logic rst_n,
    input logic s_axis_cta_tvalid,
    output logic s_axis_cta_tready,
    input logic [OC_AXIS_DATA_W-1:0] s_axis_cta_tdata,
    input logic s_axis_cta_tlast,
    output logic m_axis_done_tvalid,
    input logic m_axis_done_tready,
    output logic [OC_AXIS_DATA_W-1:0] m_axis_done_tdata,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [OC_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [OC_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    input logic [2:0] s_apb_pprot,
    output logic s_apb_pready,
    output logic [OC_APB_DATA_W-1:0] s_apb_prdata,
    output logic s_apb_pslverr,
    output logic irq,
    output logic lc_all_cta_cfg_valid_l,
    output oc_cta_t lc_all_cta_cfg_slot_l,
    output oc_cta_cfg_t lc_all_cta_cfg_l,
    output logic [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    output logic [15:0] lc_all_starve_bound_l,
    output logic [7:0] lc_l1_atom_retry_l,
    output logic [NUM_SUBCORES-1:0] lc_sc_warp_init_valid_l,
    output oc_warp_init_t [NUM_SUBCORES-1:0] lc_sc_warp_init_l,
    output logic [NUM_SUBCORES-1:0] lc_sc_warp_free_valid_l,
    output oc_wslot_t [NUM_SUBCORES-1:0] lc_sc_warp_free_wslot_l,
    output logic [NUM_SUBCORES-1:0] lc_sc_rf_zero_valid_l,
    output oc_rf_zero_t [NUM_SUBCORES-1:0] lc_sc_rf_zero_l,
    input logic [NUM_SUBCORES-1:0] sc_lc_rf_zero_ready_w,
    input logic [NUM_SUBCORES-1:0] sc_lc_retire_valid_i,
    input oc_wslot_t [NUM_SUBCORES-1:0] sc_lc_retire_wslot_i,
    input logic [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] sc_lc_warp_busy_i,
    input logic [NUM_SUBCORES-1:0] sc_lc_bar_valid_i,
    input oc_bar_arrive_t [NUM_SUBCORES-1:0] sc_lc_bar_i,
    output logic [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] lc_sc_bar_release_l,
    input logic [NUM_SUBCORES-1:0] sc_lc_fault_valid_i,
    input oc_fault_t [NUM_SUBCORES-1:0] sc_lc_fault_i,
    input logic lsu_lc_fault_valid_m,
    input oc_fault_t lsu_lc_fault_m,
    input logic [NUM_SUBCORES-1:0] sc_lc_issued_i,
    input logic [NUM_SUBCORES-1:0] sc_lc_fp32_busy_e1,
    input logic lsu_lc_smem_pass_m,
    input logic l1_lc_hit_m,
    input logic l1_lc_miss_m,
    output logic lc_ic_inval_req_l,
    input logic ic_lc_inval_done_f1,
    output logic lc_l1_zero_valid_l,
    output logic [OC_SMEM_ROW_W-1:0] lc_l1_zero_row_l,
    input logic l1_lc_zero_ready_m,
    output logic [1:0] lc_l1_split_l,
    output logic lc_l1_inval_req_l,
    input logic l1_lc_inval_done_m,
    input logic l1_lc_idle_m
);

  assign s_axis_cta_tready = '0;
  assign m_axis_done_tvalid = '0;
  assign m_axis_done_tdata = '0;
  assign s_apb_pready = '0;
  assign s_apb_prdata = '0;
  assign s_apb_pslverr = '0;
  assign irq = '0;
  assign lc_all_cta_cfg_valid_l = '0;
  assign lc_all_cta_cfg_slot_l = '0;
  assign lc_all_cta_cfg_l = '0;
  assign lc_all_kill_l = '0;
  assign lc_all_starve_bound_l = '0;
  assign lc_l1_atom_retry_l = '0;
  assign lc_sc_warp_init_valid_l = '0;
  assign lc_sc_warp_init_l = '0;
  assign lc_sc_warp_free_valid_l = '0;
  assign lc_sc_warp_free_wslot_l = '0;
  assign lc_sc_rf_zero_valid_l = '0;
  assign lc_sc_rf_zero_l = '0;
  assign lc_sc_bar_release_l = '0;
  assign lc_ic_inval_req_l = '0;
  assign lc_l1_zero_valid_l = '0;
  assign lc_l1_zero_row_l = '0;
  assign lc_l1_split_l = '0;
  assign lc_l1_inval_req_l = '0;

endmodule
