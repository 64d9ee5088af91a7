// ============================================================================
// oc_lsu_check.sv : window checks, line keys and access path
// ============================================================================

module oc_lsu_check
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned ARRAY_KB = 128
) (
    // The immediate is already folded into the lane addresses and the space
    // into the window view.
    /* verilator lint_off UNUSEDSIGNAL */
    input  oc_lsu_acc_t acc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  oc_lsu_win_t win,
    output oc_lsu_chk_t chk
);

  // Array rows per bank and the offset bits that select one
  localparam int unsigned ARRAY_ROWS = ARRAY_KB * 1024 / OC_LINE_BYTES;
  localparam int unsigned ROW_BITS = $clog2(ARRAY_ROWS);

  // ==========================================================================
  // Checks
  // ==========================================================================

  oc_warp_data_t eff;
  oc_lane_mask_t misaligned;
  oc_lane_mask_t out_of_range;
  logic          need_read;
  logic          need_write;
  logic          perm_bad;

  assign eff        = acc.addr;
  assign need_read  = acc.op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM};
  assign need_write = acc.op inside {OC_MEM_STORE, OC_MEM_SPILL, OC_MEM_ATOM};
  assign perm_bad   = win.global_space && ((need_read && !win.read) || (need_write && !win.write));

  always_comb begin
    for (int lane = 0; lane < OC_LANES; lane++) begin
      misaligned[lane] = acc.mask[lane] && (eff[lane][1:0] != 2'b00);
      if (win.global_space) begin
        out_of_range[lane] = acc.mask[lane] && !(win.limit_ok && (eff[lane] <= win.limit));
      end else if (win.shared_space) begin
        out_of_range[lane] = acc.mask[lane] &&
                             !(win.smem_ok && (eff[lane][OC_WORD_W-1:LSU_SMEM_LIMIT_W] == '0) &&
                               (eff[lane][LSU_SMEM_LIMIT_W-1:0] <= win.smem_limit));
      end else begin
        out_of_range[lane] = acc.mask[lane];
      end
    end
  end

  // ---- cause by precedence ----
  oc_cause_e     cause;
  oc_lane_mask_t fault_lanes;

  always_comb begin
    if (misaligned != '0) begin
      cause       = OC_CAUSE_MISALIGNED;
      fault_lanes = misaligned;
    end else if (out_of_range != '0) begin
      cause       = OC_CAUSE_ADDR_RANGE;
      fault_lanes = out_of_range;
    end else if (perm_bad && (acc.mask != '0)) begin
      cause       = OC_CAUSE_PERMISSION;
      fault_lanes = acc.mask;
    end else begin
      cause       = OC_CAUSE_NONE;
      fault_lanes = '0;
    end
  end

  // ---- keys and word offsets ----
  oc_lsu_keys_t key;
  oc_lsu_wofs_t wofs;

  always_comb begin
    for (int lane = 0; lane < OC_LANES; lane++) begin
      wofs[lane] = eff[lane][OC_LINE_OFS_W-1:2];
      if (win.shared_space) begin
        key[lane] = LSU_KEY_W'(OC_ARRAY_ROW_W'(win.smem_row_base +
                                              OC_SMEM_ROW_W'(eff[lane][OC_LINE_OFS_W+:ROW_BITS])));
      end else begin
        key[lane] = eff[lane][OC_WORD_W-1:OC_LINE_OFS_W];
      end
    end
  end

  // ==========================================================================
  // Checked instruction
  // ==========================================================================

  always_comb begin
    chk.id.sc         = acc.sc;
    chk.id.cta        = acc.cta;
    chk.id.wslot      = acc.wslot;
    chk.id.seq        = acc.seq;
    chk.id.pc         = acc.pc;
    chk.load          = acc.op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM};
    chk.store         = acc.op inside {OC_MEM_STORE, OC_MEM_SPILL};
    chk.atom          = acc.atom;
    chk.atom_unsigned = acc.atom_unsigned;
    chk.cmp           = acc.cmp;
    chk.to_stack      = acc.op == OC_MEM_FILL;
    chk.cause         = cause;
    chk.fault_lanes   = fault_lanes;
    chk.mask          = acc.mask;
    chk.base_line     = win.base_line;
    chk.key           = key;
    chk.wofs          = wofs;
    chk.data          = acc.data;
    chk.tag           = acc.tag;

    if ((cause != OC_CAUSE_NONE) || (acc.mask == '0)) begin
      chk.path = LSU_PATH_NONE;
    end else if (win.shared_space) begin
      chk.path = LSU_PATH_SHARED;
    end else begin
      chk.path = LSU_PATH_GLOBAL;
    end
    chk.atomic = (acc.op == OC_MEM_ATOM) && (chk.path == LSU_PATH_SHARED);
    chk.gatom  = (acc.op == OC_MEM_ATOM) && (chk.path == LSU_PATH_GLOBAL);
  end

endmodule
