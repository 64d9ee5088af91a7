// ============================================================================
// oc_lsu_return_ctrl.sv : load return control
// ============================================================================

module oc_lsu_return_ctrl
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter  int unsigned NUM_SUBCORES = 4,
    localparam int unsigned OUT_CNT_W    = $clog2(LSU_RET_DEPTH + 1)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // L1 line and pass data
    input  logic                                                  l1_lsu_rsp_valid_m4,
    // Shared and line data are both placed by the load-table entry, and the
    // slices take the data.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_l1_rsp_t                                            l1_lsu_rsp_m4,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                  lsu_l1_rsp_ready_m4,
    // load table
    output logic                                                  ret_ldt_valid_m4,
    output logic              [      OC_LDT_W-1:0]                ret_ldt_idx_m4,
    output oc_lane_mask_t                                         ret_ldt_lanes_m4,
    output logic                                                  ret_ldt_err_m4,
    output logic                                                  ret_ldt_decerr_m4,
    input  oc_lsu_ldt_info_t                                      ldt_ret_info_m4,
    input  logic                                                  ldt_ret_last_m4,
    input  oc_lane_mask_t                                         ldt_ret_err_lanes_m4,
    input  logic                                                  ldt_ret_decerr_m4,
    output logic              [   LSU_LDT_ALL-1:0]                ret_ldt_free_m6,
    // Only the CTA, tag and stack flag of a completed load are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_lsu_ldt_info_t  [   LSU_LDT_ALL-1:0]                ldt_ret_info_q,
    // verilator lint_on UNUSEDSIGNAL
    // kill level of every CTA slot
    input  logic              [  OC_CTA_SLOTS-1:0]                lc_all_kill_l,
    // atomic read data and abort
    output logic                                                  ret_co_valid_m5,
    output logic              [      OC_LDT_W-1:0]                ret_co_idx_m5,
    input  logic                                                  co_ret_abort_valid_m3,
    input  logic              [      OC_LDT_W-1:0]                co_ret_abort_idx_m3,
    input  oc_lane_mask_t                                         co_ret_abort_lanes_m3,
    output logic                                                  ret_co_abort_ready_m3,
    // global atomic lane results, whose data the slices take
    input  logic                                                  at_ret_valid_m4,
    // verilator lint_off UNUSEDSIGNAL
    input  oc_lsu_gatom_ret_t                                     at_ret_m4,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                  ret_at_ready_m4,
    // empty returns of instructions without access
    output logic                                                  ret_ok_m5,
    input  logic                                                  l1q_ret_fire_m5,
    input  oc_sc_t                                                l1q_ret_sc_m5,
    // An empty return carries only its tag.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_ld_rsp_t                                            l1q_ret_m5,
    // verilator lint_on UNUSEDSIGNAL
    // bus-error faults
    input  logic                                                  fault_busy_m5,
    output logic                                                  ret_fault_fire_m5,
    output oc_fault_t                                             ret_fault_m5,
    // return credits of the sub-core ports
    input  logic              [  NUM_SUBCORES-1:0]                arb_ret_credit_take_m0,
    output logic              [  NUM_SUBCORES-1:0]                ret_arb_credit_ok_m0,
    output logic              [  NUM_SUBCORES-1:0]                ret_arb_kill_ok_m0,
    // sub-core returns
    output logic              [  NUM_SUBCORES-1:0]                lsu_sc_ld_rsp_valid_m7,
    output oc_lsu_ret_head_t  [  NUM_SUBCORES-1:0]                lsu_sc_ld_rsp_m7,
    input  logic              [  NUM_SUBCORES-1:0]                sc_lsu_ld_rsp_ready_w,
    // load-done events
    output logic              [  NUM_SUBCORES-1:0]                ret_ev_valid_m7,
    output oc_wslot_t         [  NUM_SUBCORES-1:0]                ret_ev_wslot_m7,
    input  logic              [  NUM_SUBCORES-1:0]                ev_ret_pop_m7,
    // slices
    output logic                                                  accept_m4,
    output logic                                                  at_m4,
    output logic                                                  direct_m5_q,
    output oc_lane_mask_t                                         lane_mask_m5,
    output logic                                                  write_m5,
    output logic              [      OC_LDT_W-1:0]                idx_m5_q,
    // Read by the bound checker only.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_lane_mask_t     [OC_LDT_ENTRIES-1:0]                have_q,
    // verilator lint_on UNUSEDSIGNAL
    output logic              [  NUM_SUBCORES-1:0][ OC_LDT_W-1:0] pick_idx_m6,
    input  oc_lane_mask_t     [  NUM_SUBCORES-1:0]                pick_have_m6,
    output logic                                                  read_m6,
    output logic              [      OC_LDT_W-1:0]                read_idx_m6,
    output logic              [  NUM_SUBCORES-1:0]                data_m7_q,
    output logic              [  NUM_SUBCORES-1:0]                out_push,
    output logic              [  NUM_SUBCORES-1:0]                out_pop,
    output logic              [  NUM_SUBCORES-1:0][OUT_CNT_W-1:0] out_count
);

  // ==========================================================================
  // m5 response register
  // ==========================================================================

  logic                            valid_m5_q;
  // The tag of a load is read from the table when its return is picked.
  // verilator lint_off UNUSEDSIGNAL
  oc_lsu_ldt_info_t                info_m5_q;
  // verilator lint_on UNUSEDSIGNAL
  oc_lane_mask_t                   lanes_m5_q;
  logic                            err_m5_q;
  oc_lane_mask_t                   err_lanes_m5_q;
  logic                            decerr_m5_q;
  logic                            last_m5_q;
  logic                            abort_m5_q;

  logic                            stage_ready_m4;
  logic             [OC_LDT_W-1:0] idx_m4;
  oc_lane_mask_t                   lanes_m4;
  logic                            err_m4;

  logic                            advance_m5;
  logic                            fault_m5;

  // Every load holds a return credit of its sub-core and a row of the
  // buffer, so line data never waits for a sub-core and the L1 port stalls
  // only on a fault collision.
  assign fault_m5   = last_m5_q && (err_lanes_m5_q != '0);
  assign advance_m5 = valid_m5_q && (!fault_m5 || !fault_busy_m5);

  // ---- out of reset ----
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // An aborted atomic enters like a response that carries its remaining
  // lanes without data, and it goes ahead of the L1. Global atomic results
  // come next; they carry each lane's own value instead of a line.
  logic nodata_m4;

  assign stage_ready_m4 = live_q && (!valid_m5_q || advance_m5);
  assign ret_co_abort_ready_m3 = stage_ready_m4;
  assign ret_at_ready_m4 = stage_ready_m4 && !co_ret_abort_valid_m3;
  assign at_m4 = !co_ret_abort_valid_m3 && at_ret_valid_m4;
  assign lsu_l1_rsp_ready_m4 = stage_ready_m4 && !co_ret_abort_valid_m3 && !at_ret_valid_m4;
  assign accept_m4 = stage_ready_m4 && (co_ret_abort_valid_m3 || at_ret_valid_m4 || l1_lsu_rsp_valid_m4);
  assign idx_m4 = co_ret_abort_valid_m3 ? co_ret_abort_idx_m3 :
                  at_m4 ? at_ret_m4.ldt_idx : l1_lsu_rsp_m4.ldt_idx;
  assign lanes_m4 = co_ret_abort_valid_m3 ? co_ret_abort_lanes_m3 :
                    at_m4 ? at_ret_m4.lanes : l1_lsu_rsp_m4.lanes;
  assign err_m4 = !co_ret_abort_valid_m3 && !at_m4 && l1_lsu_rsp_m4.err;
  assign nodata_m4 = co_ret_abort_valid_m3 || (at_m4 && !at_ret_m4.write);

  assign ret_ldt_valid_m4 = accept_m4;
  assign ret_ldt_idx_m4 = idx_m4;
  assign ret_ldt_lanes_m4 = lanes_m4;
  assign ret_ldt_err_m4 = err_m4;
  assign ret_ldt_decerr_m4 = l1_lsu_rsp_m4.decerr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m5_q <= 1'b0;
    else if (stage_ready_m4)
      valid_m5_q <= co_ret_abort_valid_m3 || at_ret_valid_m4 || l1_lsu_rsp_valid_m4;
  end

  // Payload is read only while valid_m5_q is set.
  always_ff @(posedge clk) begin
    if (accept_m4) begin
      info_m5_q      <= ldt_ret_info_m4;
      lanes_m5_q     <= lanes_m4;
      err_m5_q       <= err_m4;
      err_lanes_m5_q <= ldt_ret_err_lanes_m4;
      decerr_m5_q    <= ldt_ret_decerr_m4;
      last_m5_q      <= ldt_ret_last_m4;
      abort_m5_q     <= nodata_m4;
      direct_m5_q    <= at_m4;
      idx_m5_q       <= idx_m4;
    end
  end

  // ==========================================================================
  // m5: lane extraction, in the slices
  // ==========================================================================

  // A line with a bus error writes no lane but still counts its lanes.
  assign lane_mask_m5      = (err_m5_q || abort_m5_q) ? '0 : lanes_m5_q;

  // ---- old words of an atomic pass ----
  assign ret_co_valid_m5   = advance_m5 && !abort_m5_q && !direct_m5_q;
  assign ret_co_idx_m5     = idx_m5_q;

  // ---- bus-error fault ----
  assign ret_fault_fire_m5 = advance_m5 && fault_m5;

  always_comb begin
    ret_fault_m5.cta   = info_m5_q.id.cta;
    ret_fault_m5.sc    = info_m5_q.id.sc;
    ret_fault_m5.wslot = info_m5_q.id.wslot;
    ret_fault_m5.seq   = info_m5_q.id.seq;
    ret_fault_m5.pc    = info_m5_q.id.pc;
    ret_fault_m5.cause = decerr_m5_q ? OC_CAUSE_DECERR : OC_CAUSE_SLVERR;
    ret_fault_m5.lanes = err_lanes_m5_q;
  end

  // ==========================================================================
  // m5: line data into the return buffer
  // ==========================================================================

  localparam int unsigned SLICE = OC_LDT_ENTRIES / NUM_SUBCORES;
  localparam int unsigned SLICE_W = $clog2(SLICE);

  // Every return ahead of a killed CTA's return holds a credit, so the cap
  // on live credits keeps the return path's share of the drain bound short.
  localparam int unsigned CREDITS = oc_lsu_live_credits(SLICE);
  localparam int unsigned HELD_MAX = CREDITS + LSU_KILL_CREDITS;
  localparam int unsigned CREDIT_W = $clog2(HELD_MAX + 1);

  // A sub-core picks among its slice and its kept entries.
  localparam int unsigned KEPT_SC = LSU_LDT_KEPT_SC;
  localparam int unsigned PICK = SLICE + KEPT_SC;

  typedef struct packed {
    logic       to_stack;
    oc_wb_tag_t tag;
  } empty_t;

  logic [LSU_LDT_ALL-1:0] done_q;
  logic [LSU_LDT_ALL-1:0] done_set_m5;

  // A kept entry has no buffer row. Its CTA is killed, so it returns no data.
  assign write_m5    = advance_m5 && (lane_mask_m5 != '0) && oc_lsu_ldt_live(idx_m5_q);
  assign done_set_m5 = (advance_m5 && last_m5_q) ? (LSU_LDT_ALL'(1) << idx_m5_q) : '0;

  // The buffer and its written lanes are in the slices. A row is freed only
  // after its last line, so a free and a merge never name one entry in a
  // cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_q <= '0;
    else done_q <= (done_q & ~ret_ldt_free_m6) | done_set_m5;
  end

  // ---- completed loads of killed CTAs ----
  // Their data would be dropped by write-back, so they return without it and
  // never wait for the buffer read port.
  logic [LSU_LDT_ALL-1:0] dead_m6;

  always_comb begin
    for (int entry = 0; entry < LSU_LDT_ALL; entry++) begin
      dead_m6[entry] = done_q[entry] && lc_all_kill_l[ldt_ret_info_q[entry].id.cta];
    end
  end

  // ==========================================================================
  // Empty returns, one queue per sub-core
  // ==========================================================================

  // Every queued return holds a credit of its sub-core, so the queue is as
  // deep as the credits and an empty return never waits for room.
  logic   [NUM_SUBCORES-1:0]               empty_push;
  logic   [NUM_SUBCORES-1:0]               empty_in_ready;
  // Read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic   [NUM_SUBCORES-1:0]               empty_valid;
  // verilator lint_on UNUSEDSIGNAL
  empty_t [NUM_SUBCORES-1:0]               empty_head;
  logic   [NUM_SUBCORES-1:0]               empty_pop;
  empty_t                                  empty_in;
  // Read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic   [NUM_SUBCORES-1:0][CREDIT_W-1:0] empty_count;
  // verilator lint_on UNUSEDSIGNAL

  assign empty_in.to_stack = l1q_ret_m5.to_stack;
  assign empty_in.tag      = l1q_ret_m5.tag;

  always_comb begin
    ret_ok_m5 = 1'b0;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      ret_ok_m5 |= empty_in_ready[sc] && (l1q_ret_sc_m5 == oc_sc_t'(sc));
    end
  end

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_empty
    assign empty_push[sc] = l1q_ret_fire_m5 && (l1q_ret_sc_m5 == oc_sc_t'(sc));

    oc_fifo #(
        .T    (empty_t),
        .DEPTH(HELD_MAX)
    ) u_empty_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (empty_push[sc]),
        .in_ready (empty_in_ready[sc]),
        .in_data  (empty_in),
        .out_valid(empty_valid[sc]),
        .out_ready(empty_pop[sc]),
        .out_data (empty_head[sc]),
        .count    (empty_count[sc])
    );
  end

  // ==========================================================================
  // m6: one return per sub-core with room
  // ==========================================================================

  // Each sub-core picks a completed load of a killed CTA or an empty return,
  // in the order in which they became ready, and otherwise a completed load
  // whose row it must read. Only the last kind goes through the round robin
  // of the read port.
  logic             [NUM_SUBCORES-1:0]           read_req_m6;
  logic             [NUM_SUBCORES-1:0]           read_grant_m6;
  logic             [NUM_SUBCORES-1:0]           room_m6;
  logic             [NUM_SUBCORES-1:0]           empty_go_m6;
  logic             [NUM_SUBCORES-1:0]           kill_go_m6;
  logic             [NUM_SUBCORES-1:0]           go_m6;
  logic             [NUM_SUBCORES-1:0][PICK-1:0] pick_m6;
  logic             [NUM_SUBCORES-1:0]           valid_m7_q;
  oc_lsu_ret_head_t [NUM_SUBCORES-1:0]           rsp_m7_q;

  // ---- order in which killed CTAs' loads and empty returns became ready ----
  // Every cycle in which loads of a killed CTA complete, or become a killed
  // CTA's at a kill, or an empty return is queued, pushes one group. Groups
  // leave oldest first, so a return never waits for one that became ready
  // after it, however many CTAs are killed meanwhile. A load picked from the
  // head group leaves the group, and an empty return follows the loads of
  // its group. Every group holds a credit, so the queue never fills.
  typedef struct packed {
    logic [PICK-1:0] loads;
    logic            empty;
  } group_t;

  logic [LSU_LDT_ALL-1:0] seen_q;
  logic [LSU_LDT_ALL-1:0] fresh_m6;

  assign fresh_m6 = dead_m6 & ~seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_q <= '0;
    else seen_q <= (seen_q | fresh_m6) & ~ret_ldt_free_m6;
  end

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_pick
    localparam int unsigned KEPT_FIRST = OC_LDT_ENTRIES + sc * KEPT_SC;

    logic   [    PICK-1:0] dead_slice;
    logic   [   SLICE-1:0] live_slice;
    logic   [    PICK-1:0] kill_first;
    logic   [   SLICE-1:0] live_grant;
    logic   [ SLICE_W-1:0] slice_idx;
    logic   [OC_LDT_W-1:0] kept_idx;
    logic                  pick_kept;
    logic   [ OUT_CNT_W:0] used;
    group_t                group_in;
    logic                  group_push;
    logic                  head_valid;
    group_t                head;
    logic                  head_pop;
    logic   [    PICK-1:0] head_taken_q;
    logic   [    PICK-1:0] head_left;
    // Read by the bound checker only.
    // verilator lint_off UNUSEDSIGNAL
    logic                  group_ready;
    logic   [CREDIT_W-1:0] group_count;
    // verilator lint_on UNUSEDSIGNAL

    // A return on its way to the queue counts against its room, and a
    // return taken in this cycle frees one, so a port can take one a cycle.
    assign used = (OUT_CNT_W + 1)'(out_count[sc]) + (OUT_CNT_W + 1)'(valid_m7_q[sc]) -
                  (OUT_CNT_W + 1)'(out_pop[sc]);
    assign room_m6[sc] = used < (OUT_CNT_W + 1)'(LSU_RET_DEPTH);

    // A kept entry belongs to a killed CTA until it is picked.
    assign dead_slice = {dead_m6[KEPT_FIRST+:KEPT_SC], dead_m6[sc*SLICE+:SLICE]};
    assign live_slice = done_q[sc*SLICE+:SLICE] & ~dead_m6[sc*SLICE+:SLICE];

    assign group_in.loads = {fresh_m6[KEPT_FIRST+:KEPT_SC], fresh_m6[sc*SLICE+:SLICE]};
    assign group_in.empty = empty_push[sc];
    assign group_push = (group_in.loads != '0) || group_in.empty;

    oc_fifo #(
        .T    (group_t),
        .DEPTH(HELD_MAX)
    ) u_order_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (group_push),
        .in_ready (group_ready),
        .in_data  (group_in),
        .out_valid(head_valid),
        .out_ready(head_pop),
        .out_data (head),
        .count    (group_count)
    );

    // A load that left the killed set without a pick (its CTA released) is
    // skipped, so a group never waits for it.
    assign head_left = head.loads & ~head_taken_q & dead_slice & {PICK{head_valid}};
    assign kill_first = head_left & (~head_left + 1'b1);

    assign kill_go_m6[sc] = room_m6[sc] && (head_left != '0);
    assign empty_go_m6[sc] = room_m6[sc] && head_valid && (head_left == '0) && head.empty;
    assign head_pop = head_valid && ((head_left & ~(kill_go_m6[sc] ? kill_first : '0)) == '0) &&
                      (!head.empty || empty_go_m6[sc]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) head_taken_q <= '0;
      else if (head_pop) head_taken_q <= '0;
      else if (kill_go_m6[sc]) head_taken_q <= head_taken_q | kill_first;
    end

    assign read_req_m6[sc] = room_m6[sc] && !head_valid && (live_slice != '0);
    assign empty_pop[sc] = empty_go_m6[sc];
    assign go_m6[sc] = empty_go_m6[sc] || kill_go_m6[sc] || read_grant_m6[sc];

    // Completed loads of one sub-core take the read port in turn.
    oc_rr_arb #(
        .N(SLICE)
    ) u_live_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (live_slice),
        .advance(read_grant_m6[sc]),
        .grant  (live_grant)
    );

    assign pick_m6[sc] = kill_go_m6[sc] ? kill_first :
                         read_grant_m6[sc] ? {{KEPT_SC{1'b0}}, live_grant} : '0;

    always_comb begin
      slice_idx = '0;
      kept_idx  = OC_LDT_W'(KEPT_FIRST);
      for (int entry = 0; entry < SLICE; entry++) begin
        slice_idx |= pick_m6[sc][entry] ? SLICE_W'(entry) : '0;
      end
      for (int entry = 0; entry < KEPT_SC; entry++) begin
        kept_idx |= pick_m6[sc][SLICE+entry] ? OC_LDT_W'(entry) : '0;
      end
    end

    assign pick_kept = pick_m6[sc][PICK-1:SLICE] != '0;
    assign pick_idx_m6[sc] = pick_kept ? kept_idx : (OC_LDT_W'(sc * SLICE) | OC_LDT_W'(slice_idx));
    assign ret_ldt_free_m6[sc*SLICE+:SLICE] = pick_m6[sc][SLICE-1:0];
    assign ret_ldt_free_m6[KEPT_FIRST+:KEPT_SC] = pick_m6[sc][PICK-1:SLICE];
  end

  if (NUM_SUBCORES < OC_MAX_SUBCORES) begin : g_kept_unused
    assign ret_ldt_free_m6[LSU_LDT_ALL-1:OC_LDT_ENTRIES+NUM_SUBCORES*KEPT_SC] = '0;
  end

  if (NUM_SUBCORES > 1) begin : g_read_arb
    oc_rr_arb #(
        .N(NUM_SUBCORES)
    ) u_read_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (read_req_m6),
        .advance(read_req_m6 != '0),
        .grant  (read_grant_m6)
    );
  end else begin : g_read_single
    assign read_grant_m6 = read_req_m6;
  end

  always_comb begin
    read_idx_m6 = '0;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      read_idx_m6 |= read_grant_m6[sc] ? pick_idx_m6[sc] : '0;
    end
  end

  assign read_m6 = read_grant_m6 != '0;

  // ==========================================================================
  // m7: one return register per sub-core
  // ==========================================================================

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_m7
    // verilator lint_off UNUSEDSIGNAL
    oc_lsu_ldt_info_t pick_info;
    // verilator lint_on UNUSEDSIGNAL
    oc_lsu_ret_head_t rsp_m6;

    assign pick_info = ldt_ret_info_q[pick_idx_m6[sc]];

    always_comb begin
      rsp_m6      = '0;
      rsp_m6.last = 1'b1;
      if (empty_go_m6[sc]) begin
        rsp_m6.to_stack = empty_head[sc].to_stack;
        rsp_m6.tag      = empty_head[sc].tag;
      end else begin
        rsp_m6.to_stack = pick_info.to_stack;
        rsp_m6.tag      = pick_info.tag;
        rsp_m6.mask     = read_grant_m6[sc] ? pick_have_m6[sc] : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_m7_q[sc] <= 1'b0;
        data_m7_q[sc]  <= 1'b0;
      end else begin
        valid_m7_q[sc] <= go_m6[sc];
        data_m7_q[sc]  <= read_grant_m6[sc];
      end
    end

    // Payload is read only while valid_m7_q is set.
    always_ff @(posedge clk) begin
      if (go_m6[sc]) rsp_m7_q[sc] <= rsp_m6;
    end
  end

  // ==========================================================================
  // Return credits
  // ==========================================================================

  // A load, fill or atomic takes a credit of its sub-core when the port
  // accepts it and gives it back when its return is taken. A live one needs
  // one of the first CREDITS, so the live loads of a sub-core never fill
  // more than its slice of the load table. A killed one carries no data and
  // may also use the LSU_KILL_CREDITS above them, which live work never
  // holds, so it never waits at its port for a live load.
  logic [NUM_SUBCORES-1:0][CREDIT_W-1:0] held_q;
  logic [NUM_SUBCORES-1:0]               credit_give;

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_credit
    assign credit_give[sc] = lsu_sc_ld_rsp_valid_m7[sc] && sc_lsu_ld_rsp_ready_w[sc];
    assign ret_arb_credit_ok_m0[sc] = held_q[sc] < CREDIT_W'(CREDITS);
    assign ret_arb_kill_ok_m0[sc] = held_q[sc] < CREDIT_W'(HELD_MAX);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_q[sc] <= '0;
      else if (arb_ret_credit_take_m0[sc] != credit_give[sc])
        held_q[sc] <= arb_ret_credit_take_m0[sc] ? held_q[sc] + 1'b1 : held_q[sc] - 1'b1;
    end
  end

  // ==========================================================================
  // Return queues, one per sub-core
  // ==========================================================================

  // Read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_SUBCORES-1:0] out_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  // The slices queue the lane data by the same pushes and pops.
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_queue
    logic             out_valid;
    logic             out_ready;
    oc_lsu_ret_head_t out_data;
    logic             done_ready;
    logic             done_push;

    assign out_push[sc] = valid_m7_q[sc];

    oc_fifo #(
        .T    (oc_lsu_ret_head_t),
        .DEPTH(LSU_RET_DEPTH)
    ) u_ret_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push[sc]),
        .in_ready (out_in_ready[sc]),
        .in_data  (rsp_m7_q[sc]),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (out_count[sc])
    );

    // A return is offered only with room for its load-done event, so the
    // event never waits behind a return that was already taken.
    assign lsu_sc_ld_rsp_valid_m7[sc] = out_valid && done_ready;
    assign lsu_sc_ld_rsp_m7[sc] = out_data;
    assign out_ready = sc_lsu_ld_rsp_ready_w[sc] && done_ready;
    assign out_pop[sc] = out_valid && out_ready;
    assign done_push = out_pop[sc];

    // Occupancy is not needed, only the handshakes.
    // verilator lint_off PINCONNECTEMPTY
    oc_fifo #(
        .T    (oc_wslot_t),
        .DEPTH(LSU_RET_DEPTH)
    ) u_done_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (done_push),
        .in_ready (done_ready),
        .in_data  (out_data.tag.wslot),
        .out_valid(ret_ev_valid_m7[sc]),
        .out_ready(ev_ret_pop_m7[sc]),
        .out_data (ret_ev_wslot_m7[sc]),
        .count    ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

endmodule
