// ============================================================================
// oc_fifo_chk.sv : FIFO handshake and occupancy assertions
// ============================================================================

module oc_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [CNT_W-1:0] count
);

  // ---- occupancy ----
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  a_full_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) (count == CNT_W'(DEPTH)) |-> !in_ready);
  a_empty_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid);

  // ---- count tracks the handshakes ----
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + CNT_W'($past(
      in_valid && in_ready
  )) - CNT_W'($past(
      out_valid && out_ready
  )));

endmodule
