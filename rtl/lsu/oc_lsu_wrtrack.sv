// ============================================================================
// oc_lsu_wrtrack.sv : global store write tracker and store-done events
// ============================================================================

module oc_lsu_wrtrack
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // kill level and records of every CTA slot
    input  logic          [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_rec_t       [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    // store credits
    // The PC is not needed.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_lsu_id_t                       co_wt_id_m2,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             wt_co_credit_ok_m2,
    input  logic                             co_wt_credit_take_m2,
    // store lines
    output logic                             wt_l1q_ready_m4,
    input  logic                             l1q_wt_push_m4,
    input  oc_lsu_wr_t                       l1q_wt_m4,
    // write responses, in order
    input  logic                             l1_lsu_wr_rsp_valid_a,
    // The exclusive flag belongs to global atomics, which are not built yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input  oc_l1_wr_rsp_t                    l1_lsu_wr_rsp_a,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             wt_fault_fire_a,
    output oc_fault_t                        wt_fault_a,
    // store-done events
    output logic          [NUM_SUBCORES-1:0] wt_ev_valid_a,
    output oc_wslot_t     [NUM_SUBCORES-1:0] wt_ev_wslot_a,
    input  logic          [NUM_SUBCORES-1:0] ev_wt_pop_a,
    // tracker state for the checker
    output logic                             wt_head_valid_a,
    output logic          [NUM_SUBCORES-1:0] wt_done_lost_a
);

  localparam int unsigned CREDITS_MAX = LSU_STORE_CREDITS + LSU_STORE_KILL_CREDITS;
  localparam int unsigned CREDIT_W = $clog2(CREDITS_MAX + 1);

  // ==========================================================================
  // Store lines in order
  // ==========================================================================

  oc_lsu_wr_t    head_a;
  oc_lane_mask_t err_lanes_q;
  logic          decerr_q;
  oc_lane_mask_t err_lanes_a;
  logic          decerr_a;

  // Occupancy is not needed, only the handshakes.
  // verilator lint_off PINCONNECTEMPTY
  oc_fifo #(
      .T    (oc_lsu_wr_t),
      .DEPTH(LSU_WRTRACK_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (l1q_wt_push_m4),
      .in_ready (wt_l1q_ready_m4),
      .in_data  (l1q_wt_m4),
      .out_valid(wt_head_valid_a),
      .out_ready(l1_lsu_wr_rsp_valid_a),
      .out_data (head_a),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---- bus errors of the store so far, one fault with its last line ----
  assign err_lanes_a = err_lanes_q | (l1_lsu_wr_rsp_a.err ? head_a.lanes : '0);
  assign decerr_a    = decerr_q || (l1_lsu_wr_rsp_a.err && l1_lsu_wr_rsp_a.decerr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_lanes_q <= '0;
      decerr_q    <= 1'b0;
    end else if (l1_lsu_wr_rsp_valid_a) begin
      err_lanes_q <= head_a.last ? '0 : err_lanes_a;
      decerr_q    <= decerr_a && !head_a.last;
    end
  end

  assign wt_fault_fire_a = l1_lsu_wr_rsp_valid_a && head_a.last && (err_lanes_a != '0);

  assign wt_fault_a = oc_lsu_fault_of(
      head_a.id, decerr_a ? OC_CAUSE_DECERR : OC_CAUSE_SLVERR, err_lanes_a
  );

  // ==========================================================================
  // Store-done queues and credits, one per sub-core
  // ==========================================================================

  // A credit is taken when a global store enters the coalescer and returned
  // when its store-done event leaves, so the queue never overflows although
  // write responses cannot be held. A live store needs one of the first
  // LSU_STORE_CREDITS. A kept store of a killed CTA may also take one of the
  // LSU_STORE_KILL_CREDITS above them, which live stores never hold, so it
  // never waits for the write responses of live stores.
  logic [NUM_SUBCORES-1:0][CREDIT_W-1:0] credit_q;
  logic                                  kept_m2;
  logic [    CREDIT_W-1:0]               credit_limit_m2;

  assign kept_m2 = lc_all_kill_l[co_wt_id_m2.cta] && !oc_lsu_id_dead(
      lc_all_kill_l, lc_all_rec_l, co_wt_id_m2
  );
  assign credit_limit_m2 = kept_m2 ? CREDIT_W'(CREDITS_MAX) : CREDIT_W'(LSU_STORE_CREDITS);

  always_comb begin
    wt_co_credit_ok_m2 = 1'b0;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      wt_co_credit_ok_m2 |= (co_wt_id_m2.sc == oc_sc_t'(sc)) && (credit_q[sc] < credit_limit_m2);
    end
  end

  // The credit bounds the queue; its ready only feeds the checker.
  // verilator lint_off PINCONNECTEMPTY
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_done
    logic take;
    logic give;
    logic push;
    logic push_ready;

    assign take = co_wt_credit_take_m2 && (co_wt_id_m2.sc == oc_sc_t'(sc));
    assign give = ev_wt_pop_a[sc];
    assign push = l1_lsu_wr_rsp_valid_a && head_a.last && (head_a.id.sc == oc_sc_t'(sc));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) credit_q[sc] <= '0;
      else if (take != give) credit_q[sc] <= take ? credit_q[sc] + 1'b1 : credit_q[sc] - 1'b1;
    end

    oc_fifo #(
        .T    (oc_wslot_t),
        .DEPTH(CREDITS_MAX)
    ) u_done_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (push_ready),
        .in_data  (head_a.id.wslot),
        .out_valid(wt_ev_valid_a[sc]),
        .out_ready(give),
        .out_data (wt_ev_wslot_a[sc]),
        .count    ()
    );

    assign wt_done_lost_a[sc] = push && !push_ready;
  end
  // verilator lint_on PINCONNECTEMPTY

endmodule
