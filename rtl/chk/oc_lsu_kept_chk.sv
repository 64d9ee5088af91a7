// ============================================================================
// oc_lsu_kept_chk.sv : kept instructions of a killed CTA pass live work
// ============================================================================

module oc_lsu_kept_chk
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    // free cycles of the kept engine a kept instruction may wait in one place
    parameter int unsigned STAGE_BOUND  = 6,
    // cycles the kept engine may hold one step while the L1 and returns have room
    parameter int unsigned STEP_BOUND   = 6
) (
    // The checker watches whole packets and checks only some fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           clk,
    input logic                           rst_n,
    input logic        [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input oc_rec_t     [OC_CTA_SLOTS-1:0] rec_l,
    input logic        [NUM_SUBCORES-1:0] sc_lsu_req_valid_c,
    input logic        [NUM_SUBCORES-1:0] port_valid_c,
    input logic        [NUM_SUBCORES-1:0] ret_arb_kill_ok_m0,
    input oc_lsu_req_t [NUM_SUBCORES-1:0] sc_lsu_req_c,
    input logic        [NUM_SUBCORES-1:0] lsu_sc_req_ready_m0,
    input logic                           arb_agu_valid_m1,
    input oc_lsu_acc_t                    arb_agu_m1,
    input logic                           arb_kp_valid_m1,
    input oc_lsu_acc_t                    arb_kp_m1,
    input logic                           agu_side_m2,
    input oc_lsu_id_t                     agu_id_m2,
    input logic                           co_load_side_m2,
    input logic                           kp_busy,
    input logic                           kp_step,
    input logic                           kp_ldt_want,
    input logic                           kp_ldt_alloc,
    input logic                           ret_ok_m5,
    input logic                           l1_lsu_kept_ready_m1
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_W = $clog2(STAGE_BOUND + STEP_BOUND + 2);

  typedef struct packed {
    oc_sc_t    sc;
    oc_wslot_t wslot;
    oc_seq_t   seq;
  } ident_t;

  function automatic logic side(oc_cta_t cta, oc_sc_t sc, oc_wslot_t wslot, oc_seq_t seq,
                                oc_mem_op_e op, oc_space_e space);
    return oc_lsu_side(lc_all_kill_l[cta], rec_l[cta], sc, wslot, seq, op, space);
  endfunction

  // Cycles in which nothing but the kept engine can hold a kept instruction
  logic free_cycle;

  assign free_cycle = !kp_busy && ret_ok_m5 && l1_lsu_kept_ready_m1;

  // ==========================================================================
  // Places where a kept instruction waits for the kept engine
  // ==========================================================================

  localparam int unsigned PLACES = NUM_SUBCORES + 3;
  localparam int unsigned PLACE_MAIN = NUM_SUBCORES;
  localparam int unsigned PLACE_KEPT = NUM_SUBCORES + 1;
  localparam int unsigned PLACE_AGU = NUM_SUBCORES + 2;

  logic   [PLACES-1:0] held;
  ident_t [PLACES-1:0] ident;

  always_comb begin
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      held[sc] = sc_lsu_req_valid_c[sc] && !lsu_sc_req_ready_m0[sc] && side(
        sc_lsu_req_c[sc].cta,
        oc_sc_t'(sc),
        sc_lsu_req_c[sc].wslot,
        sc_lsu_req_c[sc].seq,
        sc_lsu_req_c[sc].op,
        sc_lsu_req_c[sc].space
      );
      ident[sc] = '{sc: oc_sc_t'(sc), wslot: sc_lsu_req_c[sc].wslot, seq: sc_lsu_req_c[sc].seq};
    end
    held[PLACE_MAIN] = arb_agu_valid_m1 && side(
      arb_agu_m1.cta,
      arb_agu_m1.sc,
      arb_agu_m1.wslot,
      arb_agu_m1.seq,
      arb_agu_m1.op,
      arb_agu_m1.space
    );
    ident[PLACE_MAIN] = '{sc: arb_agu_m1.sc, wslot: arb_agu_m1.wslot, seq: arb_agu_m1.seq};
    held[PLACE_KEPT] = arb_kp_valid_m1;
    ident[PLACE_KEPT] = '{sc: arb_kp_m1.sc, wslot: arb_kp_m1.wslot, seq: arb_kp_m1.seq};
    held[PLACE_AGU] = agu_side_m2;
    ident[PLACE_AGU] = '{sc: agu_id_m2.sc, wslot: agu_id_m2.wslot, seq: agu_id_m2.seq};
  end

  // The count restarts whenever another instruction takes the place.
  for (genvar place = 0; place < PLACES; place++) begin : g_place
    logic   [WAIT_W-1:0] wait_q;
    logic                held_q;
    ident_t              ident_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q  <= '0;
        held_q  <= 1'b0;
        ident_q <= '0;
      end else begin
        held_q  <= held[place];
        ident_q <= ident[place];
        if (!held[place] || !held_q || (ident[place] != ident_q)) wait_q <= '0;
        else if (free_cycle && (wait_q <= WAIT_W'(STAGE_BOUND))) wait_q <= wait_q + 1'b1;
      end
    end

    a_kept_stage_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_W'(STAGE_BOUND));
  end

  // ==========================================================================
  // Kept engine
  // ==========================================================================

  // Every step (a retirement, an entered event, a load-table entry or a
  // line taken by the L1) follows the last within the bound.
  logic [WAIT_W-1:0] step_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_wait_q <= '0;
    else if (!kp_busy || kp_step) step_wait_q <= '0;
    else if (ret_ok_m5 && l1_lsu_kept_ready_m1 && (step_wait_q <= WAIT_W'(STEP_BOUND))) begin
      step_wait_q <= step_wait_q + 1'b1;
    end
  end

  a_kept_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) step_wait_q <= WAIT_W'(STEP_BOUND));

  // ---- load-table entry ----
  // Every kept load holds a credit, and its sub-core has a live or kept
  // entry for every credit, so it takes one in the first cycle in which it
  // wants one.
  a_kept_entry :
  assert property (@(posedge clk) disable iff (!rst_n) kp_ldt_want |-> kp_ldt_alloc);

  // ---- return credits at the ports ----
  // A killed CTA's load, fill or atomic waits for a credit only while every
  // credit of its sub-core is held. Live loads hold at most the live ones
  // (oc_lsu_return_chk), so it never waits for live work.
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_port_credit
    a_kill_credit_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid_c[sc] && lc_all_kill_l[sc_lsu_req_c[sc].cta] &&
        (sc_lsu_req_c[sc].op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM}) |->
        sc_lsu_req_valid_c[sc] || !ret_arb_kill_ok_m0[sc]);
  end

  // ---- nothing kept enters the coalescer after the kill ----
  a_kept_off_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !co_load_side_m2);

endmodule
