// ============================================================================
// oc_fetch_pkg.sv : fetch-unit warp states and slot type
// ============================================================================

package oc_fetch_pkg;

  import oc_pkg::*;

  typedef enum logic [1:0] {
    OC_FE_RUN        = 2'd0,
    OC_FE_WAIT_REDIR = 2'd1,
    OC_FE_WAIT_FILL  = 2'd2,
    OC_FE_FILL_ERR   = 2'd3
  } oc_fe_warp_state_e;

  typedef enum logic [1:0] {
    OC_FE_KIND_ICACHE   = 2'd0,
    OC_FE_KIND_PC_RANGE = 2'd1,
    OC_FE_KIND_FILL_ERR = 2'd2
  } oc_fe_kind_e;

  // Fetch slot that travels alongside the cache access
  typedef struct packed {
    oc_fe_kind_e              kind;
    oc_wslot_t                wslot;
    oc_pc_t                   pc;
    oc_line_addr_t            line;
    logic [OC_LINE_OFS_W-1:0] offset;
    logic                     next_in_window;
    logic                     decerr;
  } oc_fe_slot_t;

endpackage
