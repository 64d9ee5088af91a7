// ============================================================================
// oc_opcoll_chk.sv : collector issue, dispatch and order assertions
// ============================================================================

module oc_opcoll_chk
  import oc_pkg::*;
  import oc_collect_pkg::*;
(
    // The checker watches whole packets and checks only some fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           clk,
    input logic                           rst_n,
    input logic        [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input logic        [    CU_UNITS-1:0] cu_ready_c,
    input logic        [CU_ALU_UNITS-1:0] alu_ready_q,
    input oc_issue_t   [    CU_UNITS-1:0] cu_issue_q,
    input logic                           is_co_issue_valid_i,
    input oc_issue_t                      is_co_issue_i,
    input logic                           alloc_valid_i,
    input logic                           co_alu_req_valid_c,
    input oc_alu_req_t                    co_alu_req_c,
    input logic                           co_sfu_req_valid_c,
    input oc_sfu_req_t                    co_sfu_req_c,
    input logic                           sfu_co_req_ready_c,
    input logic                           co_var_req_valid_c,
    input oc_var_req_t                    co_var_req_c,
    input logic                           var_co_req_ready_c,
    input logic                           co_lsu_req_valid_c,
    input oc_lsu_req_t                    co_lsu_req_c,
    input logic                           co_lsu_req_killed_c,
    input logic                           lsu_co_req_ready_c
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic issue_lsu;
  logic lsu_fire;

  // ---- issue ----
  a_issue_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_co_issue_valid_i |-> (is_co_issue_i.instr.unit_class != OC_CLASS_CTRL));
  a_issue_taken :
  assert property (@(posedge clk) disable iff (!rst_n) is_co_issue_valid_i |-> alloc_valid_i);
  a_issue_pair_var :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_co_issue_valid_i && is_co_issue_i.instr.pair |-> is_co_issue_i.instr.unit_class == OC_CLASS_VAR);

  // ---- ALU pick registered a cycle ahead ----
  a_alu_ready_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_ready_q == cu_ready_c[CU_ALU_BASE+:CU_ALU_UNITS]);

  // ---- ALU halves back to back ----
  a_alu_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_alu_req_valid_c && !co_alu_req_c.half |=> co_alu_req_valid_c && co_alu_req_c.half &&
                                                   (co_alu_req_c.tag == $past(
      co_alu_req_c.tag
  )));
  a_alu_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_alu_req_valid_c && co_alu_req_c.half |-> $past(
      co_alu_req_valid_c && !co_alu_req_c.half
  ));
  a_alu_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_alu_req_valid_c |-> (co_alu_req_c.last == co_alu_req_c.half));

  // ---- valid holds its payload until accepted ----
  a_sfu_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_sfu_req_valid_c && !sfu_co_req_ready_c |=> co_sfu_req_valid_c && $stable(
      co_sfu_req_c
  ));
  a_var_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_var_req_valid_c && !var_co_req_ready_c |=> co_var_req_valid_c && $stable(
      co_var_req_c
  ));
  // A killed CTA's instruction may take the place of a waiting live one.
  a_lsu_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_lsu_req_valid_c && !lsu_co_req_ready_c |=> co_lsu_req_valid_c &&
                                                     ($stable(
      co_lsu_req_c
  ) || lc_all_kill_l[co_lsu_req_c.cta]));

  // ---- load-store requests leave in issue order ----
  // Entry 0 is the older of the two instructions in the load-store units.
  // Only a killed CTA's instruction leaves ahead of a live one.
  oc_seq_t   [1:0] order_seq_q;
  oc_wslot_t [1:0] order_wslot_q;
  oc_cta_t   [1:0] order_cta_q;
  logic      [1:0] order_valid_q;
  logic      [1:0] order_match;
  logic            fire_head;
  logic            fire_pass;
  logic      [1:0] left_valid;
  oc_seq_t   [1:0] left_seq;
  oc_wslot_t [1:0] left_wslot;
  oc_cta_t   [1:0] left_cta;

  assign issue_lsu = is_co_issue_valid_i && (is_co_issue_i.instr.unit_class == OC_CLASS_LSU);
  assign lsu_fire  = co_lsu_req_valid_c && lsu_co_req_ready_c;

  for (genvar entry = 0; entry < 2; entry++) begin : g_match
    assign order_match[entry] = order_valid_q[entry] &&
                                (co_lsu_req_c.seq == order_seq_q[entry]) &&
                                (co_lsu_req_c.wslot == order_wslot_q[entry]);
  end

  assign fire_head = lsu_fire && order_match[0];
  assign fire_pass = lsu_fire && !order_match[0] && order_match[1];

  // ---- entries after the fire, then the issue ----
  always_comb begin
    left_valid = order_valid_q;
    left_seq   = order_seq_q;
    left_wslot = order_wslot_q;
    left_cta   = order_cta_q;
    if (fire_head) begin
      left_valid = {1'b0, order_valid_q[1]};
      left_seq[0] = order_seq_q[1];
      left_wslot[0] = order_wslot_q[1];
      left_cta[0] = order_cta_q[1];
    end else if (fire_pass) begin
      left_valid[1] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid_q <= '0;
      order_seq_q   <= '0;
      order_wslot_q <= '0;
      order_cta_q   <= '0;
    end else begin
      order_valid_q <= left_valid;
      order_seq_q   <= left_seq;
      order_wslot_q <= left_wslot;
      order_cta_q   <= left_cta;
      if (issue_lsu) begin
        order_valid_q[left_valid[0]] <= 1'b1;
        order_seq_q[left_valid[0]]   <= is_co_issue_i.seq;
        order_wslot_q[left_valid[0]] <= is_co_issue_i.wslot;
        order_cta_q[left_valid[0]]   <= is_co_issue_i.cta;
      end
    end
  end

  a_lsu_order :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_fire |-> fire_head || fire_pass);

  // the port's order flag names the kill of the presented request
  a_lsu_killed_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   co_lsu_req_valid_c |-> (co_lsu_req_killed_c == lc_all_kill_l[co_lsu_req_c.cta]));
  a_lsu_pass_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_pass |-> lc_all_kill_l[order_cta_q[1]] && !lc_all_kill_l[order_cta_q[0]] &&
                    (order_wslot_q[1] != order_wslot_q[0]));
  a_lsu_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_lsu && (left_valid == 2'b11)));

  // ---- a killed instruction never waits for a live one ----
  // A ready younger instruction of a killed CTA is offered at once when the
  // older one is live.
  logic younger_ready;

  always_comb begin
    younger_ready = 1'b0;
    for (int unit = CU_LSU_BASE; unit < CU_LSU_BASE + 2; unit++) begin
      younger_ready |= cu_ready_c[unit] && (cu_issue_q[unit].seq == order_seq_q[1]) &&
                       (cu_issue_q[unit].wslot == order_wslot_q[1]);
    end
  end

  a_lsu_killed_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_valid_q[1] && lc_all_kill_l[order_cta_q[1]] && !lc_all_kill_l[order_cta_q[0]] &&
      younger_ready |-> co_lsu_req_valid_c && order_match[1]);

endmodule
