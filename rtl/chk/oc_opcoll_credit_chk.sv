// ============================================================================
// oc_opcoll_credit_chk.sv : collector units reported freed
// ============================================================================

module oc_opcoll_credit_chk
  import oc_pkg::*;
  import oc_collect_pkg::*;
(
    // The checker reads only the class of each presented instruction.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             is_co_issue_valid_i,
    input oc_issue_t                                        is_co_issue_i,
    input logic      [OC_CU_CLASSES-1:0][OC_CU_COUNT_W-1:0] co_is_freed_c,
    input logic      [ CU_ALU_UNITS-1:0]                    alu_early_free_c,
    input logic      [     CU_UNITS-1:0]                    cu_release_c
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [OC_CU_CLASSES-1:0][3:0] CLASS_UNITS = {
    4'($countones(CU_LSU_MASK)),
    4'($countones(CU_VAR_MASK)),
    4'($countones(CU_SFU_MASK)),
    4'($countones(CU_ALU_MASK))
  };

  // ---- reported and not yet presented ----
  logic [OC_CU_CLASSES-1:0][3:0] unclaimed_q;
  logic [OC_CU_CLASSES-1:0]      presented;

  always_comb begin
    for (int c = 0; c < OC_CU_CLASSES; c++) begin
      presented[c] = is_co_issue_valid_i && (is_co_issue_i.instr.unit_class == oc_class_e'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unclaimed_q <= '0;
    end else begin
      for (int c = 0; c < OC_CU_CLASSES; c++) begin
        unclaimed_q[c] <= unclaimed_q[c] + 4'(co_is_freed_c[c]) - 4'(presented[c]);
      end
    end
  end

  for (genvar c = 0; c < OC_CU_CLASSES; c++) begin : g_class
    a_reports_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(unclaimed_q[c]) + 32'(co_is_freed_c[c]) <= 32'(CLASS_UNITS[c]));
  end

  // ---- early report ----
  // The earliest pick made on an early report reaches the collector three
  // cycles after it, the cycle after the release.
  for (genvar unit = 0; unit < CU_ALU_UNITS; unit++) begin : g_alu_unit
    a_early_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        alu_early_free_c[unit] |=> !cu_release_c[CU_ALU_BASE+unit] ##1
                                   cu_release_c[CU_ALU_BASE+unit]);
  end

endmodule
