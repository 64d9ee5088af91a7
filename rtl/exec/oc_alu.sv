// ============================================================================
// oc_alu.sv : sixteen FP32/INT32 lanes, fixed latency four
// ============================================================================

module oc_alu
  import oc_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        co_alu_req_valid_c,
    input  oc_alu_req_t co_alu_req_c,
    output logic        alu_wb_rsp_valid_e4,
    output oc_alu_rsp_t alu_wb_rsp_e4,
    output logic        alu_lc_fp32_busy_e1
);

  localparam int unsigned LANE_IDX_W = $clog2(OC_LANES);

  // Response fields that ride beside the lanes
  typedef struct packed {
    logic          half;
    logic          last;
    oc_half_mask_t mask;
    oc_wb_tag_t    tag;
  } ctrl_t;

  // --------------------------------------------------------------------------
  // Control pipeline
  // --------------------------------------------------------------------------

  logic  [OC_ALU_LATENCY-1:0] valid_q;
  ctrl_t                      ctrl_c;
  ctrl_t                      ctrl_q  [OC_ALU_LATENCY];

  assign ctrl_c.half = co_alu_req_c.half;
  assign ctrl_c.last = co_alu_req_c.last;
  assign ctrl_c.mask = co_alu_req_c.mask;
  assign ctrl_c.tag  = co_alu_req_c.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[OC_ALU_LATENCY-2:0], co_alu_req_valid_c};
    end
  end

  // Payload registers need no reset: each is enabled only by its own valid.
  always_ff @(posedge clk) begin
    if (co_alu_req_valid_c) ctrl_q[0] <= ctrl_c;
    for (int s = 1; s < OC_ALU_LATENCY; s++) begin
      if (valid_q[s-1]) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  assign alu_lc_fp32_busy_e1 = valid_q[0];

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------

  oc_half_data_t lane_result_e4;
  oc_half_mask_t lane_pred_e4;

  for (genvar lane = 0; lane < OC_HALF_LANES; lane++) begin : g_lane
    logic        [LANE_IDX_W-1:0] lane_index;
    logic                         lane_valid;
    oc_alu_sel_t                  lane_sel;

    // Every lane takes its own copy of the selects to keep each request bit's fan-out near
    // one lane's operand multiplexers.
    assign lane_index = {co_alu_req_c.half, 4'(lane)};
    assign lane_valid = co_alu_req_valid_c && co_alu_req_c.mask[lane];
    assign lane_sel   = co_alu_req_c.sel[lane];

    oc_alu_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_fp32_valid(lane_valid && lane_sel.fp32),
        .in_fp16_valid(lane_valid && lane_sel.fp16),
        .in_int_valid (lane_valid && lane_sel.int32),
        .in_misc_valid(lane_valid && lane_sel.misc),
        .in_b_one     (lane_sel.b_one),
        .in_c_from_b  (lane_sel.c_from_b),
        .in_c_neg_zero(lane_sel.c_neg_zero),
        .in_opcode    (co_alu_req_c.opcode),
        .in_modifier  (co_alu_req_c.modifier),
        .in_imm       (co_alu_req_c.imm),
        .in_lane      (lane_index),
        .in_psel      (co_alu_req_c.psel[lane]),
        .in_a         (co_alu_req_c.a[lane]),
        .in_b         (co_alu_req_c.b[lane]),
        .in_c         (co_alu_req_c.c[lane]),
        .out_result_e4(lane_result_e4[lane]),
        .out_pred_e4  (lane_pred_e4[lane])
    );
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------

  assign alu_wb_rsp_valid_e4 = valid_q[OC_ALU_LATENCY-1];

  always_comb begin
    alu_wb_rsp_e4.half = ctrl_q[OC_ALU_LATENCY-1].half;
    alu_wb_rsp_e4.last = ctrl_q[OC_ALU_LATENCY-1].last;
    alu_wb_rsp_e4.mask = ctrl_q[OC_ALU_LATENCY-1].mask;
    alu_wb_rsp_e4.tag  = ctrl_q[OC_ALU_LATENCY-1].tag;
    alu_wb_rsp_e4.data = lane_result_e4;
    alu_wb_rsp_e4.pred = lane_pred_e4;
  end

endmodule
