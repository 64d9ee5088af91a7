// ============================================================================
// oc_alu_lane.sv : one FP32, FP16x2 and INT32 lane
// ============================================================================

module oc_alu_lane
  import oc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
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

  typedef enum logic [1:0] {
    SEL_FP32,
    SEL_FP16,
    SEL_INT,
    SEL_MISC
  } lane_sel_e;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  lane_sel_e sel_c;
  logic      fp32_valid_c;
  logic      fp16_valid_c;
  logic      int_valid_c;
  logic      misc_valid_c;

  always_comb begin
    case (in_opcode)
      OC_OP_FADD, OC_OP_FMUL, OC_OP_FFMA: sel_c = SEL_FP32;
      OC_OP_HADD2, OC_OP_HMUL2, OC_OP_HFMA2: sel_c = SEL_FP16;
      OC_OP_FMIN, OC_OP_FMAX, OC_OP_FSETP, OC_OP_F2I, OC_OP_I2F: sel_c = SEL_MISC;
      default: sel_c = SEL_INT;
    endcase
  end

  assign fp32_valid_c = in_valid && (sel_c == SEL_FP32);
  assign fp16_valid_c = in_valid && (sel_c == SEL_FP16);
  assign int_valid_c  = in_valid && (sel_c == SEL_INT);
  assign misc_valid_c = in_valid && (sel_c == SEL_MISC);

  // --------------------------------------------------------------------------
  // FP32 fused multiply-add: FADD is a * 1 + b, FMUL is a * b + (-0)
  // --------------------------------------------------------------------------

  logic [31:0] fp32_b_c;
  logic [31:0] fp32_c_c;
  logic [31:0] fp32_result_e3;
  logic        fp32_valid_e3;

  always_comb begin
    case (in_opcode)
      OC_OP_FADD: begin
        fp32_b_c = F32_ONE;
        fp32_c_c = in_b;
      end
      OC_OP_FMUL: begin
        fp32_b_c = in_b;
        fp32_c_c = F32_NEG_ZERO;
      end
      default: begin
        fp32_b_c = in_b;
        fp32_c_c = in_c;
      end
    endcase
  end

  oc_fma #(
      .EXP_W     (8),
      .MAN_W     (23),
      .MUL_SLICES(2),
      .NORM_STAGE(1'b0)
  ) u_fma32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (1'b1),
      .in_valid  (fp32_valid_c),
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

  always_comb begin
    case (in_opcode)
      OC_OP_HADD2: begin
        fp16_b_c = {F16_ONE, F16_ONE};
        fp16_c_c = in_b;
      end
      OC_OP_HMUL2: begin
        fp16_b_c = in_b;
        fp16_c_c = {F16_NEG_ZERO, F16_NEG_ZERO};
      end
      default: begin
        fp16_b_c = in_b;
        fp16_c_c = in_c;
      end
    endcase
  end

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
        .in_valid  (fp16_valid_c),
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
      .in_valid     (int_valid_c),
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
      .in_valid     (misc_valid_c),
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
