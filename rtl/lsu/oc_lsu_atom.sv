// ============================================================================
// oc_lsu_atom.sv : global atomic exclusive sequencer
// ============================================================================

module oc_lsu_atom
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic              [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_rec_t           [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    input  logic              [             7:0] lc_lsu_atom_retry_l,
    // instruction from the coalescer
    input  logic                                 co_at_valid_m3,
    input  oc_lsu_gatom_t                        co_at_m3,
    output logic                                 at_co_ready_m3,
    // the instruction's place in the request stream has reached the L1
    input  logic                                 l1q_at_enter_m5,
    // same-line check of the request stream
    input  oc_line_addr_t                        l1q_at_line_m5,
    output logic                                 at_l1q_hazard_m5,
    // exclusive accesses to the L1 port
    output logic                                 at_l1q_req_valid,
    output oc_l1_req_t                           at_l1q_req,
    input  logic                                 l1q_at_req_ready,
    // exclusive responses
    input  logic                                 l1_lsu_atom_rsp_valid_a,
    input  oc_l1_rsp_t                           l1_lsu_atom_rsp_a,
    input  logic                                 l1_lsu_atom_wr_rsp_valid_a,
    input  oc_l1_wr_rsp_t                        l1_lsu_atom_wr_rsp_a,
    // lane results to the return stage
    output logic                                 at_ret_valid_m4,
    output oc_lsu_gatom_ret_t                    at_ret_m4,
    input  logic                                 ret_at_ready_m4,
    // fault, sent before the last lane result
    output logic                                 at_fault_valid,
    output oc_fault_t                            at_fault,
    input  logic                                 at_fault_ok,
    // sequencer state for the checker
    output logic                                 at_busy
);

  localparam int unsigned LANES = LSU_ATOM_SLICE_LANES;

  // The load-store checker reads the running instruction here.
  // verilator lint_off UNUSEDSIGNAL
  oc_lsu_atom_head_t                                        instr_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                     queue_load;
  logic              [LSU_ATOM_QUEUE-1:0][LSU_ATOM_QUEUE:0] queue_src;
  logic                                                     take;
  oc_lsu_atom_lane_t [      OC_LANES-1:0]                   instr_lane_q;
  oc_lsu_keys_t                                             instr_key;
  oc_lsu_wofs_t                                             instr_wofs;
  oc_warp_data_t                                            instr_data;
  oc_warp_data_t                                            instr_cmp;
  oc_lane_mask_t                                            calc_q;
  logic                                                     calc_en;
  logic              [ OC_LINE_WORDS-1:0][    OC_LANES-1:0] word_leader;
  logic              [ OC_LINE_WORDS-1:0]                   word_busy;
  logic                                                     read_done;
  logic              [ OC_LINE_WORDS-1:0][   OC_WORD_W-1:0] words_q;
  oc_lane_mask_t                                            step_lanes;
  oc_warp_data_t                                            old_q;
  logic              [     LSU_KEY_W-1:0]                   leader_key;
  logic              [     LSU_KEY_W-1:0]                   instr_offset_key;
  logic              [LSU_ATOM_QUEUE-1:0][   LSU_KEY_W-1:0] queue_offset_key;
  oc_lane_mask_t                                            leader_hit;
  oc_lane_mask_t                                            instr_hit;
  logic              [LSU_ATOM_QUEUE-1:0][    OC_LANES-1:0] queue_hit;
  oc_lsu_atom_head_t                                        co_at_head_m3;
  oc_lsu_atom_lane_t [      OC_LANES-1:0]                   co_at_lane_m3;

  // ==========================================================================
  // Instruction and lane parts
  // ==========================================================================

  assign co_at_head_m3.id            = co_at_m3.id;
  assign co_at_head_m3.atom          = co_at_m3.atom;
  assign co_at_head_m3.atom_unsigned = co_at_m3.atom_unsigned;
  assign co_at_head_m3.ldt_idx       = co_at_m3.ldt_idx;
  assign co_at_head_m3.mask          = co_at_m3.mask;
  assign co_at_head_m3.base_line     = co_at_m3.base_line;

  for (genvar lane = 0; lane < OC_LANES; lane++) begin : g_lane
    assign co_at_lane_m3[lane].key  = co_at_m3.key[lane];
    assign co_at_lane_m3[lane].wofs = co_at_m3.wofs[lane];
    assign co_at_lane_m3[lane].data = co_at_m3.data[lane];
    assign co_at_lane_m3[lane].cmp  = co_at_m3.cmp[lane];
    assign instr_key[lane]          = instr_lane_q[lane].key;
    assign instr_wofs[lane]         = instr_lane_q[lane].wofs;
    assign instr_data[lane]         = instr_lane_q[lane].data;
    assign instr_cmp[lane]          = instr_lane_q[lane].cmp;
  end

  // ==========================================================================
  // Sequencer control
  // ==========================================================================

  oc_lsu_atom_ctrl u_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lc_all_kill_l             (lc_all_kill_l),
      .lc_all_rec_l              (lc_all_rec_l),
      .lc_lsu_atom_retry_l       (lc_lsu_atom_retry_l),
      .co_at_valid_m3            (co_at_valid_m3),
      .co_at_head_m3             (co_at_head_m3),
      .at_co_ready_m3            (at_co_ready_m3),
      .l1q_at_enter_m5           (l1q_at_enter_m5),
      .l1q_at_line_m5            (l1q_at_line_m5),
      .at_l1q_hazard_m5          (at_l1q_hazard_m5),
      .at_l1q_req_valid          (at_l1q_req_valid),
      .at_l1q_req                (at_l1q_req),
      .l1q_at_req_ready          (l1q_at_req_ready),
      .l1_lsu_atom_rsp_valid_a   (l1_lsu_atom_rsp_valid_a),
      .l1_lsu_atom_rsp_a         (l1_lsu_atom_rsp_a),
      .l1_lsu_atom_wr_rsp_valid_a(l1_lsu_atom_wr_rsp_valid_a),
      .l1_lsu_atom_wr_rsp_a      (l1_lsu_atom_wr_rsp_a),
      .at_ret_valid_m4           (at_ret_valid_m4),
      .at_ret_m4                 (at_ret_m4),
      .ret_at_ready_m4           (ret_at_ready_m4),
      .at_fault_valid            (at_fault_valid),
      .at_fault                  (at_fault),
      .at_fault_ok               (at_fault_ok),
      .at_busy                   (at_busy),
      .queue_load                (queue_load),
      .queue_src                 (queue_src),
      .take                      (take),
      .instr_q                   (instr_q),
      .instr_key                 (instr_key),
      .calc_q                    (calc_q),
      .calc_en                   (calc_en),
      .word_leader               (word_leader),
      .word_busy                 (word_busy),
      .read_done                 (read_done),
      .words_q                   (words_q),
      .step_lanes                (step_lanes),
      .old_q                     (old_q),
      .leader_key                (leader_key),
      .instr_offset_key          (instr_offset_key),
      .queue_offset_key          (queue_offset_key),
      .leader_hit                (leader_hit),
      .instr_hit                 (instr_hit),
      .queue_hit                 (queue_hit)
  );

  // ==========================================================================
  // Slices, a group of lanes and the line words of the same numbers
  // ==========================================================================

  for (genvar part = 0; part < LSU_ATOM_SLICES; part++) begin : g_slice
    logic [LSU_ATOM_QUEUE-1:0][LANES-1:0] part_queue_hit;

    oc_lsu_atom_slice #(
        .FIRST(part * LANES)
    ) u_slice (
        .clk                (clk),
        .co_at_lane_m3      (co_at_lane_m3[part*LANES+:LANES]),
        .queue_load         (queue_load),
        .queue_src          (queue_src),
        .take               (take),
        .instr_lane_q       (instr_lane_q[part*LANES+:LANES]),
        .instr_atom         (instr_q.atom),
        .instr_atom_unsigned(instr_q.atom_unsigned),
        .instr_wofs         (instr_wofs),
        .instr_data         (instr_data),
        .instr_cmp          (instr_cmp),
        .calc_q             (calc_q),
        .calc_en            (calc_en),
        .word_leader        (word_leader[part*LANES+:LANES]),
        .word_busy          (word_busy[part*LANES+:LANES]),
        .read_done          (read_done),
        .read_words         (l1_lsu_atom_rsp_a.data[part*LANES*OC_WORD_W+:LANES*OC_WORD_W]),
        .words_q            (words_q[part*LANES+:LANES]),
        .step_lanes         (step_lanes[part*LANES+:LANES]),
        .line_words_q       (words_q),
        .old_q              (old_q[part*LANES+:LANES]),
        .leader_key         (leader_key),
        .instr_offset_key   (instr_offset_key),
        .queue_offset_key   (queue_offset_key),
        .leader_hit         (leader_hit[part*LANES+:LANES]),
        .instr_hit          (instr_hit[part*LANES+:LANES]),
        .queue_hit          (part_queue_hit)
    );

    for (genvar entry = 0; entry < LSU_ATOM_QUEUE; entry++) begin : g_entry
      assign queue_hit[entry][part*LANES+:LANES] = part_queue_hit[entry];
    end
  end

endmodule
