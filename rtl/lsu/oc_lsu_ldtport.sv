// ============================================================================
// oc_lsu_ldtport.sv : load-table allocation and lane-abort ports
// ============================================================================

module oc_lsu_ldtport
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    // kill level of every CTA slot
    input  logic             [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    // allocation: kept engine ahead of the coalescer
    input  logic                                ldt_co_free_m2,
    output logic                                ldt_co_free_gate_m2,
    input  logic                                co_ldt_alloc_m2,
    // Only the instruction's identity, tag, lanes and offsets are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_lsu_chk_t                         agu_co_m2,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                kp_ldt_want,
    input  logic                                kp_ldt_alloc,
    input  oc_lsu_ldt_info_t                    kp_ldt_info,
    input  oc_lane_mask_t                       kp_ldt_mask,
    input  oc_lsu_wofs_t                        kp_ldt_wofs,
    output logic                                ldt_alloc_m2,
    output logic                                ldt_kept_m2,
    output oc_lsu_ldt_info_t                    ldt_info_m2,
    output oc_lane_mask_t                       ldt_mask_m2,
    output oc_lsu_wofs_t                        ldt_wofs_m2,
    // lane aborts: a withdrawn port request ahead of the coalescer
    input  logic                                l1q_ret_abort_m5,
    input  logic             [    OC_LDT_W-1:0] l1q_ret_idx_m5,
    input  oc_lane_mask_t                       l1q_ret_lanes_m5,
    output logic                                ret_l1q_ready_m5,
    input  logic                                co_ret_abort_valid_m3,
    input  logic             [    OC_LDT_W-1:0] co_ret_abort_idx_m3,
    input  oc_lane_mask_t                       co_ret_abort_lanes_m3,
    output logic                                ret_co_abort_ready_m3,
    output logic                                abort_valid_m3,
    output logic             [    OC_LDT_W-1:0] abort_idx_m3,
    output oc_lane_mask_t                       abort_lanes_m3,
    input  logic                                abort_ready_m3
);

  // ---- allocation ----
  oc_lsu_ldt_info_t co_ldt_info_m2;

  assign co_ldt_info_m2.id       = agu_co_m2.id;
  assign co_ldt_info_m2.to_stack = agu_co_m2.to_stack;
  assign co_ldt_info_m2.tag      = agu_co_m2.tag;

  assign ldt_co_free_gate_m2     = ldt_co_free_m2 && !kp_ldt_want;
  assign ldt_alloc_m2            = co_ldt_alloc_m2 || kp_ldt_alloc;
  // A killed CTA's instruction that still takes an entry, a kept global
  // load, fill or atomic, holds a credit kept for killed work.
  assign ldt_kept_m2             = kp_ldt_want || lc_all_kill_l[agu_co_m2.id.cta];
  assign ldt_info_m2             = kp_ldt_want ? kp_ldt_info : co_ldt_info_m2;
  assign ldt_mask_m2             = kp_ldt_want ? kp_ldt_mask : agu_co_m2.mask;
  assign ldt_wofs_m2             = kp_ldt_want ? kp_ldt_wofs : agu_co_m2.wofs;

  // ---- lane aborts ----
  assign abort_valid_m3          = l1q_ret_abort_m5 || co_ret_abort_valid_m3;
  assign abort_idx_m3            = l1q_ret_abort_m5 ? l1q_ret_idx_m5 : co_ret_abort_idx_m3;
  assign abort_lanes_m3          = l1q_ret_abort_m5 ? l1q_ret_lanes_m5 : co_ret_abort_lanes_m3;
  assign ret_l1q_ready_m5        = abort_ready_m3;
  assign ret_co_abort_ready_m3   = abort_ready_m3 && !l1q_ret_abort_m5;

endmodule
