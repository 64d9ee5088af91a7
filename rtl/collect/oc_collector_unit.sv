// ============================================================================
// oc_collector_unit.sv : one instruction and its collected operands
// ============================================================================

module oc_collector_unit
  import oc_pkg::*;
#(
    parameter int unsigned SLOTS = 3
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              alloc_valid_i,
    input  oc_issue_t                                         alloc_issue_i,
    input  logic          [      SLOTS-1:0][OC_RF_BANK_W-1:0] alloc_bank_i,
    input  logic          [      SLOTS-1:0]                   land_c,
    input  oc_warp_data_t [OC_RF_BANKS-1:0]                   rf_co_rd_data_c,
    output oc_issue_t                                         issue_q,
    output oc_warp_data_t [      SLOTS-1:0]                   operand_q
);

  logic [SLOTS-1:0][OC_RF_BANK_W-1:0] bank_q;

  // ---- instruction ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
      bank_q  <= '0;
    end else if (alloc_valid_i) begin
      issue_q <= alloc_issue_i;
      bank_q  <= alloc_bank_i;
    end
  end

  // ---- operands ----
  // Operand flops carry no reset: a slot is only dispatched after its read
  // data has landed.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (land_c[slot]) operand_q[slot] <= rf_co_rd_data_c[bank_q[slot]];
    end
  end

endmodule
