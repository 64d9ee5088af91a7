// ============================================================================
// oc_lsu_return.sv : lane data extraction and load returns
// ============================================================================

module oc_lsu_return
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // L1 line and pass data
    input  logic                                 l1_lsu_rsp_valid_m4,
    // Shared and line data are both placed by the load-table entry.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_l1_rsp_t                           l1_lsu_rsp_m4,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 lsu_l1_rsp_ready_m4,
    // load table
    output logic                                 ret_ldt_valid_m4,
    output logic              [    OC_LDT_W-1:0] ret_ldt_idx_m4,
    output oc_lane_mask_t                        ret_ldt_lanes_m4,
    output logic                                 ret_ldt_err_m4,
    output logic                                 ret_ldt_decerr_m4,
    input  oc_lsu_ldt_info_t                     ldt_ret_info_m4,
    input  logic                                 ldt_ret_last_m4,
    input  oc_lane_mask_t                        ldt_ret_err_lanes_m4,
    input  logic                                 ldt_ret_decerr_m4,
    input  oc_lsu_wofs_t                         ldt_ret_wofs_m5,
    output logic                                 ret_ldt_free_m5,
    output logic              [    OC_LDT_W-1:0] ret_ldt_free_idx_m5,
    // atomic read data and abort
    output logic                                 ret_co_valid_m5,
    output logic              [    OC_LDT_W-1:0] ret_co_idx_m5,
    output oc_warp_data_t                        ret_co_old_m5,
    input  logic                                 co_ret_abort_valid_m3,
    input  logic              [    OC_LDT_W-1:0] co_ret_abort_idx_m3,
    input  oc_lane_mask_t                        co_ret_abort_lanes_m3,
    output logic                                 ret_co_abort_ready_m3,
    // global atomic lane results
    input  logic                                 at_ret_valid_m4,
    input  oc_lsu_gatom_ret_t                    at_ret_m4,
    output logic                                 ret_at_ready_m4,
    // empty returns of instructions without access
    output logic                                 ret_ok_m5,
    input  logic                                 l1q_ret_fire_m5,
    input  oc_sc_t                               l1q_ret_sc_m5,
    input  oc_ld_rsp_t                           l1q_ret_m5,
    // bus-error faults
    input  logic                                 fault_busy_m5,
    output logic                                 ret_fault_fire_m5,
    output oc_fault_t                            ret_fault_m5,
    // sub-core returns
    output logic              [NUM_SUBCORES-1:0] lsu_sc_ld_rsp_valid_m7,
    output oc_ld_rsp_t        [NUM_SUBCORES-1:0] lsu_sc_ld_rsp_m7,
    input  logic              [NUM_SUBCORES-1:0] sc_lsu_ld_rsp_ready_w,
    // load-done events
    output logic              [NUM_SUBCORES-1:0] ret_ev_valid_m7,
    output oc_wslot_t         [NUM_SUBCORES-1:0] ret_ev_wslot_m7,
    input  logic              [NUM_SUBCORES-1:0] ev_ret_pop_m7
);

  // ==========================================================================
  // m5 response register
  // ==========================================================================

  logic                                valid_m5_q;
  oc_lsu_ldt_info_t                    info_m5_q;
  oc_lane_mask_t                       lanes_m5_q;
  logic                                err_m5_q;
  oc_lane_mask_t                       err_lanes_m5_q;
  logic                                decerr_m5_q;
  logic                                last_m5_q;
  logic                                abort_m5_q;
  logic                                direct_m5_q;
  logic             [    OC_LDT_W-1:0] idx_m5_q;
  logic             [   OC_LINE_W-1:0] data_m5_q;

  logic                                stage_ready_m4;
  logic             [    OC_LDT_W-1:0] idx_m4;
  oc_lane_mask_t                       lanes_m4;
  logic                                err_m4;

  logic                                advance_m5;
  logic                                accept_m4;
  logic             [NUM_SUBCORES-1:0] fifo_in_ready;
  logic             [NUM_SUBCORES-1:0] fifo_push;
  oc_ld_rsp_t       [NUM_SUBCORES-1:0] fifo_in;

  logic                                line_room_m5;
  logic                                empty_room_m5;
  logic                                fault_m5;

  // Queue room for the line data and for an empty return
  always_comb begin
    line_room_m5  = 1'b0;
    empty_room_m5 = 1'b0;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      line_room_m5 |= fifo_in_ready[sc] && (info_m5_q.id.sc == oc_sc_t'(sc));
      empty_room_m5 |= fifo_in_ready[sc] && (l1q_ret_sc_m5 == oc_sc_t'(sc));
    end
  end

  // A load with bus errors faults once, with its last line.
  assign fault_m5   = last_m5_q && (err_lanes_m5_q != '0);
  assign advance_m5 = valid_m5_q && line_room_m5 && (!fault_m5 || !fault_busy_m5);

  // ---- out of reset ----
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // An aborted atomic enters like a response that carries its remaining
  // lanes without data, and it goes ahead of the L1. Global atomic results
  // come next; they carry each lane's own value instead of a line.
  logic at_m4;
  logic nodata_m4;

  assign stage_ready_m4 = live_q && (!valid_m5_q || advance_m5);
  assign ret_co_abort_ready_m3 = stage_ready_m4;
  assign ret_at_ready_m4 = stage_ready_m4 && !co_ret_abort_valid_m3;
  assign at_m4 = !co_ret_abort_valid_m3 && at_ret_valid_m4;
  assign lsu_l1_rsp_ready_m4 = stage_ready_m4 && !co_ret_abort_valid_m3 && !at_ret_valid_m4;
  assign accept_m4 = stage_ready_m4 && (co_ret_abort_valid_m3 || at_ret_valid_m4 || l1_lsu_rsp_valid_m4);
  assign idx_m4 = co_ret_abort_valid_m3 ? co_ret_abort_idx_m3 :
                  at_m4 ? at_ret_m4.ldt_idx : l1_lsu_rsp_m4.ldt_idx;
  assign lanes_m4 = co_ret_abort_valid_m3 ? co_ret_abort_lanes_m3 :
                    at_m4 ? at_ret_m4.lanes : l1_lsu_rsp_m4.lanes;
  assign err_m4 = !co_ret_abort_valid_m3 && !at_m4 && l1_lsu_rsp_m4.err;
  assign nodata_m4 = co_ret_abort_valid_m3 || (at_m4 && !at_ret_m4.write);

  assign ret_ldt_valid_m4 = accept_m4;
  assign ret_ldt_idx_m4 = idx_m4;
  assign ret_ldt_lanes_m4 = lanes_m4;
  assign ret_ldt_err_m4 = err_m4;
  assign ret_ldt_decerr_m4 = l1_lsu_rsp_m4.decerr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m5_q <= 1'b0;
    else if (stage_ready_m4)
      valid_m5_q <= co_ret_abort_valid_m3 || at_ret_valid_m4 || l1_lsu_rsp_valid_m4;
  end

  // Payload is read only while valid_m5_q is set.
  always_ff @(posedge clk) begin
    if (accept_m4) begin
      info_m5_q      <= ldt_ret_info_m4;
      lanes_m5_q     <= lanes_m4;
      err_m5_q       <= err_m4;
      err_lanes_m5_q <= ldt_ret_err_lanes_m4;
      decerr_m5_q    <= ldt_ret_decerr_m4;
      last_m5_q      <= ldt_ret_last_m4;
      abort_m5_q     <= nodata_m4;
      direct_m5_q    <= at_m4;
      idx_m5_q       <= idx_m4;
      data_m5_q      <= at_m4 ? OC_LINE_W'(at_ret_m4.data) : l1_lsu_rsp_m4.data;
    end
  end

  // ==========================================================================
  // m5: lane extraction
  // ==========================================================================

  logic       [OC_LINE_WORDS-1:0][OC_WORD_W-1:0] words_m5;
  oc_ld_rsp_t                                    rsp_m5;

  assign words_m5 = data_m5_q;

  always_comb begin
    for (int lane = 0; lane < OC_LANES; lane++) begin
      rsp_m5.data[lane] = direct_m5_q ? words_m5[lane] : words_m5[ldt_ret_wofs_m5[lane]];
    end
    // A line with a bus error writes no lane but still counts its lanes.
    rsp_m5.mask     = (err_m5_q || abort_m5_q) ? '0 : lanes_m5_q;
    rsp_m5.last     = last_m5_q;
    rsp_m5.to_stack = info_m5_q.to_stack;
    rsp_m5.tag      = info_m5_q.tag;
  end

  assign ret_ldt_free_m5     = advance_m5 && last_m5_q;
  assign ret_ldt_free_idx_m5 = idx_m5_q;

  // ---- old words of an atomic pass ----
  assign ret_co_valid_m5     = advance_m5 && !abort_m5_q && !direct_m5_q;
  assign ret_co_idx_m5       = idx_m5_q;
  assign ret_co_old_m5       = rsp_m5.data;

  // ---- bus-error fault ----
  assign ret_fault_fire_m5   = advance_m5 && fault_m5;

  always_comb begin
    ret_fault_m5.cta   = info_m5_q.id.cta;
    ret_fault_m5.sc    = info_m5_q.id.sc;
    ret_fault_m5.wslot = info_m5_q.id.wslot;
    ret_fault_m5.seq   = info_m5_q.id.seq;
    ret_fault_m5.pc    = info_m5_q.id.pc;
    ret_fault_m5.cause = decerr_m5_q ? OC_CAUSE_DECERR : OC_CAUSE_SLVERR;
    ret_fault_m5.lanes = err_lanes_m5_q;
  end

  // ==========================================================================
  // Return queues, one per sub-core
  // ==========================================================================

  // Line data has priority; an empty return waits for a free cycle.
  assign ret_ok_m5 = empty_room_m5 && !(advance_m5 && (info_m5_q.id.sc == l1q_ret_sc_m5));

  // Queue occupancy is not needed, only the handshakes.
  // verilator lint_off PINCONNECTEMPTY
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_queue
    logic       out_valid;
    logic       out_ready;
    oc_ld_rsp_t out_data;
    logic       done_ready;
    logic       done_push;

    assign fifo_push[sc] = (advance_m5 && (info_m5_q.id.sc == oc_sc_t'(sc))) ||
                           (l1q_ret_fire_m5 && (l1q_ret_sc_m5 == oc_sc_t'(sc)));
    assign fifo_in[sc] = (advance_m5 && (info_m5_q.id.sc == oc_sc_t'(sc))) ? rsp_m5 : l1q_ret_m5;

    oc_fifo #(
        .T    (oc_ld_rsp_t),
        .DEPTH(LSU_RET_DEPTH)
    ) u_ret_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fifo_push[sc]),
        .in_ready (fifo_in_ready[sc]),
        .in_data  (fifo_in[sc]),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    ()
    );

    // A last return is offered only with room for its load-done event, so
    // the event never waits behind a return that was already taken.
    assign lsu_sc_ld_rsp_valid_m7[sc] = out_valid && (!out_data.last || done_ready);
    assign lsu_sc_ld_rsp_m7[sc] = out_data;
    assign out_ready = sc_lsu_ld_rsp_ready_w[sc] && (!out_data.last || done_ready);
    assign done_push = lsu_sc_ld_rsp_valid_m7[sc] && sc_lsu_ld_rsp_ready_w[sc] && out_data.last;

    oc_fifo #(
        .T    (oc_wslot_t),
        .DEPTH(LSU_RET_DEPTH)
    ) u_done_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (done_push),
        .in_ready (done_ready),
        .in_data  (out_data.tag.wslot),
        .out_valid(ret_ev_valid_m7[sc]),
        .out_ready(ev_ret_pop_m7[sc]),
        .out_data (ret_ev_wslot_m7[sc]),
        .count    ()
    );
  end
  // verilator lint_on PINCONNECTEMPTY

endmodule
