// ============================================================================
// oc_sfu_lane.sv : one special-function lane, table and quadratic
// ============================================================================

module oc_sfu_lane
  import oc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  oc_sfu_fn_e        in_fn,
    input  logic       [31:0] in_x,
    output logic              out_valid_e8,
    output logic       [31:0] out_result_e8
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned EXP_W = 10;  // signed unbiased exponents
  localparam int unsigned FIX_W = 64;  // fixed-point result, 54 fraction bits
  localparam int unsigned FIX_FRAC = 54;
  localparam int unsigned Y_FRAC = 30;
  localparam int unsigned MAG_W = FIX_W - 1;
  localparam int unsigned LZC_W = 6;
  localparam int signed BIAS = 127;
  // 2^35 / (2 pi), turns per radian scaled for the 24-bit significand
  localparam logic [32:0] INV_TWO_PI = 33'd5468522205;
  localparam logic [31:0] CANON_NAN = 32'h7FC0_0000;
  localparam logic [31:0] F32_ONE = 32'h3F80_0000;

  typedef enum logic [2:0] {
    TBL_RCP  = 3'd0,
    TBL_RSQ  = 3'd1,
    TBL_SQRT = 3'd2,
    TBL_LG2  = 3'd3,
    TBL_EX2  = 3'd4,
    TBL_SIN  = 3'd5,
    TBL_COS  = 3'd6
  } table_e;

  typedef logic signed [EXP_W-1:0] sexp_t;

  // Below 2^-12 sine returns its argument and cosine returns one
  localparam sexp_t TINY_EXP = -sexp_t'(12);

  function automatic logic [LZC_W-1:0] count_leading_zeros(logic [MAG_W-1:0] value);
    logic [LZC_W-1:0] count;
    logic             found;
    count = LZC_W'(MAG_W);
    found = 1'b0;
    for (int i = MAG_W - 1; i >= 0; i--) begin
      if (value[i] && !found) begin
        count = LZC_W'(MAG_W - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Stage c: classify, special results, first reduction step
  // --------------------------------------------------------------------------

  logic         sign_c;
  logic  [ 7:0] exp_c;
  logic  [22:0] frac_c;
  logic         nan_c;
  logic         inf_c;
  logic         zero_c;
  sexp_t        unb_c;
  logic  [23:0] sig_c;

  assign {sign_c, exp_c, frac_c} = in_x;
  assign nan_c = (exp_c == '1) && (frac_c != '0);
  assign inf_c = (exp_c == '1) && (frac_c == '0);
  // Subnormal inputs are read as zero of the same sign
  assign zero_c = (exp_c == '0);
  assign unb_c = sexp_t'(exp_c) - sexp_t'(BIAS);
  assign sig_c = {1'b1, frac_c};

  // ---- special results ----
  logic        special_c;
  logic [31:0] special_value_c;

  always_comb begin
    special_c       = 1'b1;
    special_value_c = CANON_NAN;
    if (nan_c) begin
      special_value_c = CANON_NAN;
    end else begin
      case (in_fn)
        OC_SFU_RCP: begin
          if (inf_c) special_value_c = {sign_c, 31'd0};
          else if (zero_c) special_value_c = {sign_c, 8'hFF, 23'd0};
          else special_c = 1'b0;
        end
        OC_SFU_RSQ: begin
          if (zero_c) special_value_c = {sign_c, 8'hFF, 23'd0};
          else if (sign_c) special_value_c = CANON_NAN;
          else if (inf_c) special_value_c = 32'd0;
          else special_c = 1'b0;
        end
        OC_SFU_SQRT: begin
          if (zero_c) special_value_c = {sign_c, 31'd0};
          else if (sign_c) special_value_c = CANON_NAN;
          else if (inf_c) special_value_c = {1'b0, 8'hFF, 23'd0};
          else special_c = 1'b0;
        end
        OC_SFU_LG2: begin
          if (zero_c) special_value_c = {1'b1, 8'hFF, 23'd0};
          else if (sign_c) special_value_c = CANON_NAN;
          else if (inf_c) special_value_c = {1'b0, 8'hFF, 23'd0};
          else special_c = 1'b0;
        end
        OC_SFU_EX2: begin
          // Beyond +-128 the result overflows or underflows
          if (inf_c || unb_c >= 7) special_value_c = sign_c ? 32'd0 : {1'b0, 8'hFF, 23'd0};
          else special_c = 1'b0;
        end
        OC_SFU_SIN: begin
          if (inf_c) special_value_c = CANON_NAN;
          else if (zero_c) special_value_c = {sign_c, 31'd0};
          else if (unb_c < TINY_EXP) special_value_c = in_x;
          else special_c = 1'b0;
        end
        OC_SFU_COS: begin
          if (inf_c) special_value_c = CANON_NAN;
          else if (zero_c || unb_c < TINY_EXP) special_value_c = F32_ONE;
          else special_c = 1'b0;
        end
        default: special_value_c = CANON_NAN;
      endcase
    end
  end

  // ---- turns for sine and cosine, fixed point for exp2 ----
  logic [56:0] turns_prod_c;
  logic [37:0] ex2_mag_c;

  assign turns_prod_c = sig_c * INV_TWO_PI;

  // Magnitude of x with 30 fraction bits; |x| < 128 here
  always_comb begin
    sexp_t shift;
    shift = unb_c + sexp_t'(Y_FRAC - 23);
    if (shift >= 0) ex2_mag_c = 38'(sig_c) << shift[3:0];
    else if (shift < -sexp_t'(24)) ex2_mag_c = '0;
    else ex2_mag_c = 38'(sig_c) >> (-shift);
  end

  // ---- stage registers ----
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid_e8 = valid_q[LATENCY-1];

  // Special result and function ride along every stage
  typedef struct packed {
    oc_sfu_fn_e  fn;
    logic        special;
    logic [31:0] special_value;
  } side_t;

  side_t side_c;
  side_t side_q [LATENCY];

  assign side_c = '{fn: in_fn, special: special_c, special_value: special_value_c};

  // Datapath registers need no reset: each is enabled only by its own valid.
  always_ff @(posedge clk) begin
    if (in_valid) side_q[0] <= side_c;
    for (int s = 1; s < LATENCY; s++) begin
      if (valid_q[s-1]) side_q[s] <= side_q[s-1];
    end
  end

  logic         sign_e1;
  logic  [22:0] frac_e1;
  sexp_t        unb_e1;
  logic  [56:0] turns_prod_e1;
  logic  [37:0] ex2_mag_e1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sign_e1       <= sign_c;
      frac_e1       <= frac_c;
      unb_e1        <= unb_c;
      turns_prod_e1 <= turns_prod_c;
      ex2_mag_e1    <= ex2_mag_c;
    end
  end

  // --------------------------------------------------------------------------
  // Stage e1: range reduction, table segment and offset
  // --------------------------------------------------------------------------

  table_e             table_e1;
  logic        [ 7:0] segment_e1;
  logic        [15:0] offset_e1;
  sexp_t              exp_adj_e1;
  logic               negate_e1;
  sexp_t              log_int_e1;
  logic signed [25:0] log_t_e1;

  // Turns of x with 32 fraction bits; the top two bits are the quadrant
  logic        [31:0] turns_e1;
  logic        [ 1:0] quadrant_e1;
  // The low bits of the fixed-point argument lie below the table offset
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [38:0] ex2_fix_e1;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    sexp_t shift;
    shift = unb_e1 - sexp_t'(26);
    if (shift >= 0) turns_e1 = (shift > sexp_t'(31)) ? 32'd0 : 32'(turns_prod_e1 << shift[4:0]);
    else if (shift < -sexp_t'(56)) turns_e1 = '0;
    else turns_e1 = 32'(turns_prod_e1 >> (-shift));
    if (sign_e1) turns_e1 = -turns_e1;
  end

  assign quadrant_e1 = turns_e1[31:30] + ((side_q[0].fn == OC_SFU_COS) ? 2'd1 : 2'd0);
  assign ex2_fix_e1  = sign_e1 ? -{1'b0, ex2_mag_e1} : {1'b0, ex2_mag_e1};

  always_comb begin
    table_e1   = TBL_RCP;
    segment_e1 = frac_e1[22:15];
    offset_e1  = {frac_e1[14:0], 1'b0};
    exp_adj_e1 = '0;
    negate_e1  = 1'b0;
    log_int_e1 = '0;
    log_t_e1   = '0;
    case (side_q[0].fn)
      OC_SFU_RCP: begin
        exp_adj_e1 = -unb_e1;
        negate_e1  = sign_e1;
      end
      OC_SFU_RSQ, OC_SFU_SQRT: begin
        // An odd exponent moves one factor of two into the significand
        table_e1   = (side_q[0].fn == OC_SFU_RSQ) ? TBL_RSQ : TBL_SQRT;
        segment_e1 = {unb_e1[0], frac_e1[22:16]};
        offset_e1  = frac_e1[15:0];
        exp_adj_e1 = (unb_e1 - sexp_t'(unb_e1[0])) >>> 1;
        if (side_q[0].fn == OC_SFU_RSQ) exp_adj_e1 = -exp_adj_e1;
      end
      OC_SFU_LG2: begin
        // Significands from 1.5 are halved, so log2 = e + t * g with t = m - 1
        table_e1   = TBL_LG2;
        log_int_e1 = unb_e1 + sexp_t'(frac_e1[22]);
        log_t_e1   = frac_e1[22] ? 26'(frac_e1) - 26'sd8388608 : 26'({frac_e1, 1'b0});
      end
      OC_SFU_EX2: begin
        table_e1   = TBL_EX2;
        segment_e1 = ex2_fix_e1[29:22];
        offset_e1  = ex2_fix_e1[21:6];
        exp_adj_e1 = sexp_t'($signed(ex2_fix_e1[38:30]));
      end
      default: begin
        table_e1   = quadrant_e1[0] ? TBL_COS : TBL_SIN;
        segment_e1 = turns_e1[29:22];
        offset_e1  = turns_e1[21:6];
        negate_e1  = quadrant_e1[1];
      end
    endcase
  end

  // ---- stage registers ----
  table_e        table_e2;
  logic   [ 7:0] segment_e2;
  logic   [15:0] offset_e2;

  // Post-processing fields, carried to the normalization stage
  typedef struct packed {
    sexp_t              exp_adj;
    logic               negate;
    sexp_t              log_int;
    logic signed [25:0] log_t;
  } post_t;

  post_t post_e1;
  post_t post_q  [2:6];

  assign post_e1 = '{
          exp_adj: exp_adj_e1,
          negate: negate_e1,
          log_int: log_int_e1,
          log_t: log_t_e1
      };

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      table_e2   <= table_e1;
      segment_e2 <= segment_e1;
      offset_e2  <= offset_e1;
      post_q[2]  <= post_e1;
    end
    for (int s = 3; s <= 6; s++) begin
      if (valid_q[s-2]) post_q[s] <= post_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage e2: coefficient table, offset square
  // --------------------------------------------------------------------------

  logic signed [31:0] c0_e2;
  logic signed [25:0] c1_e2;
  logic signed [19:0] c2_e2;
  logic        [15:0] offset_sq_e2;
  // Product bits below the 2^-30 weight are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [31:0] offset_sq_full_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  oc_sfu_table u_table (
      .table_id(table_e2),
      .segment (segment_e2),
      .c0      (c0_e2),
      .c1      (c1_e2),
      .c2      (c2_e2)
  );

  assign offset_sq_full_e2 = offset_e2 * offset_e2;
  assign offset_sq_e2      = offset_sq_full_e2[31:16];

  logic signed [31:0] c0_e3;
  logic signed [25:0] c1_e3;
  logic signed [19:0] c2_e3;
  logic        [15:0] offset_e3;
  logic        [15:0] offset_sq_e3;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      c0_e3        <= c0_e2;
      c1_e3        <= c1_e2;
      c2_e3        <= c2_e2;
      offset_e3    <= offset_e2;
      offset_sq_e3 <= offset_sq_e2;
    end
  end

  // --------------------------------------------------------------------------
  // Stages e3 and e4: quadratic, all terms weighted 2^-30
  // --------------------------------------------------------------------------

  // Product bits below the 2^-30 weight are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [42:0] term1_full_e3;
  logic signed [36:0] term2_full_e3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign term1_full_e3 = c1_e3 * $signed({1'b0, offset_e3});
  assign term2_full_e3 = c2_e3 * $signed({1'b0, offset_sq_e3});

  logic signed [31:0] c0_e4;
  logic signed [26:0] term1_e4;
  logic signed [20:0] term2_e4;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      c0_e4    <= c0_e3;
      term1_e4 <= term1_full_e3[42:16];
      term2_e4 <= term2_full_e3[36:16];
    end
  end

  logic signed [31:0] y_e5;

  always_ff @(posedge clk) begin
    if (valid_q[3]) y_e5 <= c0_e4 + 32'(term1_e4) + 32'(term2_e4);
  end

  // --------------------------------------------------------------------------
  // Stage e5: log2 product t * g
  // --------------------------------------------------------------------------

  logic signed [57:0] log_prod_e5;
  logic signed [31:0] y_e6;
  logic signed [57:0] log_prod_e6;

  assign log_prod_e5 = post_q[5].log_t * y_e5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      y_e6        <= y_e5;
      log_prod_e6 <= log_prod_e5;
    end
  end

  // --------------------------------------------------------------------------
  // Stage e6: signed fixed-point result and its magnitude
  // --------------------------------------------------------------------------

  logic signed [FIX_W-1:0] fix_e6;
  logic                    fix_neg_e6;
  logic        [MAG_W-1:0] mag_e6;

  always_comb begin
    if (side_q[5].fn == OC_SFU_LG2) begin
      fix_e6 = {post_q[6].log_int, FIX_FRAC'(0)} + FIX_W'(log_prod_e6);
    end else begin
      fix_e6 = FIX_W'(y_e6) <<< (FIX_FRAC - Y_FRAC);
      if (post_q[6].negate) fix_e6 = ~fix_e6;
    end
  end

  // The ones' complement stands for the negation: the error is 2^-54
  assign fix_neg_e6 = fix_e6[FIX_W-1];
  assign mag_e6     = fix_neg_e6 ? ~fix_e6[MAG_W-1:0] : fix_e6[MAG_W-1:0];

  logic              sign_e7;
  logic  [MAG_W-1:0] mag_e7;
  sexp_t             exp_adj_e7;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      sign_e7    <= fix_neg_e6;
      mag_e7     <= mag_e6;
      exp_adj_e7 <= (side_q[5].fn == OC_SFU_LG2) ? sexp_t'(0) : post_q[6].exp_adj;
    end
  end

  // --------------------------------------------------------------------------
  // Stage e7: normalize
  // --------------------------------------------------------------------------

  logic  [LZC_W-1:0] lzc_e7;
  // Rounding looks at one bit below the significand only
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [MAG_W-1:0] norm_e7;
  /* verilator lint_on UNUSEDSIGNAL */
  sexp_t             exp_e7;

  assign lzc_e7  = count_leading_zeros(mag_e7);
  assign norm_e7 = mag_e7 << lzc_e7;
  // Leading one at bit k weighs 2^(k - 54 + exp_adj)
  assign exp_e7  = exp_adj_e7 + sexp_t'(MAG_W - 1 - FIX_FRAC) + sexp_t'(BIAS) - sexp_t'(lzc_e7);

  logic         sign_e8;
  logic         zero_e8;
  logic  [24:0] sig_e8;
  sexp_t        exp_e8;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      sign_e8 <= sign_e7;
      zero_e8 <= (mag_e7 == '0);
      sig_e8  <= norm_e7[MAG_W-1-:25];
      exp_e8  <= exp_e7;
    end
  end

  // --------------------------------------------------------------------------
  // Stage e8: round, range check, specials
  // --------------------------------------------------------------------------

  logic  [24:0] rounded_e8;
  sexp_t        exp_final_e8;
  logic  [22:0] frac_final_e8;

  // Round half up on the bit below the 24-bit significand
  assign rounded_e8    = {1'b0, sig_e8[24:1]} + 25'(sig_e8[0]);
  assign exp_final_e8  = rounded_e8[24] ? exp_e8 + 1'b1 : exp_e8;
  assign frac_final_e8 = rounded_e8[24] ? rounded_e8[23:1] : rounded_e8[22:0];

  always_comb begin
    if (side_q[7].special) begin
      out_result_e8 = side_q[7].special_value;
    end else if (zero_e8) begin
      out_result_e8 = 32'd0;
    end else if (exp_final_e8 >= sexp_t'(255)) begin
      out_result_e8 = {sign_e8, 8'hFF, 23'd0};
    end else if (exp_final_e8 <= 0) begin
      // Results below the normal range are flushed to zero
      out_result_e8 = {sign_e8, 31'd0};
    end else begin
      out_result_e8 = {sign_e8, exp_final_e8[7:0], frac_final_e8};
    end
  end

endmodule
