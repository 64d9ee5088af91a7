// ============================================================================
// oc_result_queue_chk.sv : result queue push never refused
// ============================================================================

module oc_result_queue_chk (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready
);

  // ---- credits cover every result in flight ----
  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);

endmodule
