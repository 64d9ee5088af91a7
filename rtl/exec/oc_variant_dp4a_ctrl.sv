// ============================================================================
// oc_variant_dp4a_ctrl.sv : dot-product lane valids and request fields
// ============================================================================

module oc_variant_dp4a_ctrl
  import oc_pkg::*;
#(
    localparam int unsigned LANES = OC_VAR_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // request
    input  logic        co_var_req_valid_c,
    input  oc_var_req_t co_var_req_c,
    output logic        var_co_req_ready_c,

    // lanes
    output logic [LANES-1:0]                ctrl_lane_valid_c,
    input  logic [LANES-1:0][OC_WORD_W-1:0] lane_ctrl_result_e2,

    // response
    output logic        var_wb_rsp_valid_e8,
    output oc_var_rsp_t var_wb_rsp_e8,
    input  logic        wb_var_rsp_ready_w
);

  localparam int unsigned DP_LATENCY = 2;
  localparam int unsigned DEPTH = DP_LATENCY + 2;

  // Response fields that ride beside the lanes
  typedef struct packed {
    logic [2:0]              chunk;
    logic                    last;
    logic [OC_VAR_SLOTS-1:0] mask;
    oc_wb_tag_t              tag;
  } ctrl_t;

  ctrl_t ctrl_c;
  logic  accept_c;

  assign ctrl_c.chunk      = co_var_req_c.chunk;
  assign ctrl_c.last       = co_var_req_c.last;
  assign ctrl_c.mask       = co_var_req_c.mask;
  assign ctrl_c.tag        = co_var_req_c.tag;
  assign accept_c          = co_var_req_valid_c && var_co_req_ready_c;

  assign ctrl_lane_valid_c = accept_c ? co_var_req_c.mask : '0;

  // ---- control pipeline and result queue ----
  ctrl_t                            head_ctrl;
  logic  [LANES-1:0][OC_WORD_W-1:0] head_data;

  oc_result_queue #(
      .CTRL_T  (ctrl_t),
      .DATA_T  (logic [LANES-1:0][OC_WORD_W-1:0]),
      .LATENCY (DP_LATENCY),
      .DEPTH   (DEPTH),
      .COUNT_IN(1'b0)
  ) u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (accept_c),
      .in_ctrl     (ctrl_c),
      .lane_data   (lane_ctrl_result_e2),
      .out_valid   (var_wb_rsp_valid_e8),
      .out_ctrl    (head_ctrl),
      .out_data    (head_data),
      .out_ready   (wb_var_rsp_ready_w),
      .credit_ready(var_co_req_ready_c)
  );

  always_comb begin
    var_wb_rsp_e8.chunk = head_ctrl.chunk;
    var_wb_rsp_e8.last  = head_ctrl.last;
    var_wb_rsp_e8.mask  = head_ctrl.mask;
    var_wb_rsp_e8.tag   = head_ctrl.tag;
    var_wb_rsp_e8.data  = head_data;
  end

  // The FP64 opcodes are illegal in this build, so the opcode is not
  // decoded, and the operands and signedness go from the request straight
  // to the lanes.
  logic unused_dp4a;
  assign unused_dp4a = ^{co_var_req_c.opcode, co_var_req_c.modifier,
                         co_var_req_c.a, co_var_req_c.b, co_var_req_c.c};

endmodule
