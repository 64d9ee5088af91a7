// ============================================================================
// oc_lsu_ldt_chk.sv : load-table lane accounting assertions
// ============================================================================

module oc_lsu_ldt_chk
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            co_ldt_alloc_m2,
    input logic          [   OC_LDT_W-1:0] ldt_co_free_idx_m2,
    input oc_lane_mask_t                   co_ldt_mask_m2,
    input logic                            ret_ldt_valid_m4,
    input logic          [   OC_LDT_W-1:0] ret_ldt_idx_m4,
    input oc_lane_mask_t                   ret_ldt_lanes_m4,
    input logic          [LSU_LDT_ALL-1:0] ret_ldt_free_m6,
    input logic          [LSU_LDT_ALL-1:0] busy_q,
    input oc_lane_mask_t [LSU_LDT_ALL-1:0] remain_q
);

  // ---- every lane is answered exactly once ----
  // A line, pass, abort or atomic result names only lanes that its entry
  // still waits for, so a late or repeated answer can never complete an
  // entry early or write into the row of the load that reuses it.
  a_ret_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ret_ldt_valid_m4 |-> busy_q[ret_ldt_idx_m4]);

  a_ret_lanes_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_ldt_valid_m4 |-> (ret_ldt_lanes_m4 & ~remain_q[ret_ldt_idx_m4]) == '0);

  // ---- an entry is freed only when it has its last lane ----
  for (genvar entry = 0; entry < LSU_LDT_ALL; entry++) begin : g_entry
    a_free_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        ret_ldt_free_m6[entry] |-> busy_q[entry] && (remain_q[entry] == '0));
  end

  a_alloc_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) co_ldt_alloc_m2 |-> co_ldt_mask_m2 != '0);

endmodule
