// ============================================================================
// oc_opcoll.sv : register file and eight collector units
// ============================================================================

module oc_opcoll
  import oc_pkg::*;
  import oc_collect_pkg::*;
#(
    // The collector keeps no per-warp state; the parameter keeps the common port list.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned WARP_SLOTS = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic           [ OC_CTA_SLOTS-1:0]                    lc_all_kill_l,
    input  logic                                                  is_co_issue_valid_i,
    input  oc_issue_t                                             is_co_issue_i,
    output logic           [OC_CU_CLASSES-1:0][OC_CU_COUNT_W-1:0] co_is_freed_c,
    output logic                                                  co_is_reads_done_valid_c,
    output oc_reads_done_t                                        co_is_reads_done_c,
    output logic                                                  co_alu_req_valid_c,
    output oc_alu_req_t                                           co_alu_req_c,
    output logic                                                  co_sfu_req_valid_c,
    output oc_sfu_req_t                                           co_sfu_req_c,
    input  logic                                                  sfu_co_req_ready_c,
    output logic                                                  co_var_req_valid_c,
    output oc_var_req_t                                           co_var_req_c,
    input  logic                                                  var_co_req_ready_c,
    output logic                                                  co_lsu_req_valid_c,
    output oc_lsu_req_t                                           co_lsu_req_c,
    output logic                                                  co_lsu_req_killed_c,
    input  logic                                                  lsu_co_req_ready_c,
    input  logic           [  OC_RF_BANKS-1:0]                    wb_rf_wr_valid_w,
    input  logic           [  OC_RF_BANKS-1:0][  OC_RF_ROW_W-1:0] wb_rf_wr_row_w,
    input  oc_lane_mask_t  [  OC_RF_BANKS-1:0]                    wb_rf_wr_mask_w,
    input  oc_warp_data_t  [  OC_RF_BANKS-1:0]                    wb_rf_wr_data_w
);

  // ==========================================================================
  // Unit allocation
  // ==========================================================================

  logic [    CU_UNITS-1:0]                   cu_busy_q;
  logic [    CU_UNITS-1:0]                   cu_finish_c;
  logic [    CU_UNITS-1:0]                   cu_ready_c;
  logic [CU_ALU_UNITS-1:0]                   alu_ready_d;
  logic [CU_ALU_UNITS-1:0]                   alu_landing_q;
  logic [CU_ALU_UNITS-1:0]                   alu_first_next_c;
  logic [    CU_UNITS-1:0]                   alloc_hit_i;
  logic                                      alloc_valid_i;
  logic [   CU_UNIT_W-1:0]                   alloc_unit_i;
  logic [    CU_SLOTS-1:0]                   alloc_need_i;
  logic [    CU_SLOTS-1:0][OC_RF_BANK_W-1:0] alloc_bank_i;
  logic [    CU_SLOTS-1:0][ OC_RF_ROW_W-1:0] alloc_row_i;

  oc_collect_alloc u_alloc (
      .is_co_issue_valid_i(is_co_issue_valid_i),
      .is_co_issue_i      (is_co_issue_i),
      .cu_busy_q          (cu_busy_q),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_unit_i       (alloc_unit_i),
      .alloc_hit_i        (alloc_hit_i),
      .alloc_need_i       (alloc_need_i),
      .alloc_bank_i       (alloc_bank_i),
      .alloc_row_i        (alloc_row_i)
  );

  // ==========================================================================
  // Register-file banks and read arbitration
  // ==========================================================================

  logic          [OC_RF_BANKS-1:0]                  co_rf_rd_en_c;
  logic          [OC_RF_BANKS-1:0][OC_RF_ROW_W-1:0] co_rf_rd_row_c;
  oc_warp_data_t [OC_RF_BANKS-1:0]                  rf_co_rd_data_c;
  logic          [   CU_UNITS-1:0][   CU_SLOTS-1:0] land_c;
  logic          [   CU_UNITS-1:0]                  reads_busy_c;
  logic          [   CU_UNITS-1:0]                  reads_busy_d;
  logic          [   CU_UNITS-1:0]                  reads_done_c;

  oc_bank_arb #(
      .UNITS       (CU_UNITS),
      .SLOTS       (CU_SLOTS),
      .NARROW_SLOTS(CU_NARROW_SLOTS),
      .WIDE_UNITS  (CU_WIDE_UNITS),
      .BANKS       (OC_RF_BANKS),
      .BANK_W      (OC_RF_BANK_W),
      .ROW_W       (OC_RF_ROW_W)
  ) u_bank_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid_i (alloc_valid_i),
      .alloc_unit_i  (alloc_unit_i),
      .alloc_need_i  (alloc_need_i),
      .alloc_bank_i  (alloc_bank_i),
      .alloc_row_i   (alloc_row_i),
      .co_rf_rd_en_c (co_rf_rd_en_c),
      .co_rf_rd_row_c(co_rf_rd_row_c),
      .land_c        (land_c),
      .reads_busy_c  (reads_busy_c),
      .reads_busy_d  (reads_busy_d),
      .reads_done_c  (reads_done_c)
  );

  for (genvar bank = 0; bank < OC_RF_BANKS; bank++) begin : g_bank
    oc_rf_bank u_rf_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .co_rf_rd_en_c  (co_rf_rd_en_c[bank]),
        .co_rf_rd_row_c (co_rf_rd_row_c[bank]),
        .rf_co_rd_data_c(rf_co_rd_data_c[bank]),
        .wb_rf_wr_en_w  (wb_rf_wr_valid_w[bank]),
        .wb_rf_wr_row_w (wb_rf_wr_row_w[bank]),
        .wb_rf_wr_mask_w(wb_rf_wr_mask_w[bank]),
        .wb_rf_wr_data_w(wb_rf_wr_data_w[bank])
    );
  end

  // ==========================================================================
  // Collector units
  // ==========================================================================

  oc_issue_t     [CU_UNITS-1:0]               cu_issue_q;
  oc_warp_data_t [CU_UNITS-1:0][CU_SLOTS-1:0] cu_operand_q;

  for (genvar unit = 0; unit < CU_UNITS; unit++) begin : g_unit
    localparam int unsigned UNIT_SLOTS = CU_WIDE_UNITS[unit] ? CU_SLOTS : CU_NARROW_SLOTS;

    oc_collector_unit #(
        .SLOTS(UNIT_SLOTS)
    ) u_unit (
        .clk            (clk),
        .rst_n          (rst_n),
        .alloc_valid_i  (alloc_hit_i[unit]),
        .alloc_issue_i  (is_co_issue_i),
        .alloc_bank_i   (alloc_bank_i[UNIT_SLOTS-1:0]),
        .land_c         (land_c[unit][UNIT_SLOTS-1:0]),
        .rf_co_rd_data_c(rf_co_rd_data_c),
        .issue_q        (cu_issue_q[unit]),
        .operand_q      (cu_operand_q[unit][UNIT_SLOTS-1:0])
    );

    // Narrow units have no high words.
    if (UNIT_SLOTS < CU_SLOTS) begin : g_narrow
      assign cu_operand_q[unit][CU_SLOTS-1:UNIT_SLOTS] = '0;
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  oc_dispatch u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .lc_all_kill_l      (lc_all_kill_l),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_unit_i       (alloc_unit_i),
      .cu_busy_q          (cu_busy_q),
      .cu_ready_c         (cu_ready_c),
      .cu_issue_q         (cu_issue_q),
      .cu_operand_q       (cu_operand_q),
      .alu_ready_d        (alu_ready_d),
      .alu_landing_q      (alu_landing_q),
      .cu_finish_c        (cu_finish_c),
      .alu_first_next_c   (alu_first_next_c),
      .co_alu_req_valid_c (co_alu_req_valid_c),
      .co_alu_req_c       (co_alu_req_c),
      .co_sfu_req_valid_c (co_sfu_req_valid_c),
      .co_sfu_req_c       (co_sfu_req_c),
      .sfu_co_req_ready_c (sfu_co_req_ready_c),
      .co_var_req_valid_c (co_var_req_valid_c),
      .co_var_req_c       (co_var_req_c),
      .var_co_req_ready_c (var_co_req_ready_c),
      .co_lsu_req_valid_c (co_lsu_req_valid_c),
      .co_lsu_req_c       (co_lsu_req_c),
      .co_lsu_req_killed_c(co_lsu_req_killed_c),
      .lsu_co_req_ready_c (lsu_co_req_ready_c)
  );

  // ==========================================================================
  // Reads-done reports, unit release and units freed
  // ==========================================================================

  oc_collect_release u_release (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .alloc_hit_i             (alloc_hit_i),
      .reads_busy_c            (reads_busy_c),
      .reads_busy_d            (reads_busy_d),
      .reads_done_c            (reads_done_c),
      .cu_issue_q              (cu_issue_q),
      .cu_finish_c             (cu_finish_c),
      .alu_first_next_c        (alu_first_next_c),
      .cu_busy_q               (cu_busy_q),
      .cu_ready_c              (cu_ready_c),
      .alu_ready_d             (alu_ready_d),
      .alu_landing_q           (alu_landing_q),
      .co_is_freed_c           (co_is_freed_c),
      .co_is_reads_done_valid_c(co_is_reads_done_valid_c),
      .co_is_reads_done_c      (co_is_reads_done_c)
  );

endmodule
