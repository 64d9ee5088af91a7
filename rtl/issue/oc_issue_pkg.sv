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

endpackage
