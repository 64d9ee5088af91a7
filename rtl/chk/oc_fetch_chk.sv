// ============================================================================
// oc_fetch_chk.sv : fetch handshake and per-warp invariant assertions
// ============================================================================

module oc_fetch_chk
  import oc_pkg::*;
  import oc_fetch_pkg::*;
#(
    parameter int unsigned WARP_SLOTS = 16
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    lc_sc_warp_init_valid_l,
    input oc_wslot_t                               lc_sc_warp_init_wslot_l,
    input oc_pc_t                                  lc_sc_warp_init_pc_l,
    input logic                                    fe_ic_req_valid_f0,
    input oc_ic_req_t                              fe_ic_req_f0,
    input logic                                    ic_fe_req_ready_f0,
    input logic                                    ic_fe_rsp_valid_f1,
    input oc_wslot_t                               ic_fe_rsp_wslot_f1,
    input logic                                    fe_de_bundle_valid_f1,
    input oc_fetch_bundle_t                        fe_de_bundle_f1,
    input logic              [WARP_SLOTS-1:0][1:0] de_fe_ibuf_free_d,
    input logic                                    is_fe_redirect_valid_i,
    input oc_redirect_t                            is_fe_redirect_i,
    input logic                                    sel_load,
    input logic              [WARP_SLOTS-1:0]      sel_grant,
    input oc_fe_warp_state_e [WARP_SLOTS-1:0]      warp_state_q,
    input logic              [WARP_SLOTS-1:0]      warp_flight_q,
    input logic              [WARP_SLOTS-1:0]      warp_killed,
    input logic                                    slot_valid_f2_q,
    input oc_fe_kind_e                             slot_kind_f2,
    input oc_wslot_t                               slot_wslot_f2,
    input logic                                    rsp_bundle,
    input logic                                    rsp_wait_fill
);

  localparam int unsigned IDX_W = $clog2(WARP_SLOTS);

  // ---- cache request handshake ----
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_ic_req_valid_f0 && !ic_fe_req_ready_f0) |=>
      (fe_ic_req_valid_f0 && $stable(
      fe_ic_req_f0
  )));
  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_ic_req_valid_f0 |-> (fe_ic_req_f0.addr[2:0] == '0));

  // ---- responses line up with the slot pipeline ----
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_fe_rsp_valid_f1 == (slot_valid_f2_q && (slot_kind_f2 == OC_FE_KIND_ICACHE)));
  a_rsp_warp :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_fe_rsp_valid_f1 |-> (ic_fe_rsp_wslot_f1 == slot_wslot_f2));

  // ---- bundle shape ----
  a_bundle_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_de_bundle_valid_f1 |-> (fe_de_bundle_f1.count inside {2'd1, 2'd2}));
  a_bundle_cause_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_de_bundle_valid_f1 && (fe_de_bundle_f1.cause != OC_CAUSE_NONE)) |->
      ((fe_de_bundle_f1.count == 2'd1) && (fe_de_bundle_f1.instr == '0)));
  a_nothing_past_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_de_bundle_valid_f1 && (fe_de_bundle_f1.count == 2'd2)) |->
      !oc_is_ctrl(
      oc_opcode_e'(fe_de_bundle_f1.instr[0][OC_INSTR_W-1-:8])
  ));
  a_bundle_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_de_bundle_valid_f1 |->
      (de_fe_ibuf_free_d[fe_de_bundle_f1.wslot[IDX_W-1:0]] >= fe_de_bundle_f1.count));
  a_rsp_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_bundle && rsp_wait_fill));

  // ---- per warp ----
  for (genvar w = 0; w < WARP_SLOTS; w++) begin : g_warp
    logic busy_q;
    logic stopped_q;
    logic expect_valid_q;
    oc_pc_t expect_pc_q;
    logic sel_hit;
    logic bundle_hit;
    logic end_hit;
    logic redir_hit;
    logic init_hit;
    oc_opcode_e last_op;

    assign sel_hit = sel_load && sel_grant[w];
    assign bundle_hit = fe_de_bundle_valid_f1 && (fe_de_bundle_f1.wslot == OC_WSLOT_W'(w));
    assign end_hit = slot_valid_f2_q && (slot_wslot_f2 == OC_WSLOT_W'(w)) && !rsp_bundle;
    assign redir_hit = is_fe_redirect_valid_i && (is_fe_redirect_i.wslot == OC_WSLOT_W'(w));
    assign init_hit = lc_sc_warp_init_valid_l && (lc_sc_warp_init_wslot_l == OC_WSLOT_W'(w));
    assign last_op    = oc_opcode_e'((fe_de_bundle_f1.count == 2'd2) ?
        fe_de_bundle_f1.instr[1][OC_INSTR_W-1-:8] : fe_de_bundle_f1.instr[0][OC_INSTR_W-1-:8]);

    // one fetch from selection to the decode handoff
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) busy_q <= 1'b0;
      else if (sel_hit || bundle_hit || end_hit || warp_killed[w]) busy_q <= sel_hit;
    end

    // after a control instruction or a fault bundle the warp waits for a redirect
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) stopped_q <= 1'b0;
      else if (bundle_hit || redir_hit || init_hit) begin
        stopped_q <= bundle_hit &&
            ((fe_de_bundle_f1.cause != OC_CAUSE_NONE) || oc_is_ctrl(last_op));
      end
    end

    // sequential program order between redirects
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expect_valid_q <= 1'b0;
        expect_pc_q    <= '0;
      end else if (init_hit) begin
        expect_valid_q <= 1'b1;
        expect_pc_q    <= lc_sc_warp_init_pc_l;
      end else if (redir_hit) begin
        expect_valid_q <= 1'b1;
        expect_pc_q    <= is_fe_redirect_i.pc;
      end else if (bundle_hit) begin
        expect_pc_q <= fe_de_bundle_f1.pc + OC_PC_W'(fe_de_bundle_f1.count);
      end
    end

    a_one_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) sel_hit |-> !busy_q);
    a_select_runnable :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel_hit |-> ((warp_state_q[w] inside {OC_FE_RUN, OC_FE_FILL_ERR}) && !warp_killed[w] &&
        (de_fe_ibuf_free_d[w] != '0)));
    a_no_bundle_while_stopped :
    assert property (@(posedge clk) disable iff (!rst_n) bundle_hit |-> !stopped_q);
    a_bundle_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bundle_hit && expect_valid_q) |-> (fe_de_bundle_f1.pc == expect_pc_q));
    a_redirect_when_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        redir_hit |-> ((warp_state_q[w] == OC_FE_WAIT_REDIR) && !warp_flight_q[w]));
  end

endmodule
