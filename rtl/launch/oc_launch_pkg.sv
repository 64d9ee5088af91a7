// ============================================================================
// oc_launch_pkg.sv : launch and containment internal types
// ============================================================================

package oc_launch_pkg;

  import oc_pkg::*;

  // CTA slot life cycle
  typedef enum logic [2:0] {
    OC_CTA_FREE    = 3'd0,
    OC_CTA_SETUP   = 3'd1,
    OC_CTA_RUN     = 3'd2,
    OC_CTA_FREEING = 3'd3,
    OC_CTA_PUSH    = 3'd4
  } oc_cta_state_e;

  // How a later fault of the recorded warp may replace the record
  typedef enum logic [1:0] {
    OC_REC_SEQ    = 2'd0,  // replaced by an older sequence number
    OC_REC_ANY    = 2'd1,  // barrier fault: any instruction fault of the warp is older
    OC_REC_LOCKED = 2'd2   // APB kill: never replaced
  } oc_rec_mode_e;

  // Fault source inside the launch unit
  typedef struct packed {
    oc_fault_t    fault;
    oc_rec_mode_e mode;
  } oc_lc_fault_t;

  // Record held per CTA until it is queued
  typedef struct packed {
    oc_cta_warp_t  warp;
    oc_cause_e     cause;
    oc_pc_t        pc;
    oc_lane_mask_t lanes;
  } oc_lc_record_t;

  // Older in program order: (reference - candidate) mod 2^8 in 1..127
  function automatic logic oc_seq_older(oc_seq_t candidate, oc_seq_t reference);
    oc_seq_t distance;
    distance = reference - candidate;
    return (distance != '0) && !distance[OC_SEQ_W-1];
  endfunction

endpackage
