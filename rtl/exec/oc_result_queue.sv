// ============================================================================
// oc_result_queue.sv : control delay line, result queue and credits
// ============================================================================

module oc_result_queue #(
    parameter  type         CTRL_T   = logic,
    parameter  type         DATA_T   = logic,
    parameter  int unsigned LATENCY  = 2,
    parameter  int unsigned DEPTH    = LATENCY + 2,
    // Count the delay line's input as in flight. Only an input from a flop may
    // be counted, because the credit output gates the request that feeds it.
    parameter  bit          COUNT_IN = 1'b0,
    localparam int unsigned COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // control beside the lanes
    input logic  in_valid,
    input CTRL_T in_ctrl,
    input DATA_T lane_data,

    // queue head
    output logic  out_valid,
    output CTRL_T out_ctrl,
    output DATA_T out_data,
    input  logic  out_ready,

    // credits
    output logic credit_ready
);

  typedef struct packed {
    CTRL_T ctrl;
    DATA_T data;
  } entry_t;

  // --------------------------------------------------------------------------
  // Control pipeline
  // --------------------------------------------------------------------------

  logic  [LATENCY-1:0] valid_q;
  CTRL_T               ctrl_q  [LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  // Payload registers need no reset: each is enabled only by its own valid.
  always_ff @(posedge clk) begin
    if (in_valid) ctrl_q[0] <= in_ctrl;
    for (int s = 1; s < LATENCY; s++) begin
      if (valid_q[s-1]) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Result queue
  // --------------------------------------------------------------------------

  entry_t               push_entry;
  entry_t               head_entry;
  logic                 queue_in_ready;
  logic   [COUNT_W-1:0] queue_count;
  logic   [COUNT_W-1:0] inflight;

  assign push_entry.ctrl = ctrl_q[LATENCY-1];
  assign push_entry.data = lane_data;

  oc_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[LATENCY-1]),
      .in_ready (queue_in_ready),
      .in_data  (push_entry),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (head_entry),
      .count    (queue_count)
  );

  assign out_ctrl = head_entry.ctrl;
  assign out_data = head_entry.data;

  // ---- credits ----
  if (COUNT_IN) begin : g_count_in
    assign inflight = COUNT_W'($countones({valid_q, in_valid}));
  end else begin : g_count_line
    assign inflight = COUNT_W'($countones(valid_q));
  end

  assign credit_ready = (queue_count + inflight) < COUNT_W'(DEPTH);

  // The queue never refuses a push under the credit count, so its ready is
  // read only by the checker.
  logic unused_queue;
  assign unused_queue = queue_in_ready;

endmodule
