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
    input  logic                                                  lsu_co_req_ready_c,
    input  logic           [  OC_RF_BANKS-1:0]                    wb_rf_wr_valid_w,
    input  logic           [  OC_RF_BANKS-1:0][  OC_RF_ROW_W-1:0] wb_rf_wr_row_w,
    input  oc_lane_mask_t  [  OC_RF_BANKS-1:0]                    wb_rf_wr_mask_w,
    input  oc_warp_data_t  [  OC_RF_BANKS-1:0]                    wb_rf_wr_data_w
);

  // ==========================================================================
  // Unit allocation
  // ==========================================================================

  logic        [     CU_UNITS-1:0]                    cu_busy_q;
  logic        [     CU_UNITS-1:0]                    cu_busy_d;
  logic        [     CU_UNITS-1:0]                    cu_finished_q;
  logic        [     CU_UNITS-1:0]                    cu_finish_c;
  logic        [     CU_UNITS-1:0]                    cu_ready_c;
  logic        [     CU_UNITS-1:0]                    cu_release_c;
  logic        [ CU_ALU_UNITS-1:0]                    alu_landing_q;
  logic        [ CU_ALU_UNITS-1:0]                    alu_first_next_c;
  logic        [ CU_ALU_UNITS-1:0]                    alu_early_free_c;
  logic        [ CU_ALU_UNITS-1:0]                    alu_reported_q;
  logic        [ CU_ALU_UNITS-1:0]                    alu_freed_c;
  logic        [     CU_UNITS-1:0]                    class_units_i;
  logic        [     CU_UNITS-1:0]                    free_units_i;
  logic        [     CU_UNITS-1:0]                    alloc_hit_i;
  logic                                               alloc_valid_i;
  logic        [    CU_UNIT_W-1:0]                    alloc_unit_i;
  logic        [     CU_SLOTS-1:0]                    alloc_need_i;
  oc_rf_addr_t [     CU_SLOTS-1:0]                    alloc_loc_i;
  logic        [     CU_SLOTS-1:0][ OC_RF_BANK_W-1:0] alloc_bank_i;
  logic        [     CU_SLOTS-1:0][  OC_RF_ROW_W-1:0] alloc_row_i;
  logic        [OC_CU_CLASSES-1:0][OC_CU_COUNT_W-1:0] freed_q;
  logic        [OC_CU_CLASSES-1:0][OC_CU_COUNT_W-1:0] freed_d;
  logic                                               no_read_i;

  always_comb begin
    case (is_co_issue_i.instr.unit_class)
      OC_CLASS_ALU: class_units_i = CU_ALU_MASK;
      OC_CLASS_SFU: class_units_i = CU_SFU_MASK;
      OC_CLASS_VAR: class_units_i = CU_VAR_MASK;
      OC_CLASS_LSU: class_units_i = CU_LSU_MASK;
      default:      class_units_i = '0;
    endcase
  end

  // lowest free unit of the class
  assign free_units_i = class_units_i & ~cu_busy_q;

  always_comb begin
    alloc_unit_i = '0;
    for (int unit = CU_UNITS - 1; unit >= 0; unit--) begin
      if (free_units_i[unit]) alloc_unit_i = CU_UNIT_W'(unit);
    end
  end

  assign alloc_valid_i = is_co_issue_valid_i && (free_units_i != '0);

  for (genvar unit = 0; unit < CU_UNITS; unit++) begin : g_alloc_hit
    assign alloc_hit_i[unit] = alloc_valid_i && (alloc_unit_i == CU_UNIT_W'(unit));
  end

  // ---- operand slots ----
  assign no_read_i = (is_co_issue_i.instr.opcode == OC_OP_S2R) ||
                     (is_co_issue_i.instr.opcode == OC_OP_MOVI);

  always_comb begin
    alloc_need_i[SLOT_A]    = is_co_issue_i.instr.ra_rd && !no_read_i;
    alloc_need_i[SLOT_B]    = is_co_issue_i.instr.rb_rd && !no_read_i;
    alloc_need_i[SLOT_C]    = is_co_issue_i.instr.rc_rd && !no_read_i;
    alloc_need_i[SLOT_A_HI] = alloc_need_i[SLOT_A] && is_co_issue_i.instr.pair;
    alloc_need_i[SLOT_B_HI] = alloc_need_i[SLOT_B] && is_co_issue_i.instr.pair;
    alloc_need_i[SLOT_C_HI] = alloc_need_i[SLOT_C] && is_co_issue_i.instr.pair;
    alloc_loc_i[SLOT_A]     = is_co_issue_i.ra_loc;
    alloc_loc_i[SLOT_B]     = is_co_issue_i.rb_loc;
    alloc_loc_i[SLOT_C]     = is_co_issue_i.rc_loc;
    alloc_loc_i[SLOT_A_HI]  = oc_rf_pair_hi(is_co_issue_i.ra_loc);
    alloc_loc_i[SLOT_B_HI]  = oc_rf_pair_hi(is_co_issue_i.rb_loc);
    alloc_loc_i[SLOT_C_HI]  = oc_rf_pair_hi(is_co_issue_i.rc_loc);
    for (int slot = 0; slot < CU_SLOTS; slot++) begin
      alloc_bank_i[slot] = alloc_loc_i[slot].bank;
      alloc_row_i[slot]  = alloc_loc_i[slot].row;
    end
  end

  // ==========================================================================
  // Register-file banks and read arbitration
  // ==========================================================================

  logic          [OC_RF_BANKS-1:0]                  co_rf_rd_en_c;
  logic          [OC_RF_BANKS-1:0][OC_RF_ROW_W-1:0] co_rf_rd_row_c;
  oc_warp_data_t [OC_RF_BANKS-1:0]                  rf_co_rd_data_c;
  logic          [   CU_UNITS-1:0][   CU_SLOTS-1:0] land_c;
  logic          [   CU_UNITS-1:0]                  reads_busy_c;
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

    oc_issue_t                      issue_q;
    oc_warp_data_t [UNIT_SLOTS-1:0] operand_q;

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
        .issue_q        (issue_q),
        .operand_q      (operand_q)
    );

    assign cu_issue_q[unit] = issue_q;
    for (genvar slot = 0; slot < CU_SLOTS; slot++) begin : g_slot
      if (slot < UNIT_SLOTS) begin : g_used
        assign cu_operand_q[unit][slot] = operand_q[slot];
      end else begin : g_unused
        assign cu_operand_q[unit][slot] = '0;
      end
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  assign cu_ready_c = cu_busy_q & ~reads_busy_c & ~cu_finished_q;

  oc_dispatch u_dispatch (
      .clk               (clk),
      .rst_n             (rst_n),
      .lc_all_kill_l     (lc_all_kill_l),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_unit_i      (alloc_unit_i),
      .cu_busy_q         (cu_busy_q),
      .cu_ready_c        (cu_ready_c),
      .cu_issue_q        (cu_issue_q),
      .cu_operand_q      (cu_operand_q),
      .alu_landing_q     (alu_landing_q),
      .cu_finish_c       (cu_finish_c),
      .alu_first_next_c  (alu_first_next_c),
      .co_alu_req_valid_c(co_alu_req_valid_c),
      .co_alu_req_c      (co_alu_req_c),
      .co_sfu_req_valid_c(co_sfu_req_valid_c),
      .co_sfu_req_c      (co_sfu_req_c),
      .sfu_co_req_ready_c(sfu_co_req_ready_c),
      .co_var_req_valid_c(co_var_req_valid_c),
      .co_var_req_c      (co_var_req_c),
      .var_co_req_ready_c(var_co_req_ready_c),
      .co_lsu_req_valid_c(co_lsu_req_valid_c),
      .co_lsu_req_c      (co_lsu_req_c),
      .lsu_co_req_ready_c(lsu_co_req_ready_c)
  );

  // ==========================================================================
  // Reads complete, one report per cycle
  // ==========================================================================

  logic [CU_UNITS-1:0] done_pend_q;
  logic [CU_UNITS-1:0] done_report_c;

  oc_rr_arb #(
      .N(CU_UNITS)
  ) u_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (done_pend_q),
      .advance(1'b1),
      .grant  (done_report_c)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_pend_q <= '0;
    else done_pend_q <= (done_pend_q & ~done_report_c) | reads_done_c;
  end

  assign co_is_reads_done_valid_c = (done_pend_q != '0);

  always_comb begin
    co_is_reads_done_c = '0;
    for (int unit = 0; unit < CU_UNITS; unit++) begin
      if (done_report_c[unit]) co_is_reads_done_c.wslot = cu_issue_q[unit].wslot;
    end
  end

  // ==========================================================================
  // Unit release and units freed per class
  // ==========================================================================

  // A unit is released after its last chunk and once its reads-done report
  // has gone out, so a report is never lost to a reallocation.
  assign cu_release_c = cu_busy_q & (cu_finished_q | cu_finish_c) & ~(done_pend_q & ~done_report_c);
  assign cu_busy_d = (cu_busy_q & ~cu_release_c) | alloc_hit_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cu_busy_q     <= '0;
      cu_finished_q <= '0;
    end else begin
      cu_busy_q     <= cu_busy_d;
      cu_finished_q <= (cu_finished_q | cu_finish_c) & ~cu_release_c;
    end
  end

  // ---- early report of ALU units ----
  // An ALU unit whose first half leaves in the next cycle, and whose
  // reads-done report is out, is reported freed now. It is released two
  // cycles later, in time for the earliest issue that the report allows to
  // reach the collector. Any other unit is reported after its release.
  logic [CU_ALU_UNITS-1:0] alu_release_c;

  assign alu_release_c = cu_release_c[CU_ALU_BASE+:CU_ALU_UNITS];
  assign alu_early_free_c = alu_first_next_c &
                            ~(done_pend_q[CU_ALU_BASE+:CU_ALU_UNITS] &
                              ~done_report_c[CU_ALU_BASE+:CU_ALU_UNITS]);
  assign alu_freed_c = (alu_release_c & ~alu_reported_q) | alu_early_free_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_landing_q  <= '0;
      alu_reported_q <= '0;
    end else begin
      alu_landing_q  <= reads_done_c[CU_ALU_BASE+:CU_ALU_UNITS];
      alu_reported_q <= (alu_reported_q | alu_early_free_c) & ~alu_release_c;
    end
  end

  always_comb begin
    freed_d               = '0;
    freed_d[CU_CLASS_ALU] = OC_CU_COUNT_W'($countones(alu_freed_c));
    freed_d[CU_CLASS_SFU] = OC_CU_COUNT_W'($countones(CU_SFU_MASK & cu_release_c));
    freed_d[CU_CLASS_VAR] = OC_CU_COUNT_W'($countones(CU_VAR_MASK & cu_release_c));
    freed_d[CU_CLASS_LSU] = OC_CU_COUNT_W'($countones(CU_LSU_MASK & cu_release_c));
  end

  // Every unit is reported freed in the first cycle after reset, which gives
  // issue its starting credit without a copy of the class sizes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q               <= '0;
      freed_q[CU_CLASS_ALU] <= OC_CU_COUNT_W'($countones(CU_ALU_MASK));
      freed_q[CU_CLASS_SFU] <= OC_CU_COUNT_W'($countones(CU_SFU_MASK));
      freed_q[CU_CLASS_VAR] <= OC_CU_COUNT_W'($countones(CU_VAR_MASK));
      freed_q[CU_CLASS_LSU] <= OC_CU_COUNT_W'($countones(CU_LSU_MASK));
    end else begin
      freed_q <= freed_d;
    end
  end

  assign co_is_freed_c = freed_q;

endmodule
