// ============================================================================
// oc_lsu_ldtable_ctrl.sv : load-table allocation and response lookup
// ============================================================================

module oc_lsu_ldtable_ctrl
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // allocation
    output logic                                ldt_co_free_m2,
    output logic             [    OC_LDT_W-1:0] ldt_co_free_idx_m2,
    input  logic                                co_ldt_alloc_m2,
    input  logic                                co_ldt_kept_m2,
    // Only the sub-core of the allocating load is read here.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_lsu_ldt_info_t                    co_ldt_info_m2,
    // verilator lint_on UNUSEDSIGNAL
    input  oc_lsu_wofs_t                        co_ldt_wofs_m2,
    // response lookup
    input  logic                                ret_ldt_valid_m4,
    input  logic             [    OC_LDT_W-1:0] ret_ldt_idx_m4,
    input  oc_lane_mask_t                       ret_ldt_lanes_m4,
    input  logic                                ret_ldt_err_m4,
    input  logic                                ret_ldt_decerr_m4,
    output oc_lsu_ldt_info_t                    ldt_ret_info_m4,
    output logic                                ldt_ret_last_m4,
    output oc_lane_mask_t                       ldt_ret_err_lanes_m4,
    output logic                                ldt_ret_decerr_m4,
    output oc_lsu_wofs_t                        ldt_ret_wofs_m5,
    input  logic             [ LSU_LDT_ALL-1:0] ret_ldt_free_m6,
    // occupancy for the checker
    output logic             [ LSU_LDT_ALL-1:0] ldt_busy_q,
    // slices, the kept entries last
    input  oc_lsu_ldt_info_t [LSU_LDT_SLICES:0] part_info_m4,
    input  oc_lane_mask_t    [LSU_LDT_SLICES:0] part_remain_m4,
    input  oc_lane_mask_t    [LSU_LDT_SLICES:0] part_err_lanes_m4,
    input  logic             [LSU_LDT_SLICES:0] part_decerr_m4,
    output oc_lane_mask_t                       remain_next_m4
);

  localparam int unsigned WOFS_BITS = OC_LANES * LSU_WOFS_W;
  localparam int unsigned KEPT_SC = LSU_LDT_KEPT_SC;
  localparam int unsigned RAM_DEPTH = OC_LDT_ENTRIES;
  localparam int unsigned SLICE = OC_LDT_ENTRIES / NUM_SUBCORES;
  localparam int unsigned SLICE_W = $clog2(SLICE);

  // ==========================================================================
  // Entry state
  // ==========================================================================

  logic [LSU_LDT_ALL-1:0] busy_q;

  assign ldt_busy_q = busy_q;

  // ---- lowest free entry of the sub-core's slice ----
  // Each sub-core owns one slice of entries, as many as its live return
  // credits, and LSU_LDT_KEPT_SC kept entries, one per credit kept for
  // killed work. A live load takes a slice entry. A kept load of a killed CTA
  // takes a kept entry and, when all of them are busy, a slice entry. A load
  // that holds a credit therefore always finds a free entry, and live loads
  // never wait for a kept one.
  logic [  SLICE-1:0] slice_busy_m2;
  logic [  SLICE-1:0] slice_free_m2;
  logic [KEPT_SC-1:0] kept_busy_m2;
  logic [KEPT_SC-1:0] kept_free_m2;
  logic               kept_pick_m2;

  always_comb begin
    slice_busy_m2 = '1;
    kept_busy_m2  = '1;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      if (co_ldt_info_m2.id.sc == oc_sc_t'(sc)) begin
        slice_busy_m2 = busy_q[sc*SLICE+:SLICE];
        kept_busy_m2  = busy_q[OC_LDT_ENTRIES+sc*KEPT_SC+:KEPT_SC];
      end
    end
  end

  assign slice_free_m2  = ~slice_busy_m2 & (slice_busy_m2 + 1'b1);
  assign kept_free_m2   = ~kept_busy_m2 & (kept_busy_m2 + 1'b1);
  assign kept_pick_m2   = co_ldt_kept_m2 && (kept_busy_m2 != '1);
  assign ldt_co_free_m2 = (slice_busy_m2 != '1) || kept_pick_m2;

  logic [SLICE_W-1:0] slice_idx_m2;
  logic [LSU_LDT_KEPT_SC_W-1:0] kept_idx_m2;

  always_comb begin
    slice_idx_m2 = '0;
    kept_idx_m2  = '0;
    for (int entry = 0; entry < SLICE; entry++) begin
      slice_idx_m2 |= slice_free_m2[entry] ? SLICE_W'(entry) : '0;
    end
    for (int entry = 0; entry < KEPT_SC; entry++) begin
      kept_idx_m2 |= kept_free_m2[entry] ? LSU_LDT_KEPT_SC_W'(entry) : '0;
    end
  end

  always_comb begin
    if (kept_pick_m2) begin
      ldt_co_free_idx_m2 = oc_lsu_kept_base(co_ldt_info_m2.id.sc) | OC_LDT_W'(kept_idx_m2);
    end else if (NUM_SUBCORES > 1) begin
      ldt_co_free_idx_m2 = OC_LDT_W'(co_ldt_info_m2.id.sc) * OC_LDT_W'(SLICE) | OC_LDT_W'(slice_idx_m2);
    end else begin
      ldt_co_free_idx_m2 = OC_LDT_W'(slice_idx_m2);
    end
  end

  // ---- response lookup, the entry's slice ----
  localparam int unsigned PART_W = $clog2(LSU_LDT_SLICES + 1);

  logic [PART_W-1:0] ret_part_m4;

  assign ret_part_m4 = oc_lsu_ldt_live(
      ret_ldt_idx_m4
  ) ? PART_W'(ret_ldt_idx_m4[LSU_LDT_LIVE_W-1:LSU_LDT_SLICE_W]) : PART_W'(LSU_LDT_SLICES);

  assign ldt_ret_info_m4 = part_info_m4[ret_part_m4];
  assign remain_next_m4 = part_remain_m4[ret_part_m4] & ~ret_ldt_lanes_m4;
  assign ldt_ret_last_m4 = remain_next_m4 == '0;

  // ---- bus errors of the instruction so far, this line included ----
  assign ldt_ret_err_lanes_m4 = part_err_lanes_m4[ret_part_m4] | (ret_ldt_err_m4 ? ret_ldt_lanes_m4 : '0);
  assign ldt_ret_decerr_m4 = part_decerr_m4[ret_part_m4] || (ret_ldt_err_m4 && ret_ldt_decerr_m4);

  // ---- state update ----
  logic [LSU_LDT_ALL-1:0] alloc_onehot_m2;

  assign alloc_onehot_m2 = co_ldt_alloc_m2 ? (LSU_LDT_ALL'(1) << ldt_co_free_idx_m2) : '0;

  // Allocation takes a free entry and a response names a busy one, so the
  // two never touch the same entry in a cycle. An entry is freed only when
  // its return is picked, after its last response, so a reused index never
  // meets an older response of the same index. The slices hold the entries'
  // lanes and info.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_q <= '0;
    else busy_q <= (busy_q & ~ret_ldt_free_m6) | alloc_onehot_m2;
  end

  // ==========================================================================
  // Lane word offsets behind the RAM wrapper
  // ==========================================================================

  // A kept entry has no buffer row, so it needs no offsets either.
  logic [WOFS_BITS-1:0] wofs_rd_m5;

  oc_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WOFS_BITS)
  ) u_wofs_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (ret_ldt_valid_m4 && oc_lsu_ldt_live(ret_ldt_idx_m4)),
      .rd_addr(ret_ldt_idx_m4[LSU_LDT_LIVE_W-1:0]),
      .rd_data(wofs_rd_m5),
      .wr_en  (co_ldt_alloc_m2 && oc_lsu_ldt_live(ldt_co_free_idx_m2)),
      .wr_addr(ldt_co_free_idx_m2[LSU_LDT_LIVE_W-1:0]),
      .wr_data(co_ldt_wofs_m2),
      .wr_mask('1)
  );

  assign ldt_ret_wofs_m5 = wofs_rd_m5;

endmodule
