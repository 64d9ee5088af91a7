// ============================================================================
// oc_rf_bank.sv : one register-file bank, 128 warp registers
// ============================================================================

module oc_rf_bank
  import oc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            co_rf_rd_en_c,
    input  logic          [OC_RF_ROW_W-1:0] co_rf_rd_row_c,
    output oc_warp_data_t                   rf_co_rd_data_c,
    input  logic                            wb_rf_wr_en_w,
    input  logic          [OC_RF_ROW_W-1:0] wb_rf_wr_row_w,
    input  oc_lane_mask_t                   wb_rf_wr_mask_w,
    input  oc_warp_data_t                   wb_rf_wr_data_w
);

  localparam int unsigned ROW_BITS = OC_LANES * OC_WORD_W;

  logic [ROW_BITS-1:0] wr_bit_mask_w;
  logic [ROW_BITS-1:0] rd_bits_c;

  // ---- lane mask to bit mask ----
  for (genvar lane = 0; lane < OC_LANES; lane++) begin : g_lane
    assign wr_bit_mask_w[lane*OC_WORD_W+:OC_WORD_W] = {OC_WORD_W{wb_rf_wr_mask_w[lane]}};
  end

  // ---- storage ----
  oc_ram_1r1w #(
      .DEPTH(OC_RF_ROWS),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (co_rf_rd_en_c),
      .rd_addr(co_rf_rd_row_c),
      .rd_data(rd_bits_c),
      .wr_en  (wb_rf_wr_en_w),
      .wr_addr(wb_rf_wr_row_w),
      .wr_data(wb_rf_wr_data_w),
      .wr_mask(wr_bit_mask_w)
  );

  assign rf_co_rd_data_c = rd_bits_c;

endmodule
