// ============================================================================
// oc_simt_stack_chk.sv : SIMT stack split and depth assertions
// ============================================================================

module oc_simt_stack_chk
  import oc_pkg::*;
  import oc_issue_pkg::*;
#(
    // Checkers watch whole structs and read a few fields.
    /* verilator lint_off UNUSEDSIGNAL */
    parameter int unsigned WARP_SLOTS = 16,
    parameter int unsigned SP_W       = 3
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     is_ss_op_valid_i,
    input oc_wslot_t                                is_ss_op_wslot_i,
    input logic                                     op_split,
    input oc_lane_mask_t                            op_active,
    input oc_lane_mask_t                            op_taken,
    input oc_lane_mask_t                            op_not_taken,
    input oc_ss_split_t                             op_plan,
    input logic          [      SP_W-1:0]           op_sp,
    input logic          [           1:0]           ram_wr_en,
    input logic          [           1:0][    63:0] ram_wr_data,
    input logic          [WARP_SLOTS-1:0]           ss_is_busy_i,
    input oc_lane_mask_t [WARP_SLOTS-1:0]           live_q,
    input oc_lane_mask_t [WARP_SLOTS-1:0]           tos_mask_q,
    input logic          [WARP_SLOTS-1:0][SP_W-1:0] sp_q,
    input logic          [WARP_SLOTS-1:0]           pop_busy_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned MASK_W = OC_LANES;

  // ---- split: children disjoint, union equal to the parent ----
  a_split_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |-> ((op_taken & op_not_taken) == '0));

  a_split_union :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |-> ((op_taken | op_not_taken) == op_active));

  // ---- split: stored entries ----
  // The old top is stored with the full mask unless it is replaced, the
  // not-taken child is stored only under a taken child, and the kept child
  // that runs first becomes the top.
  logic              keep_both;
  logic              keep_any;
  logic              lo_bank;
  logic [MASK_W-1:0] stored_lo;
  logic [MASK_W-1:0] stored_hi;

  assign keep_both = op_plan.keep_taken && op_plan.keep_not_taken;
  assign keep_any  = op_plan.keep_taken || op_plan.keep_not_taken;
  assign lo_bank   = op_sp[0];
  assign stored_lo = ram_wr_data[lo_bank][MASK_W-1:0];
  assign stored_hi = ram_wr_data[!lo_bank][MASK_W-1:0];

  a_split_stored_lo :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |->
      (ram_wr_en[lo_bank] == ((!op_plan.replace && keep_any) || keep_both)) &&
      (!ram_wr_en[lo_bank] || (stored_lo == (op_plan.replace ? op_not_taken : op_active))));

  a_split_stored_hi :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |->
      (ram_wr_en[!lo_bank] == (!op_plan.replace && keep_both)) &&
      (!ram_wr_en[!lo_bank] || (stored_hi == op_not_taken)));

  a_split_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split && keep_any) |=>
      (tos_mask_q[$past(
      is_ss_op_wslot_i
  )] == $past(
      op_plan.keep_taken ? op_taken : op_not_taken
  )));

  // Only the bottom entry may sit at its own reconvergence PC.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_stored_not_at_rpc :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ram_wr_en[b] && ((b == 1) || (op_sp != '0))) |->
        (ram_wr_data[b][63:48] != ram_wr_data[b][47:32]));
  end

  a_write_only_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_wr_en != '0) |-> (is_ss_op_valid_i && op_split));

  // ---- depth and issue ----
  a_no_split_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |-> !oc_ss_split_ovf(
      op_plan, op_sp
  ));

  a_no_op_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_ss_op_valid_i |-> !ss_is_busy_i[is_ss_op_wslot_i]);

  for (genvar w = 0; w < WARP_SLOTS; w++) begin : g_warp
    a_top_within_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pop_busy_q[w] |-> ((tos_mask_q[w] & ~live_q[w]) == '0));

    a_sp_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(sp_q[w]) <= 7);
  end

endmodule
