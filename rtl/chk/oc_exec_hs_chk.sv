// ============================================================================
// oc_exec_hs_chk.sv : valid/ready response handshake checks
// ============================================================================

module oc_exec_hs_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic [WIDTH-1:0] rsp_payload
);

  // ---- response held until accepted ----
  a_rsp_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid);

  a_rsp_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> $stable(
      rsp_payload
  ));

  // ---- no response before the first request ----
  logic seen_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_req_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      seen_req_q <= 1'b1;
    end
  end

  a_no_early_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> seen_req_q);

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req_ready, rsp_valid}));

endmodule
