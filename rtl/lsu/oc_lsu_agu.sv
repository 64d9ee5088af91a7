// ============================================================================
// oc_lsu_agu.sv : lane address generation and window checks
// ============================================================================

module oc_lsu_agu
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned ARRAY_KB = 128
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic         [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_lsu_rec_t  [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    // accepted request
    input  logic                            arb_agu_valid_m1,
    input  oc_lsu_acc_t                     arb_agu_m1,
    output logic                            agu_arb_ready_m1,
    // window lookup
    output oc_cta_t                         agu_cfg_cta_m1,
    output oc_space_e                       agu_cfg_space_m1,
    input  oc_lsu_win_t                     cfg_agu_win_m1,
    // checked instruction
    output logic                            agu_co_valid_m2,
    output oc_lsu_chk_t                     agu_co_m2,
    input  logic                            co_agu_ready_m2,
    // killed instruction that waits here
    output logic                            agu_dr_valid_m2,
    output oc_lsu_drop_t                    agu_dr_m2,
    output logic                            agu_dr_stall_m2,
    input  logic                            dr_agu_fire_m2,
    // kept instruction of a killed CTA in the register
    output logic                            agu_side_m2
);

  // Array rows per bank and the offset bits that select one
  localparam int unsigned ARRAY_ROWS = ARRAY_KB * 1024 / OC_LINE_BYTES;
  localparam int unsigned ROW_BITS = $clog2(ARRAY_ROWS);

  // ==========================================================================
  // m1: lane offsets
  // ==========================================================================

  oc_lsu_acc_t eff_m1;

  assign agu_cfg_cta_m1   = arb_agu_m1.cta;
  assign agu_cfg_space_m1 = arb_agu_m1.space;

  // The m2 register keeps the lane offsets in place of the addresses.
  always_comb begin
    eff_m1        = arb_agu_m1;
    eff_m1.offset = '0;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      eff_m1.addr[lane] = arb_agu_m1.addr[lane] + arb_agu_m1.offset;
    end
  end

  // ---- m2 register ----
  logic        valid_m2_q;
  // The immediate is folded into the lane offsets at m1 and the space into
  // the window view.
  // verilator lint_off UNUSEDSIGNAL
  oc_lsu_acc_t acc_m2_q;
  // verilator lint_on UNUSEDSIGNAL
  oc_lsu_win_t win_m2_q;
  logic        load_m2;

  assign agu_arb_ready_m1 = !valid_m2_q || co_agu_ready_m2;
  assign load_m2          = arb_agu_valid_m1 && agu_arb_ready_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m2_q <= 1'b0;
    else if (agu_arb_ready_m1) valid_m2_q <= arb_agu_valid_m1;
    else if (dr_agu_fire_m2) valid_m2_q <= 1'b0;
  end

  // Payload is read only while valid_m2_q is set.
  always_ff @(posedge clk) begin
    if (load_m2) begin
      acc_m2_q <= eff_m1;
      win_m2_q <= cfg_agu_win_m1;
    end
  end

  // ==========================================================================
  // m2: checks
  // ==========================================================================

  oc_warp_data_t eff_m2;
  oc_lane_mask_t misaligned_m2;
  oc_lane_mask_t out_of_range_m2;
  logic          need_read_m2;
  logic          need_write_m2;
  logic          perm_bad_m2;

  assign eff_m2 = acc_m2_q.addr;
  assign need_read_m2 = acc_m2_q.op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM};
  assign need_write_m2 = acc_m2_q.op inside {OC_MEM_STORE, OC_MEM_SPILL, OC_MEM_ATOM};
  assign perm_bad_m2   = win_m2_q.global_space &&
                         ((need_read_m2 && !win_m2_q.read) || (need_write_m2 && !win_m2_q.write));

  always_comb begin
    for (int lane = 0; lane < OC_LANES; lane++) begin
      misaligned_m2[lane] = acc_m2_q.mask[lane] && (eff_m2[lane][1:0] != 2'b00);
      if (win_m2_q.global_space) begin
        out_of_range_m2[lane] = acc_m2_q.mask[lane] &&
                                !(win_m2_q.limit_ok && (eff_m2[lane] <= win_m2_q.limit));
      end else if (win_m2_q.shared_space) begin
        out_of_range_m2[lane] = acc_m2_q.mask[lane] &&
                                !(win_m2_q.smem_ok &&
                                  (eff_m2[lane][OC_WORD_W-1:LSU_SMEM_LIMIT_W] == '0) &&
                                  (eff_m2[lane][LSU_SMEM_LIMIT_W-1:0] <= win_m2_q.smem_limit));
      end else begin
        out_of_range_m2[lane] = acc_m2_q.mask[lane];
      end
    end
  end

  // ---- cause by precedence ----
  oc_cause_e     cause_m2;
  oc_lane_mask_t fault_lanes_m2;

  always_comb begin
    if (misaligned_m2 != '0) begin
      cause_m2       = OC_CAUSE_MISALIGNED;
      fault_lanes_m2 = misaligned_m2;
    end else if (out_of_range_m2 != '0) begin
      cause_m2       = OC_CAUSE_ADDR_RANGE;
      fault_lanes_m2 = out_of_range_m2;
    end else if (perm_bad_m2 && (acc_m2_q.mask != '0)) begin
      cause_m2       = OC_CAUSE_PERMISSION;
      fault_lanes_m2 = acc_m2_q.mask;
    end else begin
      cause_m2       = OC_CAUSE_NONE;
      fault_lanes_m2 = '0;
    end
  end

  // ---- keys and word offsets ----
  oc_lsu_keys_t key_m2;
  oc_lsu_wofs_t wofs_m2;

  always_comb begin
    for (int lane = 0; lane < OC_LANES; lane++) begin
      wofs_m2[lane] = eff_m2[lane][OC_LINE_OFS_W-1:2];
      if (win_m2_q.shared_space) begin
        key_m2[lane] = LSU_KEY_W'(OC_ARRAY_ROW_W'(win_m2_q.smem_row_base +
                                                 OC_SMEM_ROW_W'(eff_m2[lane][OC_LINE_OFS_W+:ROW_BITS])));
      end else begin
        key_m2[lane] = eff_m2[lane][OC_WORD_W-1:OC_LINE_OFS_W];
      end
    end
  end

  // ---- kill ----
  // A killed CTA's instruction makes no access, unless a fault of it, a bus
  // error included, could still replace the record.
  logic killed_m2;

  assign killed_m2 = oc_lsu_dead(
      lc_all_kill_l[acc_m2_q.cta],
      lc_all_rec_l[acc_m2_q.cta],
      acc_m2_q.sc,
      acc_m2_q.wslot,
      acc_m2_q.seq
  );

  assign agu_side_m2 = valid_m2_q && oc_lsu_side(
      lc_all_kill_l[acc_m2_q.cta],
      lc_all_rec_l[acc_m2_q.cta],
      acc_m2_q.sc,
      acc_m2_q.wslot,
      acc_m2_q.seq,
      acc_m2_q.op,
      acc_m2_q.space
  );

  assign agu_dr_valid_m2 = valid_m2_q && killed_m2;
  assign agu_dr_stall_m2 = !co_agu_ready_m2;
  assign agu_dr_m2 = oc_lsu_drop_of(acc_m2_q.sc, acc_m2_q.wslot, acc_m2_q.op, acc_m2_q.tag);

  // ---- checked instruction ----
  always_comb begin
    agu_co_m2.id.sc         = acc_m2_q.sc;
    agu_co_m2.id.cta        = acc_m2_q.cta;
    agu_co_m2.id.wslot      = acc_m2_q.wslot;
    agu_co_m2.id.seq        = acc_m2_q.seq;
    agu_co_m2.id.pc         = acc_m2_q.pc;
    agu_co_m2.load          = acc_m2_q.op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM};
    agu_co_m2.store         = acc_m2_q.op inside {OC_MEM_STORE, OC_MEM_SPILL};
    agu_co_m2.atom          = acc_m2_q.atom;
    agu_co_m2.atom_unsigned = acc_m2_q.atom_unsigned;
    agu_co_m2.cmp           = acc_m2_q.cmp;
    agu_co_m2.to_stack      = acc_m2_q.op == OC_MEM_FILL;
    agu_co_m2.cause         = cause_m2;
    agu_co_m2.fault_lanes   = fault_lanes_m2;
    agu_co_m2.mask          = acc_m2_q.mask;
    agu_co_m2.base_line     = win_m2_q.base_line;
    agu_co_m2.key           = key_m2;
    agu_co_m2.wofs          = wofs_m2;
    agu_co_m2.data          = acc_m2_q.data;
    agu_co_m2.tag           = acc_m2_q.tag;

    if ((cause_m2 != OC_CAUSE_NONE) || (acc_m2_q.mask == '0) || killed_m2) begin
      agu_co_m2.path = LSU_PATH_NONE;
    end else if (win_m2_q.shared_space) begin
      agu_co_m2.path = LSU_PATH_SHARED;
    end else begin
      agu_co_m2.path = LSU_PATH_GLOBAL;
    end
    agu_co_m2.atomic = (acc_m2_q.op == OC_MEM_ATOM) && (agu_co_m2.path == LSU_PATH_SHARED);
    agu_co_m2.gatom  = (acc_m2_q.op == OC_MEM_ATOM) && (agu_co_m2.path == LSU_PATH_GLOBAL);
  end

  assign agu_co_valid_m2 = valid_m2_q;

endmodule
