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
    input logic          [           1:0]           ram_wr_en,
    input logic          [           1:0][    63:0] ram_wr_data,
    input logic          [WARP_SLOTS-1:0]           ss_is_full_i,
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

  // The stored children: the taken mask becomes the top, the not-taken mask
  // and the parent go to the two RAM banks.
  logic [MASK_W-1:0] stored_a;
  logic [MASK_W-1:0] stored_b;

  assign stored_a = ram_wr_data[0][MASK_W-1:0];
  assign stored_b = ram_wr_data[1][MASK_W-1:0];

  a_split_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |->
      (ram_wr_en == 2'b11) &&
      (((stored_a == op_active) && (stored_b == op_not_taken)) ||
       ((stored_b == op_active) && (stored_a == op_not_taken))));

  a_split_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |=>
      (tos_mask_q[$past(
      is_ss_op_wslot_i
  )] == $past(
      op_taken
  )));

  a_write_only_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_wr_en != '0) |-> (is_ss_op_valid_i && op_split));

  // ---- depth and issue ----
  a_no_split_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |-> !ss_is_full_i[is_ss_op_wslot_i]);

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
