// ============================================================================
// oc_icache_miss_chk.sv : miss-entry and refill assertions
// ============================================================================

module oc_icache_miss_chk
  import oc_pkg::*;
  import oc_icache_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic              [OC_IC_ENTRIES-1:0]                    ent_valid_q,
    input oc_line_addr_t     [OC_IC_ENTRIES-1:0]                    ent_line_q,
    input logic              [OC_IC_ENTRIES-1:0]                    ent_sent_q,
    input logic              [OC_IC_ENTRIES-1:0][ OC_IC_BANK_W-1:0] ent_beat_q,
    input logic              [    NUM_PORTS-1:0]                    need_entry,
    input logic              [    NUM_PORTS-1:0][OC_IC_ENTRIES-1:0] free_before,
    input logic              [    NUM_PORTS-1:0][OC_IC_ENTRIES-1:0] alloc_onehot,
    input logic                                                     ic_l1_refill_valid_f1,
    input oc_ic_refill_req_t                                        ic_l1_refill_f1,
    input logic                                                     l1_ic_beat_valid_a,
    input oc_ic_entry_t                                             l1_ic_beat_entry_a,
    input logic                                                     beat_valid_a1_q,
    input oc_ic_entry_t                                             beat_entry_a1,
    input logic                                                     beat_last_a1
);

  // ---- entries: one per line, and one for every allocating lookup ----
  for (genvar e = 0; e < OC_IC_ENTRIES; e++) begin : g_entry
    for (genvar f = e + 1; f < OC_IC_ENTRIES; f++) begin : g_other
      a_line_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ent_valid_q[e] && ent_valid_q[f]) |-> (ent_line_q[e] != ent_line_q[f]));
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_entry_available :
    assert property (@(posedge clk) disable iff (!rst_n) need_entry[p] |-> (free_before[p] != '0));
    a_alloc_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_onehot[p]));
  end

  // ---- refill requests and beats ----
  a_request_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_l1_refill_valid_f1 |-> (ent_valid_q[ic_l1_refill_f1.entry] &&
      (ent_line_q[ic_l1_refill_f1.entry] == ic_l1_refill_f1.line)));
  a_beat_for_sent_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_ic_beat_valid_a |-> (ent_valid_q[l1_ic_beat_entry_a] && ent_sent_q[l1_ic_beat_entry_a]));
  a_last_is_fourth_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_a1_q |-> (beat_last_a1 == (ent_beat_q[beat_entry_a1] == '1)));

endmodule
