// ============================================================================
// oc_fma.sv : pipelined IEEE fused multiply-add, any binary format
// ============================================================================

module oc_fma #(
    parameter  int unsigned EXP_W       = 8,
    parameter  int unsigned MAN_W       = 23,
    parameter  int unsigned MUL_SLICES  = 2,
    parameter  bit          NORM_STAGE  = 1'b0,
    localparam int unsigned FLOAT_W     = 1 + EXP_W + MAN_W,
    localparam int unsigned TREE_LEVELS = $clog2(MUL_SLICES) - 1,
    localparam int unsigned LATENCY     = 3 + TREE_LEVELS + (NORM_STAGE ? 1 : 0)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               advance,
    input  logic               in_valid,
    input  logic [FLOAT_W-1:0] in_a,
    input  logic [FLOAT_W-1:0] in_b,
    input  logic [FLOAT_W-1:0] in_c,
    output logic               out_valid,
    output logic [FLOAT_W-1:0] out_result
);

  // ---- sizes ----
  localparam int unsigned PREC_W = MAN_W + 1;
  localparam int unsigned PROD_W = 2 * PREC_W;
  localparam int unsigned SLICE_W = (PREC_W + MUL_SLICES - 1) / MUL_SLICES;
  localparam int unsigned GUARD_W = 2;
  // Window: addend at the top, product at [PROD_W+1:2], jam bit at 0
  localparam int unsigned WIN_W = 3 * PREC_W + 4;
  localparam int unsigned SHIFT_W = $clog2(WIN_W + 1);
  localparam int unsigned LZC_W = $clog2(WIN_W + 1);
  localparam int unsigned XEXP_W = EXP_W + 4;
  localparam int unsigned RSH_W = $clog2(PREC_W + 3);
  localparam int unsigned BIAS = (1 << (EXP_W - 1)) - 1;
  localparam int unsigned EXP_MAX = (1 << EXP_W) - 1;

  localparam logic [FLOAT_W-1:0] CANON_NAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(MAN_W - 1) {1'b0}}};

  typedef logic signed [XEXP_W-1:0] xexp_t;

  // Operand class and fields that travel with the significand data
  typedef struct packed {
    logic               force_nan;
    logic               force_inf;
    logic               inf_sign;
    logic               zero_sign;
    logic               sign_p;
    logic               sign_c;
    logic               subtract;
    xexp_t              exp_base;
    logic [SHIFT_W-1:0] shift;
    logic [PREC_W-1:0]  sig_c;
  } side_t;

  // Fields still needed after alignment
  typedef struct packed {
    logic  force_nan;
    logic  force_inf;
    logic  inf_sign;
    logic  zero_sign;
    logic  sign_p;
    logic  sign_c;
    logic  subtract;
    xexp_t exp_base;
  } add_side_t;

  typedef logic [PROD_W-1:0] rows_t[MUL_SLICES];

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------

  function automatic logic [LZC_W-1:0] count_leading_zeros(logic [WIN_W-1:0] value);
    logic [LZC_W-1:0] count;
    logic             found;
    count = LZC_W'(WIN_W);
    found = 1'b0;
    for (int i = WIN_W - 1; i >= 0; i--) begin
      if (value[i] && !found) begin
        count = LZC_W'(WIN_W - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: unpack, classify, slice products, alignment distance
  // --------------------------------------------------------------------------

  logic sign_a;
  logic sign_b;
  logic sign_c;
  logic [EXP_W-1:0] exp_a;
  logic [EXP_W-1:0] exp_b;
  logic [EXP_W-1:0] exp_c;
  logic [MAN_W-1:0] frac_a;
  logic [MAN_W-1:0] frac_b;
  logic [MAN_W-1:0] frac_c;

  assign {sign_a, exp_a, frac_a} = in_a;
  assign {sign_b, exp_b, frac_b} = in_b;
  assign {sign_c, exp_c, frac_c} = in_c;

  logic zero_a, zero_b, zero_c;
  logic inf_a, inf_b, inf_c;
  logic nan_a, nan_b, nan_c;

  assign zero_a = (exp_a == '0) && (frac_a == '0);
  assign zero_b = (exp_b == '0) && (frac_b == '0);
  assign zero_c = (exp_c == '0) && (frac_c == '0);
  assign inf_a  = (exp_a == '1) && (frac_a == '0);
  assign inf_b  = (exp_b == '1) && (frac_b == '0);
  assign inf_c  = (exp_c == '1) && (frac_c == '0);
  assign nan_a  = (exp_a == '1) && (frac_a != '0);
  assign nan_b  = (exp_b == '1) && (frac_b != '0);
  assign nan_c  = (exp_c == '1) && (frac_c != '0);

  logic  [PREC_W-1:0] sig_a;
  logic  [PREC_W-1:0] sig_b;
  logic  [PREC_W-1:0] sig_c;
  xexp_t              eff_exp_a;
  xexp_t              eff_exp_b;
  xexp_t              eff_exp_c;

  assign sig_a     = {exp_a != '0, frac_a};
  assign sig_b     = {exp_b != '0, frac_b};
  assign sig_c     = {exp_c != '0, frac_c};
  assign eff_exp_a = (exp_a == '0) ? xexp_t'(1) : xexp_t'(exp_a);
  assign eff_exp_b = (exp_b == '0) ? xexp_t'(1) : xexp_t'(exp_b);
  assign eff_exp_c = (exp_c == '0) ? xexp_t'(1) : xexp_t'(exp_c);

  // ---- special results ----
  logic  sign_p;
  logic  prod_zero;
  logic  prod_inf;
  side_t side_s1;

  assign sign_p    = sign_a ^ sign_b;
  assign prod_zero = zero_a || zero_b;
  assign prod_inf  = inf_a || inf_b;

  // ---- alignment distance ----
  // The addend starts with its LSB two bits above the product MSB and moves
  // right by the exponent difference. A larger addend is clamped at the top
  // and the exponent base then follows the addend.
  xexp_t shift_raw;
  logic  clamp_top;

  assign shift_raw = xexp_t'(MAN_W + 4) + eff_exp_a + eff_exp_b - xexp_t'(BIAS) - eff_exp_c;
  assign clamp_top = prod_zero || (shift_raw < 0 && !zero_c);

  always_comb begin
    side_s1.force_nan = nan_a || nan_b || nan_c || (inf_a && zero_b) || (inf_b && zero_a) ||
                        (prod_inf && inf_c && (sign_p != sign_c));
    side_s1.force_inf = prod_inf || inf_c;
    side_s1.inf_sign = prod_inf ? sign_p : sign_c;
    side_s1.zero_sign = sign_p && sign_c;
    side_s1.sign_p = sign_p;
    side_s1.sign_c = sign_c;
    side_s1.subtract = sign_p ^ sign_c;
    side_s1.sig_c = sig_c;
    if (clamp_top) begin
      side_s1.exp_base = eff_exp_c - xexp_t'(3 * MAN_W + 6);
    end else begin
      side_s1.exp_base = eff_exp_a + eff_exp_b - xexp_t'(BIAS) - xexp_t'(2 * MAN_W + 2);
    end
    if (shift_raw < 0 || prod_zero) begin
      side_s1.shift = '0;
    end else if (shift_raw > xexp_t'(WIN_W)) begin
      side_s1.shift = SHIFT_W'(WIN_W);
    end else begin
      side_s1.shift = SHIFT_W'(shift_raw);
    end
  end

  // ---- slice products ----
  rows_t rows_s1;

  always_comb begin
    for (int i = 0; i < MUL_SLICES; i++) begin
      logic [SLICE_W-1:0] slice;
      slice = '0;
      for (int j = 0; j < SLICE_W; j++) begin
        if (i * SLICE_W + j < PREC_W) slice[j] = sig_b[i*SLICE_W+j];
      end
      rows_s1[i] = ({{(PROD_W - PREC_W) {1'b0}}, sig_a} * {{(PROD_W - SLICE_W) {1'b0}}, slice})
                   << (i * SLICE_W);
    end
  end

  // ---- stage registers ----
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

  // Datapath registers need no reset: each is enabled only by its own valid.
  rows_t rows_q[TREE_LEVELS+1];
  side_t side_q[TREE_LEVELS+1];

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      rows_q[0] <= rows_s1;
      side_q[0] <= side_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Product tree: each level adds pairs of rows until two remain
  // --------------------------------------------------------------------------

  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_tree
    rows_t rows_sum;

    always_comb begin
      rows_sum = '{default: '0};
      for (int i = 0; i < (MUL_SLICES >> level); i++) begin
        rows_sum[i] = rows_q[level-1][2*i] + rows_q[level-1][2*i+1];
      end
    end

    always_ff @(posedge clk) begin
      if (advance && valid_q[level-1]) begin
        rows_q[level] <= rows_sum;
        side_q[level] <= side_q[level-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Alignment and compression
  // --------------------------------------------------------------------------

  localparam int unsigned ALIGN_IDX = TREE_LEVELS;

  side_t             side_al;
  logic  [WIN_W-1:0] addend_al;
  logic  [WIN_W-1:0] addend_lost;
  logic  [  WIN_W:0] row_lo_al;
  logic  [  WIN_W:0] row_hi_al;
  logic  [  WIN_W:0] row_c_al;
  logic  [  WIN_W:0] csa_sum_al;
  logic  [  WIN_W:0] csa_carry_al;

  assign side_al = side_q[ALIGN_IDX];

  always_comb begin
    logic [WIN_W-1:0] addend_top;
    addend_top = {side_al.sig_c, {(WIN_W - PREC_W) {1'b0}}};
    addend_al = addend_top >> side_al.shift;
    addend_lost = addend_top & ~({WIN_W{1'b1}} << side_al.shift);
    addend_al[0] = addend_al[0] | (addend_lost != '0);
  end

  assign row_lo_al = (WIN_W + 1)'({rows_q[ALIGN_IDX][0], {GUARD_W{1'b0}}});
  assign row_hi_al = (WIN_W + 1)'({rows_q[ALIGN_IDX][1], {GUARD_W{1'b0}}});
  // Effective subtraction adds the inverted addend; the +1 enters at the adder
  assign row_c_al = side_al.subtract ? ~{1'b0, addend_al} : {1'b0, addend_al};

  assign csa_sum_al = row_lo_al ^ row_hi_al ^ row_c_al;
  assign csa_carry_al = ((row_lo_al & row_hi_al) | (row_lo_al & row_c_al) | (row_hi_al & row_c_al))
                        << 1;

  logic      [WIN_W:0] csa_sum_q;
  logic      [WIN_W:0] csa_carry_q;
  add_side_t           side_add;

  always_ff @(posedge clk) begin
    if (advance && valid_q[ALIGN_IDX]) begin
      csa_sum_q <= csa_sum_al;
      csa_carry_q <= csa_carry_al;
      side_add <= '{
          force_nan: side_al.force_nan,
          force_inf: side_al.force_inf,
          inf_sign: side_al.inf_sign,
          zero_sign: side_al.zero_sign,
          sign_p: side_al.sign_p,
          sign_c: side_al.sign_c,
          subtract: side_al.subtract,
          exp_base: side_al.exp_base
      };
    end
  end

  // --------------------------------------------------------------------------
  // Add and normalize
  // --------------------------------------------------------------------------

  localparam int unsigned ADD_IDX = TREE_LEVELS + 1;

  logic [  WIN_W:0] sum_plain;
  logic [  WIN_W:0] sum_inc;
  logic             sum_neg;
  logic [WIN_W-1:0] mag_add;
  logic             sign_add;

  // A negative difference is the ones' complement of the plain sum, so the
  // carry-in of the subtraction is applied only on the positive side.
  assign sum_plain = csa_sum_q + csa_carry_q;
  assign sum_inc   = sum_plain + 1'b1;
  assign sum_neg   = side_add.subtract && sum_inc[WIN_W];

  always_comb begin
    if (!side_add.subtract) begin
      mag_add = sum_plain[WIN_W-1:0];
    end else if (sum_neg) begin
      mag_add = ~sum_plain[WIN_W-1:0];
    end else begin
      mag_add = sum_inc[WIN_W-1:0];
    end
  end

  assign sign_add = sum_neg ? side_add.sign_c : side_add.sign_p;

  // Normalized magnitude and the biased exponent of its top bit
  typedef struct packed {
    logic             force_nan;
    logic             force_inf;
    logic             inf_sign;
    logic             zero_sign;
    logic             sign;
    logic             zero;
    xexp_t            exp_top;
    logic [WIN_W-1:0] mag;
  } norm_t;

  norm_t norm_add;

  always_comb begin
    norm_add.force_nan = side_add.force_nan;
    norm_add.force_inf = side_add.force_inf;
    norm_add.inf_sign  = side_add.inf_sign;
    norm_add.zero_sign = side_add.zero_sign;
    norm_add.sign      = sign_add;
    norm_add.zero      = (mag_add == '0);
    norm_add.exp_top   = side_add.exp_base + xexp_t'(WIN_W - 1);
    norm_add.mag       = mag_add;
  end

  // ---- optional register between the wide add and the normalization ----
  norm_t norm_sh;

  if (NORM_STAGE) begin : g_norm_stage
    norm_t norm_q;

    always_ff @(posedge clk) begin
      if (advance && valid_q[ADD_IDX]) norm_q <= norm_add;
    end

    assign norm_sh = norm_q;
  end else begin : g_norm_direct
    assign norm_sh = norm_add;
  end

  logic  [LZC_W-1:0] lzc_sh;
  norm_t             norm_done;

  assign lzc_sh = count_leading_zeros(norm_sh.mag);

  always_comb begin
    norm_done         = norm_sh;
    norm_done.mag     = norm_sh.mag << lzc_sh;
    norm_done.exp_top = norm_sh.exp_top - xexp_t'(lzc_sh);
  end

  localparam int unsigned ROUND_IDX = LATENCY - 1;

  norm_t norm_q_rnd;

  always_ff @(posedge clk) begin
    if (advance && valid_q[ROUND_IDX-1]) norm_q_rnd <= norm_done;
  end

  // --------------------------------------------------------------------------
  // Round and pack
  // --------------------------------------------------------------------------

  logic [ PREC_W-1:0] sig_rnd;
  logic               round_bit;
  logic               sticky_bit;
  logic [  RSH_W-1:0] denorm_shift;
  logic [   PREC_W:0] sig_ext;
  logic [   PREC_W:0] sig_den;
  logic               sticky_den;
  logic               inc_rnd;
  logic [  EXP_W-1:0] exp_m1;
  logic [FLOAT_W-2:0] packed_rnd;
  logic               overflow;

  assign sig_ext    = norm_q_rnd.mag[WIN_W-1-:PREC_W+1];
  assign sticky_bit = norm_q_rnd.mag[WIN_W-PREC_W-2:0] != '0;

  // A result below the normal range shifts right to the minimum exponent
  always_comb begin
    xexp_t distance;
    distance = xexp_t'(1) - norm_q_rnd.exp_top;
    if (norm_q_rnd.exp_top >= 1) begin
      denorm_shift = '0;
    end else if (distance > xexp_t'(PREC_W + 2)) begin
      denorm_shift = RSH_W'(PREC_W + 2);
    end else begin
      denorm_shift = RSH_W'(distance);
    end
  end

  assign sig_den    = sig_ext >> denorm_shift;
  assign sticky_den = sticky_bit || ((sig_ext & ~({(PREC_W + 1) {1'b1}} << denorm_shift)) != '0);
  assign sig_rnd    = sig_den[PREC_W:1];
  assign round_bit  = sig_den[0];
  assign inc_rnd    = round_bit && (sticky_den || sig_rnd[0]);
  assign exp_m1     = (norm_q_rnd.exp_top >= 1) ? EXP_W'(norm_q_rnd.exp_top - 1) : '0;
  assign overflow   = norm_q_rnd.exp_top >= xexp_t'(EXP_MAX);

  // The hidden bit carries into the exponent field, as does a rounding carry
  assign packed_rnd = {exp_m1, {MAN_W{1'b0}}} + (FLOAT_W - 1)'(sig_rnd) + (FLOAT_W - 1)'(inc_rnd);

  always_comb begin
    if (norm_q_rnd.force_nan) begin
      out_result = CANON_NAN;
    end else if (norm_q_rnd.force_inf) begin
      out_result = {norm_q_rnd.inf_sign, {EXP_W{1'b1}}, {MAN_W{1'b0}}};
    end else if (norm_q_rnd.zero) begin
      out_result = {norm_q_rnd.zero_sign, {(FLOAT_W - 1) {1'b0}}};
    end else if (overflow) begin
      out_result = {norm_q_rnd.sign, {EXP_W{1'b1}}, {MAN_W{1'b0}}};
    end else begin
      out_result = {norm_q_rnd.sign, packed_rnd};
    end
  end

endmodule
