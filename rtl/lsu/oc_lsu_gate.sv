// ============================================================================
// oc_lsu_gate.sv : return-credit gate at the sub-core ports
// ============================================================================

module oc_lsu_gate
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4
) (
    input  logic        [OC_CTA_SLOTS-1:0] kill_q,
    input  logic        [NUM_SUBCORES-1:0] sc_lsu_req_valid_c,
    // Only the CTA and the operation are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_lsu_req_t [NUM_SUBCORES-1:0] sc_lsu_req_c,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [NUM_SUBCORES-1:0] lsu_sc_req_ready_m0,
    input  logic        [NUM_SUBCORES-1:0] ret_arb_credit_ok_m0,
    input  logic        [NUM_SUBCORES-1:0] ret_arb_kill_ok_m0,
    output logic        [NUM_SUBCORES-1:0] arb_req_valid_c,
    output logic        [NUM_SUBCORES-1:0] arb_ret_credit_take_m0
);

  // A load, fill or atomic waits at its port until its sub-core has a return
  // credit, so it never holds up the in-order stream for want of one. A
  // killed CTA's one uses the credits kept for killed work, whether it will
  // be dropped or kept. A kept one that needs a load-table entry then finds a
  // kept entry or a free live one.
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_credit_gate
    logic returns;
    logic credit_ok;

    assign returns = sc_lsu_req_c[sc].op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM};
    assign credit_ok = kill_q[sc_lsu_req_c[sc].cta] ? ret_arb_kill_ok_m0[sc] :
        ret_arb_credit_ok_m0[sc];

    assign arb_req_valid_c[sc] = sc_lsu_req_valid_c[sc] && (!returns || credit_ok);
    assign arb_ret_credit_take_m0[sc] = arb_req_valid_c[sc] && lsu_sc_req_ready_m0[sc] && returns;
  end

endmodule
