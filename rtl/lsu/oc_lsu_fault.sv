// ============================================================================
// oc_lsu_fault.sv : fault port to the launch unit
// ============================================================================

module oc_lsu_fault
  import oc_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    // sources in priority order
    input  logic      wt_fault_fire_a,
    input  oc_fault_t wt_fault_a,
    input  logic      ret_fault_fire_m5,
    input  oc_fault_t ret_fault_m5,
    input  logic      at_fault_valid,
    input  oc_fault_t at_fault,
    output logic      at_fault_ok,
    input  logic      l1q_fault_fire_m5,
    input  oc_fault_t l1q_fault_m5,
    output logic      fault_ok_m5,
    input  logic      kp_fault_fire,
    input  oc_fault_t kp_fault,
    output logic      kp_fault_ok,
    input  logic      co_fault_fire_m3,
    input  oc_fault_t co_dr_flt_m3,
    // launch unit
    output logic      lsu_lc_fault_valid_m,
    output oc_fault_t lsu_lc_fault_m
);

  // Write responses cannot wait, so the tracker wins, then fill errors, then
  // atomic sequence faults, then the check faults of the in-order stream and
  // last those of kept instructions. The drop unit retires one instruction a
  // cycle, so the kept engine and the coalescer never fault together.
  logic at_fault_fire;

  assign at_fault_ok   = !wt_fault_fire_a && !ret_fault_fire_m5;
  assign at_fault_fire = at_fault_valid && at_fault_ok;
  assign fault_ok_m5   = !wt_fault_fire_a && !ret_fault_fire_m5 && !at_fault_valid;
  assign kp_fault_ok   = fault_ok_m5 && !l1q_fault_fire_m5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsu_lc_fault_valid_m <= 1'b0;
      lsu_lc_fault_m       <= '0;
    end else begin
      lsu_lc_fault_valid_m <= wt_fault_fire_a || ret_fault_fire_m5 || at_fault_fire ||
                              l1q_fault_fire_m5 || kp_fault_fire || co_fault_fire_m3;
      if (wt_fault_fire_a) lsu_lc_fault_m <= wt_fault_a;
      else if (ret_fault_fire_m5) lsu_lc_fault_m <= ret_fault_m5;
      else if (at_fault_fire) lsu_lc_fault_m <= at_fault;
      else if (l1q_fault_fire_m5) lsu_lc_fault_m <= l1q_fault_m5;
      else if (kp_fault_fire) lsu_lc_fault_m <= kp_fault;
      else if (co_fault_fire_m3) lsu_lc_fault_m <= co_dr_flt_m3;
    end
  end

endmodule
