// ============================================================================
// oc_rr_arb_chk.sv : round-robin arbiter grant assertions
// ============================================================================

module oc_rr_arb_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_granted_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));

  // ---- fairness: a waiting requester is passed over fewer than N times ----
  for (genvar i = 0; i < N; i++) begin : g_fair
    localparam int unsigned WAIT_W = $clog2(N + 1);
    localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(N);

    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_q <= '0;
      else if (!req[i] || grant[i]) wait_q <= '0;
      else if (advance) wait_q <= wait_q + 1'b1;
    end

    a_no_starve :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q < WAIT_MAX);
  end

endmodule
