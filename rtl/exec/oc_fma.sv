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
  // Three bits below the product keep the round bit above the jam bit. With a
  // subnormal multiplicand the product's top bit is only PREC_W - 1 bits above
  // its LSB, and a jammed addend can cancel one bit more.
  localparam int unsigned GUARD_W = 3;
  // Window: addend at the top, product at [PROD_W+2:3], jam bit at 0
  localparam int unsigned WIN_W = 3 * PREC_W + 5;
  localparam int unsigned SHIFT_W = $clog2(WIN_W + 1);
  localparam int unsigned LZC_W = $clog2(WIN_W + 1);
  localparam int unsigned XEXP_W = EXP_W + 4;
  localparam int unsigned RSH_W = $clog2(PREC_W + 3);
  localparam int unsigned ALIGN_IDX = (TREE_LEVELS > 0) ? 1 : 0;
  localparam int unsigned BIAS = (1 << (EXP_W - 1)) - 1;
  localparam int unsigned EXP_MAX = (1 << EXP_W) - 1;

  localparam logic [FLOAT_W-1:0] CANON_NAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(MAN_W - 1) {1'b0}}};

  typedef logic signed [XEXP_W-1:0] xexp_t;

  // Operand class and fields that travel with the significand data
  typedef struct packed {
    logic  force_nan;
    logic  force_inf;
    logic  inf_sign;
    logic  zero_sign;
    logic  sign_p;
    logic  sign_c;
    logic  subtract;
    xexp_t exp_base;
  } side_t;

  typedef logic [PROD_W-1:0] rows_t[MUL_SLICES];

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------

  // Addend placed at the top of the window and shifted right, with the bits
  // shifted out folded into the jam bit
  function automatic logic [WIN_W-1:0] align_addend(logic [PREC_W-1:0] sig,
                                                    logic [SHIFT_W-1:0] shift);
    logic [WIN_W-1:0] top;
    logic [WIN_W-1:0] aligned;
    logic [WIN_W-1:0] lost;
    top        = {sig, {(WIN_W - PREC_W) {1'b0}}};
    aligned    = top >> shift;
    lost       = top & ~({WIN_W{1'b1}} << shift);
    aligned[0] = aligned[0] | (lost != '0);
    return aligned;
  endfunction

  // Smear the leading one down, mark it, then encode its position. Depth
  // grows with log2 of the width, unlike a priority scan.
  function automatic logic [LZC_W-1:0] count_leading_zeros(logic [WIN_W-1:0] value);
    logic [WIN_W-1:0] smear;
    logic [WIN_W-1:0] lead;
    logic [LZC_W-1:0] count;
    smear = value;
    for (int step = 1; step < WIN_W; step = step * 2) begin
      smear = smear | (smear >> step);
    end
    lead  = smear & ~(smear >> 1);
    count = (value == '0) ? LZC_W'(WIN_W) : '0;
    for (int i = 0; i < WIN_W; i++) begin
      count = count | ({LZC_W{lead[i]}} & LZC_W'(WIN_W - 1 - i));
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
  logic                sign_p;
  logic                prod_zero;
  logic                prod_inf;
  side_t               side_s1;
  logic  [SHIFT_W-1:0] shift_s1;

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
    if (clamp_top) begin
      side_s1.exp_base = eff_exp_c - xexp_t'(3 * MAN_W + 7);
    end else begin
      side_s1.exp_base = eff_exp_a + eff_exp_b - xexp_t'(BIAS) - xexp_t'(2 * MAN_W + 3);
    end
    if (shift_raw < 0 || prod_zero) begin
      shift_s1 = '0;
    end else if (shift_raw > xexp_t'(WIN_W)) begin
      shift_s1 = SHIFT_W'(WIN_W);
    end else begin
      shift_s1 = SHIFT_W'(shift_raw);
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
  rows_t             rows_q  [        TREE_LEVELS+1];
  side_t             side_q  [        TREE_LEVELS+1];
  logic  [WIN_W-1:0] addend_q[ALIGN_IDX:TREE_LEVELS];

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      rows_q[0] <= rows_s1;
      side_q[0] <= side_s1;
    end
  end

  // ---- addend alignment ----
  // Beside a product tree the wide shift waits for the first tree level, so
  // the exponent difference and the shift do not share stage 1.
  if (ALIGN_IDX == 0) begin : g_align_early
    always_ff @(posedge clk) begin
      if (advance && in_valid) addend_q[0] <= align_addend(sig_c, shift_s1);
    end
  end else begin : g_align_late
    logic [ PREC_W-1:0] sig_c_q;
    logic [SHIFT_W-1:0] shift_q;

    always_ff @(posedge clk) begin
      if (advance && in_valid) begin
        sig_c_q <= sig_c;
        shift_q <= shift_s1;
      end
    end

    always_ff @(posedge clk) begin
      if (advance && valid_q[0]) addend_q[1] <= align_addend(sig_c_q, shift_q);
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

    if (level > ALIGN_IDX) begin : g_addend
      always_ff @(posedge clk) begin
        if (advance && valid_q[level-1]) addend_q[level] <= addend_q[level-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Compress and add
  // --------------------------------------------------------------------------

  localparam int unsigned ADD_IDX = TREE_LEVELS;

  side_t           side_add;
  logic  [WIN_W:0] row_lo_add;
  logic  [WIN_W:0] row_hi_add;
  logic  [WIN_W:0] row_c_add;
  logic  [WIN_W:0] csa_sum_add;
  logic  [WIN_W:0] csa_carry_add;

  assign side_add = side_q[ADD_IDX];
  assign row_lo_add = (WIN_W + 1)'({rows_q[ADD_IDX][0], {GUARD_W{1'b0}}});
  assign row_hi_add = (WIN_W + 1)'({rows_q[ADD_IDX][1], {GUARD_W{1'b0}}});
  // Effective subtraction adds the inverted addend; the +1 enters at the adder
  assign row_c_add = side_add.subtract ? ~{1'b0, addend_q[ADD_IDX]} : {1'b0, addend_q[ADD_IDX]};

  assign csa_sum_add = row_lo_add ^ row_hi_add ^ row_c_add;
  assign csa_carry_add = ((row_lo_add & row_hi_add) | (row_lo_add & row_c_add) |
                          (row_hi_add & row_c_add)) << 1;

  logic [WIN_W-1:0] sum_plain;
  logic [  WIN_W:0] sum_inc;
  logic             sum_neg;
  logic [WIN_W-1:0] mag_add;
  logic             sign_add;

  // A negative difference is the ones' complement of the plain sum, so the
  // carry-in of the subtraction is applied only on the positive side. The
  // carry row has a free low bit, which takes the +1 so that both sums are
  // formed side by side.
  assign sum_plain = csa_sum_add[WIN_W-1:0] + csa_carry_add[WIN_W-1:0];
  assign sum_inc   = csa_sum_add + {csa_carry_add[WIN_W:1], 1'b1};
  assign sum_neg   = side_add.subtract && sum_inc[WIN_W];

  always_comb begin
    if (!side_add.subtract) begin
      mag_add = sum_plain;
    end else if (sum_neg) begin
      mag_add = ~sum_plain;
    end else begin
      mag_add = sum_inc[WIN_W-1:0];
    end
  end

  assign sign_add = sum_neg ? side_add.sign_c : side_add.sign_p;

  // Magnitude and the biased exponent of its top bit
  typedef struct packed {
    logic             force_nan;
    logic             force_inf;
    logic             inf_sign;
    logic             zero_sign;
    logic             sign;
    xexp_t            exp_top;
    logic [WIN_W-1:0] mag;
  } norm_t;

  norm_t norm_add;
  norm_t norm_q;

  always_comb begin
    norm_add.force_nan = side_add.force_nan;
    norm_add.force_inf = side_add.force_inf;
    norm_add.inf_sign  = side_add.inf_sign;
    norm_add.zero_sign = side_add.zero_sign;
    norm_add.sign      = sign_add;
    norm_add.exp_top   = side_add.exp_base + xexp_t'(WIN_W - 1);
    norm_add.mag       = mag_add;
  end

  always_ff @(posedge clk) begin
    if (advance && valid_q[ADD_IDX]) norm_q <= norm_add;
  end

  // --------------------------------------------------------------------------
  // Normalize
  // --------------------------------------------------------------------------

  localparam int unsigned NORM_IDX = ADD_IDX + 1;

  // ---- leading zeros, registered apart from the shift when asked ----
  norm_t             norm_sh;
  logic  [LZC_W-1:0] lzc_sh;

  if (NORM_STAGE) begin : g_norm_stage
    norm_t             norm_lzc_q;
    logic  [LZC_W-1:0] lzc_q;

    always_ff @(posedge clk) begin
      if (advance && valid_q[NORM_IDX]) begin
        norm_lzc_q <= norm_q;
        lzc_q      <= count_leading_zeros(norm_q.mag);
      end
    end

    assign norm_sh = norm_lzc_q;
    assign lzc_sh  = lzc_q;
  end else begin : g_norm_direct
    assign norm_sh = norm_q;
    assign lzc_sh  = count_leading_zeros(norm_q.mag);
  end

  // The shifted magnitude and every exponent decision of the rounding
  // stage are formed here, so the last stage holds only the rounding add.
  typedef struct packed {
    logic             force_nan;
    logic             force_inf;
    logic             inf_sign;
    logic             zero_sign;
    logic             sign;
    logic             zero;
    logic             overflow;
    logic [RSH_W-1:0] denorm_shift;
    logic [EXP_W-1:0] exp_m1;
    logic [PREC_W:0]  sig_ext;
    logic             sticky;
  } round_t;

  logic   [WIN_W-1:0] mag_done;
  xexp_t              exp_done;
  round_t             round_done;

  assign mag_done = norm_sh.mag << lzc_sh;
  assign exp_done = norm_sh.exp_top - xexp_t'(lzc_sh);

  // A result below the normal range shifts right to the minimum exponent
  always_comb begin
    xexp_t distance;
    distance             = xexp_t'(1) - exp_done;
    round_done.force_nan = norm_sh.force_nan;
    round_done.force_inf = norm_sh.force_inf;
    round_done.inf_sign  = norm_sh.inf_sign;
    round_done.zero_sign = norm_sh.zero_sign;
    round_done.sign      = norm_sh.sign;
    round_done.zero      = (norm_sh.mag == '0);
    round_done.overflow  = exp_done >= xexp_t'(EXP_MAX);
    round_done.exp_m1    = (exp_done >= 1) ? EXP_W'(exp_done - 1) : '0;
    round_done.sig_ext   = mag_done[WIN_W-1-:PREC_W+1];
    round_done.sticky    = mag_done[WIN_W-PREC_W-2:0] != '0;
    if (exp_done >= 1) begin
      round_done.denorm_shift = '0;
    end else if (distance > xexp_t'(PREC_W + 2)) begin
      round_done.denorm_shift = RSH_W'(PREC_W + 2);
    end else begin
      round_done.denorm_shift = RSH_W'(distance);
    end
  end

  localparam int unsigned ROUND_IDX = LATENCY - 1;

  round_t round_q;

  always_ff @(posedge clk) begin
    if (advance && valid_q[ROUND_IDX-1]) round_q <= round_done;
  end

  // --------------------------------------------------------------------------
  // Round and pack
  // --------------------------------------------------------------------------

  logic [ PREC_W-1:0] sig_rnd;
  logic               round_bit;
  logic [   PREC_W:0] sig_den;
  logic               sticky_den;
  logic               inc_rnd;
  logic [FLOAT_W-2:0] packed_rnd;

  assign sig_den = round_q.sig_ext >> round_q.denorm_shift;
  assign sticky_den = round_q.sticky ||
                      ((round_q.sig_ext & ~({(PREC_W + 1) {1'b1}} << round_q.denorm_shift)) != '0);
  assign sig_rnd = sig_den[PREC_W:1];
  assign round_bit = sig_den[0];
  assign inc_rnd = round_bit && (sticky_den || sig_rnd[0]);

  // The hidden bit carries into the exponent field, as does a rounding carry
  assign packed_rnd = {round_q.exp_m1, {MAN_W{1'b0}}} + (FLOAT_W - 1)'(sig_rnd) +
                      (FLOAT_W - 1)'(inc_rnd);

  always_comb begin
    if (round_q.force_nan) begin
      out_result = CANON_NAN;
    end else if (round_q.force_inf) begin
      out_result = {round_q.inf_sign, {EXP_W{1'b1}}, {MAN_W{1'b0}}};
    end else if (round_q.zero) begin
      out_result = {round_q.zero_sign, {(FLOAT_W - 1) {1'b0}}};
    end else if (round_q.overflow) begin
      out_result = {round_q.sign, {EXP_W{1'b1}}, {MAN_W{1'b0}}};
    end else begin
      out_result = {round_q.sign, packed_rnd};
    end
  end

endmodule
