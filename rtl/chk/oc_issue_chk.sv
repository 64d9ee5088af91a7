// ============================================================================
// oc_issue_chk.sv : issue stage and scheduler assertions
// ============================================================================

module oc_issue_chk
  import oc_pkg::*;
#(
    // Checkers watch whole structs and read a few fields.
    /* verilator lint_off UNUSEDSIGNAL */
    parameter int unsigned WARP_SLOTS = 16
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic             [   WARP_SLOTS-1:0]      grant,
    input logic             [   WARP_SLOTS-1:0]      candidate,
    input logic             [   WARP_SLOTS-1:0]      killed,
    input logic             [   WARP_SLOTS-1:0]      active_q,
    input logic                                      pick_coll,
    input oc_instr_t                                 pick_instr,
    input oc_lane_mask_t                             pick_exec,
    input logic             [OC_CU_CLASSES-1:0]      co_is_free_c,
    input logic                                      fe_de_bundle_valid_f1,
    input oc_fetch_bundle_t                          fe_de_bundle_f1,
    input logic             [   WARP_SLOTS-1:0][1:0] de_fe_ibuf_free_d,
    input logic                                      is_co_issue_valid_i,
    input oc_issue_t                                 is_co_issue_i,
    input logic                                      sc_lc_bar_valid_i,
    input oc_bar_arrive_t                            sc_lc_bar_i,
    input logic                                      sc_lc_fault_valid_i,
    input oc_fault_t                                 sc_lc_fault_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ACTIVE_MAX = 8;

  // ---- scheduler ----
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~candidate) == '0);

  a_grant_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & killed) == '0);

  // A picked warp is held for the two cycles its own issue takes to reach
  // the ready flops.
  for (genvar w = 0; w < WARP_SLOTS; w++) begin : g_warp
    a_pick_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) grant[w] |=> !grant[w] ##1 !grant[w]);
  end

  a_active_set_size :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(active_q) <= ACTIVE_MAX);

  // ---- issue to the collector ----
  a_class_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_coll |-> co_is_free_c[pick_instr.unit_class[1:0]]);

  a_not_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_coll |-> (pick_instr.unit_class != OC_CLASS_CTRL) && (pick_exec != '0) &&
                    (pick_instr.cause == OC_CAUSE_NONE));

  a_issue_exec_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_co_issue_valid_i |-> (is_co_issue_i.exec_mask != '0));

  // ---- fetch credit ----
  a_bundle_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_de_bundle_valid_f1 && (fe_de_bundle_f1.cause == OC_CAUSE_NONE)) |->
      (fe_de_bundle_f1.count <= de_fe_ibuf_free_d[fe_de_bundle_f1.wslot]));

  // ---- launch outputs ----
  a_bar_threads :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_lc_bar_valid_i |-> (sc_lc_bar_i.threads != '0) && (32'(sc_lc_bar_i.threads) <= OC_LANES));

  a_bar_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) sc_lc_bar_valid_i |-> ($countones(
      sc_lc_bar_i.lanes
  ) == 32'(sc_lc_bar_i.threads)));

  a_fault_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_lc_fault_valid_i |-> (sc_lc_fault_i.cause != OC_CAUSE_NONE));

endmodule
