// ============================================================================
// oc_sfu.sv : interface stub, body not written yet
// ============================================================================

module oc_sfu
  import oc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic co_sfu_req_valid_c,
    input oc_sfu_req_t co_sfu_req_c,
    output logic sfu_co_req_ready_c,
    output logic sfu_wb_rsp_valid_e8,
    output oc_sfu_rsp_t sfu_wb_rsp_e8,
    input logic wb_sfu_rsp_ready_w
);

  assign sfu_co_req_ready_c = '0;
  assign sfu_wb_rsp_valid_e8 = '0;
  assign sfu_wb_rsp_e8 = '0;

endmodule
