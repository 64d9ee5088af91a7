// ============================================================================
// oc_launch_barrier_chk.sv : named barrier arrival, release and kill assertions
// ============================================================================

module oc_launch_barrier_chk
  import oc_pkg::*;
  import oc_launch_pkg::*;
#(
    parameter  int unsigned NUM_SUBCORES = 4,
    parameter  int unsigned WARP_SLOTS   = 16,
    localparam int unsigned NUM_WARPS    = NUM_SUBCORES * WARP_SLOTS,
    localparam int unsigned NUM_ENTRIES  = OC_CTA_SLOTS * OC_NUM_BARRIERS
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic    [   NUM_WARPS-1:0]                lc_sc_bar_release_l,
    input logic    [OC_CTA_SLOTS-1:0]                al_all_admit_l,
    input logic    [OC_CTA_SLOTS-1:0]                lc_all_kill_l,
    input logic    [OC_CTA_SLOTS-1:0][NUM_WARPS-1:0] cta_member_l,
    input logic    [   NUM_WARPS-1:0]                wp_all_owned_l,
    input oc_cta_t [   NUM_WARPS-1:0]                wp_all_cta_l,

    // internal state
    input logic           [NUM_SUBCORES-1:0] arr_valid_q,
    input oc_bar_arrive_t [NUM_SUBCORES-1:0] arr_q,
    input logic           [NUM_SUBCORES-1:0] arr_live,
    input logic           [ NUM_ENTRIES-1:0] active_q,
    input logic           [   NUM_WARPS-1:0] wait_q
);

  // ---- arriving warp of each sub-core ----
  logic [NUM_SUBCORES-1:0] arr_started;
  always_comb begin
    for (int j = 0; j < NUM_SUBCORES; j++) begin
      int unsigned w;
      w = int'(arr_q[j].sc) * WARP_SLOTS + int'(arr_q[j].wslot);
      arr_started[j] = wp_all_owned_l[w] && (wp_all_cta_l[w] == arr_q[j].cta);
    end
  end

  // An arrival of a started warp of a CTA that is not killed is never dropped,
  // whether or not the CTA has left setup.
  for (genvar j = 0; j < NUM_SUBCORES; j++) begin : g_sc
    a_arrival_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        arr_valid_q[j] && arr_started[j] && !lc_all_kill_l[arr_q[j].cta] |-> arr_live[j]);
  end

  // ---- release only of waiting warps, every one of them on a kill ----
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    a_release_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) lc_sc_bar_release_l[w] |-> wait_q[w]);

    a_kill_releases :
    assert property (@(posedge clk) disable iff (!rst_n)
        wait_q[w] && lc_all_kill_l[wp_all_cta_l[w]] |-> lc_sc_bar_release_l[w]);

    a_released_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) lc_sc_bar_release_l[w] |=> !wait_q[w]);
  end

  // ---- a new CTA inherits no barrier state ----
  for (genvar c = 0; c < OC_CTA_SLOTS; c++) begin : g_cta
    a_admit_no_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        al_all_admit_l[c] |-> (cta_member_l[c] & wait_q) == '0);

    a_admit_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        al_all_admit_l[c] |=> active_q[c*OC_NUM_BARRIERS+:OC_NUM_BARRIERS] == '0);
  end

endmodule
