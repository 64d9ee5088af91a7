// ============================================================================
// oc_launch_smem.sv : shared-memory granules, first-fit search and zeroing
// ============================================================================

module oc_launch_smem
  import oc_pkg::*;
#(
    parameter  int unsigned ARRAY_KB = 128,
    localparam int unsigned GRAN_W   = $clog2(3 * ARRAY_KB / 4 + 1)
) (
    input logic clk,
    input logic rst_n,

    // first-fit search
    input  logic [       1:0] al_sm_split_l,
    input  logic              al_sm_scan_start_l,
    input  logic [GRAN_W-1:0] al_sm_scan_need_l,
    output logic              sm_al_scan_busy_l,
    output logic              sm_al_scan_found_l,
    output logic [GRAN_W-1:0] sm_al_scan_base_l,

    // allocation and zeroing of the found range
    input  logic al_sm_alloc_l,
    input  logic al_sm_abort_l,
    output logic sm_al_zero_busy_l,

    // release of a range
    input logic              al_sm_free_valid_l,
    input logic [GRAN_W-1:0] al_sm_free_base_l,
    input logic [GRAN_W-1:0] al_sm_free_count_l,

    // L1 zero port
    output logic                     lc_l1_zero_valid_l,
    output logic [OC_SMEM_ROW_W-1:0] lc_l1_zero_row_l,
    input  logic                     l1_lc_zero_ready_m
);

  localparam int unsigned QUARTER_GRANS = ARRAY_KB / 4;
  localparam int unsigned GRANS = 3 * QUARTER_GRANS;
  localparam int unsigned ROWS_PER_GRAN = 1024 / OC_LINE_BYTES;
  localparam int unsigned ROW_SHIFT = $clog2(ROWS_PER_GRAN);

  logic [        GRANS-1:0] used_q;
  logic                     scan_busy_q;
  logic                     found_q;
  logic [       GRAN_W-1:0] pos_q;
  logic [       GRAN_W-1:0] run_q;
  logic [       GRAN_W-1:0] need_q;
  logic [       GRAN_W-1:0] base_q;
  logic [       GRAN_W-1:0] limit;
  logic                     pos_free;
  logic [       GRAN_W-1:0] run_next;
  logic                     zero_busy_q;
  logic [OC_SMEM_ROW_W-1:0] zero_row_q;
  logic [OC_SMEM_ROW_W-1:0] zero_end_q;
  logic [        GRANS-1:0] alloc_mask;
  logic [        GRANS-1:0] free_mask;

  always_comb begin
    case (al_sm_split_l)
      2'd1:    limit = GRAN_W'(QUARTER_GRANS);
      2'd2:    limit = GRAN_W'(2 * QUARTER_GRANS);
      default: limit = GRAN_W'(3 * QUARTER_GRANS);
    endcase
  end

  // ---- first fit, one granule a cycle ----
  assign pos_free = !used_q[pos_q];
  assign run_next = pos_free ? run_q + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_busy_q <= 1'b0;
      found_q     <= 1'b0;
      pos_q       <= '0;
      run_q       <= '0;
      need_q      <= '0;
      base_q      <= '0;
    end else if (al_sm_scan_start_l) begin
      scan_busy_q <= 1'b1;
      found_q     <= 1'b0;
      pos_q       <= '0;
      run_q       <= '0;
      need_q      <= al_sm_scan_need_l;
    end else if (scan_busy_q) begin
      run_q <= run_next;
      pos_q <= pos_q + 1'b1;
      if (pos_free && (run_next == need_q)) begin
        scan_busy_q <= 1'b0;
        found_q     <= 1'b1;
        base_q      <= pos_q + 1'b1 - need_q;
      end else if (pos_q + 1'b1 >= limit) begin
        scan_busy_q <= 1'b0;
      end
    end
  end

  assign sm_al_scan_busy_l  = scan_busy_q;
  assign sm_al_scan_found_l = found_q;
  assign sm_al_scan_base_l  = base_q;

  // ---- granule map ----
  always_comb begin
    for (int g = 0; g < GRANS; g++) begin
      alloc_mask[g] = (GRAN_W'(g) >= base_q) && ((GRAN_W + 1)'(g) < (GRAN_W + 1)'(base_q) + (GRAN_W + 1)'(need_q));
      free_mask[g] = (GRAN_W'(g) >= al_sm_free_base_l)
          && ((GRAN_W + 1)'(g) < (GRAN_W + 1)'(al_sm_free_base_l) + (GRAN_W + 1)'(al_sm_free_count_l));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= (used_q & ~(al_sm_free_valid_l ? free_mask : '0))
          | (al_sm_alloc_l ? alloc_mask : '0);
    end
  end

  // ---- zeroing ----
  // A kill of the CTA ends the zeroing after the row at the port is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_busy_q <= 1'b0;
      zero_row_q  <= '0;
      zero_end_q  <= '0;
    end else if (al_sm_alloc_l) begin
      zero_busy_q <= 1'b1;
      zero_row_q  <= OC_SMEM_ROW_W'(base_q) << ROW_SHIFT;
      zero_end_q  <= (OC_SMEM_ROW_W'(base_q) + OC_SMEM_ROW_W'(need_q)) << ROW_SHIFT;
    end else if (zero_busy_q && l1_lc_zero_ready_m) begin
      zero_row_q <= zero_row_q + 1'b1;
      if ((zero_row_q + 1'b1 == zero_end_q) || al_sm_abort_l) zero_busy_q <= 1'b0;
    end
  end

  assign sm_al_zero_busy_l  = zero_busy_q;
  assign lc_l1_zero_valid_l = zero_busy_q;
  assign lc_l1_zero_row_l   = zero_row_q;

endmodule
