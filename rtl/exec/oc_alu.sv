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

  // ---- opcode decode ----
  // Decoded once for all sixteen lanes, so the opcode's fan-out stays off the
  // multiplier and addend alignment inputs of every lane.
  logic sel_fp32_c;
  logic sel_fp16_c;
  logic sel_int_c;
  logic sel_misc_c;
  logic b_one_c;
  logic c_from_b_c;
  logic c_neg_zero_c;

  always_comb begin
    sel_fp32_c   = 1'b0;
    sel_fp16_c   = 1'b0;
    sel_int_c    = 1'b0;
    sel_misc_c   = 1'b0;
    b_one_c      = 1'b0;
    c_from_b_c   = 1'b0;
    c_neg_zero_c = 1'b0;
    case (co_alu_req_c.opcode)
      OC_OP_FADD: begin
        sel_fp32_c = 1'b1;
        b_one_c    = 1'b1;
        c_from_b_c = 1'b1;
      end
      OC_OP_HADD2: begin
        sel_fp16_c = 1'b1;
        b_one_c    = 1'b1;
        c_from_b_c = 1'b1;
      end
      OC_OP_FMUL: begin
        sel_fp32_c   = 1'b1;
        c_neg_zero_c = 1'b1;
      end
      OC_OP_HMUL2: begin
        sel_fp16_c   = 1'b1;
        c_neg_zero_c = 1'b1;
      end
      OC_OP_FFMA: sel_fp32_c = 1'b1;
      OC_OP_HFMA2: sel_fp16_c = 1'b1;
      OC_OP_FMIN, OC_OP_FMAX, OC_OP_FSETP, OC_OP_F2I, OC_OP_I2F: sel_misc_c = 1'b1;
      default: sel_int_c = 1'b1;
    endcase
  end

  oc_half_data_t lane_result_e4;
  oc_half_mask_t lane_pred_e4;

  for (genvar lane = 0; lane < OC_HALF_LANES; lane++) begin : g_lane
    logic [LANE_IDX_W-1:0] lane_index;
    logic                  lane_valid;

    assign lane_index = {co_alu_req_c.half, 4'(lane)};
    assign lane_valid = co_alu_req_valid_c && co_alu_req_c.mask[lane];

    oc_alu_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_fp32_valid(lane_valid && sel_fp32_c),
        .in_fp16_valid(lane_valid && sel_fp16_c),
        .in_int_valid (lane_valid && sel_int_c),
        .in_misc_valid(lane_valid && sel_misc_c),
        .in_b_one     (b_one_c),
        .in_c_from_b  (c_from_b_c),
        .in_c_neg_zero(c_neg_zero_c),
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
