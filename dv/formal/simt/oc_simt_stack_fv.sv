// ============================================================================
// oc_simt_stack_fv.sv : formal harness, split masks, spill and fill
// ============================================================================

module oc_simt_stack_fv
  import oc_pkg::*;
  import oc_issue_pkg::*;
#(
    parameter int unsigned WARPS  = 2,
    parameter int unsigned USED   = 2,  // warps set up, 1 or 2
    parameter int unsigned GROUP  = 2,
    parameter int unsigned REGION = 1,
    parameter int unsigned LANES  = 3,
    parameter int unsigned PC_W   = 2
) (
    input logic                  clk,
    input logic                  init_valid_i,
    input logic                  init_wslot_i,
    input logic      [LANES-1:0] init_live_i,
    input logic      [WARPS-1:0] flush_i,
    input logic                  op_valid_i,
    input logic                  op_wslot_i,
    input oc_ss_op_e             op_i,
    input logic      [ PC_W-1:0] op_pc_i,
    input logic      [LANES-1:0] op_mask_i,
    input logic      [ PC_W-1:0] op_target_i,
    input logic      [ PC_W-1:0] op_rpc_i,
    input logic      [WARPS-1:0] bar_release_i,
    input logic                  lsu_ready_i,
    input logic                  fill_answer_i,
    input logic                  fill_err_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned ENTRIES = 2 * GROUP;
  localparam int unsigned WORDS = 2 * GROUP;
  localparam int unsigned GROUP_BYTES = 8 * GROUP;
  localparam int unsigned GROUP_SHIFT = $clog2(GROUP_BYTES);
  localparam int unsigned CAPACITY = ENTRIES + GROUP * REGION;
  localparam int unsigned LVL_W = $clog2(CAPACITY + 1);
  localparam int unsigned REF_PC_W = PC_W + 1;
  localparam int unsigned SLOTS = WARPS * REGION;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam oc_lane_mask_t GROUP_LANES = oc_lane_mask_t'((1 << WORDS) - 1);

  // ---- reset in the first cycle ----
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // Design
  // ==========================================================================

  oc_wslot_t                       init_wslot;
  oc_wslot_t                       op_wslot;
  oc_pc_t                          op_pc;
  oc_pc_t                          op_target;
  oc_pc_t                          op_rpc;
  oc_lane_mask_t                   op_active;
  oc_lane_mask_t [WARPS-1:0]       active;
  logic          [WARPS-1:0]       busy;
  logic          [WARPS-1:0]       ovf;
  logic                            op_valid;
  logic                            req_valid;
  oc_lsu_req_t                     req;
  logic                            fill_valid;
  oc_ld_rsp_t                      fill_rsp;
  oc_cta_warp_t  [WARPS-1:0]       cta_warp;
  logic          [WARPS-1:0][15:0] stack_bytes;

  // Slots past USED are never set up. They are tied off here rather than
  // assumed, so the solver drops their logic.
  logic                            init_slot;
  logic                            op_slot;
  logic          [WARPS-1:0]       flush;
  logic          [WARPS-1:0]       bar_release;

  assign init_slot = (USED > 1) && init_wslot_i;
  assign op_slot = (USED > 1) && op_wslot_i;
  assign flush = flush_i & WARPS'((1 << USED) - 1);
  assign bar_release = bar_release_i & WARPS'((1 << USED) - 1);
  assign init_wslot = oc_wslot_t'(init_slot);
  assign op_wslot = oc_wslot_t'(op_slot);
  assign op_pc = oc_pc_t'(op_pc_i);
  assign op_target = oc_pc_t'(op_target_i);
  assign op_rpc = oc_pc_t'(op_rpc_i);
  assign op_active = active[op_slot];

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      cta_warp[w]    = oc_cta_warp_t'(w);
      stack_bytes[w] = 16'(REGION * GROUP_BYTES);
    end
  end

  oc_simt_stack #(
      .WARP_SLOTS(WARPS),
      .GROUP     (GROUP)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lc_ss_init_valid_l    (init_valid_i),
      .lc_ss_init_wslot_l    (init_wslot),
      .lc_ss_init_live_l     (oc_lane_mask_t'(init_live_i)),
      .is_ss_flush_i         (flush),
      .is_ss_op_valid_i      (op_valid),
      .is_ss_op_wslot_i      (op_wslot),
      .is_ss_op_i            (op_i),
      .is_ss_op_pc_i         (op_pc),
      .is_ss_op_mask_i       (oc_lane_mask_t'(op_mask_i)),
      .is_ss_op_target_i     (op_target),
      .is_ss_op_rpc_i        (op_rpc),
      .is_ss_head_pc_i       ({WARPS{op_pc}}),
      .is_ss_head_target_i   ({WARPS{op_target}}),
      .is_ss_head_rpc_i      ({WARPS{op_rpc}}),
      .lc_sc_bar_release_l   (bar_release),
      .is_ss_op_seq_i        ('0),
      .is_ss_cta_i           ('0),
      .is_ss_epoch_i         ('0),
      .is_ss_cta_warp_i      (cta_warp),
      .is_ss_stack_bytes_i   (stack_bytes),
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

  // ==========================================================================
  // Reference stack
  // ==========================================================================

  // Position d of warp w is the entry that a pop back to depth d must return,
  // with the position of its parent. A split stores the old top as the
  // reconvergence entry unless it is replaced, the not-taken child above it
  // when the taken child is kept too, and the first kept child becomes the top.
  typedef struct packed {
    logic [REF_PC_W-1:0] pc;
    logic [REF_PC_W-1:0] rpc;
    logic [LANES-1:0]    mask;
  } ref_entry_t;

  ref_entry_t [   WARPS-1:0][CAPACITY-1:0]            level_q;
  logic       [   WARPS-1:0][CAPACITY-1:0][LVL_W-1:0] parent_q;
  logic       [   WARPS-1:0][   LVL_W-1:0]            top_parent_q;
  logic       [   WARPS-1:0][REF_PC_W-1:0]            top_rpc_q;
  logic       [   WARPS-1:0][   LVL_W-1:0]            depth_q;
  logic       [   WARPS-1:0]                          alive_q;

  // ---- branch plan of the presented op ----
  logic       [   LANES-1:0]                          op_taken;
  logic       [   LANES-1:0]                          op_not_taken;
  logic                                               op_split;
  logic                                               keep_taken;
  logic                                               keep_not_taken;
  logic                                               replace;
  logic       [   LVL_W-1:0]                          op_depth;
  logic       [     LVL_W:0]                          op_after;
  logic                                               op_fits;
  logic                                               op_settled;
  logic       [REF_PC_W-1:0]                          op_pc_next;

  assign op_taken = op_active[LANES-1:0] & op_mask_i;
  assign op_not_taken = op_active[LANES-1:0] & ~op_mask_i;
  assign op_split = (op_i == SS_OP_BRA) && (op_taken != '0) && (op_not_taken != '0);
  assign op_pc_next = REF_PC_W'(op_pc_i) + REF_PC_W'(1);
  assign keep_taken = (REF_PC_W'(op_target_i) != REF_PC_W'(op_rpc_i));
  assign keep_not_taken = (op_pc_next != REF_PC_W'(op_rpc_i));
  assign op_depth = depth_q[op_slot];
  assign replace = (op_depth != '0) && (top_rpc_q[op_slot] == REF_PC_W'(op_rpc_i));

  // The stack holds CAPACITY entries, the top included, and a split that
  // would leave more is the one that faults with STACK_OVF.
  assign op_after = (LVL_W + 1)'(op_depth) + (LVL_W + 1)'(!replace) +
                    (LVL_W + 1)'(keep_taken) + (LVL_W + 1)'(keep_not_taken);
  assign op_fits = (op_after <= (LVL_W + 1)'(CAPACITY));

  // ---- environment: the issue stage rules ----
  // A warp issues when it is alive and settled. A split that does not fit is
  // faulted by issue and never reaches the stack.
  assign op_settled = op_valid_i && alive_q[op_slot] && !busy[op_slot] && !init_valid_i &&
                      !flush[op_slot];
  assign op_valid = op_settled && !(op_split && !op_fits);

  always_comb begin
    assume (op_i inside {SS_OP_SEQ, SS_OP_NEXT, SS_OP_BRA, SS_OP_EXIT, SS_OP_BAR});
    // A slot is set up only after its warp retired or was killed.
    if (init_valid_i) assume ((init_live_i != '0) && !alive_q[init_slot]);
    // EXIT names executing lanes, a subset of the active mask.
    if (op_i == SS_OP_EXIT) assume ((op_mask_i & ~op_active[LANES-1:0]) == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive_q      <= '0;
      level_q      <= '0;
      parent_q     <= '0;
      top_parent_q <= '0;
      top_rpc_q    <= '0;
      depth_q      <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        logic [LVL_W-1:0] top;
        top = depth_q[w];

        if (init_valid_i && (init_slot == 1'(w))) alive_q[w] <= 1'b1;
        else if (flush[w]) alive_q[w] <= 1'b0;
        else if (op_valid && (op_slot == 1'(w)) && (op_i == SS_OP_EXIT) &&
                 ((u_dut.live_q[w][LANES-1:0] & ~op_mask_i) == '0))
          alive_q[w] <= 1'b0;

        // A flushed warp keeps its stack until the slot is set up again.
        if (init_valid_i && (init_slot == 1'(w))) begin
          depth_q[w]      <= '0;
          top_parent_q[w] <= '0;
          top_rpc_q[w]    <= '0;
        end else if (op_valid && op_split && (op_slot == 1'(w)) &&
                     (keep_taken || keep_not_taken)) begin
          top_rpc_q[w] <= REF_PC_W'(op_rpc_i);
          if (!replace) begin
            level_q[w][top] <= '{
                pc: REF_PC_W'(op_rpc_i),
                rpc: top_rpc_q[w],
                mask: op_active[LANES-1:0]
            };
            parent_q[w][top] <= top_parent_q[w];
            top_parent_q[w] <= top;
            if (keep_taken && keep_not_taken) begin
              level_q[w][top+1'b1] <= '{
                  pc: op_pc_next,
                  rpc: REF_PC_W'(op_rpc_i),
                  mask: op_not_taken
              };
              parent_q[w][top+1'b1] <= top;
              depth_q[w] <= top + LVL_W'(2);
            end else begin
              depth_q[w] <= top + LVL_W'(1);
            end
          end else if (keep_taken && keep_not_taken) begin
            level_q[w][top]  <= '{pc: op_pc_next, rpc: REF_PC_W'(op_rpc_i), mask: op_not_taken};
            parent_q[w][top] <= top_parent_q[w];
            depth_q[w]       <= top + LVL_W'(1);
          end
        end else if (u_dut.rd_apply && (u_dut.rd_wslot_q == oc_wslot_t'(w))) begin
          depth_q[w]      <= top - LVL_W'(1);
          top_parent_q[w] <= parent_q[w][top-1'b1];
          top_rpc_q[w]    <= level_q[w][top-1'b1].rpc;
        end
      end
    end
  end

  // ==========================================================================
  // Local memory
  // ==========================================================================

  // A spill is kept at its address and a fill is answered from there after a
  // free delay, with or without a bus error. Requests wait a free time.
  logic      [ SLOTS-1:0][WORDS-1:0][OC_WORD_W-1:0] region_q;
  logic                                             fill_pend_q;
  oc_wslot_t                                        fill_wslot_q;
  logic      [SLOT_W-1:0]                           fill_slot_q;
  logic      [SLOT_W-1:0]                           req_slot;
  logic      [      31:0]                           req_lo;
  logic      [      31:0]                           req_hi;

  assign req_slot = SLOT_W'(req.offset >> GROUP_SHIFT);
  assign req_lo   = 32'(req.wslot) * 32'(REGION * GROUP_BYTES);
  assign req_hi   = req_lo + 32'(REGION * GROUP_BYTES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_pend_q  <= 1'b0;
      fill_wslot_q <= '0;
      fill_slot_q  <= '0;
      region_q     <= '0;
    end else begin
      if (req_valid && lsu_ready_i && (req.op == OC_MEM_SPILL)) begin
        for (int word = 0; word < WORDS; word++) region_q[req_slot][word] <= req.data[word];
      end
      if (req_valid && lsu_ready_i && (req.op == OC_MEM_FILL)) begin
        fill_pend_q  <= 1'b1;
        fill_wslot_q <= req.wslot;
        fill_slot_q  <= req_slot;
      end else if (fill_valid) begin
        fill_pend_q <= 1'b0;
      end
    end
  end

  always_comb begin
    fill_valid         = fill_pend_q && fill_answer_i;
    fill_rsp           = '0;
    fill_rsp.mask      = fill_err_i ? '0 : GROUP_LANES;
    fill_rsp.last      = 1'b1;
    fill_rsp.to_stack  = 1'b1;
    fill_rsp.tag.wslot = fill_wslot_q;
    for (int word = 0; word < WORDS; word++) fill_rsp.data[word] = region_q[fill_slot_q][word];
  end

  // ---- fill outcome per warp ----
  // A warp whose fill came back with a bus error must wait for its kill.
  logic [WARPS-1:0] fill_err_q;
  logic [WARPS-1:0] filled_q;
  logic             fill_live;

  assign fill_live = fill_valid && !u_dut.u_spill.fill_dead_q && !flush[fill_wslot_q[0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_err_q <= '0;
      filled_q   <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        if (flush[w] || (init_valid_i && (init_slot == 1'(w)))) begin
          fill_err_q[w] <= 1'b0;
          filled_q[w]   <= 1'b0;
        end else begin
          if (fill_live && fill_err_i && (fill_wslot_q[0] == 1'(w))) fill_err_q[w] <= 1'b1;
          if (u_dut.fill_done && (u_dut.fill_wslot[0] == 1'(w))) filled_q[w] <= 1'b1;
          else if (u_dut.rd_apply && (u_dut.rd_wslot_q[0] == 1'(w))) filled_q[w] <= 1'b0;
        end
      end
    end
  end

  // ---- the child that runs first, one cycle after its split ----
  logic             split_q;
  logic             split_w_q;
  logic [LANES-1:0] split_top_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_q     <= 1'b0;
      split_w_q   <= 1'b0;
      split_top_q <= '0;
    end else begin
      split_q     <= op_valid && op_split && (keep_taken || keep_not_taken);
      split_w_q   <= op_slot;
      split_top_q <= keep_taken ? op_taken : op_not_taken;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic       lo_bank;
  logic [0:0] pop_w;
  logic [0:0] rd_w;
  logic [0:0] fill_w;

  assign lo_bank = u_dut.sp_q[op_slot][0];
  assign pop_w = u_dut.pop_wslot[0];
  assign rd_w = u_dut.rd_wslot_q[0];
  assign fill_w = u_dut.u_spill.fill_wslot_q[0];

  always_comb begin
    if (rst_n) begin
      // ---- split: children disjoint, union equal to the parent ----
      if (op_valid && op_split) begin
        a_split_disjoint : assert ((u_dut.op_taken & u_dut.op_not_taken) == '0);
        a_split_union : assert ((u_dut.op_taken | u_dut.op_not_taken) == op_active);
        a_split_stored_lo :
        assert ((u_dut.op_wr_en[lo_bank] ==
                 ((!replace && (keep_taken || keep_not_taken)) || (keep_taken && keep_not_taken))) &&
                (!u_dut.op_wr_en[lo_bank] ||
                 (u_dut.op_wr_data[lo_bank].mask ==
                  oc_lane_mask_t'(replace ? op_not_taken : op_active[LANES-1:0]))));
        a_split_stored_hi :
        assert ((u_dut.op_wr_en[!lo_bank] == (!replace && keep_taken && keep_not_taken)) &&
                (!u_dut.op_wr_en[!lo_bank] ||
                 (u_dut.op_wr_data[!lo_bank].mask == oc_lane_mask_t'(op_not_taken))));
      end

      if (split_q) begin
        a_split_top : assert (u_dut.tos_mask_q[split_w_q] == oc_lane_mask_t'(split_top_q));
      end

      // ---- overflow: STACK_OVF exactly when the split does not fit ----
      if (op_settled && op_split) begin
        a_ovf : assert (ovf[op_slot] == !op_fits);
      end

      // ---- a pop returns the stored entry, less the exited lanes ----
      if (u_dut.rd_apply) begin
        a_pop_level :
        assert ((u_dut.rd_mask ==
                 (oc_lane_mask_t'(level_q[rd_w][depth_q[rd_w]-1'b1].mask) & u_dut.live_q[rd_w])) &&
                (u_dut.rd_entry.pc == oc_pc_t'(level_q[rd_w][depth_q[rd_w]-1'b1].pc)) &&
                (u_dut.rd_entry.rpc == oc_pc_t'(level_q[rd_w][depth_q[rd_w]-1'b1].rpc)));
      end

      // ---- no pop reads a level that is out in the region ----
      if (u_dut.pop_go) begin
        a_pop_on_chip :
        assert ((32'(depth_q[pop_w]) > GROUP * 32'(u_dut.groups_q[pop_w])) &&
                !u_dut.fill_wait_q[pop_w]);
      end

      // ---- a spill stays inside its warp's region ----
      if (req_valid) begin
        a_req_in_region :
        assert ((req.offset >= req_lo) && ((req.offset + GROUP_BYTES) <= req_hi) &&
                (req.offset[GROUP_SHIFT-1:0] == '0) && (req.mask == GROUP_LANES));
      end

      // ---- a fill writes back exactly the entries that were spilled ----
      for (int b = 0; b < 2; b++) begin
        if (u_dut.fill_wr_en[b]) begin
          assert ((u_dut.fill_wr_data[b].mask ==
                   oc_lane_mask_t'(level_q[fill_w][depth_q[fill_w]-LVL_W'(GROUP)+
                                   LVL_W'(2*u_dut.u_spill.fill_wr_row[b]+b)].mask)) &&
                  (u_dut.fill_wr_data[b].pc ==
                   oc_pc_t'(level_q[fill_w][depth_q[fill_w]-LVL_W'(GROUP)+
                            LVL_W'(2*u_dut.u_spill.fill_wr_row[b]+b)].pc)) &&
                  (u_dut.fill_wr_data[b].rpc ==
                   oc_pc_t'(level_q[fill_w][depth_q[fill_w]-LVL_W'(GROUP)+
                            LVL_W'(2*u_dut.u_spill.fill_wr_row[b]+b)].rpc)));
        end
      end

      for (int w = 0; w < WARPS; w++) begin
        // ---- depth: on chip plus spilled equals the reference ----
        assert ((32'(depth_q[w]) == 32'(u_dut.sp_q[w]) + GROUP * 32'(u_dut.groups_q[w])) &&
                (32'(depth_q[w]) < CAPACITY));

        // ---- a fill answered with a bus error writes nothing and holds the warp ----
        if (fill_err_q[w]) begin
          assert (busy[w] && u_dut.fill_wait_q[w] &&
                  !(u_dut.fill_wr_en != '0 && (fill_w == 1'(w))) &&
                  !(u_dut.rd_apply && (rd_w == 1'(w))));
        end

        // ---- the top: inside the live lanes and its parent, apart from siblings ----
        assert ((u_dut.tos_mask_q[w] & ~u_dut.live_q[w]) == '0);
        assert (u_dut.live_q[w][OC_LANES-1:LANES] == '0);
        if (depth_q[w] != '0) begin
          assert ((u_dut.tos_mask_q[w][LANES-1:0] & ~level_q[w][top_parent_q[w]].mask) == '0);
        end
        for (int d = 1; d < CAPACITY; d++) begin
          if (d < 32'(depth_q[w])) begin
            assert ((level_q[w][d].mask & ~level_q[w][parent_q[w][d]].mask) == '0);
            if (parent_q[w][d] == top_parent_q[w]) begin
              assert ((u_dut.tos_mask_q[w][LANES-1:0] & level_q[w][d].mask) == '0);
            end
            for (int e = 1; e < d; e++) begin
              if (parent_q[w][e] == parent_q[w][d]) begin
                assert ((level_q[w][e].mask & level_q[w][d].mask) == '0);
              end
            end
          end
        end
      end

      c_spill : cover (req_valid && lsu_ready_i && (req.op == OC_MEM_SPILL));
    end
  end

  // ---- reachability ----
  // Overflow takes three nested splits, so four lanes. The fill path is
  // covered with one warp, within the depth of the deep run.
  if (LANES > 3) begin : g_cover_ovf
    always_comb if (rst_n) c_ovf : cover (op_settled && op_split && !op_fits);
  end

  if (USED == 1) begin : g_cover_fill
    always_comb begin
      if (rst_n) begin
        c_fill : cover (u_dut.fill_done);
        c_fill_pop : cover (u_dut.rd_apply && filled_q[rd_w]);
        c_fill_err : cover (fill_err_q != '0);
      end
    end
  end

endmodule
