// ============================================================================
// oc_variant.sv : interface stub, body not written yet
// ============================================================================

module oc_variant
  import oc_pkg::*;
#(
    parameter oc_variant_e VARIANT = OC_BUILD_VARIANT
) (
    input logic clk,
    input logic rst_n,
    input logic co_var_req_valid_c,
    input oc_var_req_t co_var_req_c,
    output logic var_co_req_ready_c,
    output logic var_wb_rsp_valid_e8,
    output oc_var_rsp_t var_wb_rsp_e8,
    input logic wb_var_rsp_ready_w
);

  assign var_co_req_ready_c = '0;
  assign var_wb_rsp_valid_e8 = '0;
  assign var_wb_rsp_e8 = '0;

endmodule
