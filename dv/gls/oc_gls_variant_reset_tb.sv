// ============================================================================
// oc_gls_variant_reset_tb.sv : variant unit netlist reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module oc_gls_variant_reset_tb;

  // Flattened widths of oc_var_req_t and oc_var_rsp_t. The make target fails
  // on any port width warning.
  localparam int REQ_W = 1601;
  localparam int RSP_W = 565;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 64;

  reg clk = 1'b0;
  reg rst_n;
  always #1.25 clk = ~clk;

  wire             var_co_req_ready_c;
  wire             var_wb_rsp_valid_e8;
  wire [RSP_W-1:0] var_wb_rsp_e8;

  oc_variant u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .co_var_req_valid_c (1'b0),
      .co_var_req_c       ({REQ_W{1'b0}}),
      .var_co_req_ready_c (var_co_req_ready_c),
      .var_wb_rsp_valid_e8(var_wb_rsp_valid_e8),
      .var_wb_rsp_e8      (var_wb_rsp_e8),
      .wb_var_rsp_ready_w (1'b1)
  );

  // ---- control outputs after reset ----
  integer errors = 0;
  initial begin
    #0.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ((^{var_co_req_ready_c, var_wb_rsp_valid_e8}) === 1'bx) errors = errors + 1;
    end
    $display("var_co_req_ready_c=%b var_wb_rsp_valid_e8=%b", var_co_req_ready_c,
             var_wb_rsp_valid_e8);
    if (errors == 0) $display("PASS: every control output known after reset");
    else $display("FAIL: a control output unknown in %0d of %0d cycles", errors, CHECK_CYCLES);
    $finish;
  end

endmodule
