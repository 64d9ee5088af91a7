// ============================================================================
// oc_icache_chk.sv : instruction-cache port and array assertions
// ============================================================================

module oc_icache_chk
  import oc_pkg::*;
  import oc_icache_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                accept_en_q,
    input logic              [  NUM_PORTS-1:0]                 fe_ic_req_valid_f0,
    input oc_ic_req_t        [  NUM_PORTS-1:0]                 fe_ic_req_f0,
    input logic              [  NUM_PORTS-1:0]                 ic_fe_req_ready_f0,
    input logic              [  NUM_PORTS-1:0]                 ic_fe_rsp_valid_f1,
    input oc_ic_rsp_t        [  NUM_PORTS-1:0]                 ic_fe_rsp_f1,
    input logic                                                ic_l1_refill_valid_f1,
    input oc_ic_refill_req_t                                   ic_l1_refill_f1,
    input logic                                                l1_ic_refill_ready_a,
    input logic                                                lc_ic_inval_req_l,
    input logic                                                ic_lc_inval_done_f1,
    input logic              [  NUM_PORTS-1:0]                 lk_valid_f1_q,
    input logic              [ OC_IC_MISS_W:0]                 miss_free_f0,
    input logic              [ OC_IC_MISS_W:0]                 room_used_f0,
    input logic              [  NUM_PORTS-1:0][OC_IC_WAYS-1:0] hit_ways_f1,
    input logic              [  NUM_PORTS-1:0]                 hit_f1,
    // lines and banks are compared only between two ports
    /* verilator lint_off UNUSEDSIGNAL */
    input oc_line_addr_t     [  NUM_PORTS-1:0]                 lk_line_f1_q,
    input oc_ic_bank_t       [  NUM_PORTS-1:0]                 lk_bank_f1_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [OC_IC_BANKS-1:0]                 bank_rd_f1,
    input logic              [OC_IC_BANKS-1:0]                 bank_wr_a2,
    input logic              [ OC_IC_SETS-1:0][OC_IC_WAYS-1:0] line_valid_q,
    input logic              [ OC_IC_SETS-1:0][OC_IC_WAYS-1:0] line_pend_q
);

  // ---- no transfer before the ports open ----
  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !accept_en_q |-> (ic_fe_req_ready_f0 == '0));

  // ---- fixed response latency ----
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_rsp_after_accept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (fe_ic_req_valid_f0[p] && ic_fe_req_ready_f0[p]) |-> ##2
        (ic_fe_rsp_valid_f1[p] && (ic_fe_rsp_f1[p].wslot == $past(
        fe_ic_req_f0[p].wslot, 2
    ))));
    a_rsp_only_after_accept :
    assert property (@(posedge clk) disable iff (!rst_n) ic_fe_rsp_valid_f1[p] |-> $past(
        fe_ic_req_valid_f0[p] && ic_fe_req_ready_f0[p], 2
    ));
    a_one_way_hits :
    assert property (@(posedge clk) disable iff (!rst_n) lk_valid_f1_q[p] |-> $onehot0(
        hit_ways_f1[p]
    ));
    a_hit_is_lookup :
    assert property (@(posedge clk) disable iff (!rst_n) hit_f1[p] |-> lk_valid_f1_q[p]);

    // ports that read one bank in one cycle read one line
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_other
      if (q != p) begin : g_pair
        a_bank_one_row :
        assert property (@(posedge clk) disable iff (!rst_n)
            (hit_f1[p] && hit_f1[q] && (lk_bank_f1_q[p] == lk_bank_f1_q[q])) |->
            (lk_line_f1_q[p] == lk_line_f1_q[q]));
      end
    end
  end

  // ---- lookups in f1 always find their miss entries ----
  a_room_covers_f1 :
  assert property (@(posedge clk) disable iff (!rst_n) miss_free_f0 >= room_used_f0);

  // ---- sector banks: a refill write never meets a read ----
  a_bank_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_rd_f1 & bank_wr_a2) == '0);

  // ---- a way with a refill pending is never valid ----
  for (genvar s = 0; s < OC_IC_SETS; s++) begin : g_set
    a_pending_invalid :
    assert property (@(posedge clk) disable iff (!rst_n) (line_pend_q[s] & line_valid_q[s]) == '0);
  end

  // ---- refill request handshake ----
  a_refill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ic_l1_refill_valid_f1 && !l1_ic_refill_ready_a) |=>
      (ic_l1_refill_valid_f1 && $stable(
      ic_l1_refill_f1
  )));

  // ---- invalidate: one done pulse per request ----
  logic inval_done_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inval_done_seen_q <= 1'b0;
    else if (ic_lc_inval_done_f1 || !lc_ic_inval_req_l) inval_done_seen_q <= lc_ic_inval_req_l;
  end

  a_done_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ic_lc_inval_done_f1 |-> lc_ic_inval_req_l);
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) ic_lc_inval_done_f1 |-> !inval_done_seen_q);

endmodule
