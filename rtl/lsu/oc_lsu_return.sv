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
    output logic                                 ret_ldt_free_m7,
    output logic              [    OC_LDT_W-1:0] ret_ldt_free_idx_m7,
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
    // An empty return carries only its tag.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_ld_rsp_t                           l1q_ret_m5,
    // verilator lint_on UNUSEDSIGNAL
    // bus-error faults
    input  logic                                 fault_busy_m5,
    output logic                                 ret_fault_fire_m5,
    output oc_fault_t                            ret_fault_m5,
    // return credits of the sub-core ports
    input  logic              [NUM_SUBCORES-1:0] arb_ret_credit_take_m0,
    output logic              [NUM_SUBCORES-1:0] ret_arb_credit_ok_m0,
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

  logic                             valid_m5_q;
  oc_lsu_ldt_info_t                 info_m5_q;
  oc_lane_mask_t                    lanes_m5_q;
  logic                             err_m5_q;
  oc_lane_mask_t                    err_lanes_m5_q;
  logic                             decerr_m5_q;
  logic                             last_m5_q;
  logic                             abort_m5_q;
  logic                             direct_m5_q;
  logic             [ OC_LDT_W-1:0] idx_m5_q;
  logic             [OC_LINE_W-1:0] data_m5_q;

  logic                             stage_ready_m4;
  logic             [ OC_LDT_W-1:0] idx_m4;
  oc_lane_mask_t                    lanes_m4;
  logic                             err_m4;

  logic                             advance_m5;
  logic                             accept_m4;
  logic                             fault_m5;

  // Every load holds a return credit of its sub-core, so line data never
  // waits for a sub-core and the L1 port stalls only on a fault collision.
  assign fault_m5   = last_m5_q && (err_lanes_m5_q != '0);
  assign advance_m5 = valid_m5_q && (!fault_m5 || !fault_busy_m5);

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

  logic          [OC_LINE_WORDS-1:0][OC_WORD_W-1:0] words_m5;
  oc_warp_data_t                                    lane_data_m5;
  oc_lane_mask_t                                    lane_mask_m5;

  assign words_m5 = data_m5_q;

  always_comb begin
    for (int lane = 0; lane < OC_LANES; lane++) begin
      lane_data_m5[lane] = direct_m5_q ? words_m5[lane] : words_m5[ldt_ret_wofs_m5[lane]];
    end
  end

  // A line with a bus error writes no lane but still counts its lanes.
  assign lane_mask_m5      = (err_m5_q || abort_m5_q) ? '0 : lanes_m5_q;

  // ---- old words of an atomic pass ----
  assign ret_co_valid_m5   = advance_m5 && !abort_m5_q && !direct_m5_q;
  assign ret_co_idx_m5     = idx_m5_q;
  assign ret_co_old_m5     = lane_data_m5;

  // ---- bus-error fault ----
  assign ret_fault_fire_m5 = advance_m5 && fault_m5;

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
  // m5: line data into the return buffer
  // ==========================================================================

  // A load's lines are merged by lane into the buffer row of its load-table
  // entry, and the row goes to the sub-core once, after the last line.
  localparam int unsigned DATA_W = OC_LANES * OC_WORD_W;
  localparam int unsigned CREDITS = OC_LDT_ENTRIES / NUM_SUBCORES;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned OUT_CNT_W = $clog2(LSU_RET_DEPTH + 1);

  typedef struct packed {
    logic                data;      // row in the return buffer
    logic [OC_LDT_W-1:0] idx;
    logic                to_stack;
    oc_wb_tag_t          tag;
  } complete_t;

  oc_lane_mask_t [OC_LDT_ENTRIES-1:0] have_q;
  logic          [        DATA_W-1:0] write_mask_m5;
  logic                               write_m5;
  logic                               read_m6;
  logic          [      OC_LDT_W-1:0] read_idx_m6;
  logic          [        DATA_W-1:0] read_data_m7;

  always_comb begin
    for (int lane = 0; lane < OC_LANES; lane++) begin
      write_mask_m5[lane*OC_WORD_W+:OC_WORD_W] = {OC_WORD_W{lane_mask_m5[lane]}};
    end
  end

  assign write_m5 = advance_m5 && (lane_mask_m5 != '0);

  oc_ram_1r1w #(
      .DEPTH(OC_LDT_ENTRIES),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_m6),
      .rd_addr(read_idx_m6),
      .rd_data(read_data_m7),
      .wr_en  (write_m5),
      .wr_addr(idx_m5_q),
      .wr_data(lane_data_m5),
      .wr_mask(write_mask_m5)
  );

  // ==========================================================================
  // Completed loads, one queue per sub-core
  // ==========================================================================

  // An empty return never meets the last line of its own sub-core, so each
  // queue takes one entry a cycle. The credits bound every queue, and its
  // ready and count only feed the checker.
  assign ret_ok_m5 = !(advance_m5 && last_m5_q && (info_m5_q.id.sc == l1q_ret_sc_m5));

  logic      [NUM_SUBCORES-1:0]               complete_push;
  complete_t [NUM_SUBCORES-1:0]               complete_in;
  // verilator lint_off UNUSEDSIGNAL
  logic      [NUM_SUBCORES-1:0]               complete_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic      [NUM_SUBCORES-1:0]               complete_valid;
  complete_t [NUM_SUBCORES-1:0]               complete_head;
  logic      [NUM_SUBCORES-1:0]               complete_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic      [NUM_SUBCORES-1:0][CREDIT_W-1:0] complete_count;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_complete
    logic line_last;

    assign line_last = advance_m5 && last_m5_q && (info_m5_q.id.sc == oc_sc_t'(sc));
    assign complete_push[sc] = line_last || (l1q_ret_fire_m5 && (l1q_ret_sc_m5 == oc_sc_t'(sc)));

    always_comb begin
      complete_in[sc].data     = line_last;
      complete_in[sc].idx      = idx_m5_q;
      complete_in[sc].to_stack = line_last ? info_m5_q.to_stack : l1q_ret_m5.to_stack;
      complete_in[sc].tag      = line_last ? info_m5_q.tag : l1q_ret_m5.tag;
    end

    oc_fifo #(
        .T    (complete_t),
        .DEPTH(CREDITS)
    ) u_complete_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (complete_push[sc]),
        .in_ready (complete_in_ready[sc]),
        .in_data  (complete_in[sc]),
        .out_valid(complete_valid[sc]),
        .out_ready(complete_pop[sc]),
        .out_data (complete_head[sc]),
        .count    (complete_count[sc])
    );
  end

  // ==========================================================================
  // m6: buffer read for one sub-core with room
  // ==========================================================================

  logic      [NUM_SUBCORES-1:0]                read_req_m6;
  logic      [NUM_SUBCORES-1:0]                read_pick_m6;
  logic      [NUM_SUBCORES-1:0][OUT_CNT_W-1:0] out_count;
  logic      [NUM_SUBCORES-1:0]                out_pop;
  complete_t                                   pick_head_m6;
  logic                                        valid_m7_q;
  oc_sc_t                                      sc_m7_q;
  complete_t                                   entry_m7_q;

  // A read already on its way counts against the room of its queue, and a
  // return taken in this cycle frees one, so a port can take one a cycle.
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_room
    logic [OUT_CNT_W:0] used;

    assign used = (OUT_CNT_W + 1)'(out_count[sc]) +
                  (OUT_CNT_W + 1)'(valid_m7_q && (sc_m7_q == oc_sc_t'(sc))) -
                  (OUT_CNT_W + 1)'(out_pop[sc]);
    assign read_req_m6[sc] = complete_valid[sc] && (used < (OUT_CNT_W + 1)'(LSU_RET_DEPTH));
  end

  if (NUM_SUBCORES > 1) begin : g_read_arb
    oc_rr_arb #(
        .N(NUM_SUBCORES)
    ) u_read_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (read_req_m6),
        .advance(read_req_m6 != '0),
        .grant  (read_pick_m6)
    );
  end else begin : g_read_single
    assign read_pick_m6 = read_req_m6;
  end

  always_comb begin
    pick_head_m6 = '0;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      pick_head_m6 |= read_pick_m6[sc] ? complete_head[sc] : '0;
    end
  end

  assign complete_pop = read_pick_m6;
  assign read_m6      = (read_pick_m6 != '0) && pick_head_m6.data;
  assign read_idx_m6  = pick_head_m6.idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m7_q <= 1'b0;
      sc_m7_q    <= '0;
      entry_m7_q <= '0;
    end else begin
      valid_m7_q <= read_pick_m6 != '0;
      if (read_pick_m6 != '0) begin
        entry_m7_q <= pick_head_m6;
        for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
          if (read_pick_m6[sc]) sc_m7_q <= oc_sc_t'(sc);
        end
      end
    end
  end

  // ==========================================================================
  // m7: one return per load, and the load-table entry is freed
  // ==========================================================================

  oc_ld_rsp_t rsp_m7;

  always_comb begin
    rsp_m7.mask     = entry_m7_q.data ? have_q[entry_m7_q.idx] : '0;
    rsp_m7.data     = entry_m7_q.data ? read_data_m7 : '0;
    rsp_m7.last     = 1'b1;
    rsp_m7.to_stack = entry_m7_q.to_stack;
    rsp_m7.tag      = entry_m7_q.tag;
  end

  assign ret_ldt_free_m7     = valid_m7_q && entry_m7_q.data;
  assign ret_ldt_free_idx_m7 = entry_m7_q.idx;

  // A row being freed has had its last line, so the two never name one entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_q <= '0;
    end else begin
      if (ret_ldt_free_m7) have_q[ret_ldt_free_idx_m7] <= '0;
      if (write_m5) have_q[idx_m5_q] <= have_q[idx_m5_q] | lane_mask_m5;
    end
  end

  // ==========================================================================
  // Return credits
  // ==========================================================================

  // A load takes a credit of its sub-core when the port accepts it and gives
  // it back when its return is taken. The load table holds one entry per
  // credit, so a sub-core that stops taking returns uses only its own share.
  logic [NUM_SUBCORES-1:0][CREDIT_W-1:0] held_q;

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_credit
    logic give;

    assign give = lsu_sc_ld_rsp_valid_m7[sc] && sc_lsu_ld_rsp_ready_w[sc];
    assign ret_arb_credit_ok_m0[sc] = held_q[sc] != CREDIT_W'(CREDITS);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_q[sc] <= '0;
      else if (arb_ret_credit_take_m0[sc] != give)
        held_q[sc] <= arb_ret_credit_take_m0[sc] ? held_q[sc] + 1'b1 : held_q[sc] - 1'b1;
    end
  end

  // ==========================================================================
  // Return queues, one per sub-core
  // ==========================================================================

  logic [NUM_SUBCORES-1:0] out_push;
  // Read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_SUBCORES-1:0] out_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_queue
    logic       out_valid;
    logic       out_ready;
    oc_ld_rsp_t out_data;
    logic       done_ready;
    logic       done_push;

    assign out_push[sc] = valid_m7_q && (sc_m7_q == oc_sc_t'(sc));

    oc_fifo #(
        .T    (oc_ld_rsp_t),
        .DEPTH(LSU_RET_DEPTH)
    ) u_ret_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push[sc]),
        .in_ready (out_in_ready[sc]),
        .in_data  (rsp_m7),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (out_count[sc])
    );

    // A last return is offered only with room for its load-done event, so
    // the event never waits behind a return that was already taken.
    assign lsu_sc_ld_rsp_valid_m7[sc] = out_valid && (!out_data.last || done_ready);
    assign lsu_sc_ld_rsp_m7[sc] = out_data;
    assign out_ready = sc_lsu_ld_rsp_ready_w[sc] && (!out_data.last || done_ready);
    assign out_pop[sc] = out_valid && out_ready;
    assign done_push = lsu_sc_ld_rsp_valid_m7[sc] && sc_lsu_ld_rsp_ready_w[sc] && out_data.last;

    // Occupancy is not needed, only the handshakes.
    // verilator lint_off PINCONNECTEMPTY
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
    // verilator lint_on PINCONNECTEMPTY
  end

endmodule
