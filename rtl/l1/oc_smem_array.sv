// ============================================================================
// oc_smem_array.sv : 32-bank shared-memory and L1 data array
// ============================================================================

module oc_smem_array
  import oc_pkg::*;
#(
    parameter  int unsigned ROWS  = 1024,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [OC_SMEM_BANKS-1:0]                l1_bank_en_m3,
    input  logic [OC_SMEM_BANKS-1:0]                l1_bank_wr_m3,
    input  logic [OC_SMEM_BANKS-1:0][    ROW_W-1:0] l1_bank_row_m3,
    input  logic [OC_SMEM_BANKS-1:0][OC_WORD_W-1:0] l1_bank_wdata_m3,
    output logic [OC_SMEM_BANKS-1:0][OC_WORD_W-1:0] l1_bank_rdata_m4
);

  for (genvar bank = 0; bank < OC_SMEM_BANKS; bank++) begin : g_bank
    oc_ram_1rw #(
        .DEPTH(ROWS),
        .WIDTH(OC_WORD_W)
    ) u_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .req_en (l1_bank_en_m3[bank]),
        .wr_en  (l1_bank_wr_m3[bank]),
        .addr   (l1_bank_row_m3[bank]),
        .wr_data(l1_bank_wdata_m3[bank]),
        .rd_data(l1_bank_rdata_m4[bank])
    );
  end

endmodule
