// ============================================================================
// oc_dp4a_lane.sv : INT8 four-way dot product with INT32 accumulate
// ============================================================================

module oc_dp4a_lane (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic        in_a_unsigned,
    input  logic        in_b_unsigned,
    input  logic [31:0] in_a,
    input  logic [31:0] in_b,
    input  logic [31:0] in_c,
    output logic [31:0] out_result_e2
);

  localparam int unsigned BYTES = 4;
  localparam int unsigned PROD_W = 18;

  // ---- byte products, each operand widened to nine signed bits ----
  logic signed [BYTES-1:0][PROD_W-1:0] prod_c;

  always_comb begin
    for (int i = 0; i < BYTES; i++) begin
      logic signed [8:0] byte_a;
      logic signed [8:0] byte_b;
      byte_a    = {!in_a_unsigned && in_a[8*i+7], in_a[8*i+:8]};
      byte_b    = {!in_b_unsigned && in_b[8*i+7], in_b[8*i+:8]};
      prod_c[i] = PROD_W'(byte_a * byte_b);
    end
  end

  logic                         valid_e1;
  logic [BYTES-1:0][PROD_W-1:0] prod_e1;
  logic [     31:0]             addend_e1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1 <= 1'b0;
    end else begin
      valid_e1 <= in_valid;
    end
  end

  // Datapath registers need no reset: each is enabled only by its own valid.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      prod_e1   <= prod_c;
      addend_e1 <= in_c;
    end
  end

  // ---- sum with wrap-around ----
  logic [31:0] sum_e1;

  always_comb begin
    sum_e1 = addend_e1;
    for (int i = 0; i < BYTES; i++) begin
      sum_e1 = sum_e1 + 32'($signed(prod_e1[i]));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e1) out_result_e2 <= sum_e1;
  end

endmodule
