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
    parameter int unsigned WAIT_BOUND   = 12,
    // cycles a killed CTA's line or pass may wait in one stream stage
    parameter int unsigned STREAM_BOUND = 4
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
    input oc_l1_req_t                       lsu_l1_req_m1,
    input logic                             l1_lsu_kept_ready_m1,
    input logic                             fault_ok_m5,
    input logic                             abort_ready_m5,
    input logic                             at_pick,
    input logic                             kp_pick,
    input logic                             co_l1q_kept_m3,
    input logic                             valid_m4,
    input oc_lsu_beat_t                     beat_m4,
    input logic                             killed_m4,
    input logic                             main_ready_m3,
    input logic                             side_valid,
    input logic                             side_pick,
    input logic                             valid_m5,
    input oc_lsu_out_t                      out_m5,
    input logic                             killed_m5,
    input logic                             retire_m5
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
  // Request stream
  // ==========================================================================

  // A killed CTA's beat that makes no AXI access of its own, a load line, a
  // shared pass or a beat without access other than a global atomic's
  // marker, leaves each stage from the coalescer to the port register within
  // the bound. Only cycles with the kept ready, room for a
  // lane abort, an empty return and a fault, and no exclusive request or
  // kept engine line on the port count. A global store line may wait for
  // live work, because its drain counts from its own write response.
  localparam int unsigned STREAM_W = $clog2(STREAM_BOUND + 2);
  localparam int unsigned STAGES = 4;
  localparam int unsigned STAGE_M3 = 0;
  localparam int unsigned STAGE_M4 = 1;
  localparam int unsigned STAGE_SIDE = 2;
  localparam int unsigned STAGE_M5 = 3;

  logic [STAGES-1:0] stage_waits;
  logic              stream_counted;

  assign stream_counted = l1_lsu_kept_ready_m1 && abort_ready_m5 && ret_ok_m5 && fault_ok_m5 &&
                          !at_pick && !kp_pick;

  assign stage_waits[STAGE_M3] = co_l1q_valid_m3 && co_l1q_kept_m3 && !l1q_co_ready_m3;
  assign stage_waits[STAGE_M4] = valid_m4 && killed_m4 && !beat_m4.gatom &&
                                 !((beat_m4.path == LSU_PATH_GLOBAL) && beat_m4.store) &&
                                 !main_ready_m3;
  assign stage_waits[STAGE_SIDE] = side_valid && !side_pick;
  assign stage_waits[STAGE_M5] = valid_m5 && killed_m5 && (out_m5.path != LSU_PATH_NONE) &&
                                 (out_m5.req.kind != OC_L1_STORE) && !retire_m5;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [STREAM_W-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_q <= '0;
      else if (!stage_waits[stage]) wait_q <= '0;
      else if (stream_counted && (wait_q <= STREAM_W'(STREAM_BOUND))) wait_q <= wait_q + 1'b1;
    end

    a_stream_kill_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= STREAM_W'(STREAM_BOUND));
  end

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
