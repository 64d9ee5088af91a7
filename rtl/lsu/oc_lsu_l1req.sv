// ============================================================================
// oc_lsu_l1req.sv : line assembly and the in-order L1 request port
// ============================================================================

module oc_lsu_l1req
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic          [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_rec_t       [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    // lines and passes
    input  logic                             co_l1q_valid_m3,
    input  logic                             co_l1q_kept_m3,
    input  oc_lsu_beat_t                     co_l1q_m3,
    output logic                             l1q_co_ready_m3,
    // write tracker
    input  logic                             wt_l1q_ready_m4,
    output logic                             l1q_wt_push_m4,
    output oc_lsu_wr_t                       l1q_wt_m4,
    // L1 request port
    output logic                             lsu_l1_req_valid_m1,
    output oc_l1_req_t                       lsu_l1_req_m1,
    input  logic                             l1_lsu_req_ready_m1,
    input  logic                             l1_lsu_kept_ready_m1,
    input  logic                             l1_lsu_kept_store_ready_m1,
    output logic                             lsu_lc_smem_pass_m,
    // global atomic sequencer
    output logic                             l1q_at_enter_m5,
    output oc_line_addr_t                    l1q_at_line_m5,
    input  logic                             at_l1q_hazard_m5,
    input  logic                             at_l1q_req_valid,
    input  oc_l1_req_t                       at_l1q_req,
    output logic                             l1q_at_req_ready,
    // kept load lines of killed CTAs
    input  logic                             kp_l1q_req_valid,
    input  oc_l1_req_t                       kp_l1q_req,
    output logic                             l1q_kp_req_ready,
    // instructions that perform no access
    input  logic                             fault_ok_m5,
    input  logic                             ret_ok_m5,
    output logic                             l1q_fault_fire_m5,
    output oc_fault_t                        l1q_fault_m5,
    output logic                             l1q_ret_own_m5,
    // lanes of a killed CTA's line withdrawn from the port
    output logic                             l1q_ret_abort_m5,
    output logic          [    OC_LDT_W-1:0] l1q_ret_idx_m5,
    output oc_lane_mask_t                    l1q_ret_lanes_m5,
    input  logic                             ret_l1q_ready_m5,
    output logic                             l1q_ret_fire_m5,
    output oc_sc_t                           l1q_ret_sc_m5,
    output oc_ld_rsp_t                       l1q_ret_m5,
    // entered and shared-store events
    output logic                             l1q_ev_valid_m5,
    output oc_sc_t                           l1q_ev_sc_m5,
    output oc_mem_event_t                    l1q_ev_m5
);

  // ==========================================================================
  // Port control
  // ==========================================================================

  oc_lane_mask_t                     beat_lanes_m4;
  oc_lsu_wofs_t                      beat_wofs_m4;
  oc_warp_data_t                     beat_data_m4;
  logic                              beat_store_m4;
  logic                              move_m4;
  // Read by the testbench only.
  // verilator lint_off UNUSEDSIGNAL
  logic                              valid_m4_q;
  logic                              valid_m5_q;
  oc_lsu_out_t                       out_m5_q;
  // verilator lint_on UNUSEDSIGNAL

  logic                              pick_at;
  logic                              word_zero_m1;
  logic                              word_m4_m1;
  logic          [    OC_LINE_W-1:0] port_data_m1;
  logic          [OC_LINE_BYTES-1:0] port_byte_en_m1;

  oc_lsu_l1req_ctrl u_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lc_all_kill_l             (lc_all_kill_l),
      .lc_all_rec_l              (lc_all_rec_l),
      .co_l1q_valid_m3           (co_l1q_valid_m3),
      .co_l1q_kept_m3            (co_l1q_kept_m3),
      .co_l1q_m3                 (co_l1q_m3),
      .l1q_co_ready_m3           (l1q_co_ready_m3),
      .wt_l1q_ready_m4           (wt_l1q_ready_m4),
      .l1q_wt_push_m4            (l1q_wt_push_m4),
      .l1q_wt_m4                 (l1q_wt_m4),
      .lsu_l1_req_valid_m1       (lsu_l1_req_valid_m1),
      .lsu_l1_req_m1             (lsu_l1_req_m1),
      .l1_lsu_req_ready_m1       (l1_lsu_req_ready_m1),
      .l1_lsu_kept_ready_m1      (l1_lsu_kept_ready_m1),
      .l1_lsu_kept_store_ready_m1(l1_lsu_kept_store_ready_m1),
      .lsu_lc_smem_pass_m        (lsu_lc_smem_pass_m),
      .l1q_at_enter_m5           (l1q_at_enter_m5),
      .l1q_at_line_m5            (l1q_at_line_m5),
      .at_l1q_hazard_m5          (at_l1q_hazard_m5),
      .at_l1q_req_valid          (at_l1q_req_valid),
      .at_l1q_req                (at_l1q_req),
      .l1q_at_req_ready          (l1q_at_req_ready),
      .kp_l1q_req_valid          (kp_l1q_req_valid),
      .kp_l1q_req                (kp_l1q_req),
      .l1q_kp_req_ready          (l1q_kp_req_ready),
      .fault_ok_m5               (fault_ok_m5),
      .ret_ok_m5                 (ret_ok_m5),
      .l1q_fault_fire_m5         (l1q_fault_fire_m5),
      .l1q_fault_m5              (l1q_fault_m5),
      .l1q_ret_own_m5            (l1q_ret_own_m5),
      .l1q_ret_abort_m5          (l1q_ret_abort_m5),
      .l1q_ret_idx_m5            (l1q_ret_idx_m5),
      .l1q_ret_lanes_m5          (l1q_ret_lanes_m5),
      .ret_l1q_ready_m5          (ret_l1q_ready_m5),
      .l1q_ret_fire_m5           (l1q_ret_fire_m5),
      .l1q_ret_sc_m5             (l1q_ret_sc_m5),
      .l1q_ret_m5                (l1q_ret_m5),
      .l1q_ev_valid_m5           (l1q_ev_valid_m5),
      .l1q_ev_sc_m5              (l1q_ev_sc_m5),
      .l1q_ev_m5                 (l1q_ev_m5),
      .beat_lanes_m4             (beat_lanes_m4),
      .beat_wofs_m4              (beat_wofs_m4),
      .beat_data_m4              (beat_data_m4),
      .beat_store_m4             (beat_store_m4),
      .move_m4                   (move_m4),
      .pick_at                   (pick_at),
      .word_zero_m1              (word_zero_m1),
      .word_m4_m1                (word_m4_m1),
      .port_data_m1              (port_data_m1),
      .port_byte_en_m1           (port_byte_en_m1),
      .valid_m4_q                (valid_m4_q),
      .valid_m5_q                (valid_m5_q),
      .out_m5_q                  (out_m5_q)
  );

  // ==========================================================================
  // Store words, in slices of the line
  // ==========================================================================

  localparam int unsigned SLICE_WORDS = 8;
  localparam int unsigned SLICES = OC_LINE_WORDS / SLICE_WORDS;
  localparam int unsigned SLICE_BITS = SLICE_WORDS * OC_WORD_W;
  localparam int unsigned SLICE_BYTES = SLICE_WORDS * 4;

  // Each slice assembles its words of a store line in m4, holds them in m5
  // and drives them onto the port. The byte enables go with the words.
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    oc_lsu_l1req_slice #(
        .FIRST_WORD(slice * SLICE_WORDS),
        .WORDS     (SLICE_WORDS)
    ) u_slice (
        .clk              (clk),
        .beat_lanes_m4    (beat_lanes_m4),
        .beat_wofs_m4     (beat_wofs_m4),
        .beat_data_m4     (beat_data_m4),
        .beat_store_m4    (beat_store_m4),
        .move_m4          (move_m4),
        .pick_at          (pick_at),
        .pick_kp          (word_zero_m1),
        .pick_m4          (word_m4_m1),
        .at_data          (at_l1q_req.data[slice*SLICE_BITS+:SLICE_BITS]),
        .at_byte_en       (at_l1q_req.byte_en[slice*SLICE_BYTES+:SLICE_BYTES]),
        .lsu_l1_data_m1   (port_data_m1[slice*SLICE_BITS+:SLICE_BITS]),
        .lsu_l1_byte_en_m1(port_byte_en_m1[slice*SLICE_BYTES+:SLICE_BYTES])
    );
  end

endmodule
