// ============================================================================
// oc_lsu_return_chk.sv : return buffer and credit assertions
// ============================================================================

module oc_lsu_return_chk
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned SLICE = 16,
    parameter int unsigned CREDITS = 16,
    parameter int unsigned HELD_MAX = 20,
    parameter int unsigned CREDIT_W = 5,
    parameter int unsigned OUT_CNT_W = 2
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic          [  NUM_SUBCORES-1:0]                arb_ret_credit_take_m0,
    input logic          [  NUM_SUBCORES-1:0]                ret_arb_credit_ok_m0,
    input logic          [  NUM_SUBCORES-1:0]                ret_arb_kill_ok_m0,
    input logic          [  NUM_SUBCORES-1:0]                lsu_sc_ld_rsp_valid_m7,
    input logic          [  NUM_SUBCORES-1:0]                sc_lsu_ld_rsp_ready_w,
    input logic          [  NUM_SUBCORES-1:0][ CREDIT_W-1:0] held_q,
    input logic          [  NUM_SUBCORES-1:0]                empty_push,
    input logic          [  NUM_SUBCORES-1:0]                empty_in_ready,
    input logic          [  NUM_SUBCORES-1:0][ CREDIT_W-1:0] empty_count,
    input logic          [  NUM_SUBCORES-1:0]                empty_pop,
    input logic          [  NUM_SUBCORES-1:0]                out_push,
    input logic          [  NUM_SUBCORES-1:0]                out_in_ready,
    input logic          [  NUM_SUBCORES-1:0][OUT_CNT_W-1:0] out_count,
    input logic          [  NUM_SUBCORES-1:0]                out_pop,
    input logic          [  NUM_SUBCORES-1:0]                room_m6,
    input logic          [  NUM_SUBCORES-1:0]                kill_go_m6,
    input logic          [  NUM_SUBCORES-1:0]                empty_go_m6,
    input logic          [  NUM_SUBCORES-1:0]                empty_valid,
    input logic          [   LSU_LDT_ALL-1:0]                seen_q,
    input logic          [  NUM_SUBCORES-1:0]                go_m6,
    input logic          [  NUM_SUBCORES-1:0]                read_req_m6,
    input logic          [  NUM_SUBCORES-1:0]                read_grant_m6,
    input logic          [  NUM_SUBCORES-1:0]                valid_m7_q,
    input logic                                              read_m6,
    input logic          [      OC_LDT_W-1:0]                read_idx_m6,
    input logic          [   LSU_LDT_ALL-1:0]                done_q,
    input logic          [   LSU_LDT_ALL-1:0]                dead_m6,
    input logic          [   LSU_LDT_ALL-1:0]                done_set_m5,
    input logic          [   LSU_LDT_ALL-1:0]                ret_ldt_free_m6,
    input logic                                              valid_m5_q,
    input logic                                              fault_m5,
    input logic                                              advance_m5,
    input logic                                              write_m5,
    input logic          [      OC_LDT_W-1:0]                idx_m5_q,
    input oc_lane_mask_t                                     write_lanes_m5,
    input oc_lane_mask_t [OC_LDT_ENTRIES-1:0]                have_q
);

  localparam int unsigned WAIT_W = $clog2(NUM_SUBCORES + 1);
  localparam int unsigned TICK_W = 32;
  localparam int unsigned OUT_SLOTS = LSU_RET_DEPTH + 1;
  localparam int unsigned OUT_SLOT_W = $clog2(OUT_SLOTS);

  // A killed CTA's completed load, or any empty return, is picked ahead of
  // every live load that needs the read port, and after only those that
  // became ready before it. Each return ahead of it holds a credit of its
  // sub-core, so it reaches the port within the sub-core's credits plus two
  // cycles after it becomes ready, which for a load is two cycles after the
  // L1 answer of its last line. One cycle is the ready-order queue's. Only
  // cycles in which the sub-core's return queue is empty or hands a return
  // on are counted.
  localparam int unsigned RETURN_WAIT_MAX = CREDITS + LSU_KILL_CREDITS + 2;

  // Kept entries of the sub-cores that are built
  localparam int unsigned KEPT_SC = LSU_LDT_KEPT_SC;
  localparam int unsigned ENTRIES = OC_LDT_ENTRIES + NUM_SUBCORES * KEPT_SC;

  // ---- counted cycles per sub-core ----
  logic [NUM_SUBCORES-1:0]             tick_on;
  logic [NUM_SUBCORES-1:0][TICK_W-1:0] tick_q;

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_tick
    assign tick_on[sc] = (out_count[sc] == '0) || out_pop[sc];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) tick_q[sc] <= '0;
      else if (tick_on[sc]) tick_q[sc] <= tick_q[sc] + 1'b1;
    end
  end

  // ---- completed loads of killed CTAs, from the first cycle they can go ----
  logic [ENTRIES-1:0]             dead_seen_q;
  logic [ENTRIES-1:0][TICK_W-1:0] dead_start_q;
  logic [ENTRIES-1:0][TICK_W-1:0] dead_start;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_dead
    localparam int unsigned SC = (entry < OC_LDT_ENTRIES) ? entry / SLICE :
        (entry - OC_LDT_ENTRIES) / KEPT_SC;

    assign dead_start[entry] = dead_seen_q[entry] ? dead_start_q[entry] : tick_q[SC];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dead_seen_q[entry]  <= 1'b0;
        dead_start_q[entry] <= '0;
      end else begin
        dead_seen_q[entry]  <= done_q[entry] && dead_m6[entry] && !ret_ldt_free_m6[entry];
        dead_start_q[entry] <= dead_start[entry];
      end
    end
  end

  // ---- line data never waits for a sub-core ----
  a_m5_advances :
  assert property (@(posedge clk) disable iff (!rst_n) valid_m5_q && !fault_m5 |-> advance_m5);

  // ---- a lane is merged once per load ----
  a_lane_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_m5 |-> (have_q[idx_m5_q[LSU_LDT_LIVE_W-1:0]] & write_lanes_m5) == '0);

  // ---- each load completes once and returns once ----
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) (done_set_m5 & done_q) == '0);

  a_free_done :
  assert property (@(posedge clk) disable iff (!rst_n) (ret_ldt_free_m6 & ~done_q) == '0);

  a_free_set_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (ret_ldt_free_m6 & done_set_m5) == '0);

  // ---- killed CTAs' loads bypass the read port ----
  a_read_live :
  assert property (@(posedge clk) disable iff (!rst_n) read_m6 |-> !dead_m6[read_idx_m6]);

  a_read_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_grant_m6));

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_sc
    localparam int unsigned KEPT_FIRST = OC_LDT_ENTRIES + sc * KEPT_SC;

    logic [CREDIT_W+1:0] queued;
    logic [SLICE+KEPT_SC-1:0] sc_dead;
    logic [SLICE+KEPT_SC-1:0] sc_seen;
    logic [SLICE+KEPT_SC-1:0] sc_done;

    assign sc_dead = {dead_m6[KEPT_FIRST+:KEPT_SC], dead_m6[sc*SLICE+:SLICE]};
    assign sc_seen = {seen_q[KEPT_FIRST+:KEPT_SC], seen_q[sc*SLICE+:SLICE]};
    assign sc_done = {done_q[KEPT_FIRST+:KEPT_SC], done_q[sc*SLICE+:SLICE]};

    assign queued = (CREDIT_W + 2)'(empty_count[sc]) + (CREDIT_W + 2)'($countones(
        sc_done
    )) + (CREDIT_W + 2)'(valid_m7_q[sc]) + (CREDIT_W + 2)'(out_count[sc]);

    // ---- a kept entry completes only for a killed CTA ----
    // It has no buffer row, so it must leave through the ready order.
    a_kept_dead :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_q[KEPT_FIRST+:KEPT_SC] == dead_m6[KEPT_FIRST+:KEPT_SC]);

    // ---- credits: no overflow, no underflow ----
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[sc] <= CREDIT_W'(HELD_MAX));

    a_credit_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_ret_credit_take_m0[sc] |-> ret_arb_kill_ok_m0[sc]);

    a_credit_live_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        ret_arb_credit_ok_m0[sc] |-> held_q[sc] < CREDIT_W'(CREDITS));

    a_credit_kill_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ret_arb_kill_ok_m0[sc] |-> held_q[sc] == CREDIT_W'(HELD_MAX));

    a_credit_live_share :
    assert property (@(posedge clk) disable iff (!rst_n)
        ret_arb_credit_ok_m0[sc] |-> ret_arb_kill_ok_m0[sc]);

    a_credit_give :
    assert property (@(posedge clk) disable iff (!rst_n)
        lsu_sc_ld_rsp_valid_m7[sc] && sc_lsu_ld_rsp_ready_w[sc] |-> held_q[sc] != '0);

    a_credit_step :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> held_q[sc] == $past(
        held_q[sc]
    ) + CREDIT_W'($past(
        arb_ret_credit_take_m0[sc]
    )) - CREDIT_W'($past(
        lsu_sc_ld_rsp_valid_m7[sc] && sc_lsu_ld_rsp_ready_w[sc]
    )));

    // ---- every queued return holds a credit ----
    a_credit_conserved :
    assert property (@(posedge clk) disable iff (!rst_n) queued <= (CREDIT_W + 2)'(held_q[sc]));

    // ---- a killed CTA's return leaves as soon as its port has room ----
    // A load in the ready order stays killed until it is picked, so the
    // head group always has a return to give.
    a_kill_bypass :
    assert property (@(posedge clk) disable iff (!rst_n)
        room_m6[sc] && ((sc_dead & sc_seen) != '0) |->
        kill_go_m6[sc] || empty_go_m6[sc]);

    a_empty_order :
    assert property (@(posedge clk) disable iff (!rst_n) empty_go_m6[sc] |-> empty_valid[sc]);

    a_kill_stays :
    assert property (@(posedge clk) disable iff (!rst_n) (sc_seen & ~sc_dead) == '0);

    a_kill_no_read :
    assert property (@(posedge clk) disable iff (!rst_n) kill_go_m6[sc] |-> !read_grant_m6[sc]);

    // ---- a completed load with room is read within one round ----
    logic [WAIT_W-1:0] read_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) read_wait_q <= '0;
      else if (read_req_m6[sc] && !read_grant_m6[sc]) read_wait_q <= read_wait_q + 1'b1;
      else read_wait_q <= '0;
    end

    a_read_wait :
    assert property (@(posedge clk) disable iff (!rst_n) read_wait_q < WAIT_W'(NUM_SUBCORES));

    // ---- a killed CTA's return reaches the port in time ----
    logic [TICK_W-1:0] empty_start_q[HELD_MAX];
    logic [CREDIT_W-1:0] empty_wr_q;
    logic [CREDIT_W-1:0] empty_rd_q;
    logic [OUT_SLOTS-1:0] out_check_q;
    logic [TICK_W-1:0] out_start_q[OUT_SLOTS];
    logic [OUT_SLOT_W-1:0] out_wr_q;
    logic [OUT_SLOT_W-1:0] out_rd_q;
    logic [TICK_W-1:0] pick_start;
    logic pick_check;
    logic [TICK_W-1:0] out_wait;

    always_comb begin
      pick_start = empty_start_q[empty_rd_q];
      for (int entry = 0; entry < SLICE; entry++) begin
        if (kill_go_m6[sc] && ret_ldt_free_m6[sc*SLICE+entry])
          pick_start = dead_start[sc*SLICE+entry];
      end
      for (int entry = 0; entry < KEPT_SC; entry++) begin
        if (kill_go_m6[sc] && ret_ldt_free_m6[KEPT_FIRST+entry])
          pick_start = dead_start[KEPT_FIRST+entry];
      end
    end

    assign pick_check = go_m6[sc] && !read_grant_m6[sc];
    assign out_wait   = tick_q[sc] - out_start_q[out_rd_q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        empty_wr_q  <= '0;
        empty_rd_q  <= '0;
        out_wr_q    <= '0;
        out_rd_q    <= '0;
        out_check_q <= '0;
      end else begin
        if (empty_push[sc]) begin
          empty_start_q[empty_wr_q] <= tick_q[sc] + TICK_W'(tick_on[sc]);
          empty_wr_q <= (empty_wr_q == CREDIT_W'(HELD_MAX - 1)) ? '0 : empty_wr_q + 1'b1;
        end
        if (empty_pop[sc])
          empty_rd_q <= (empty_rd_q == CREDIT_W'(HELD_MAX - 1)) ? '0 : empty_rd_q + 1'b1;
        if (go_m6[sc]) begin
          out_check_q[out_wr_q] <= pick_check;
          out_start_q[out_wr_q] <= pick_start;
          out_wr_q <= (out_wr_q == OUT_SLOT_W'(OUT_SLOTS - 1)) ? '0 : out_wr_q + 1'b1;
        end
        if (out_pop[sc])
          out_rd_q <= (out_rd_q == OUT_SLOT_W'(OUT_SLOTS - 1)) ? '0 : out_rd_q + 1'b1;
      end
    end

    a_kill_return_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_pop[sc] && out_check_q[out_rd_q] |-> out_wait <= RETURN_WAIT_MAX)
    else $error("return waited %0d cycles, bound %0d", out_wait, RETURN_WAIT_MAX);

    // ---- queues never overflow ----
    a_empty_room :
    assert property (@(posedge clk) disable iff (!rst_n) empty_push[sc] |-> empty_in_ready[sc]);

    a_out_room :
    assert property (@(posedge clk) disable iff (!rst_n) out_push[sc] |-> out_in_ready[sc]);
  end

endmodule
