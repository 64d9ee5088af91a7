// ============================================================================
// oc_scoreboard_fv_pkg.sv : narrow instruction fields for the formal harness
// ============================================================================

package oc_scoreboard_fv_pkg;

  typedef struct packed {
    logic       sel;
    logic [1:0] sel_pred;
    logic       guard_en;
    logic [1:0] guard_pred;
    logic [2:0] rd;
    logic [2:0] ra;
    logic [2:0] rb;
    logic [2:0] rc;
    logic       rd_wr;
    logic       pd_wr;
    logic       pair;
    logic       ra_rd;
    logic       rb_rd;
    logic       rc_rd;
    logic       fault;
  } small_instr_t;

endpackage
