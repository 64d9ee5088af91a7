// ============================================================================
// oc_alu_lane.sv : one FP32, FP16x2 and INT32 lane
// ============================================================================

module oc_alu_lane
  import oc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_fp32_valid,
    input  logic              in_fp16_valid,
    input  logic              in_int_valid,
    input  logic              in_misc_valid,
    input  logic              in_b_one,
    input  logic              in_c_from_b,
    input  logic              in_c_neg_zero,
    input  oc_opcode_e        in_opcode,
    input  logic       [ 3:0] in_modifier,
    input  logic       [31:0] in_imm,
    input  logic       [ 4:0] in_lane,
    input  logic              in_psel,
    input  logic       [31:0] in_a,
    input  logic       [31:0] in_b,
    input  logic       [31:0] in_c,
    output logic       [31:0] out_result_e4,
    output logic              out_pred_e4
);

  localparam logic [31:0] F32_ONE = 32'h3F80_0000;
  localparam logic [31:0] F32_NEG_ZERO = 32'h8000_0000;
  localparam logic [15:0] F16_ONE = 16'h3C00;
  localparam logic [15:0] F16_NEG_ZERO = 16'h8000;
  localparam int unsigned HALF_W = 16;

  // --------------------------------------------------------------------------
  // FP32 fused multiply-add: FADD is a * 1 + b, FMUL is a * b + (-0)
  // --------------------------------------------------------------------------

  logic [31:0] fp32_b_c;
  logic [31:0] fp32_c_c;
  logic [31:0] fp32_result_e3;
  logic        fp32_valid_e3;

  assign fp32_b_c = in_b_one ? F32_ONE : in_b;
  assign fp32_c_c = in_c_from_b ? in_b : (in_c_neg_zero ? F32_NEG_ZERO : in_c);

  oc_fma #(
      .EXP_W     (8),
      .MAN_W     (23),
      .MUL_SLICES(2),
      .NORM_STAGE(1'b0)
  ) u_fma32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (1'b1),
      .in_valid  (in_fp32_valid),
      .in_a      (in_a),
      .in_b      (fp32_b_c),
      .in_c      (fp32_c_c),
      .out_valid (fp32_valid_e3),
      .out_result(fp32_result_e3)
  );

  // --------------------------------------------------------------------------
  // Two binary16 fused multiply-adds
  // --------------------------------------------------------------------------

  logic [1:0][HALF_W-1:0] fp16_a_c;
  logic [1:0][HALF_W-1:0] fp16_b_c;
  logic [1:0][HALF_W-1:0] fp16_c_c;
  logic [1:0][HALF_W-1:0] fp16_result_e3;
  logic [1:0]             fp16_valid_e3;

  assign fp16_a_c = in_a;

  assign fp16_b_c = in_b_one ? {F16_ONE, F16_ONE} : in_b;
  assign fp16_c_c = in_c_from_b ? in_b : (in_c_neg_zero ? {F16_NEG_ZERO, F16_NEG_ZERO} : in_c);

  for (genvar h = 0; h < 2; h++) begin : g_fma16
    oc_fma #(
        .EXP_W     (5),
        .MAN_W     (10),
        .MUL_SLICES(2),
        .NORM_STAGE(1'b0)
    ) u_fma16 (
        .clk       (clk),
        .rst_n     (rst_n),
        .advance   (1'b1),
        .in_valid  (in_fp16_valid),
        .in_a      (fp16_a_c[h]),
        .in_b      (fp16_b_c[h]),
        .in_c      (fp16_c_c[h]),
        .out_valid (fp16_valid_e3[h]),
        .out_result(fp16_result_e3[h])
    );
  end

  // --------------------------------------------------------------------------
  // Integer and miscellaneous FP32 operations
  // --------------------------------------------------------------------------

  logic        int_valid_e3;
  logic [31:0] int_result_e3;
  logic        int_pred_e3;
  logic        misc_valid_e3;
  logic [31:0] misc_result_e3;
  logic        misc_pred_e3;

  oc_int_unit u_int (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_int_valid),
      .in_opcode    (in_opcode),
      .in_modifier  (in_modifier),
      .in_imm       (in_imm),
      .in_lane      (in_lane),
      .in_psel      (in_psel),
      .in_a         (in_a),
      .in_b         (in_b),
      .in_c         (in_c),
      .out_valid_e3 (int_valid_e3),
      .out_result_e3(int_result_e3),
      .out_pred_e3  (int_pred_e3)
  );

  oc_fp_misc u_misc (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_misc_valid),
      .in_opcode    (in_opcode),
      .in_modifier  (in_modifier[2:0]),
      .in_a         (in_a),
      .in_b         (in_b),
      .out_valid_e3 (misc_valid_e3),
      .out_result_e3(misc_result_e3),
      .out_pred_e3  (misc_pred_e3)
  );

  // --------------------------------------------------------------------------
  // Result select
  // --------------------------------------------------------------------------

  // At most one unit of a lane holds a valid result in a cycle
  always_ff @(posedge clk) begin
    if (fp32_valid_e3) begin
      out_result_e4 <= fp32_result_e3;
    end else if (fp16_valid_e3 != '0) begin
      out_result_e4 <= fp16_result_e3;
    end else if (int_valid_e3) begin
      out_result_e4 <= int_result_e3;
    end else if (misc_valid_e3) begin
      out_result_e4 <= misc_result_e3;
    end
  end

  always_ff @(posedge clk) begin
    if (int_valid_e3) begin
      out_pred_e4 <= int_pred_e3;
    end else if (misc_valid_e3) begin
      out_pred_e4 <= misc_pred_e3;
    end
  end

endmodule
