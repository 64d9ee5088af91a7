// ============================================================================
// oc_l1_park_chk.sv : park queue and probe read assertions
// ============================================================================

module oc_l1_park_chk
  import oc_pkg::*;
#(
    parameter int unsigned ENTRIES     = 8,
    parameter int unsigned PROBE_DEPTH = 8,
    parameter int unsigned LEAVE_BOUND = 24
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             m2_valid_q,
    input oc_l1_req_t                       m2_req_q,
    input logic                             m2_go,
    input logic                             m2_park,
    input logic                             m2_kill,
    input logic                             m2_wait_write,
    input logic                             m2_kept,
    input logic                             m2_probe,
    input logic                             m2_load_park,
    input logic                             pk_reentry,
    input logic                             pk_store_parked,
    input logic       [$clog2(ENTRIES)-1:0] pk_m2_slot,
    input logic       [$clog2(ENTRIES)-1:0] pk_free_slot,
    input logic       [$clog2(ENTRIES)-1:0] pk_pick_slot,
    input logic       [        ENTRIES-1:0] pk_valid,
    input logic       [        ENTRIES-1:0] pk_leaving,
    input logic                             hold_valid_q,
    input logic                             l1_lsu_rsp_valid_m4,
    input logic                             lsu_l1_rsp_ready_m4,
    input oc_l1_rsp_t                       l1_lsu_rsp_m4,
    input logic                             rsp_pick_probe,
    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic       [    OC_AXI_ID_W-1:0] m_axi_arid,
    input logic                             m_axi_rvalid,
    input logic                             m_axi_rready,
    input logic       [    OC_AXI_ID_W-1:0] m_axi_rid,
    input logic                             m_axi_rlast,
    input logic       [                1:0] m_axi_rresp
);

  localparam int unsigned STAMP_W = 16;
  localparam int unsigned BOUND_W = $clog2(LEAVE_BOUND + 2);
  localparam int unsigned PROBE_PTR_W = $clog2(PROBE_DEPTH);

  // ==========================================================================
  // Mirror of the park queue
  // ==========================================================================

  logic       [ENTRIES-1:0]              mirror_valid_q;
  oc_l1_req_t [ENTRIES-1:0]              mirror_req_q;
  logic       [ENTRIES-1:0][STAMP_W-1:0] mirror_stamp_q;
  logic       [STAMP_W-1:0]              stamp_q;
  logic       [ENTRIES-1:0][BOUND_W-1:0] leave_wait_q;
  logic       [ENTRIES-1:0]              older_same_line;
  logic       [ENTRIES-1:0]              older_store;
  logic                                  fresh_park;
  logic                                  m2_stalled;

  assign fresh_park = m2_park && !pk_reentry;

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      older_same_line[j] = mirror_valid_q[j] && (j != int'(pk_pick_slot))
                        && !(pk_reentry && m2_go && (j == int'(pk_m2_slot)))
                        && (mirror_req_q[j].line == mirror_req_q[pk_pick_slot].line)
                        && (($signed(mirror_stamp_q[j] - mirror_stamp_q[pk_pick_slot])) < 0);
      older_store[j] = mirror_valid_q[j] && (j != int'(pk_pick_slot))
                    && !(pk_reentry && m2_go && (j == int'(pk_m2_slot)))
                    && (mirror_req_q[j].kind == OC_L1_STORE)
                    && (($signed(mirror_stamp_q[j] - mirror_stamp_q[pk_pick_slot])) < 0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_valid_q <= '0;
      stamp_q        <= '0;
    end else begin
      if (pk_reentry && m2_go) mirror_valid_q[pk_m2_slot] <= 1'b0;
      if (fresh_park) begin
        mirror_valid_q[pk_free_slot] <= 1'b1;
        mirror_req_q[pk_free_slot]   <= m2_req_q;
        mirror_stamp_q[pk_free_slot] <= stamp_q;
        stamp_q                      <= stamp_q + STAMP_W'(1);
      end
    end
  end

  // Nothing lost or duplicated: a slot fills only when free and empties only
  // when its request completes in m2.
  a_park_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fresh_park |-> !mirror_valid_q[pk_free_slot]);

  a_park_mirror :
  assert property (@(posedge clk) disable iff (!rst_n) pk_valid == mirror_valid_q);

  // The request that re-enters is the one that parked there.
  a_reentry_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_load_park |=> pk_reentry && (m2_req_q.line == mirror_req_q[pk_m2_slot].line)
      && (m2_req_q.kind == mirror_req_q[pk_m2_slot].kind)
      && (m2_req_q.ldt_idx == mirror_req_q[pk_m2_slot].ldt_idx)
      && (m2_req_q.seq == mirror_req_q[pk_m2_slot].seq)
      && (m2_req_q.cta == mirror_req_q[pk_m2_slot].cta));

  // Per-line order: a live entry re-enters only with no older entry of its
  // line, and a killed CTA's leaving entries go in age order among their own.
  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_load_park && !pk_leaving[pk_pick_slot] |-> older_same_line == '0);

  a_leave_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_load_park && pk_leaving[pk_pick_slot] |-> (older_same_line & pk_leaving) == '0);

  // Stores re-enter in park order, a killed CTA's included.
  a_store_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_load_park && (mirror_req_q[pk_pick_slot].kind == OC_L1_STORE) |-> older_store == '0);

  // A re-entering entry keeps its slot until it completes.
  a_reentry_keeps_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_reentry |-> mirror_valid_q[pk_m2_slot] && pk_valid[pk_m2_slot]);

  a_repark_same_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pk_reentry && m2_park |=> pk_valid[$past(
      pk_m2_slot
  )]);

  // A full queue keeps new global requests out of m2.
  a_full_no_fresh_park :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_park |-> !(&mirror_valid_q));

  // A killed CTA's loads and exclusive accesses never park, kept ones
  // included, and its stores park only from the port behind an older parked
  // store, or for write room.
  a_kept_no_park :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_park && m2_kill |-> (m2_req_q.kind == OC_L1_STORE)
                           && (m2_wait_write || (!pk_reentry && pk_store_parked)));

  a_probe_kept :
  assert property (@(posedge clk) disable iff (!rst_n) m2_go && m2_probe |-> m2_kept);

  // ---- leave bound ----
  // A killed CTA's parked loads, and its parked stores with no older store
  // parked, leave within LEAVE_BOUND cycles in which m2 moves. m2 waits only
  // for m3 and, with a killed CTA's request, for room in the probe queue or
  // the store buffer, which that CTA's own AXI traffic frees.
  assign m2_stalled = m2_valid_q && !m2_go && !m2_park;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_leave
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) leave_wait_q[i] <= '0;
      else if (!pk_leaving[i]) leave_wait_q[i] <= '0;
      else if (!m2_stalled && leave_wait_q[i] != BOUND_W'(LEAVE_BOUND + 1)) begin
        leave_wait_q[i] <= leave_wait_q[i] + BOUND_W'(1);
      end
    end

    a_leave_bound :
    assert property (@(posedge clk) disable iff (!rst_n) leave_wait_q[i] <= BOUND_W'(LEAVE_BOUND));
  end

  // ==========================================================================
  // Probe reads
  // ==========================================================================

  // Every probe read returns one response, to its own target, after its
  // last beat and in the order of the reads.
  logic [PROBE_DEPTH-1:0][OC_LDT_W+OC_LANES-1:0] probe_tgt_q;
  logic [PROBE_DEPTH-1:0]                        probe_err_q;
  logic [  PROBE_PTR_W:0]                        probe_tail_q;
  logic [  PROBE_PTR_W:0]                        probe_sent_q;
  logic [  PROBE_PTR_W:0]                        probe_done_q;
  logic [  PROBE_PTR_W:0]                        probe_head_q;
  logic                                          probe_push;
  logic                                          probe_ar;
  logic                                          probe_last;
  logic                                          probe_rsp;
  logic                                          probe_bad;

  assign probe_push = m2_go && m2_probe;
  assign probe_ar = m_axi_arvalid && m_axi_arready && (m_axi_arid == OC_AXI_ID_PROBE);
  assign probe_last = m_axi_rvalid && m_axi_rready && m_axi_rlast && (m_axi_rid == OC_AXI_ID_PROBE);
  assign probe_rsp = l1_lsu_rsp_valid_m4 && lsu_l1_rsp_ready_m4 && rsp_pick_probe;
  assign probe_bad = m_axi_rvalid && m_axi_rready && (m_axi_rid == OC_AXI_ID_PROBE)
                  && (m_axi_rresp inside {OC_AXI_SLVERR, OC_AXI_DECERR});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_tail_q <= '0;
      probe_sent_q <= '0;
      probe_done_q <= '0;
      probe_head_q <= '0;
      probe_err_q  <= '0;
    end else begin
      if (probe_push) begin
        probe_tgt_q[probe_tail_q[PROBE_PTR_W-1:0]] <= {m2_req_q.ldt_idx, m2_req_q.lanes};
        probe_err_q[probe_tail_q[PROBE_PTR_W-1:0]] <= 1'b0;
        probe_tail_q <= probe_tail_q + 1'b1;
      end
      if (probe_ar) probe_sent_q <= probe_sent_q + 1'b1;
      if (probe_bad) probe_err_q[probe_done_q[PROBE_PTR_W-1:0]] <= 1'b1;
      if (probe_last) probe_done_q <= probe_done_q + 1'b1;
      if (probe_rsp) probe_head_q <= probe_head_q + 1'b1;
    end
  end

  a_probe_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n) probe_ar |-> probe_sent_q != probe_tail_q);

  a_probe_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) probe_last |-> probe_done_q != probe_sent_q);

  a_probe_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) probe_rsp |-> probe_head_q != probe_done_q);

  a_probe_rsp_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_rsp |-> ({l1_lsu_rsp_m4.ldt_idx, l1_lsu_rsp_m4.lanes}
                     == probe_tgt_q[probe_head_q[PROBE_PTR_W-1:0]])
      && (l1_lsu_rsp_m4.err == probe_err_q[probe_head_q[PROBE_PTR_W-1:0]])
      && (l1_lsu_rsp_m4.data == '0));

  // A completed probe is answered: its response is offered until taken.
  a_probe_rsp_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (probe_head_q != probe_done_q) |-> l1_lsu_rsp_valid_m4);

  // ---- coverage ----
  c_park_full :
  cover property (@(posedge clk) disable iff (!rst_n) (&mirror_valid_q) && hold_valid_q);

  c_repark :
  cover property (@(posedge clk) disable iff (!rst_n) pk_reentry && m2_park);

  c_leave :
  cover property (@(posedge clk) disable iff (!rst_n) m2_load_park && pk_leaving[pk_pick_slot]);

  c_probe :
  cover property (@(posedge clk) disable iff (!rst_n) probe_rsp);

endmodule
