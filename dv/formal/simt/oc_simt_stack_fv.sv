// ============================================================================
// oc_simt_stack_fv.sv : formal harness, split masks, spill and fill
// ============================================================================

module oc_simt_stack_fv
  import oc_pkg::*;
  import oc_issue_pkg::*;
#(
    parameter int unsigned WARPS = 2
) (
    input logic                      clk,
    input logic                      init_valid_i,
    input oc_wslot_t                 init_wslot_i,
    input oc_lane_mask_t             init_live_i,
    input logic          [WARPS-1:0] flush_i,
    input logic                      op_valid_i,
    input oc_wslot_t                 op_wslot_i,
    input oc_ss_op_e                 op_i,
    input oc_pc_t                    op_pc_i,
    input oc_lane_mask_t             op_mask_i,
    input oc_pc_t                    op_target_i,
    input oc_pc_t                    op_rpc_i,
    input logic          [WARPS-1:0] bar_release_i,
    input oc_seq_t                   op_seq_i,
    input logic                      lsu_ready_i,
    input logic                      fill_answer_i,
    input logic                      fill_err_i
);

  // Every warp has one group of region, so twelve entries in all.
  localparam int unsigned DEPTH = 12;

  // ---- reset in the first cycle ----
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- design ----
  oc_lane_mask_t [WARPS-1:0] active;
  logic          [WARPS-1:0] busy;
  logic          [WARPS-1:0] ovf;
  logic                      op_valid;
  logic                      req_valid;
  oc_lsu_req_t               req;
  logic                      fill_valid;
  oc_ld_rsp_t                fill_rsp;

  oc_simt_stack #(
      .WARP_SLOTS(WARPS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lc_ss_init_valid_l    (init_valid_i),
      .lc_ss_init_wslot_l    (init_wslot_i),
      .lc_ss_init_live_l     (init_live_i),
      .is_ss_flush_i         (flush_i),
      .is_ss_op_valid_i      (op_valid),
      .is_ss_op_wslot_i      (op_wslot_i),
      .is_ss_op_i            (op_i),
      .is_ss_op_pc_i         (op_pc_i),
      .is_ss_op_mask_i       (op_mask_i),
      .is_ss_op_target_i     (op_target_i),
      .is_ss_op_rpc_i        (op_rpc_i),
      .is_ss_head_pc_i       ({WARPS{op_pc_i}}),
      .is_ss_head_target_i   ({WARPS{op_target_i}}),
      .is_ss_head_rpc_i      ({WARPS{op_rpc_i}}),
      .lc_sc_bar_release_l   (bar_release_i),
      .is_ss_op_seq_i        (op_seq_i),
      .is_ss_cta_i           ('0),
      .is_ss_epoch_i         ('0),
      .is_ss_cta_warp_i      ('0),
      .is_ss_stack_bytes_i   ({WARPS{16'd32}}),
      .ss_lsu_req_valid_i    (req_valid),
      .ss_lsu_req_i          (req),
      .lsu_ss_req_ready_i    (lsu_ready_i),
      .wb_ss_fill_valid_w    (fill_valid),
      .wb_ss_fill_w          (fill_rsp),
      .lsu_ss_event_valid_m  (1'b0),
      .lsu_ss_event_m        ('0),
      .ss_is_active_i        (active),
      .ss_is_busy_i          (busy),
      .ss_is_bar_wait_i      (),
      .ss_is_ovf_i           (ovf),
      .ss_is_retire_valid_i  (),
      .ss_is_retire_wslot_i  (),
      .is_fe_redirect_valid_i(),
      .is_fe_redirect_i      (),
      .ss_fe_rpc_valid_i     (),
      .ss_fe_rpc_i           ()
  );

  // ---- environment: the issue stage rules ----
  logic          [WARPS-1:0] alive_q;
  oc_lane_mask_t             op_active;
  oc_lane_mask_t             op_taken;
  logic                      op_split;
  logic                      keep_taken;
  logic                      keep_not_taken;
  logic                      replace;

  assign op_active = active[op_wslot_i[0]];
  assign op_taken = op_active & op_mask_i;
  assign op_split = (op_i == SS_OP_BRA) && (op_taken != '0) && (op_taken != op_active);
  // A warp issues only when it is alive, settled, and a split fits the stack.
  assign op_valid  = op_valid_i && alive_q[op_wslot_i[0]] && !busy[op_wslot_i[0]] &&
                     !init_valid_i && !flush_i[op_wslot_i[0]] && !(op_split && ovf[op_wslot_i[0]]);

  // Growth rules: a child at its own reconvergence PC is left out, a top
  // reconverging at the same PC is replaced. The top's reconvergence PC is
  // read from the design, the proof is about the masks.
  assign keep_taken = (op_target_i != op_rpc_i);
  assign keep_not_taken = ((op_pc_i + 1'b1) != op_rpc_i);
  assign replace = u_dut.deep[op_wslot_i[0]] && (u_dut.tos_rpc_q[op_wslot_i[0]] == op_rpc_i);

  // ---- local memory: the one group of each warp ----
  // A spill is kept per warp slot and a fill answered from it after a free
  // delay, with or without a bus error.
  logic      [WARPS-1:0][7:0][OC_WORD_W-1:0] region_q;
  logic                                      fill_pend_q;
  oc_wslot_t                                 fill_wslot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_pend_q <= 1'b0;
    end else begin
      if (req_valid && lsu_ready_i && (req.op == OC_MEM_SPILL)) begin
        for (int lane = 0; lane < 8; lane++) region_q[req.wslot[0]][lane] <= req.data[lane];
      end
      if (req_valid && lsu_ready_i && (req.op == OC_MEM_FILL)) begin
        fill_pend_q  <= 1'b1;
        fill_wslot_q <= req.wslot;
      end else if (fill_valid) begin
        fill_pend_q <= 1'b0;
      end
    end
  end

  always_comb begin
    fill_valid         = fill_pend_q && fill_answer_i;
    fill_rsp           = '0;
    fill_rsp.mask      = fill_err_i ? '0 : 32'h0000_00FF;
    fill_rsp.last      = 1'b1;
    fill_rsp.to_stack  = 1'b1;
    fill_rsp.tag.wslot = fill_wslot_q;
    for (int lane = 0; lane < 8; lane++) fill_rsp.data[lane] = region_q[fill_wslot_q[0]][lane];
  end

  always_comb begin
    assume (init_wslot_i < oc_wslot_t'(WARPS));
    assume (op_wslot_i < oc_wslot_t'(WARPS));
    assume (op_i inside {SS_OP_SEQ, SS_OP_NEXT, SS_OP_BRA, SS_OP_EXIT, SS_OP_BAR});
    // Lanes are independent bit positions, so eight of them show every case.
    if (init_valid_i) assume ((init_live_i != '0) && (init_live_i[OC_LANES-1:8] == '0));
    // EXIT names executing lanes, a subset of the active mask
    if (op_i == SS_OP_EXIT) assume ((op_mask_i & ~op_active) == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) alive_q <= '0;
    else begin
      for (int w = 0; w < WARPS; w++) begin
        if (init_valid_i && (init_wslot_i == oc_wslot_t'(w))) alive_q[w] <= 1'b1;
        else if (flush_i[w]) alive_q[w] <= 1'b0;
        else if (op_valid && (op_wslot_i == oc_wslot_t'(w)) && (op_i == SS_OP_EXIT) &&
                 ((u_dut.live_q[w] & ~op_mask_i) == '0))
          alive_q[w] <= 1'b0;
      end
    end
  end

  // ---- reference: masks and parent level per stack level ----
  // Level d of warp w holds the mask that the design must return when it
  // pops back to d, and the level that contains it. A split keeps the parent
  // at the top level unless it is replaced, stores the not-taken child above
  // it when the taken child is kept too, and the first kept child becomes the
  // new top.
  localparam int unsigned LVL_W = 4;

  oc_lane_mask_t [WARPS-1:0][DEPTH-1:0]            level_q;
  logic          [WARPS-1:0][DEPTH-1:0][LVL_W-1:0] parent_q;
  logic          [WARPS-1:0][LVL_W-1:0]            top_parent_q;
  logic          [WARPS-1:0][LVL_W-1:0]            depth_q;  // entries below the top
  logic                                            split_q;
  logic          [      0:0]                       split_w_q;
  oc_lane_mask_t                                   split_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q       <= '0;
      parent_q      <= '0;
      top_parent_q  <= '0;
      depth_q       <= '0;
      split_q       <= 1'b0;
      split_w_q     <= '0;
      split_taken_q <= '0;
    end else begin
      split_q       <= op_valid && op_split && (keep_taken || keep_not_taken);
      split_w_q     <= op_wslot_i[0];
      split_taken_q <= keep_taken ? op_taken : (op_active & ~op_taken);
      for (int w = 0; w < WARPS; w++) begin
        logic [LVL_W-1:0] top;
        top = depth_q[w][LVL_W-1:0];
        // A flushed warp keeps its stack until the slot is set up again.
        if (init_valid_i && (init_wslot_i == oc_wslot_t'(w))) begin
          depth_q[w]      <= '0;
          top_parent_q[w] <= '0;
        end else if (op_valid && op_split && (op_wslot_i == oc_wslot_t'(w))) begin
          if (!replace && (keep_taken || keep_not_taken)) begin
            level_q[w][top]  <= op_active;
            parent_q[w][top] <= top_parent_q[w];
            top_parent_q[w]  <= top;
            if (keep_taken && keep_not_taken) begin
              level_q[w][top+1'b1]  <= op_active & ~op_taken;
              parent_q[w][top+1'b1] <= top;
              depth_q[w]            <= depth_q[w] + 4'd2;
            end else begin
              depth_q[w] <= depth_q[w] + 4'd1;
            end
          end else if (replace && keep_taken && keep_not_taken) begin
            level_q[w][top]  <= op_active & ~op_taken;
            parent_q[w][top] <= top_parent_q[w];
            depth_q[w]       <= depth_q[w] + 4'd1;
          end
        end else if (u_dut.rd_apply && (u_dut.rd_wslot_q == oc_wslot_t'(w))) begin
          depth_q[w]      <= depth_q[w] - 4'd1;
          top_parent_q[w] <= parent_q[w][top-1'b1];
        end
      end
    end
  end

  // ---- properties ----
  logic lo_bank;

  assign lo_bank = u_dut.sp_q[op_wslot_i[0]][0];

  always_comb begin
    if (rst_n) begin
      // children of a split are disjoint and together form the parent
      if (op_valid && op_split) begin
        a_split_disjoint : assert ((u_dut.op_taken & u_dut.op_not_taken) == '0);
        a_split_union : assert ((u_dut.op_taken | u_dut.op_not_taken) == op_active);
        a_split_stored_lo :
        assert ((u_dut.ram_wr_en[lo_bank] ==
                 ((!replace && (keep_taken || keep_not_taken)) || (keep_taken && keep_not_taken))) &&
                (!u_dut.ram_wr_en[lo_bank] ||
                 (u_dut.ram_wr_data[lo_bank].mask == (replace ? (op_active & ~op_taken) : op_active))));
        a_split_stored_hi :
        assert ((u_dut.ram_wr_en[!lo_bank] == (!replace && keep_taken && keep_not_taken)) &&
                (!u_dut.ram_wr_en[!lo_bank] ||
                 (u_dut.ram_wr_data[!lo_bank].mask == (op_active & ~op_taken))));
      end

      // the taken child is the new top
      if (split_q) begin
        a_split_top : assert (u_dut.tos_mask_q[split_w_q] == split_taken_q);
      end

      // a pop returns the stored child or parent, less the exited lanes
      if (u_dut.rd_apply) begin
        a_pop_level :
        assert (u_dut.rd_mask ==
                (level_q[u_dut.rd_wslot_q[0]][depth_q[u_dut.rd_wslot_q[0]][LVL_W-1:0]-1'b1] &
                 u_dut.live_q[u_dut.rd_wslot_q[0]]));
      end

      for (int w = 0; w < WARPS; w++) begin
        assert (depth_q[w] == (4'(u_dut.sp_q[w]) + 4'({u_dut.groups_q[w], 2'b00})));
        assert (depth_q[w] < 4'(DEPTH));
        assert ((u_dut.tos_mask_q[w] & ~u_dut.live_q[w]) == '0);

        // stored levels and the top: inside their parent, disjoint from siblings
        if (depth_q[w] != '0) begin
          assert ((u_dut.tos_mask_q[w] & ~level_q[w][top_parent_q[w]]) == '0);
        end
        for (int d = 1; d < DEPTH; d++) begin
          if (d < 32'(depth_q[w])) begin
            assert ((level_q[w][d] & ~level_q[w][parent_q[w][d]]) == '0);
            if ((depth_q[w] != '0) && (parent_q[w][d] == top_parent_q[w])) begin
              assert ((u_dut.tos_mask_q[w] & level_q[w][d]) == '0);
            end
            for (int e = 1; e < d; e++) begin
              if (parent_q[w][e] == parent_q[w][d]) begin
                assert ((level_q[w][e] & level_q[w][d]) == '0);
              end
            end
          end
        end
      end
    end
  end

endmodule
