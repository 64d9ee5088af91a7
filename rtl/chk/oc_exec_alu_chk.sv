// ============================================================================
// oc_exec_alu_chk.sv : FP32/INT32 lane latency and busy checks
// ============================================================================

module oc_exec_alu_chk
  import oc_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        co_alu_req_valid_c,
    input oc_alu_req_t co_alu_req_c,
    input logic        alu_wb_rsp_valid_e4,
    input oc_alu_rsp_t alu_wb_rsp_e4,
    input logic        alu_lc_fp32_busy_e1
);

  // ---- fixed latency ----
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    co_alu_req_valid_c |-> ##OC_ALU_LATENCY alu_wb_rsp_valid_e4);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) alu_wb_rsp_valid_e4 |-> $past(
      co_alu_req_valid_c, OC_ALU_LATENCY
  ));

  a_mask_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    co_alu_req_valid_c |-> ##OC_ALU_LATENCY
      (alu_wb_rsp_e4.mask == $past(
      co_alu_req_c.mask, OC_ALU_LATENCY
  )) && (alu_wb_rsp_e4.tag == $past(
      co_alu_req_c.tag, OC_ALU_LATENCY
  )));

  // ---- busy pulse ----
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) alu_lc_fp32_busy_e1 == $past(
      co_alu_req_valid_c
  ));

  // ---- lane selects ----
  for (genvar lane = 0; lane < OC_HALF_LANES; lane++) begin : g_sel
    a_sel_decoded :
    assert property (@(posedge clk) disable iff (!rst_n)
      co_alu_req_valid_c |-> co_alu_req_c.sel[lane] == oc_alu_decode(
        co_alu_req_c.opcode
    ));
  end

  // ---- payload known ----
  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) co_alu_req_valid_c |-> !$isunknown(
      {co_alu_req_c.opcode, co_alu_req_c.mask, co_alu_req_c.half}
  ));

endmodule
