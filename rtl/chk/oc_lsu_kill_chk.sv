// ============================================================================
// oc_lsu_kill_chk.sv : killed instructions never wait on live work
// ============================================================================

module oc_lsu_kill_chk
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned SOURCES      = 5,
    // cycles a droppable instruction may wait while the return path has room
    parameter int unsigned WAIT_BOUND   = 12
) (
    // The checker watches whole packets and checks only some fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             clk,
    input logic                             rst_n,
    input logic          [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input oc_rec_t       [OC_CTA_SLOTS-1:0] rec_l,
    input logic          [NUM_SUBCORES-1:0] sc_lsu_req_valid_c,
    input oc_lsu_req_t   [NUM_SUBCORES-1:0] sc_lsu_req_c,
    input logic          [NUM_SUBCORES-1:0] lsu_sc_req_ready_m0,
    input logic                             ret_ok_m5,
    input logic          [     SOURCES-1:0] src_dr_valid,
    input oc_lsu_drop_t  [     SOURCES-1:0] src_dr,
    input logic          [     SOURCES-1:0] src_dr_stall,
    input logic          [     SOURCES-1:0] dr_src_fire,
    input logic                             dr_ev_valid,
    input oc_mem_event_t                    dr_ev,
    input logic                             co_dr_valid_m3,
    input oc_lsu_beat_t                     co_l1q_m3,
    input logic                             co_l1q_valid_m3,
    input logic                             l1q_co_ready_m3,
    input logic                             lc_all_cta_cfg_valid_l,
    input oc_cta_t                          lc_all_cta_cfg_slot_l,
    input logic                             agu_valid_m2,
    input oc_lsu_chk_t                      agu_chk_m2,
    input logic                             kp_busy,
    input oc_fault_t                        kp_fault,
    input logic                             lsu_l1_req_valid_m1,
    input oc_l1_req_t                       lsu_l1_req_m1
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_W = $clog2(2 * WAIT_BOUND + 2);

  // ==========================================================================
  // Drop sources
  // ==========================================================================

  // A held source leaves within the bound, counting the cycles in which the
  // return path could take its empty return.
  for (genvar src = 0; src < SOURCES; src++) begin : g_src
    logic [WAIT_W-1:0] wait_q;
    logic              counted;

    assign counted = src_dr_valid[src] && src_dr_stall[src] && !dr_src_fire[src] &&
                     (ret_ok_m5 || !src_dr[src].load);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_q <= '0;
      else if (!src_dr_valid[src] || dr_src_fire[src]) wait_q <= '0;
      else if (counted && (wait_q <= WAIT_W'(WAIT_BOUND))) wait_q <= wait_q + 1'b1;
    end

    a_drop_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_W'(WAIT_BOUND));
  end

  // ---- a retired drop sends an event ----
  a_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n) dr_ev_valid |-> dr_ev.entered || dr_ev.store_done);

  // ==========================================================================
  // Sub-core ports
  // ==========================================================================

  // A request that the kill drops is taken from its port within the bound,
  // whether the stream moves or not.
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_port
    logic [WAIT_W-1:0] wait_q;
    logic              dead;

    assign dead = sc_lsu_req_valid_c[sc] && oc_lsu_dead(
        lc_all_kill_l[sc_lsu_req_c[sc].cta],
        rec_l[sc_lsu_req_c[sc].cta],
        oc_sc_t'(sc),
        sc_lsu_req_c[sc].wslot,
        sc_lsu_req_c[sc].seq
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_q <= '0;
      else if (!dead || lsu_sc_req_ready_m0[sc]) wait_q <= '0;
      else if (ret_ok_m5 && (wait_q <= WAIT_W'(2 * WAIT_BOUND))) wait_q <= wait_q + 1'b1;
    end

    a_port_dead_taken :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_W'(2 * WAIT_BOUND));
  end

  // ==========================================================================
  // Coalescer
  // ==========================================================================

  // A beat that may skip the stream makes no access, and it is offered to
  // the stream as well, so it leaves by whichever path is free first.
  a_skip_no_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_dr_valid_m3 |-> co_l1q_valid_m3 && (co_l1q_m3.path == LSU_PATH_NONE));

  // ==========================================================================
  // Later instructions of a warp with a failed check
  // ==========================================================================

  // Once an instruction that is not dropped fails its check, in m2 or in
  // the kept engine, no later instruction of its warp reaches the L1. The
  // oldest failure of each warp counts until its CTA slot is released or
  // admitted again.
  localparam int unsigned WARPS = NUM_SUBCORES * OC_MAX_WARP_SLOTS;

  typedef logic [$clog2(WARPS)-1:0] warp_idx_t;

  function automatic warp_idx_t warp_of(oc_sc_t sc, oc_wslot_t wslot);
    return warp_idx_t'({sc, wslot});
  endfunction

  function automatic logic earlier(oc_seq_t a, oc_seq_t b);
    oc_seq_t distance;
    distance = b - a;
    return (distance != '0) && !distance[OC_SEQ_W-1];
  endfunction

  logic                        m2_failed;
  logic                        kp_failed;
  logic    [$clog2(WARPS)-1:0] m2_warp;
  logic    [$clog2(WARPS)-1:0] kp_warp;
  logic    [$clog2(WARPS)-1:0] req_warp;
  logic    [        WARPS-1:0] failed_q;
  oc_cta_t [        WARPS-1:0] failed_cta_q;
  oc_seq_t [        WARPS-1:0] failed_seq_q;
  logic    [ OC_CTA_SLOTS-1:0] kill_seen_q;
  logic    [ OC_CTA_SLOTS-1:0] slot_free;

  assign m2_failed = agu_valid_m2 && (agu_chk_m2.cause != OC_CAUSE_NONE) && !oc_lsu_id_dead(
      lc_all_kill_l, rec_l, agu_chk_m2.id
  );
  assign kp_failed = kp_busy && (kp_fault.cause != OC_CAUSE_NONE);
  assign m2_warp = warp_of(agu_chk_m2.id.sc, agu_chk_m2.id.wslot);
  assign kp_warp = warp_of(kp_fault.sc, kp_fault.wslot);
  assign req_warp = warp_of(lsu_l1_req_m1.sc, lsu_l1_req_m1.wslot);

  always_comb begin
    slot_free = kill_seen_q & ~lc_all_kill_l;
    if (lc_all_cta_cfg_valid_l) slot_free[lc_all_cta_cfg_slot_l] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q     <= '0;
      failed_cta_q <= '0;
      failed_seq_q <= '0;
      kill_seen_q  <= '0;
    end else begin
      kill_seen_q <= lc_all_kill_l;
      for (int warp = 0; warp < WARPS; warp++) begin
        if (failed_q[warp] && slot_free[failed_cta_q[warp]]) failed_q[warp] <= 1'b0;
      end
      if (m2_failed && !(failed_q[m2_warp] && (failed_cta_q[m2_warp] == agu_chk_m2.id.cta) &&
                         !earlier(
              agu_chk_m2.id.seq, failed_seq_q[m2_warp]
          ))) begin
        failed_q[m2_warp]     <= 1'b1;
        failed_cta_q[m2_warp] <= agu_chk_m2.id.cta;
        failed_seq_q[m2_warp] <= agu_chk_m2.id.seq;
      end
      if (kp_failed && !(failed_q[kp_warp] && (failed_cta_q[kp_warp] == kp_fault.cta) && !earlier(
              kp_fault.seq, failed_seq_q[kp_warp]
          )) && !(m2_failed && (m2_warp == kp_warp) && earlier(
              agu_chk_m2.id.seq, kp_fault.seq
          ))) begin
        failed_q[kp_warp]     <= 1'b1;
        failed_cta_q[kp_warp] <= kp_fault.cta;
        failed_seq_q[kp_warp] <= kp_fault.seq;
      end
    end
  end

  logic req_after_failure;

  assign req_after_failure = failed_q[req_warp] && (failed_cta_q[req_warp] == lsu_l1_req_m1.cta) &&
                             earlier(
      failed_seq_q[req_warp], lsu_l1_req_m1.seq
  );

  a_no_access_after_check :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_l1_req_valid_m1 |-> !req_after_failure);

endmodule
