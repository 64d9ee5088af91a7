// ============================================================================
// oc_lsu_coalesce.sv : global line coalescing and shared bank passes
// ============================================================================

module oc_lsu_coalesce
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic          [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_rec_t       [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    // checked instruction
    input  logic                             agu_co_valid_m2,
    input  oc_lsu_chk_t                      agu_co_m2,
    output logic                             co_agu_ready_m2,
    // load table allocation
    input  logic                             ldt_co_free_m2,
    input  logic          [    OC_LDT_W-1:0] ldt_co_free_idx_m2,
    output logic                             co_ldt_alloc_m2,
    // global store credits
    input  logic                             wt_co_credit_ok_m2,
    output logic                             co_wt_credit_take_m2,
    // lines and passes
    output logic                             co_l1q_valid_m3,
    output logic                             co_l1q_kept_m3,
    output oc_lsu_beat_t                     co_l1q_m3,
    input  logic                             l1q_co_ready_m3,
    // beat without access of a killed instruction, retired by the drop unit
    output logic                             co_dr_valid_m3,
    output oc_lsu_drop_t                     co_dr_m3,
    output logic                             co_dr_stall_m3,
    output logic                             co_dr_fault_m3,
    output oc_fault_t                        co_dr_flt_m3,
    input  logic                             dr_co_fire_m3,
    // global atomic to the exclusive sequencer
    output logic                             co_at_valid_m3,
    output oc_lsu_gatom_t                    co_at_m3,
    input  logic                             at_co_ready_m3,
    // atomic read data and abort
    input  logic                             ret_co_valid_m5,
    input  logic          [    OC_LDT_W-1:0] ret_co_idx_m5,
    input  oc_warp_data_t                    ret_co_old_m5,
    output logic                             co_ret_abort_valid_m3,
    output logic          [    OC_LDT_W-1:0] co_ret_abort_idx_m3,
    output oc_lane_mask_t                    co_ret_abort_lanes_m3,
    input  logic                             ret_co_abort_ready_m3
);

  localparam int unsigned LANES = LSU_CO_SLICE_LANES;

  // The unit testbench watches the m3 stage here.
  // verilator lint_off UNUSEDSIGNAL
  logic                                  valid_m3_q;
  oc_lsu_atom_pass_e                     atom_state_q;
  // verilator lint_on UNUSEDSIGNAL
  oc_lsu_chk_t                           instr_m3_q;
  oc_lane_mask_t                         remain_m3_q;
  logic              [OC_SMEM_BANKS-1:0] bank_en_m3;
  oc_lsu_rows_t                          bank_row_m3;
  oc_lane_mask_t     [LSU_CO_SLICES-1:0] bank_leaders;
  oc_lane_mask_t                         pass_lanes_m3;
  logic                                  atom_data_m3;
  oc_warp_data_t                         atom_new_q;

  // ==========================================================================
  // Coalescer control
  // ==========================================================================

  oc_lsu_coalesce_ctrl u_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lc_all_kill_l        (lc_all_kill_l),
      .lc_all_rec_l         (lc_all_rec_l),
      .agu_co_valid_m2      (agu_co_valid_m2),
      .agu_co_m2            (agu_co_m2),
      .co_agu_ready_m2      (co_agu_ready_m2),
      .ldt_co_free_m2       (ldt_co_free_m2),
      .ldt_co_free_idx_m2   (ldt_co_free_idx_m2),
      .co_ldt_alloc_m2      (co_ldt_alloc_m2),
      .wt_co_credit_ok_m2   (wt_co_credit_ok_m2),
      .co_wt_credit_take_m2 (co_wt_credit_take_m2),
      .co_l1q_valid_m3      (co_l1q_valid_m3),
      .co_l1q_kept_m3       (co_l1q_kept_m3),
      .co_l1q_m3            (co_l1q_m3),
      .l1q_co_ready_m3      (l1q_co_ready_m3),
      .co_dr_valid_m3       (co_dr_valid_m3),
      .co_dr_m3             (co_dr_m3),
      .co_dr_stall_m3       (co_dr_stall_m3),
      .co_dr_fault_m3       (co_dr_fault_m3),
      .co_dr_flt_m3         (co_dr_flt_m3),
      .dr_co_fire_m3        (dr_co_fire_m3),
      .co_at_valid_m3       (co_at_valid_m3),
      .co_at_m3             (co_at_m3),
      .at_co_ready_m3       (at_co_ready_m3),
      .ret_co_valid_m5      (ret_co_valid_m5),
      .ret_co_idx_m5        (ret_co_idx_m5),
      .co_ret_abort_valid_m3(co_ret_abort_valid_m3),
      .co_ret_abort_idx_m3  (co_ret_abort_idx_m3),
      .co_ret_abort_lanes_m3(co_ret_abort_lanes_m3),
      .ret_co_abort_ready_m3(ret_co_abort_ready_m3),
      .valid_m3_q           (valid_m3_q),
      .instr_m3_q           (instr_m3_q),
      .remain_m3_q          (remain_m3_q),
      .atom_state_q         (atom_state_q),
      .bank_en_m3           (bank_en_m3),
      .bank_row_m3          (bank_row_m3),
      .bank_leaders         (bank_leaders),
      .pass_lanes_m3        (pass_lanes_m3),
      .atom_data_m3         (atom_data_m3),
      .atom_new_q           (atom_new_q)
  );

  // ==========================================================================
  // Slices, a group of lanes and the shared banks of the same numbers
  // ==========================================================================

  for (genvar part = 0; part < LSU_CO_SLICES; part++) begin : g_slice
    oc_lsu_coalesce_slice #(
        .FIRST(part * LANES)
    ) u_slice (
        .clk          (clk),
        .instr_m3_q   (instr_m3_q),
        .remain_m3_q  (remain_m3_q),
        .bank_en      (bank_en_m3[part*LANES+:LANES]),
        .bank_row     (bank_row_m3[part*LANES+:LANES]),
        .bank_leaders (bank_leaders[part]),
        .all_bank_row (bank_row_m3),
        .pass_lanes   (pass_lanes_m3[part*LANES+:LANES]),
        .atom_data_m3 (atom_data_m3),
        .ret_co_old_m5(ret_co_old_m5[part*LANES+:LANES]),
        .atom_new_q   (atom_new_q[part*LANES+:LANES])
    );
  end

endmodule
