// ============================================================================
// oc_lsu_wrtrack_chk.sv : store credit assertions
// ============================================================================

module oc_lsu_wrtrack_chk
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned CREDITS_MAX  = 20,
    parameter int unsigned CREDIT_W     = 5
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input oc_sc_t                                  sc_m2,
    input logic                                    kept_m2,
    input logic                                    credit_ok_m2,
    input logic                                    credit_take_m2,
    input logic   [NUM_SUBCORES-1:0][CREDIT_W-1:0] credit_q
);

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_sc
    logic here;

    assign here = sc_m2 == oc_sc_t'(sc);

    a_store_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credit_q[sc] <= CREDIT_W'(CREDITS_MAX));

    // ---- live stores never hold the credits kept for killed work ----
    a_store_credit_live_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_take_m2 && here && !kept_m2 |-> credit_q[sc] < CREDIT_W'(LSU_STORE_CREDITS));

    // ---- a kept store waits only while every credit is held ----
    // Live stores hold at most LSU_STORE_CREDITS of them, so the rest are
    // held by killed CTAs' stores.
    a_store_credit_kept_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        here && kept_m2 && !credit_ok_m2 |-> credit_q[sc] == CREDIT_W'(CREDITS_MAX));
  end

endmodule
