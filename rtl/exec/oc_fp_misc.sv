// ============================================================================
// oc_fp_misc.sv : FP32 min, max, compare and conversions
// ============================================================================

module oc_fp_misc
  import oc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  oc_opcode_e        in_opcode,
    input  logic       [ 2:0] in_modifier,
    input  logic       [31:0] in_a,
    input  logic       [31:0] in_b,
    output logic              out_valid_e3,
    output logic       [31:0] out_result_e3,
    output logic              out_pred_e3
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned MAN_W = 23;
  localparam int unsigned BIAS = 127;
  localparam logic [31:0] CANON_NAN = 32'h7FC0_0000;
  localparam logic [31:0] I32_MAX = 32'h7FFF_FFFF;
  localparam logic [31:0] I32_MIN = 32'h8000_0000;
  localparam logic [31:0] U32_MAX = 32'hFFFF_FFFF;

  function automatic logic [4:0] count_leading_zeros32(logic [31:0] value);
    logic [4:0] count;
    logic       found;
    count = 5'd31;
    found = 1'b0;
    for (int i = 31; i >= 0; i--) begin
      if (value[i] && !found) begin
        count = 5'(31 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Classify
  // --------------------------------------------------------------------------

  logic             sign_a;
  logic             sign_b;
  logic [EXP_W-1:0] exp_a;
  logic [EXP_W-1:0] exp_b;
  logic [MAN_W-1:0] frac_a;
  logic [MAN_W-1:0] frac_b;
  logic             nan_a;
  logic             nan_b;
  logic             both_zero;

  assign {sign_a, exp_a, frac_a} = in_a;
  assign {sign_b, exp_b, frac_b} = in_b;
  assign nan_a                   = (exp_a == '1) && (frac_a != '0);
  assign nan_b                   = (exp_b == '1) && (frac_b != '0);
  assign both_zero               = (in_a[30:0] == '0) && (in_b[30:0] == '0);

  // ---- ordering with -0 below +0 ----
  logic a_below_b;
  logic b_below_a;

  always_comb begin
    if (sign_a != sign_b) begin
      a_below_b = sign_a;
      b_below_a = sign_b;
    end else if (!sign_a) begin
      a_below_b = in_a[30:0] < in_b[30:0];
      b_below_a = in_b[30:0] < in_a[30:0];
    end else begin
      a_below_b = in_b[30:0] < in_a[30:0];
      b_below_a = in_a[30:0] < in_b[30:0];
    end
  end

  // --------------------------------------------------------------------------
  // Min, max and compare
  // --------------------------------------------------------------------------

  logic [31:0] minmax_c;
  logic        is_max;

  assign is_max = (in_opcode == OC_OP_FMAX);

  always_comb begin
    if (nan_a && nan_b) begin
      minmax_c = CANON_NAN;
    end else if (nan_a) begin
      minmax_c = in_b;
    end else if (nan_b) begin
      minmax_c = in_a;
    end else if (is_max) begin
      minmax_c = a_below_b ? in_b : in_a;
    end else begin
      minmax_c = a_below_b ? in_a : in_b;
    end
  end

  logic unordered;
  logic equal_c;
  logic a_less_c;
  logic b_less_c;
  logic setp_c;

  assign unordered = nan_a || nan_b;
  assign equal_c   = !unordered && ((in_a == in_b) || both_zero);
  assign a_less_c  = !unordered && !both_zero && a_below_b;
  assign b_less_c  = !unordered && !both_zero && b_below_a;

  always_comb begin
    case (oc_cmp_e'(in_modifier[2:0]))
      OC_CMP_EQ: setp_c = equal_c;
      OC_CMP_NE: setp_c = !equal_c;
      OC_CMP_LT: setp_c = a_less_c;
      OC_CMP_LE: setp_c = a_less_c || equal_c;
      OC_CMP_GT: setp_c = b_less_c;
      OC_CMP_GE: setp_c = b_less_c || equal_c;
      default:   setp_c = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Float to integer, toward zero, saturating
  // --------------------------------------------------------------------------

  logic [31:0] f2i_mag_c;
  logic [23:0] sig_a;

  assign sig_a = {exp_a != '0, frac_a};

  // Exponent 150 puts the significand LSB at weight one
  always_comb begin
    if (exp_a < EXP_W'(BIAS)) begin
      f2i_mag_c = '0;
    end else if (exp_a >= EXP_W'(BIAS + MAN_W)) begin
      f2i_mag_c = {8'd0, sig_a} << 5'(exp_a - EXP_W'(BIAS + MAN_W));
    end else begin
      f2i_mag_c = {8'd0, sig_a} >> 5'(EXP_W'(BIAS + MAN_W) - exp_a);
    end
  end

  logic        f2i_unsigned_c;
  logic        f2i_big_c;
  logic [31:0] f2i_special_c;
  logic        f2i_use_special_c;

  assign f2i_unsigned_c = in_modifier[0];
  assign f2i_big_c = f2i_unsigned_c ? (exp_a >= EXP_W'(BIAS + 32)) : (exp_a >= EXP_W'(BIAS + 31));

  always_comb begin
    f2i_use_special_c = 1'b1;
    if (nan_a) begin
      f2i_special_c = f2i_unsigned_c ? U32_MAX : I32_MAX;
    end else if (f2i_unsigned_c && sign_a) begin
      f2i_special_c = '0;
    end else if (f2i_big_c) begin
      f2i_special_c = f2i_unsigned_c ? U32_MAX : (sign_a ? I32_MIN : I32_MAX);
    end else begin
      f2i_special_c     = '0;
      f2i_use_special_c = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Integer to float: normalize now, round in the next stage
  // --------------------------------------------------------------------------

  logic        i2f_sign_c;
  logic [31:0] i2f_abs_c;
  logic [ 4:0] i2f_lzc_c;
  logic [31:0] i2f_norm_c;

  assign i2f_sign_c = !in_modifier[0] && in_a[31];
  assign i2f_abs_c  = i2f_sign_c ? -in_a : in_a;
  assign i2f_lzc_c  = count_leading_zeros32(i2f_abs_c);
  assign i2f_norm_c = i2f_abs_c << i2f_lzc_c;

  // ---- stage registers ----
  typedef enum logic [1:0] {
    MISC_MINMAX,
    MISC_SETP,
    MISC_F2I,
    MISC_I2F
  } misc_sel_e;

  misc_sel_e        sel_c;
  logic             valid_e1;
  logic             valid_e2;
  misc_sel_e        sel_e1;
  logic      [31:0] minmax_e1;
  logic             setp_e1;
  logic      [31:0] f2i_mag_e1;
  logic             f2i_neg_e1;
  logic             f2i_use_special_e1;
  logic      [31:0] f2i_special_e1;
  logic             i2f_sign_e1;
  logic      [ 4:0] i2f_lzc_e1;
  logic      [31:0] i2f_norm_e1;
  logic      [31:0] result_e2;
  logic             pred_e2;

  always_comb begin
    case (in_opcode)
      OC_OP_FSETP: sel_c = MISC_SETP;
      OC_OP_F2I:   sel_c = MISC_F2I;
      OC_OP_I2F:   sel_c = MISC_I2F;
      default:     sel_c = MISC_MINMAX;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1     <= 1'b0;
      valid_e2     <= 1'b0;
      out_valid_e3 <= 1'b0;
    end else begin
      valid_e1     <= in_valid;
      valid_e2     <= valid_e1;
      out_valid_e3 <= valid_e2;
    end
  end

  // Datapath registers need no reset: each is enabled only by its own valid.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      sel_e1             <= sel_c;
      minmax_e1          <= minmax_c;
      setp_e1            <= setp_c;
      f2i_mag_e1         <= f2i_mag_c;
      f2i_neg_e1         <= sign_a;
      f2i_use_special_e1 <= f2i_use_special_c;
      f2i_special_e1     <= f2i_special_c;
      i2f_sign_e1        <= i2f_sign_c;
      i2f_lzc_e1         <= i2f_lzc_c;
      i2f_norm_e1        <= i2f_norm_c;
    end
  end

  // ---- second stage: finish the conversions ----
  logic [31:0] f2i_e1;
  logic [31:0] i2f_e1;

  assign f2i_e1 = f2i_use_special_e1 ? f2i_special_e1 : (f2i_neg_e1 ? -f2i_mag_e1 : f2i_mag_e1);

  always_comb begin
    logic [23:0] sig;
    logic        round_bit;
    logic        sticky;
    logic        inc;
    logic [ 7:0] exp_m1;
    sig       = i2f_norm_e1[31:8];
    round_bit = i2f_norm_e1[7];
    sticky    = i2f_norm_e1[6:0] != '0;
    inc       = round_bit && (sticky || sig[0]);
    exp_m1    = 8'(BIAS + 30) - 8'(i2f_lzc_e1);
    if (i2f_norm_e1 == '0) begin
      i2f_e1 = '0;
    end else begin
      i2f_e1 = {i2f_sign_e1, {exp_m1, 23'd0} + 31'(sig) + 31'(inc)};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e1) begin
      case (sel_e1)
        MISC_SETP: result_e2 <= '0;
        MISC_F2I:  result_e2 <= f2i_e1;
        MISC_I2F:  result_e2 <= i2f_e1;
        default:   result_e2 <= minmax_e1;
      endcase
      pred_e2 <= setp_e1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e2) begin
      out_result_e3 <= result_e2;
      out_pred_e3   <= pred_e2;
    end
  end

endmodule
