// ============================================================================
// oc_sfu_ctrl.sv : SFU request register and lane inputs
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
  // Control pipeline and result queue
  // --------------------------------------------------------------------------

  ctrl_t                            head_ctrl;
  logic  [LANES-1:0][OC_WORD_W-1:0] head_data;

  oc_result_queue #(
      .CTRL_T  (ctrl_t),
      .DATA_T  (logic [LANES-1:0][OC_WORD_W-1:0]),
      .LATENCY (LANE_LATENCY),
      .DEPTH   (DEPTH),
      .COUNT_IN(1'b1)
  ) u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (req_valid_e0),
      .in_ctrl     (ctrl_e0),
      .lane_data   (lane_ctrl_result_e8),
      .out_valid   (sfu_wb_rsp_valid_e8),
      .out_ctrl    (head_ctrl),
      .out_data    (head_data),
      .out_ready   (wb_sfu_rsp_ready_w),
      .credit_ready(sfu_co_req_ready_c)
  );

  always_comb begin
    sfu_wb_rsp_e8.chunk = head_ctrl.chunk;
    sfu_wb_rsp_e8.last  = head_ctrl.last;
    sfu_wb_rsp_e8.mask  = head_ctrl.mask;
    sfu_wb_rsp_e8.tag   = head_ctrl.tag;
    sfu_wb_rsp_e8.data  = head_data;
  end

  // The lane valids repeat the control pipeline.
  logic unused_sfu;
  assign unused_sfu = ^lane_ctrl_valid_e8;

endmodule
