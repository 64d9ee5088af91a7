// ============================================================================
// oc_opcoll_chk.sv : collector issue, dispatch and order assertions
// ============================================================================

module oc_opcoll_chk
  import oc_pkg::*;
(
    // The checker watches whole packets and checks only some fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        clk,
    input logic        rst_n,
    input logic        is_co_issue_valid_i,
    input oc_issue_t   is_co_issue_i,
    input logic        alloc_valid_i,
    input logic        co_alu_req_valid_c,
    input oc_alu_req_t co_alu_req_c,
    input logic        co_sfu_req_valid_c,
    input oc_sfu_req_t co_sfu_req_c,
    input logic        sfu_co_req_ready_c,
    input logic        co_var_req_valid_c,
    input oc_var_req_t co_var_req_c,
    input logic        var_co_req_ready_c,
    input logic        co_lsu_req_valid_c,
    input oc_lsu_req_t co_lsu_req_c,
    input logic        lsu_co_req_ready_c
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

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
  a_lsu_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_lsu_req_valid_c && !lsu_co_req_ready_c |=> co_lsu_req_valid_c && $stable(
      co_lsu_req_c
  ));

  // ---- load-store requests leave in issue order ----
  oc_seq_t   [ORDER_DEPTH-1:0] order_seq_q;
  oc_wslot_t [ORDER_DEPTH-1:0] order_wslot_q;
  logic      [    ORDER_W-1:0] order_head_q;
  logic      [    ORDER_W-1:0] order_tail_q;
  logic      [      ORDER_W:0] order_count_q;

  assign issue_lsu = is_co_issue_valid_i && (is_co_issue_i.instr.unit_class == OC_CLASS_LSU);
  assign lsu_fire  = co_lsu_req_valid_c && lsu_co_req_ready_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_seq_q   <= '0;
      order_wslot_q <= '0;
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (issue_lsu) begin
        order_seq_q[order_tail_q]   <= is_co_issue_i.seq;
        order_wslot_q[order_tail_q] <= is_co_issue_i.wslot;
        order_tail_q                <= order_tail_q + 1'b1;
      end
      if (lsu_fire) order_head_q <= order_head_q + 1'b1;
      order_count_q <= order_count_q + (ORDER_W + 1)'(issue_lsu) - (ORDER_W + 1)'(lsu_fire);
    end
  end

  a_lsu_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_fire |-> (order_count_q != '0) && (co_lsu_req_c.seq == order_seq_q[order_head_q]) &&
                   (co_lsu_req_c.wslot == order_wslot_q[order_head_q]));
  a_lsu_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= (ORDER_W + 1)'(2));

endmodule
