// ============================================================================
// oc_lsu_ldtable_slice.sv : load-table entries of one slice
// ============================================================================

module oc_lsu_ldtable_slice
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned FIRST   = 0,                     // first entry of the slice
    parameter int unsigned ENTRIES = LSU_LDT_SLICE_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // allocation
    input logic                            co_ldt_alloc_m2,
    input logic             [OC_LDT_W-1:0] ldt_co_free_idx_m2,
    input oc_lsu_ldt_info_t                co_ldt_info_m2,
    input oc_lane_mask_t                   co_ldt_mask_m2,

    // response lookup and update
    input  logic                            ret_ldt_valid_m4,
    input  logic             [OC_LDT_W-1:0] ret_ldt_idx_m4,
    input  oc_lane_mask_t                   remain_next_m4,
    input  oc_lane_mask_t                   err_lanes_next_m4,
    input  logic                            decerr_next_m4,
    output oc_lsu_ldt_info_t                info_m4,
    output oc_lane_mask_t                   remain_m4,
    output oc_lane_mask_t                   err_lanes_m4,
    output logic                            decerr_m4,

    // entry state
    output oc_lsu_ldt_info_t [ENTRIES-1:0] info_q,
    output oc_lane_mask_t    [ENTRIES-1:0] remain_q
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  oc_lane_mask_t [ENTRIES-1:0] err_lanes_q;
  logic          [ENTRIES-1:0] decerr_q;

  logic          [ENTRY_W-1:0] ret_entry_m4;

  // ---- response lookup ----
  assign ret_entry_m4 = ret_ldt_idx_m4[ENTRY_W-1:0];
  assign info_m4      = info_q[ret_entry_m4];
  assign remain_m4    = remain_q[ret_entry_m4];
  assign err_lanes_m4 = err_lanes_q[ret_entry_m4];
  assign decerr_m4    = decerr_q[ret_entry_m4];

  // ---- state update ----
  // A response never names the entry that is allocated in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_lanes_q <= '0;
      decerr_q    <= '0;
      remain_q    <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (co_ldt_alloc_m2 && (ldt_co_free_idx_m2 == OC_LDT_W'(FIRST + entry))) begin
          err_lanes_q[entry] <= '0;
          decerr_q[entry]    <= 1'b0;
          remain_q[entry]    <= co_ldt_mask_m2;
        end
        if (ret_ldt_valid_m4 && (ret_ldt_idx_m4 == OC_LDT_W'(FIRST + entry))) begin
          remain_q[entry]    <= remain_next_m4;
          err_lanes_q[entry] <= err_lanes_next_m4;
          decerr_q[entry]    <= decerr_next_m4;
        end
      end
    end
  end

  // Info is read only for a busy entry.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (co_ldt_alloc_m2 && (ldt_co_free_idx_m2 == OC_LDT_W'(FIRST + entry)))
        info_q[entry] <= co_ldt_info_m2;
    end
  end

endmodule
