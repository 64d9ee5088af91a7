// ============================================================================
// oc_lsu_ldtable.sv : load table of loads waiting for line data
// ============================================================================

module oc_lsu_ldtable
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // allocation
    output logic                               ldt_co_free_m2,
    output logic             [   OC_LDT_W-1:0] ldt_co_free_idx_m2,
    input  logic                               co_ldt_alloc_m2,
    input  logic                               co_ldt_kept_m2,
    input  oc_lsu_ldt_info_t                   co_ldt_info_m2,
    input  oc_lane_mask_t                      co_ldt_mask_m2,
    input  oc_lsu_wofs_t                       co_ldt_wofs_m2,
    // response lookup
    input  logic                               ret_ldt_valid_m4,
    input  logic             [   OC_LDT_W-1:0] ret_ldt_idx_m4,
    input  oc_lane_mask_t                      ret_ldt_lanes_m4,
    input  logic                               ret_ldt_err_m4,
    input  logic                               ret_ldt_decerr_m4,
    output oc_lsu_ldt_info_t                   ldt_ret_info_m4,
    output logic                               ldt_ret_last_m4,
    output oc_lane_mask_t                      ldt_ret_err_lanes_m4,
    output logic                               ldt_ret_decerr_m4,
    output oc_lsu_wofs_t                       ldt_ret_wofs_m5,
    input  logic             [LSU_LDT_ALL-1:0] ret_ldt_free_m6,
    output oc_lsu_ldt_info_t [LSU_LDT_ALL-1:0] ldt_ret_info_q,
    // occupancy for the checker
    output logic             [LSU_LDT_ALL-1:0] ldt_busy_q
);

  localparam int unsigned ENTRIES = LSU_LDT_SLICE_ENTRIES;
  localparam int unsigned PARTS = LSU_LDT_SLICES + 1;  // the live slices and the kept entries

  // The load-table checker reads the entries here.
  // verilator lint_off UNUSEDSIGNAL
  logic             [LSU_LDT_ALL-1:0] busy_q;
  oc_lane_mask_t    [LSU_LDT_ALL-1:0] remain_q;
  // verilator lint_on UNUSEDSIGNAL
  oc_lsu_ldt_info_t [      PARTS-1:0] part_info_m4;
  oc_lane_mask_t    [      PARTS-1:0] part_remain_m4;
  oc_lane_mask_t    [      PARTS-1:0] part_err_lanes_m4;
  logic             [      PARTS-1:0] part_decerr_m4;
  oc_lane_mask_t                      remain_next_m4;

  assign busy_q = ldt_busy_q;

  // ==========================================================================
  // Allocation and lookup
  // ==========================================================================

  oc_lsu_ldtable_ctrl #(
      .NUM_SUBCORES(NUM_SUBCORES)
  ) u_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ldt_co_free_m2      (ldt_co_free_m2),
      .ldt_co_free_idx_m2  (ldt_co_free_idx_m2),
      .co_ldt_alloc_m2     (co_ldt_alloc_m2),
      .co_ldt_kept_m2      (co_ldt_kept_m2),
      .co_ldt_info_m2      (co_ldt_info_m2),
      .co_ldt_wofs_m2      (co_ldt_wofs_m2),
      .ret_ldt_valid_m4    (ret_ldt_valid_m4),
      .ret_ldt_idx_m4      (ret_ldt_idx_m4),
      .ret_ldt_lanes_m4    (ret_ldt_lanes_m4),
      .ret_ldt_err_m4      (ret_ldt_err_m4),
      .ret_ldt_decerr_m4   (ret_ldt_decerr_m4),
      .ldt_ret_info_m4     (ldt_ret_info_m4),
      .ldt_ret_last_m4     (ldt_ret_last_m4),
      .ldt_ret_err_lanes_m4(ldt_ret_err_lanes_m4),
      .ldt_ret_decerr_m4   (ldt_ret_decerr_m4),
      .ldt_ret_wofs_m5     (ldt_ret_wofs_m5),
      .ret_ldt_free_m6     (ret_ldt_free_m6),
      .ldt_busy_q          (ldt_busy_q),
      .part_info_m4        (part_info_m4),
      .part_remain_m4      (part_remain_m4),
      .part_err_lanes_m4   (part_err_lanes_m4),
      .part_decerr_m4      (part_decerr_m4),
      .remain_next_m4      (remain_next_m4)
  );

  // ==========================================================================
  // Entry slices
  // ==========================================================================

  for (genvar part = 0; part < LSU_LDT_SLICES; part++) begin : g_slice
    oc_lsu_ldtable_slice #(
        .FIRST(part * ENTRIES)
    ) u_slice (
        .clk               (clk),
        .rst_n             (rst_n),
        .co_ldt_alloc_m2   (co_ldt_alloc_m2),
        .ldt_co_free_idx_m2(ldt_co_free_idx_m2),
        .co_ldt_info_m2    (co_ldt_info_m2),
        .co_ldt_mask_m2    (co_ldt_mask_m2),
        .ret_ldt_valid_m4  (ret_ldt_valid_m4),
        .ret_ldt_idx_m4    (ret_ldt_idx_m4),
        .remain_next_m4    (remain_next_m4),
        .err_lanes_next_m4 (ldt_ret_err_lanes_m4),
        .decerr_next_m4    (ldt_ret_decerr_m4),
        .info_m4           (part_info_m4[part]),
        .remain_m4         (part_remain_m4[part]),
        .err_lanes_m4      (part_err_lanes_m4[part]),
        .decerr_m4         (part_decerr_m4[part]),
        .info_q            (ldt_ret_info_q[part*ENTRIES+:ENTRIES]),
        .remain_q          (remain_q[part*ENTRIES+:ENTRIES])
    );
  end

  oc_lsu_ldtable_slice #(
      .FIRST  (OC_LDT_ENTRIES),
      .ENTRIES(LSU_LDT_KEPT)
  ) u_kept_slice (
      .clk               (clk),
      .rst_n             (rst_n),
      .co_ldt_alloc_m2   (co_ldt_alloc_m2),
      .ldt_co_free_idx_m2(ldt_co_free_idx_m2),
      .co_ldt_info_m2    (co_ldt_info_m2),
      .co_ldt_mask_m2    (co_ldt_mask_m2),
      .ret_ldt_valid_m4  (ret_ldt_valid_m4),
      .ret_ldt_idx_m4    (ret_ldt_idx_m4),
      .remain_next_m4    (remain_next_m4),
      .err_lanes_next_m4 (ldt_ret_err_lanes_m4),
      .decerr_next_m4    (ldt_ret_decerr_m4),
      .info_m4           (part_info_m4[LSU_LDT_SLICES]),
      .remain_m4         (part_remain_m4[LSU_LDT_SLICES]),
      .err_lanes_m4      (part_err_lanes_m4[LSU_LDT_SLICES]),
      .decerr_m4         (part_decerr_m4[LSU_LDT_SLICES]),
      .info_q            (ldt_ret_info_q[OC_LDT_ENTRIES+:LSU_LDT_KEPT]),
      .remain_q          (remain_q[OC_LDT_ENTRIES+:LSU_LDT_KEPT])
  );

endmodule
