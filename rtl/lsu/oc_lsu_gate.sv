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
    input  oc_rec_t     [OC_CTA_SLOTS-1:0] rec_q,
    input  logic        [NUM_SUBCORES-1:0] sc_lsu_req_valid_c,
    // Only the identity, operation and space are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_lsu_req_t [NUM_SUBCORES-1:0] sc_lsu_req_c,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [NUM_SUBCORES-1:0] lsu_sc_req_ready_m0,
    input  logic        [NUM_SUBCORES-1:0] ret_arb_credit_ok_m0,
    input  logic        [NUM_SUBCORES-1:0] ret_arb_kill_ok_m0,
    input  logic        [NUM_SUBCORES-1:0] ret_arb_kept_ok_m0,
    output logic        [NUM_SUBCORES-1:0] arb_req_valid_c,
    output logic        [NUM_SUBCORES-1:0] arb_ret_credit_take_m0
);

  // A load, fill or atomic waits at its port until its sub-core has a return
  // credit, so it never holds up the in-order stream for want of one. A
  // killed one that will be dropped, or a kept shared one that needs no
  // load-table entry, uses the credits kept for killed work. A kept global
  // load or fill needs an entry, so it may use them only where its slice has
  // an entry for every credit (the pnr configuration). In the full
  // configuration every entry is needed for the 64 misses in flight, so it
  // takes a live credit.
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_credit_gate
    logic returns;
    logic dead;
    logic side;
    logic credit_ok;

    assign returns = sc_lsu_req_c[sc].op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM};
    assign dead = oc_lsu_dead(
        kill_q[sc_lsu_req_c[sc].cta],
        rec_q[sc_lsu_req_c[sc].cta],
        oc_sc_t'(sc),
        sc_lsu_req_c[sc].wslot,
        sc_lsu_req_c[sc].seq
    );
    assign side = oc_lsu_side(
        kill_q[sc_lsu_req_c[sc].cta],
        rec_q[sc_lsu_req_c[sc].cta],
        oc_sc_t'(sc),
        sc_lsu_req_c[sc].wslot,
        sc_lsu_req_c[sc].seq,
        sc_lsu_req_c[sc].op,
        sc_lsu_req_c[sc].space
    );

    always_comb begin
      if (dead || (side && (sc_lsu_req_c[sc].space == OC_SPACE_SHARED))) begin
        credit_ok = ret_arb_kill_ok_m0[sc];
      end else if (side) begin
        credit_ok = ret_arb_kept_ok_m0[sc];
      end else begin
        credit_ok = ret_arb_credit_ok_m0[sc];
      end
    end

    assign arb_req_valid_c[sc] = sc_lsu_req_valid_c[sc] && (!returns || credit_ok);
    assign arb_ret_credit_take_m0[sc] = arb_req_valid_c[sc] && lsu_sc_req_ready_m0[sc] && returns;
  end

endmodule
