// ============================================================================
// oc_int_unit.sv : INT32 lane operations, three register stages
// ============================================================================

module oc_int_unit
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
    output logic              out_valid_e3,
    output logic       [31:0] out_result_e3,
    output logic              out_pred_e3
);

  localparam int unsigned HALF_W = 16;

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------

  logic is_unsigned_cmp;
  logic a_less_b;
  logic a_equal_b;
  logic setp_result;

  assign is_unsigned_cmp = (in_opcode == OC_OP_ISETP) ? in_modifier[3] : in_modifier[0];
  assign a_equal_b = (in_a == in_b);
  assign a_less_b = is_unsigned_cmp ? (in_a < in_b) : ($signed(in_a) < $signed(in_b));

  always_comb begin
    case (oc_cmp_e'(in_modifier[2:0]))
      OC_CMP_EQ: setp_result = a_equal_b;
      OC_CMP_NE: setp_result = !a_equal_b;
      OC_CMP_LT: setp_result = a_less_b;
      OC_CMP_LE: setp_result = a_less_b || a_equal_b;
      OC_CMP_GT: setp_result = !(a_less_b || a_equal_b);
      OC_CMP_GE: setp_result = !a_less_b;
      default:   setp_result = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Single-cycle operations
  // --------------------------------------------------------------------------

  logic [31:0] simple_c;

  always_comb begin
    case (in_opcode)
      OC_OP_IADD: simple_c = in_a + in_b;
      OC_OP_ISUB: simple_c = in_a - in_b;
      OC_OP_SHL:  simple_c = in_a << in_b[4:0];
      OC_OP_SHR:  simple_c = in_a >> in_b[4:0];
      OC_OP_SRA:  simple_c = $signed(in_a) >>> in_b[4:0];
      OC_OP_AND:  simple_c = in_a & in_b;
      OC_OP_OR:   simple_c = in_a | in_b;
      OC_OP_XOR:  simple_c = in_a ^ in_b;
      OC_OP_IMIN: simple_c = a_less_b ? in_a : in_b;
      OC_OP_IMAX: simple_c = a_less_b ? in_b : in_a;
      OC_OP_SEL:  simple_c = in_psel ? in_a : in_b;
      OC_OP_MOV:  simple_c = in_a;
      OC_OP_MOVI: simple_c = in_imm;
      OC_OP_S2R:  simple_c = in_imm + (in_modifier[0] ? 32'(in_lane) : 32'd0);
      default:    simple_c = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Multiply: low word from two partial products
  // --------------------------------------------------------------------------

  logic [      31:0] prod_lo_c;
  logic [HALF_W-1:0] prod_hi_c;
  logic              is_mul_c;

  assign prod_lo_c = in_a * {16'd0, in_b[HALF_W-1:0]};
  assign prod_hi_c = in_a[HALF_W-1:0] * in_b[31:HALF_W];
  assign is_mul_c  = (in_opcode == OC_OP_IMUL) || (in_opcode == OC_OP_IMAD);

  // ---- stage registers ----
  logic              valid_e1;
  logic              valid_e2;
  logic [      31:0] simple_e1;
  logic              pred_e1;
  logic              is_mul_e1;
  logic [      31:0] prod_lo_e1;
  logic [HALF_W-1:0] prod_hi_e1;
  logic [      31:0] addend_e1;
  logic [      31:0] result_e2;
  logic              pred_e2;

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
      simple_e1  <= simple_c;
      pred_e1    <= setp_result;
      is_mul_e1  <= is_mul_c;
      prod_lo_e1 <= prod_lo_c;
      prod_hi_e1 <= prod_hi_c;
      addend_e1  <= (in_opcode == OC_OP_IMAD) ? in_c : 32'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e1) begin
      result_e2 <= is_mul_e1 ? prod_lo_e1 + {prod_hi_e1, 16'd0} + addend_e1 : simple_e1;
      pred_e2   <= pred_e1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e2) begin
      out_result_e3 <= result_e2;
      out_pred_e3   <= pred_e2;
    end
  end

endmodule
