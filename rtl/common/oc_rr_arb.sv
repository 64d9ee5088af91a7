// ============================================================================
// oc_rr_arb.sv : round-robin arbiter, one grant per cycle
// ============================================================================

module oc_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [  N-1:0] prio_q;
  logic [2*N-1:0] req_dbl;
  logic [2*N-1:0] grant_dbl;

  // Double-width priority trick: the first request at or above the priority
  // pointer wins, wrapping once.
  assign req_dbl   = {req, req};
  assign grant_dbl = req_dbl & ~(req_dbl -{{N{1'b0}}, prio_q});
  assign grant     = grant_dbl[N-1:0] | grant_dbl[2*N-1:N];

  // ---- priority pointer ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prio_q <= N'(1);
    else if (advance && (req != '0)) prio_q <= {grant[N-2:0], grant[N-1]};
  end

endmodule
