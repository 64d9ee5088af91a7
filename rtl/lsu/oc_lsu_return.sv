// ============================================================================
// oc_lsu_return.sv : lane data extraction and load returns
// ============================================================================

module oc_lsu_return
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // L1 line and pass data
    input  logic                                   l1_lsu_rsp_valid_m4,
    input  oc_l1_rsp_t                             l1_lsu_rsp_m4,
    output logic                                   lsu_l1_rsp_ready_m4,
    // load table
    output logic                                   ret_ldt_valid_m4,
    output logic              [      OC_LDT_W-1:0] ret_ldt_idx_m4,
    output oc_lane_mask_t                          ret_ldt_lanes_m4,
    output logic                                   ret_ldt_err_m4,
    output logic                                   ret_ldt_decerr_m4,
    input  oc_lsu_ldt_info_t                       ldt_ret_info_m4,
    input  logic                                   ldt_ret_last_m4,
    input  oc_lane_mask_t                          ldt_ret_err_lanes_m4,
    input  logic                                   ldt_ret_decerr_m4,
    input  oc_lsu_wofs_t                           ldt_ret_wofs_m5,
    output logic              [   LSU_LDT_ALL-1:0] ret_ldt_free_m6,
    // Only the CTA, tag and stack flag of a completed load are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_lsu_ldt_info_t  [   LSU_LDT_ALL-1:0] ldt_ret_info_q,
    // verilator lint_on UNUSEDSIGNAL
    // kill level of every CTA slot
    input  logic              [  OC_CTA_SLOTS-1:0] lc_all_kill_l,
    // atomic read data and abort
    output logic                                   ret_co_valid_m5,
    output logic              [      OC_LDT_W-1:0] ret_co_idx_m5,
    output oc_warp_data_t                          ret_co_old_m5,
    input  logic                                   co_ret_abort_valid_m3,
    input  logic              [      OC_LDT_W-1:0] co_ret_abort_idx_m3,
    input  oc_lane_mask_t                          co_ret_abort_lanes_m3,
    output logic                                   ret_co_abort_ready_m3,
    // global atomic lane results
    input  logic                                   at_ret_valid_m4,
    input  oc_lsu_gatom_ret_t                      at_ret_m4,
    output logic                                   ret_at_ready_m4,
    // empty returns of instructions without access
    output logic                                   ret_ok_m5,
    input  logic                                   l1q_ret_fire_m5,
    input  oc_sc_t                                 l1q_ret_sc_m5,
    // An empty return carries only its tag.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_ld_rsp_t                             l1q_ret_m5,
    // verilator lint_on UNUSEDSIGNAL
    // bus-error faults
    input  logic                                   fault_busy_m5,
    output logic                                   ret_fault_fire_m5,
    output oc_fault_t                              ret_fault_m5,
    // return credits of the sub-core ports
    input  logic              [  NUM_SUBCORES-1:0] arb_ret_credit_take_m0,
    output logic              [  NUM_SUBCORES-1:0] ret_arb_credit_ok_m0,
    output logic              [  NUM_SUBCORES-1:0] ret_arb_kill_ok_m0,
    // sub-core returns
    output logic              [  NUM_SUBCORES-1:0] lsu_sc_ld_rsp_valid_m7,
    output oc_ld_rsp_t        [  NUM_SUBCORES-1:0] lsu_sc_ld_rsp_m7,
    input  logic              [  NUM_SUBCORES-1:0] sc_lsu_ld_rsp_ready_w,
    // load-done events
    output logic              [  NUM_SUBCORES-1:0] ret_ev_valid_m7,
    output oc_wslot_t         [  NUM_SUBCORES-1:0] ret_ev_wslot_m7,
    input  logic              [  NUM_SUBCORES-1:0] ev_ret_pop_m7
);

  localparam int unsigned LANES = LSU_RET_SLICE_LANES;
  localparam int unsigned OUT_CNT_W = $clog2(LSU_RET_DEPTH + 1);

  logic                                                 accept_m4;
  logic                                                 at_m4;
  logic                                                 direct_m5_q;
  oc_lane_mask_t                                        lane_mask_m5;
  logic                                                 write_m5;
  logic             [      OC_LDT_W-1:0]                idx_m5_q;
  logic             [ OC_LINE_WORDS-1:0][OC_WORD_W-1:0] words_m5_q;
  oc_lane_mask_t    [OC_LDT_ENTRIES-1:0]                have_q;
  logic             [  NUM_SUBCORES-1:0][ OC_LDT_W-1:0] pick_idx_m6;
  oc_lane_mask_t    [  NUM_SUBCORES-1:0]                pick_have_m6;
  logic                                                 read_m6;
  logic             [      OC_LDT_W-1:0]                read_idx_m6;
  logic             [  NUM_SUBCORES-1:0]                data_m7_q;
  logic             [  NUM_SUBCORES-1:0]                out_push;
  logic             [  NUM_SUBCORES-1:0]                out_pop;
  oc_lsu_ret_head_t [  NUM_SUBCORES-1:0]                rsp_head_m7;
  oc_warp_data_t    [  NUM_SUBCORES-1:0]                rsp_data_m7;
  // The unit testbench watches the fill of the return queues here.
  // verilator lint_off UNUSEDSIGNAL
  logic             [  NUM_SUBCORES-1:0][OUT_CNT_W-1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Return control
  // ==========================================================================

  oc_lsu_return_ctrl #(
      .NUM_SUBCORES(NUM_SUBCORES)
  ) u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .l1_lsu_rsp_valid_m4   (l1_lsu_rsp_valid_m4),
      .l1_lsu_rsp_m4         (l1_lsu_rsp_m4),
      .lsu_l1_rsp_ready_m4   (lsu_l1_rsp_ready_m4),
      .ret_ldt_valid_m4      (ret_ldt_valid_m4),
      .ret_ldt_idx_m4        (ret_ldt_idx_m4),
      .ret_ldt_lanes_m4      (ret_ldt_lanes_m4),
      .ret_ldt_err_m4        (ret_ldt_err_m4),
      .ret_ldt_decerr_m4     (ret_ldt_decerr_m4),
      .ldt_ret_info_m4       (ldt_ret_info_m4),
      .ldt_ret_last_m4       (ldt_ret_last_m4),
      .ldt_ret_err_lanes_m4  (ldt_ret_err_lanes_m4),
      .ldt_ret_decerr_m4     (ldt_ret_decerr_m4),
      .ret_ldt_free_m6       (ret_ldt_free_m6),
      .ldt_ret_info_q        (ldt_ret_info_q),
      .lc_all_kill_l         (lc_all_kill_l),
      .ret_co_valid_m5       (ret_co_valid_m5),
      .ret_co_idx_m5         (ret_co_idx_m5),
      .co_ret_abort_valid_m3 (co_ret_abort_valid_m3),
      .co_ret_abort_idx_m3   (co_ret_abort_idx_m3),
      .co_ret_abort_lanes_m3 (co_ret_abort_lanes_m3),
      .ret_co_abort_ready_m3 (ret_co_abort_ready_m3),
      .at_ret_valid_m4       (at_ret_valid_m4),
      .at_ret_m4             (at_ret_m4),
      .ret_at_ready_m4       (ret_at_ready_m4),
      .ret_ok_m5             (ret_ok_m5),
      .l1q_ret_fire_m5       (l1q_ret_fire_m5),
      .l1q_ret_sc_m5         (l1q_ret_sc_m5),
      .l1q_ret_m5            (l1q_ret_m5),
      .fault_busy_m5         (fault_busy_m5),
      .ret_fault_fire_m5     (ret_fault_fire_m5),
      .ret_fault_m5          (ret_fault_m5),
      .arb_ret_credit_take_m0(arb_ret_credit_take_m0),
      .ret_arb_credit_ok_m0  (ret_arb_credit_ok_m0),
      .ret_arb_kill_ok_m0    (ret_arb_kill_ok_m0),
      .lsu_sc_ld_rsp_valid_m7(lsu_sc_ld_rsp_valid_m7),
      .lsu_sc_ld_rsp_m7      (rsp_head_m7),
      .sc_lsu_ld_rsp_ready_w (sc_lsu_ld_rsp_ready_w),
      .ret_ev_valid_m7       (ret_ev_valid_m7),
      .ret_ev_wslot_m7       (ret_ev_wslot_m7),
      .ev_ret_pop_m7         (ev_ret_pop_m7),
      .accept_m4             (accept_m4),
      .at_m4                 (at_m4),
      .direct_m5_q           (direct_m5_q),
      .lane_mask_m5          (lane_mask_m5),
      .write_m5              (write_m5),
      .idx_m5_q              (idx_m5_q),
      .have_q                (have_q),
      .pick_idx_m6           (pick_idx_m6),
      .pick_have_m6          (pick_have_m6),
      .read_m6               (read_m6),
      .read_idx_m6           (read_idx_m6),
      .data_m7_q             (data_m7_q),
      .out_push              (out_push),
      .out_pop               (out_pop),
      .out_count             (out_count)
  );

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_rsp
    assign lsu_sc_ld_rsp_m7[sc].mask     = rsp_head_m7[sc].mask;
    assign lsu_sc_ld_rsp_m7[sc].data     = rsp_data_m7[sc];
    assign lsu_sc_ld_rsp_m7[sc].last     = rsp_head_m7[sc].last;
    assign lsu_sc_ld_rsp_m7[sc].to_stack = rsp_head_m7[sc].to_stack;
    assign lsu_sc_ld_rsp_m7[sc].tag      = rsp_head_m7[sc].tag;
  end

  // ==========================================================================
  // Slices, a group of lanes and the line words of the same numbers
  // ==========================================================================

  for (genvar part = 0; part < LSU_RET_SLICES; part++) begin : g_slice
    logic [OC_LDT_ENTRIES-1:0][LANES-1:0]                part_have_q;
    logic [  NUM_SUBCORES-1:0][LANES-1:0]                part_pick_have_m6;
    logic [  NUM_SUBCORES-1:0][LANES-1:0][OC_WORD_W-1:0] part_out_data;

    oc_lsu_return_slice #(
        .NUM_SUBCORES(NUM_SUBCORES),
        .FIRST       (part * LANES)
    ) u_slice (
        .clk            (clk),
        .rst_n          (rst_n),
        .accept_m4      (accept_m4),
        .at_m4          (at_m4),
        .l1_words_m4    (l1_lsu_rsp_m4.data[part*LANES*OC_WORD_W+:LANES*OC_WORD_W]),
        .at_words_m4    (at_ret_m4.data[part*LANES+:LANES]),
        .words_m5_q     (words_m5_q[part*LANES+:LANES]),
        .direct_m5_q    (direct_m5_q),
        .line_words_m5  (words_m5_q),
        .wofs_m5        (ldt_ret_wofs_m5[part*LANES+:LANES]),
        .lane_data_m5   (ret_co_old_m5[part*LANES+:LANES]),
        .write_m5       (write_m5),
        .idx_m5_q       (idx_m5_q),
        .lane_mask_m5   (lane_mask_m5[part*LANES+:LANES]),
        .ret_ldt_free_m6(ret_ldt_free_m6[OC_LDT_ENTRIES-1:0]),
        .have_q         (part_have_q),
        .pick_idx_m6    (pick_idx_m6),
        .pick_have_m6   (part_pick_have_m6),
        .read_m6        (read_m6),
        .read_idx_m6    (read_idx_m6),
        .data_m7_q      (data_m7_q),
        .out_push       (out_push),
        .out_pop        (out_pop),
        .out_data       (part_out_data)
    );

    for (genvar entry = 0; entry < OC_LDT_ENTRIES; entry++) begin : g_have
      assign have_q[entry][part*LANES+:LANES] = part_have_q[entry];
    end

    for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_sc
      assign pick_have_m6[sc][part*LANES+:LANES] = part_pick_have_m6[sc];
      assign rsp_data_m7[sc][part*LANES+:LANES]  = part_out_data[sc];
    end
  end

endmodule
