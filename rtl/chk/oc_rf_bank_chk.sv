// ============================================================================
// oc_rf_bank_chk.sv : register-bank read and write on one row
// ============================================================================

module oc_rf_bank_chk
  import oc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   co_rf_rd_en_c,
    input logic [OC_RF_ROW_W-1:0] co_rf_rd_row_c,
    input logic                   wb_rf_wr_en_w,
    input logic [OC_RF_ROW_W-1:0] wb_rf_wr_row_w
);

  // A write lands one cycle after its scoreboard release. A read of the same
  // row in that cycle would be a dependant that issued too early.
  a_no_read_of_landing_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_rf_rd_en_c && wb_rf_wr_en_w |-> co_rf_rd_row_c != wb_rf_wr_row_w);

endmodule
