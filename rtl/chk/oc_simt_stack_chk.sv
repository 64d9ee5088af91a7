// ============================================================================
// oc_simt_stack_chk.sv : SIMT stack split, depth and spill assertions
// ============================================================================

module oc_simt_stack_chk
  import oc_pkg::*;
  import oc_issue_pkg::*;
#(
    // Checkers watch whole structs and read a few fields.
    /* verilator lint_off UNUSEDSIGNAL */
    parameter int unsigned WARP_SLOTS = 16,
    parameter int unsigned SP_W       = 4,
    parameter int unsigned GRP_W      = 11,
    parameter int unsigned GROUP      = 4,
    parameter int unsigned RAM_ADDR_W = 6
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           is_ss_op_valid_i,
    input oc_ss_op_e                                      is_ss_op_i,
    input oc_wslot_t                                      is_ss_op_wslot_i,
    input logic                                           op_split,
    input oc_lane_mask_t                                  op_active,
    input oc_lane_mask_t                                  op_taken,
    input oc_lane_mask_t                                  op_not_taken,
    input oc_ss_split_t                                   op_plan,
    input logic          [      SP_W-1:0]                 op_sp,
    input logic                                           op_deep,
    input logic                                           op_spill,
    input logic          [WARP_SLOTS-1:0]                 room,
    input logic          [           1:0]                 op_wr_en,
    input logic          [           1:0][          63:0] op_wr_data,
    input logic          [           1:0]                 fill_wr_en,
    input logic          [           1:0]                 split_wr_en_q,
    input logic          [           1:0][RAM_ADDR_W-1:0] split_wr_addr_q,
    input logic          [           1:0]                 ram_rd_en,
    input logic          [           1:0][RAM_ADDR_W-1:0] ram_rd_addr,
    input logic          [           1:0][           0:0] fill_wr_row,
    input oc_ss_entry_t  [           1:0]                 fill_wr_data,
    input logic                                           fill_done,
    input oc_wslot_t                                      fill_wslot,
    input logic                                           lc_ss_init_valid_l,
    input oc_wslot_t                                      lc_ss_init_wslot_l,
    input logic                                           ss_lsu_req_valid_i,
    input oc_lsu_req_t                                    ss_lsu_req_i,
    input logic                                           lsu_ss_req_ready_i,
    input logic                                           wb_ss_fill_valid_w,
    input logic                                           fill_out_q,
    input logic          [WARP_SLOTS-1:0]                 is_ss_flush_i,
    input logic          [WARP_SLOTS-1:0]                 spill_pend_q,
    input logic          [WARP_SLOTS-1:0]                 fill_wait_q,
    input logic          [WARP_SLOTS-1:0][     GRP_W-1:0] groups_q,
    input logic          [WARP_SLOTS-1:0]                 ss_is_busy_i,
    input oc_lane_mask_t [WARP_SLOTS-1:0]                 live_q,
    input oc_lane_mask_t [WARP_SLOTS-1:0]                 tos_mask_q,
    input logic          [WARP_SLOTS-1:0][      SP_W-1:0] sp_q,
    input logic          [WARP_SLOTS-1:0]                 pop_busy_q,
    input logic          [WARP_SLOTS-1:0]                 pop_pend_q,
    input logic          [WARP_SLOTS-1:0]                 bar_wait_q,
    input logic                                           pop_go,
    input oc_wslot_t                                      pop_wslot,
    input oc_cta_warp_t  [WARP_SLOTS-1:0]                 is_ss_cta_warp_i,
    input logic          [WARP_SLOTS-1:0][          15:0] is_ss_stack_bytes_i,
    input logic                                           fill_rsp,
    input logic                                           fill_ok,
    input logic                                           fill_dead_q,
    input oc_wslot_t                                      fill_wslot_q,
    input oc_ld_rsp_t                                     wb_ss_fill_w
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned MASK_W = OC_LANES;
  localparam int unsigned ENTRIES = 2 * GROUP;

  // On-chip entries after a split, top included
  function automatic logic [SP_W:0] split_after(input oc_ss_split_t plan,
                                                input logic [SP_W-1:0] sp);
    return {1'b0, sp} + (SP_W + 1)'(!plan.replace) + (SP_W + 1)'(plan.keep_taken) +
        (SP_W + 1)'(plan.keep_not_taken);
  endfunction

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
  assign stored_lo = op_wr_data[lo_bank][MASK_W-1:0];
  assign stored_hi = op_wr_data[!lo_bank][MASK_W-1:0];

  a_split_stored_lo :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |->
      (op_wr_en[lo_bank] == ((!op_plan.replace && keep_any) || keep_both)) &&
      (!op_wr_en[lo_bank] || (stored_lo == (op_plan.replace ? op_not_taken : op_active))));

  a_split_stored_hi :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |->
      (op_wr_en[!lo_bank] == (!op_plan.replace && keep_both)) &&
      (!op_wr_en[!lo_bank] || (stored_hi == op_not_taken)));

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
        (op_wr_en[b] && ((b == 1) || op_deep)) |-> (op_wr_data[b][63:48] != op_wr_data[b][47:32]));
  end

  a_write_only_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_wr_en != '0) |-> (is_ss_op_valid_i && op_split));

  // A fill writes only the banks that the split leaves free.
  a_fill_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_wr_en & split_wr_en_q) == '0);

  a_split_write_late :
  assert property (@(posedge clk) disable iff (!rst_n) split_wr_en_q == $past(op_wr_en));

  // Nothing reads a row in the cycle of its late split write.
  for (genvar b = 0; b < 2; b++) begin : g_late_bank
    a_split_write_unread :
    assert property (@(posedge clk) disable iff (!rst_n)
        (split_wr_en_q[b] && ram_rd_en[b]) |-> (ram_rd_addr[b] != split_wr_addr_q[b]));
  end

  // ---- depth and issue ----
  logic [SP_W:0] op_after;

  assign op_after = split_after(op_plan, op_sp);

  a_no_split_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_split) |->
      (room[is_ss_op_wslot_i] || (op_after <= (SP_W + 1)'(ENTRIES))));

  a_spill_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (is_ss_op_valid_i && op_spill) |-> room[is_ss_op_wslot_i]);

  // ---- local memory ----
  // A request holds until accepted unless its warp is flushed.
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ss_lsu_req_valid_i && !lsu_ss_req_ready_i && !is_ss_flush_i[ss_lsu_req_i.wslot]) |=>
      (ss_lsu_req_valid_i && $stable(
      ss_lsu_req_i
  )));

  // A group lies inside its own warp's region.
  logic [31:0] req_base;
  logic [31:0] req_end;

  assign req_base = 32'(is_ss_cta_warp_i[ss_lsu_req_i.wslot]) *
                    32'(is_ss_stack_bytes_i[ss_lsu_req_i.wslot]);
  assign req_end = req_base + 32'(is_ss_stack_bytes_i[ss_lsu_req_i.wslot]);

  a_req_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_lsu_req_valid_i |-> ((ss_lsu_req_i.offset >= req_base) &&
                              ((ss_lsu_req_i.offset + 8 * GROUP) <= req_end)));

  a_req_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_lsu_req_valid_i |-> ((ss_lsu_req_i.space == OC_SPACE_LOCAL) &&
                              (ss_lsu_req_i.op inside {OC_MEM_SPILL, OC_MEM_FILL}) &&
                              (ss_lsu_req_i.offset[4:0] == '0)));

  // ---- entries that went out come back unchanged ----
  // Each warp's spilled groups are kept here in order; a fill writes the last
  // one back. A kill or a new warp clears the warp's list.
  typedef oc_ss_entry_t [GROUP-1:0] group_t;

  group_t       spilled      [WARP_SLOTS][$];
  logic   [1:0] fill_bad;
  logic         fill_unknown;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ss_lsu_req_valid_i && lsu_ss_req_ready_i && (ss_lsu_req_i.op == OC_MEM_SPILL)) begin
        group_t g;
        for (int k = 0; k < GROUP; k++) begin
          g[k] = '{
              pc: ss_lsu_req_i.data[2*k][15:0],
              rpc: ss_lsu_req_i.data[2*k][31:16],
              mask: ss_lsu_req_i.data[2*k+1]
          };
        end
        spilled[ss_lsu_req_i.wslot].push_back(g);
      end
      if (fill_done && (spilled[fill_wslot].size() != 0)) void'(spilled[fill_wslot].pop_back());
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if (is_ss_flush_i[w] || (lc_ss_init_valid_l && (lc_ss_init_wslot_l == oc_wslot_t'(w))))
          spilled[w].delete();
      end
    end
  end

  always_comb begin
    fill_unknown = (fill_wr_en != '0) && (spilled[fill_wslot].size() == 0);
    for (int b = 0; b < 2; b++) begin
      fill_bad[b] = fill_wr_en[b] && (spilled[fill_wslot].size() != 0) &&
                    (fill_wr_data[b] != spilled[fill_wslot][$][2*fill_wr_row[b]+b]);
    end
  end

  a_fill_returns_spill :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_unknown && (fill_bad == '0));

  // Fill data arrives only for the one fill in flight.
  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wb_ss_fill_valid_w |-> fill_out_q);

  // ---- a fill with a bus error holds its warp until the kill ----
  logic [WARP_SLOTS-1:0] fill_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_err_q <= '0;
    end else begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if (is_ss_flush_i[w] || (lc_ss_init_valid_l && (lc_ss_init_wslot_l == oc_wslot_t'(w))))
          fill_err_q[w] <= 1'b0;
        else if (fill_rsp && wb_ss_fill_w.last && !fill_ok && !fill_dead_q &&
                 (fill_wslot_q == oc_wslot_t'(w)))
          fill_err_q[w] <= 1'b1;
      end
    end
  end

  a_no_op_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_ss_op_valid_i |-> !ss_is_busy_i[is_ss_op_wslot_i]);

  for (genvar w = 0; w < WARP_SLOTS; w++) begin : g_warp
    a_top_within_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pop_busy_q[w] |-> ((tos_mask_q[w] & ~live_q[w]) == '0));

    a_sp_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(sp_q[w]) < ENTRIES);

    // A fill is asked for only when the on-chip entries are gone.
    a_fill_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_wait_q[w] |-> ((sp_q[w] == '0) && (groups_q[w] != '0) && !spill_pend_q[w]));

    a_fill_err_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_err_q[w] |-> (fill_wait_q[w] && ss_is_busy_i[w] &&
                           !(fill_done && (fill_wslot == oc_wslot_t'(w)))));

    // No pop reads a level that is out in the region.
    a_pop_on_chip :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pop_go && (pop_wslot == oc_wslot_t'(w))) |-> ((sp_q[w] != '0) && !fill_wait_q[w]));

    a_spill_busy :
    assert property (@(posedge clk) disable iff (!rst_n) spill_pend_q[w] |-> ss_is_busy_i[w]);

    // A warp at a barrier has no pop, fill or spill of its own, because it
    // arrives only when its stack is idle and pops only at the release. A
    // barrier record therefore never meets an unsent fill of its warp.
    a_bar_wait_stack_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        bar_wait_q[w] |-> !(pop_pend_q[w] || pop_busy_q[w] || fill_wait_q[w] || spill_pend_q[w]));
  end

  // ---- cover points: divergence, spill and fill ----
  logic op_nested;

  assign op_nested = op_active != live_q[is_ss_op_wslot_i];

  c_split :
  cover property (@(posedge clk) disable iff (!rst_n) is_ss_op_valid_i && op_split);
  c_split_nested :
  cover property (@(posedge clk) disable iff (!rst_n) is_ss_op_valid_i && op_split && op_nested);
  c_exit_divergent :
  cover property (@(posedge clk) disable iff (!rst_n)
      is_ss_op_valid_i && (is_ss_op_i == SS_OP_EXIT) && op_nested);
  c_spill :
  cover property (@(posedge clk) disable iff (!rst_n) is_ss_op_valid_i && op_spill);
  c_fill :
  cover property (@(posedge clk) disable iff (!rst_n) fill_done);
  c_kill_in_spill :
  cover property (@(posedge clk) disable iff (!rst_n) (is_ss_flush_i & spill_pend_q) != '0);

endmodule
