// ============================================================================
// oc_smem_array.sv : 32-bank shared-memory and L1 data array
// ============================================================================

module oc_smem_array
  import oc_pkg::*;
#(
    parameter  int unsigned ROWS        = 1024,
    localparam int unsigned MACRO_ROWS  = 256,
    localparam int unsigned MACROS      = ROWS / MACRO_ROWS,
    localparam int unsigned MACRO_ROW_W = $clog2(MACRO_ROWS)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic [OC_SMEM_BANKS-1:0][MACROS-1:0]                  l1_bank_en_m3,
    input  logic [OC_SMEM_BANKS-1:0][MACROS-1:0]                  l1_bank_wr_m3,
    input  logic [OC_SMEM_BANKS-1:0][MACROS-1:0][MACRO_ROW_W-1:0] l1_bank_row_m3,
    input  logic [OC_SMEM_BANKS-1:0][MACROS-1:0][  OC_WORD_W-1:0] l1_bank_wdata_m3,
    output logic [OC_SMEM_BANKS-1:0][MACROS-1:0][  OC_WORD_W-1:0] l1_bank_rdata_m4
);

  // Every macro of a bank has its own port, so a fill, a serve read and a
  // shared pass proceed together when they fall in different macros.
  for (genvar bank = 0; bank < OC_SMEM_BANKS; bank++) begin : g_bank
    for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
      oc_ram_1rw #(
          .DEPTH(MACRO_ROWS),
          .WIDTH(OC_WORD_W)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .req_en (l1_bank_en_m3[bank][macro]),
          .wr_en  (l1_bank_wr_m3[bank][macro]),
          .addr   (l1_bank_row_m3[bank][macro]),
          .wr_data(l1_bank_wdata_m3[bank][macro]),
          .rd_data(l1_bank_rdata_m4[bank][macro])
      );
    end
  end

endmodule
