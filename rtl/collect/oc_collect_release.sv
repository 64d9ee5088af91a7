// ============================================================================
// oc_collect_release.sv : reads-done reports, unit release, units freed
// ============================================================================

module oc_collect_release
  import oc_pkg::*;
  import oc_collect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation, reads and dispatch
    input logic      [    CU_UNITS-1:0] alloc_hit_i,
    input logic      [    CU_UNITS-1:0] reads_busy_c,
    // Only the ALU units' next state is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [    CU_UNITS-1:0] reads_busy_d,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [    CU_UNITS-1:0] reads_done_c,
    // Only the warp slot of each unit is reported.
    /* verilator lint_off UNUSEDSIGNAL */
    input oc_issue_t [    CU_UNITS-1:0] cu_issue_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [    CU_UNITS-1:0] cu_finish_c,
    input logic      [CU_ALU_UNITS-1:0] alu_first_next_c,

    // unit state
    output logic [    CU_UNITS-1:0] cu_busy_q,
    output logic [    CU_UNITS-1:0] cu_ready_c,
    output logic [CU_ALU_UNITS-1:0] alu_ready_d,
    output logic [CU_ALU_UNITS-1:0] alu_landing_q,

    // issue
    output logic           [OC_CU_CLASSES-1:0][OC_CU_COUNT_W-1:0] co_is_freed_c,
    output logic                                                  co_is_reads_done_valid_c,
    output oc_reads_done_t                                        co_is_reads_done_c
);

  logic [     CU_UNITS-1:0]                    cu_busy_d;
  logic [     CU_UNITS-1:0]                    cu_finished_q;
  logic [     CU_UNITS-1:0]                    cu_release_c;
  logic [ CU_ALU_UNITS-1:0]                    alu_early_free_c;
  logic [ CU_ALU_UNITS-1:0]                    alu_reported_q;
  logic [ CU_ALU_UNITS-1:0]                    alu_freed_c;
  logic [OC_CU_CLASSES-1:0][OC_CU_COUNT_W-1:0] freed_q;
  logic [OC_CU_CLASSES-1:0][OC_CU_COUNT_W-1:0] freed_d;

  assign cu_ready_c = cu_busy_q & ~reads_busy_c & ~cu_finished_q;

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

  // ---- ALU units ready in the next cycle ----
  // Dispatch registers its FP32/INT32 pick from this, so the request to the
  // lanes starts at flops.
  logic [CU_ALU_UNITS-1:0] alu_finished_d;

  assign alu_finished_d = (cu_finished_q[CU_ALU_BASE+:CU_ALU_UNITS] |
                           cu_finish_c[CU_ALU_BASE+:CU_ALU_UNITS]) &
                          ~cu_release_c[CU_ALU_BASE+:CU_ALU_UNITS];
  assign alu_ready_d = cu_busy_d[CU_ALU_BASE+:CU_ALU_UNITS] &
                       ~reads_busy_d[CU_ALU_BASE+:CU_ALU_UNITS] & ~alu_finished_d;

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
