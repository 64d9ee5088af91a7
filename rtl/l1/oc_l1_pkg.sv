// ============================================================================
// oc_l1_pkg.sv : types shared by the L1 stages
// ============================================================================

package oc_l1_pkg;

  // Array access that a request takes from m2 into m3
  typedef enum logic [2:0] {
    ACC_NONE       = 3'd0,
    ACC_L1_READ    = 3'd1,
    ACC_L1_WRITE   = 3'd2,
    ACC_SMEM_READ  = 3'd3,
    ACC_SMEM_WRITE = 3'd4,
    ACC_ERROR      = 3'd5
  } oc_l1_access_e;

endpackage
