// ============================================================================
// oc_sfu.sv : four special-function lanes and their control
// ============================================================================

module oc_sfu
  import oc_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        co_sfu_req_valid_c,
    input  oc_sfu_req_t co_sfu_req_c,
    output logic        sfu_co_req_ready_c,
    output logic        sfu_wb_rsp_valid_e8,
    output oc_sfu_rsp_t sfu_wb_rsp_e8,
    input  logic        wb_sfu_rsp_ready_w
);

  logic       [OC_SFU_LANES-1:0]                ctrl_lane_valid_e0;
  oc_sfu_fn_e                                   ctrl_lane_fn_e0;
  logic       [OC_SFU_LANES-1:0][OC_WORD_W-1:0] ctrl_lane_x_e0;
  logic       [OC_SFU_LANES-1:0]                lane_ctrl_valid_e8;
  logic       [OC_SFU_LANES-1:0][OC_WORD_W-1:0] lane_ctrl_result_e8;

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  oc_sfu_ctrl u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .co_sfu_req_valid_c (co_sfu_req_valid_c),
      .co_sfu_req_c       (co_sfu_req_c),
      .sfu_co_req_ready_c (sfu_co_req_ready_c),
      .ctrl_lane_valid_e0 (ctrl_lane_valid_e0),
      .ctrl_lane_fn_e0    (ctrl_lane_fn_e0),
      .ctrl_lane_x_e0     (ctrl_lane_x_e0),
      .lane_ctrl_valid_e8 (lane_ctrl_valid_e8),
      .lane_ctrl_result_e8(lane_ctrl_result_e8),
      .sfu_wb_rsp_valid_e8(sfu_wb_rsp_valid_e8),
      .sfu_wb_rsp_e8      (sfu_wb_rsp_e8),
      .wb_sfu_rsp_ready_w (wb_sfu_rsp_ready_w)
  );

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------

  for (genvar lane = 0; lane < OC_SFU_LANES; lane++) begin : g_lane
    oc_sfu_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (ctrl_lane_valid_e0[lane]),
        .in_fn        (ctrl_lane_fn_e0),
        .in_x         (ctrl_lane_x_e0[lane]),
        .out_valid_e8 (lane_ctrl_valid_e8[lane]),
        .out_result_e8(lane_ctrl_result_e8[lane])
    );
  end

endmodule
