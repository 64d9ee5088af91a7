// ============================================================================
// oc_l1_rsp.sv : load response queue and port select
// ============================================================================

module oc_l1_rsp
  import oc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // ---- pipeline responses ----
    input  logic                               l1_rsp_valid_m3,
    input  oc_cta_t                            l1_rsp_cta_m3,
    input  logic                               l1_rsp_valid_m4,
    input  oc_cta_t                            l1_rsp_cta_m4,
    input  oc_l1_rsp_t                         l1_rsp_m4,
    output logic                               rsp_l1_credit_m3,
    output logic                               rsp_l1_busy_m,
    // ---- served targets ----
    input  logic                               sv_rsp_valid_m,
    input  logic       [OC_LDT_W+OC_LANES-1:0] sv_rsp_tgt_m,
    input  logic       [        OC_LINE_W-1:0] sv_rsp_data_m,
    input  logic                               sv_rsp_err_m,
    input  logic                               sv_rsp_decerr_m,
    output logic                               rsp_sv_ready_m,
    // ---- probe reads ----
    input  logic                               pr_rsp_valid_m,
    input  oc_l1_rsp_t                         pr_rsp_m,
    output logic                               rsp_pr_ready_m,
    // ---- kills ----
    input  logic       [     OC_CTA_SLOTS-1:0] lc_rsp_kill_l,
    // ---- load-store unit port ----
    output logic                               l1_lsu_rsp_valid_m4,
    output oc_l1_rsp_t                         l1_lsu_rsp_m4,
    input  logic                               lsu_l1_rsp_ready_m4
);

  // A credit comes back three cycles after m3 takes it, so three entries let
  // m3 take a hit or shared pass in every cycle.
  localparam int unsigned RSP_DEPTH = 3;

  // Pipeline responses keep their CTA, so a killed CTA's hits can go first.
  typedef struct packed {
    oc_cta_t    cta;
    oc_l1_rsp_t rsp;
  } rsp_entry_t;

  rsp_entry_t                           rsp_in;
  rsp_entry_t                           rsp_out;
  oc_l1_rsp_t                           rsp_head;
  oc_l1_rsp_t                           sv_rsp;
  oc_cta_t                              rsp_tail_cta_q;
  logic                                 rsp_valid;
  // Credit counting keeps the response FIFO from overflowing; the checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 rsp_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 rsp_pop;
  logic                                 rsp_kill;
  logic                                 rsp_pick_fifo;
  logic                                 rsp_pick_probe;
  logic                                 rsp_hold_fifo_q;
  logic                                 sv_hold_q;
  logic       [$clog2(RSP_DEPTH+1)-1:0] rsp_count;

  // ---- response queue ----
  assign rsp_in.cta = l1_rsp_cta_m4;
  assign rsp_in.rsp = l1_rsp_m4;
  assign rsp_head   = rsp_out.rsp;

  oc_fifo #(
      .T    (rsp_entry_t),
      .DEPTH(RSP_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (l1_rsp_valid_m4),
      .in_ready (rsp_in_ready),
      .in_data  (rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_pop),
      .out_data (rsp_out),
      .count    (rsp_count)
  );

  assign rsp_l1_credit_m3 = (32'(rsp_count) + 32'(l1_rsp_valid_m4)) < RSP_DEPTH;
  assign rsp_l1_busy_m    = rsp_valid;

  // With two entries the one behind the head is the last pushed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_tail_cta_q <= '0;
    else if (l1_rsp_valid_m4) rsp_tail_cta_q <= l1_rsp_cta_m4;
  end

  // ---- served target ----
  assign sv_rsp.ldt_idx = sv_rsp_tgt_m[OC_LANES+:OC_LDT_W];
  assign sv_rsp.lanes = sv_rsp_tgt_m[OC_LANES-1:0];
  assign sv_rsp.smem = 1'b0;
  assign sv_rsp.err = sv_rsp_err_m;
  assign sv_rsp.decerr = sv_rsp_decerr_m;
  assign sv_rsp.exokay = 1'b0;
  assign sv_rsp.data = sv_rsp_data_m;

  // ---- port select ----
  // Served fills go first, so the serve queue drains and rready stays high.
  // Hits of a killed CTA anywhere from m3 to the response queue take the
  // port ahead of the serve, with the hits queued before them, so that the
  // serve stream cannot hold a drain. A response that was offered keeps the
  // port until it is taken.
  assign rsp_kill = lc_rsp_kill_l[rsp_out.cta]
                 || ((32'(rsp_count) > 1) && lc_rsp_kill_l[rsp_tail_cta_q])
                 || (l1_rsp_valid_m4 && lc_rsp_kill_l[l1_rsp_cta_m4])
                 || (l1_rsp_valid_m3 && lc_rsp_kill_l[l1_rsp_cta_m3]);
  // Probe answers belong to kept loads of a killed CTA and go first.
  assign rsp_pick_probe = pr_rsp_valid_m && !rsp_hold_fifo_q && !sv_hold_q;
  assign rsp_pick_fifo = !rsp_pick_probe && rsp_valid
                      && (rsp_hold_fifo_q || !sv_rsp_valid_m || (rsp_kill && !sv_hold_q));
  assign l1_lsu_rsp_valid_m4 = sv_rsp_valid_m || rsp_valid || pr_rsp_valid_m;
  assign l1_lsu_rsp_m4 = rsp_pick_probe ? pr_rsp_m : rsp_pick_fifo ? rsp_head : sv_rsp;
  assign rsp_pop = rsp_pick_fifo && lsu_l1_rsp_ready_m4;
  assign rsp_pr_ready_m = rsp_pick_probe && lsu_l1_rsp_ready_m4;
  assign rsp_sv_ready_m = lsu_l1_rsp_ready_m4 && !rsp_pick_fifo && !rsp_pick_probe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_hold_fifo_q <= 1'b0;
      sv_hold_q       <= 1'b0;
    end else begin
      rsp_hold_fifo_q <= rsp_pick_fifo && !lsu_l1_rsp_ready_m4;
      sv_hold_q <= sv_rsp_valid_m && !rsp_pick_fifo && !rsp_pick_probe && !lsu_l1_rsp_ready_m4;
    end
  end

endmodule
