// ============================================================================
// oc_alu.sv : interface stub, body not written yet
// ============================================================================

module oc_alu
  import oc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic co_alu_req_valid_c,
    input oc_alu_req_t co_alu_req_c,
    output logic alu_wb_rsp_valid_e4,
    output oc_alu_rsp_t alu_wb_rsp_e4,
    output logic alu_lc_fp32_busy_e1
);

  assign alu_wb_rsp_valid_e4 = '0;
  assign alu_wb_rsp_e4 = '0;
  assign alu_lc_fp32_busy_e1 = '0;

endmodule
