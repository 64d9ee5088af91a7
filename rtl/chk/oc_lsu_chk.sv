// ============================================================================
// oc_lsu_chk.sv : load-store unit handshake and table assertions
// ============================================================================

module oc_lsu_chk
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic              [  OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input oc_rec_t           [  OC_CTA_SLOTS-1:0] rec_l,
    input oc_lsu_id_t                             at_id,
    input logic              [  NUM_SUBCORES-1:0] sc_lsu_req_valid_c,
    input logic              [  NUM_SUBCORES-1:0] lsu_sc_req_ready_m0,
    input logic              [  NUM_SUBCORES-1:0] lsu_sc_ld_rsp_valid_m7,
    input oc_ld_rsp_t        [  NUM_SUBCORES-1:0] lsu_sc_ld_rsp_m7,
    input logic              [  NUM_SUBCORES-1:0] sc_lsu_ld_rsp_ready_w,
    input logic              [  NUM_SUBCORES-1:0] lsu_sc_event_valid_m,
    input oc_mem_event_t     [  NUM_SUBCORES-1:0] lsu_sc_event_m,
    input logic                                   lsu_lc_smem_pass_m,
    input logic                                   lsu_l1_req_valid_m1,
    input oc_l1_req_t                             lsu_l1_req_m1,
    input logic                                   l1_lsu_req_ready_m1,
    input logic                                   l1_lsu_kept_ready_m1,
    input logic                                   l1_lsu_rsp_valid_m4,
    input oc_l1_rsp_t                             l1_lsu_rsp_m4,
    input logic                                   lsu_l1_rsp_ready_m4,
    input logic                                   l1_lsu_wr_rsp_valid_a,
    input logic              [   LSU_LDT_ALL-1:0] ldt_busy_q,
    input logic                                   wt_head_valid_a,
    input logic              [  NUM_SUBCORES-1:0] wt_done_lost_a,
    input logic                                   agu_co_valid_m2,
    input logic                                   agu_co_load_m2,
    input oc_lsu_path_e                           agu_co_path_m2,
    input logic                                   ldt_co_free_m2,
    input logic                                   co_ldt_alloc_m2,
    input logic              [      OC_LDT_W-1:0] ldt_co_free_idx_m2,
    input logic                                   l1q_wt_push_m4,
    input logic                                   wt_l1q_ready_m4,
    input logic                                   l1_lsu_atom_rsp_valid_a,
    input logic                                   l1_lsu_atom_wr_rsp_valid_a,
    input logic                                   at_busy,
    input logic                                   at_ret_valid_m4,
    input oc_lsu_gatom_ret_t                      at_ret_m4
);

  // ---- one instruction accepted a cycle ----
  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sc_lsu_req_valid_c & lsu_sc_req_ready_m0
  ));

  // ---- L1 request offered only when taken ----
  // On the kept ready alone, only a killed CTA's request
  a_l1_req_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_l1_req_valid_m1 |-> l1_lsu_req_ready_m1 || l1_lsu_kept_ready_m1);

  a_l1_req_kept_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1 |-> lc_all_kill_l[lsu_l1_req_m1.cta]);

  // ---- L1 request holds until accepted ----
  // A killed CTA's request may be withdrawn.
  a_l1_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1 && !l1_lsu_kept_ready_m1 |=> (lsu_l1_req_valid_m1 && $stable(
      lsu_l1_req_m1
  )) || lc_all_kill_l[$past(
      lsu_l1_req_m1.cta
  )]);

  a_l1_req_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_l1_req_valid_m1 |-> lsu_l1_req_m1.kind inside {OC_L1_LOAD, OC_L1_STORE, OC_L1_SMEM_READ,
                                                           OC_L1_SMEM_WRITE, OC_L1_ATOM_READ,
                                                           OC_L1_ATOM_WRITE});

  a_l1_req_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_l1_req_valid_m1 |-> lsu_l1_req_m1.lanes != '0);

  a_smem_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_lc_smem_pass_m |-> lsu_l1_req_valid_m1 && l1_lsu_kept_ready_m1 &&
                             (lsu_l1_req_m1.kind inside {OC_L1_SMEM_READ, OC_L1_SMEM_WRITE}));

  // ---- responses name live entries ----
  a_rsp_busy_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_lsu_rsp_valid_m4 && lsu_l1_rsp_ready_m4 |-> ldt_busy_q[l1_lsu_rsp_m4.ldt_idx]);

  // Each sub-core holds at most its share of the table in credits, so a load
  // that reaches the coalescer always finds a free entry.
  a_ldt_never_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_co_valid_m2 && agu_co_load_m2 && (agu_co_path_m2 != LSU_PATH_NONE) |-> ldt_co_free_m2);

  a_ldt_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) co_ldt_alloc_m2 |-> !ldt_busy_q[ldt_co_free_idx_m2]);

  // ---- write tracker and store-done queues never overflow ----
  a_wt_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) l1q_wt_push_m4 |-> wt_l1q_ready_m4);

  a_store_done_kept :
  assert property (@(posedge clk) disable iff (!rst_n) wt_done_lost_a == '0);

  a_wr_rsp_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) l1_lsu_wr_rsp_valid_a |-> wt_head_valid_a);

  // ---- global atomic sequencer ----
  // At most one exclusive access is outstanding, and only for the sequencer's
  // own instruction.
  a_atom_rsp_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) l1_lsu_atom_rsp_valid_a |-> at_busy);

  a_atom_wr_rsp_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) l1_lsu_atom_wr_rsp_valid_a |-> at_busy);

  a_atom_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(l1_lsu_atom_rsp_valid_a && l1_lsu_atom_wr_rsp_valid_a));

  // An exclusive request is offered only in a cycle in which the L1 takes
  // it, and a killed CTA's atomic starts none unless its fault could still
  // replace the record.
  a_atom_req_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_l1_req_valid_m1 && (lsu_l1_req_m1.kind inside {OC_L1_ATOM_READ, OC_L1_ATOM_WRITE})
      |-> l1_lsu_req_ready_m1 || (l1_lsu_kept_ready_m1 && lc_all_kill_l[lsu_l1_req_m1.cta]));

  logic at_dead;

  assign at_dead = oc_lsu_dead(
      lc_all_kill_l[at_id.cta], rec_l[at_id.cta], at_id.sc, at_id.wslot, at_id.seq
  );

  a_atom_no_req_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_l1_req_valid_m1 && (lsu_l1_req_m1.kind inside {OC_L1_ATOM_READ, OC_L1_ATOM_WRITE})
      |-> (lsu_l1_req_m1.cta == at_id.cta) && !at_dead);

  a_atom_ret_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_ret_valid_m4 |-> ldt_busy_q[at_ret_m4.ldt_idx] && (at_ret_m4.lanes != '0));

  // ---- nothing transfers in reset ----
  // A reset that is already low at time zero has no falling edge, so the
  // simulator clears the asynchronous-reset flops only at the first clock
  // edge, from random initial values. The reset rules skip that one edge. A
  // reset that falls later sets the flag at its edge and is checked at once.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) reset_seen <= 1'b1;

  // ---- sub-core returns and events ----
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_sc
    a_ld_rsp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        lsu_sc_ld_rsp_valid_m7[sc] && !sc_lsu_ld_rsp_ready_w[sc] |=>
        lsu_sc_ld_rsp_valid_m7[sc] && $stable(
        lsu_sc_ld_rsp_m7[sc]
    ));

    a_event_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        lsu_sc_event_valid_m[sc] |-> lsu_sc_event_m[sc].entered || lsu_sc_event_m[sc].load_done ||
                                     lsu_sc_event_m[sc].store_done);

    a_no_accept_in_reset :
    assert property (@(posedge clk) !rst_n && reset_seen |-> !lsu_sc_req_ready_m0[sc]);

    a_no_return_in_reset :
    assert property (@(posedge clk) !rst_n && reset_seen |-> !lsu_sc_ld_rsp_valid_m7[sc] &&
                                                           !lsu_sc_event_valid_m[sc]);
  end

  a_no_request_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !lsu_l1_req_valid_m1 &&
                                                         !lsu_l1_rsp_ready_m4);

endmodule
