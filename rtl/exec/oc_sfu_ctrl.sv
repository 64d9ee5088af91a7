// ============================================================================
// oc_sfu_ctrl.sv : SFU request register, credits and result queue
// ============================================================================

module oc_sfu_ctrl
  import oc_pkg::*;
#(
    localparam int unsigned LANES = OC_SFU_LANES
) (
    input logic clk,
    input logic rst_n,

    // request
    input  logic        co_sfu_req_valid_c,
    input  oc_sfu_req_t co_sfu_req_c,
    output logic        sfu_co_req_ready_c,

    // lanes
    output logic       [LANES-1:0]                ctrl_lane_valid_e0,
    output oc_sfu_fn_e                            ctrl_lane_fn_e0,
    output logic       [LANES-1:0][OC_WORD_W-1:0] ctrl_lane_x_e0,
    input  logic       [LANES-1:0]                lane_ctrl_valid_e8,
    input  logic       [LANES-1:0][OC_WORD_W-1:0] lane_ctrl_result_e8,

    // response
    output logic        sfu_wb_rsp_valid_e8,
    output oc_sfu_rsp_t sfu_wb_rsp_e8,
    input  logic        wb_sfu_rsp_ready_w
);

  localparam int unsigned LANE_LATENCY = 8;
  // The request is registered once before the lanes, so the first lane stage
  // starts from a flop instead of from the collector's dispatch logic.
  localparam int unsigned LATENCY = LANE_LATENCY + 1;
  // Credits cover the pipeline plus one cycle of queue turnaround
  localparam int unsigned DEPTH = LATENCY + 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Response fields that ride beside the lanes
  typedef struct packed {
    logic [2:0]              chunk;
    logic                    last;
    logic [OC_SFU_LANES-1:0] mask;
    oc_wb_tag_t              tag;
  } ctrl_t;

  logic accept_c;

  assign accept_c = co_sfu_req_valid_c && sfu_co_req_ready_c;

  // --------------------------------------------------------------------------
  // Request register
  // --------------------------------------------------------------------------

  logic        req_valid_e0;
  oc_sfu_req_t req_e0;
  ctrl_t       ctrl_e0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_e0 <= 1'b0;
    end else begin
      req_valid_e0 <= accept_c;
    end
  end

  // Payload register needs no reset: it is read only under its valid.
  always_ff @(posedge clk) begin
    if (accept_c) req_e0 <= co_sfu_req_c;
  end

  assign ctrl_e0 = '{
          chunk: req_e0.chunk,
          last: req_e0.last,
          mask: req_e0.mask,
          tag: req_e0.tag
      };

  // ---- lane inputs ----
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign ctrl_lane_valid_e0[lane] = req_valid_e0 && req_e0.mask[lane];
    assign ctrl_lane_x_e0[lane]     = req_e0.a[lane];
  end

  assign ctrl_lane_fn_e0 = req_e0.fn;

  // --------------------------------------------------------------------------
  // Control pipeline
  // --------------------------------------------------------------------------

  logic  [LANE_LATENCY-1:0] valid_q;
  ctrl_t                    ctrl_q  [LANE_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LANE_LATENCY-2:0], req_valid_e0};
    end
  end

  // Payload registers need no reset: each is enabled only by its own valid.
  always_ff @(posedge clk) begin
    if (req_valid_e0) ctrl_q[0] <= ctrl_e0;
    for (int s = 1; s < LANE_LATENCY; s++) begin
      if (valid_q[s-1]) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Result queue
  // --------------------------------------------------------------------------

  oc_sfu_rsp_t               push_rsp;
  logic                      queue_in_ready;
  logic        [COUNT_W-1:0] queue_count;
  logic        [COUNT_W-1:0] inflight;

  always_comb begin
    push_rsp.chunk = ctrl_q[LANE_LATENCY-1].chunk;
    push_rsp.last  = ctrl_q[LANE_LATENCY-1].last;
    push_rsp.mask  = ctrl_q[LANE_LATENCY-1].mask;
    push_rsp.tag   = ctrl_q[LANE_LATENCY-1].tag;
    push_rsp.data  = lane_ctrl_result_e8;
  end

  oc_fifo #(
      .T    (oc_sfu_rsp_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[LANE_LATENCY-1]),
      .in_ready (queue_in_ready),
      .in_data  (push_rsp),
      .out_valid(sfu_wb_rsp_valid_e8),
      .out_ready(wb_sfu_rsp_ready_w),
      .out_data (sfu_wb_rsp_e8),
      .count    (queue_count)
  );

  assign inflight           = COUNT_W'($countones({valid_q, req_valid_e0}));
  assign sfu_co_req_ready_c = (queue_count + inflight) < COUNT_W'(DEPTH);

  // The lane valids repeat the control pipeline and the queue never refuses
  // a push under the credit count.
  logic unused_sfu;
  assign unused_sfu = ^{lane_ctrl_valid_e8, queue_in_ready};

endmodule
