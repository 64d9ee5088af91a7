// ============================================================================
// oc_issue_pkg.sv : types local to the issue unit
// ============================================================================

package oc_issue_pkg;

  // SIMT stack operation sent at issue
  typedef enum logic [2:0] {
    SS_OP_SEQ  = 3'd0,  // ordinary instruction, fetch continues by itself
    SS_OP_NEXT = 3'd1,  // control instruction that continues at pc + 1
    SS_OP_BRA  = 3'd2,  // branch, mask holds the taken lanes
    SS_OP_EXIT = 3'd3,  // mask holds the exiting lanes
    SS_OP_BAR  = 3'd4   // wait for the barrier release, then pc + 1
  } oc_ss_op_e;

  localparam int unsigned SS_GROUP = 4;  // entries per spill or fill
  localparam int unsigned SS_GROUP_SHIFT = 5;  // 32 bytes per group
  localparam int unsigned SS_GRP_W = 11;  // spilled groups, stack bytes / 32

  // One stack entry. In local memory it takes two words: the PC in bits
  // [15:0] and the reconvergence PC in [31:16] of the first, the mask in the
  // second.
  typedef struct packed {
    oc_pkg::oc_pc_t        pc;
    oc_pkg::oc_pc_t        rpc;
    oc_pkg::oc_lane_mask_t mask;
  } oc_ss_entry_t;

  // ---- stack growth of a diverging branch ----
  typedef struct packed {
    logic keep_taken;
    logic keep_not_taken;
    logic replace;
  } oc_ss_split_t;

  // A child that starts at its own reconvergence PC is left out. A top entry
  // that reconverges where the branch does is replaced by the children. The
  // bottom entry has no reconvergence PC.
  function automatic oc_ss_split_t oc_ss_split_plan(
      input oc_pkg::oc_pc_t pc, input oc_pkg::oc_pc_t target, input oc_pkg::oc_pc_t rpc,
      input logic top_rpc_valid, input oc_pkg::oc_pc_t top_rpc);
    oc_ss_split_t plan;
    plan.keep_taken     = (target != rpc);
    plan.keep_not_taken = ((pc + oc_pkg::oc_pc_t'(1)) != rpc);
    plan.replace        = top_rpc_valid && (top_rpc == rpc);
    return plan;
  endfunction

endpackage
