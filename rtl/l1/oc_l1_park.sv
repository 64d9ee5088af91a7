// ============================================================================
// oc_l1_park.sv : park queue of global requests that m2 cannot complete
// ============================================================================

module oc_l1_park
  import oc_pkg::*;
  import oc_l1_pkg::*;
#(
    parameter  int unsigned SET_W   = 8,
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned SLOT_W  = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // ---- request in m2 ----
    input  oc_line_addr_t                    l1_pk_line_m2,
    output logic                             pk_l1_line_parked_m2,
    output logic                             pk_l1_store_parked_m2,
    output logic                             pk_l1_own_store_m2,
    output logic                             pk_l1_reentry_m2,
    output logic                             pk_l1_reentry_mshr_m2,
    input  logic                             l1_pk_park_m2,
    input  oc_l1_wait_e                      l1_pk_wait_m2,
    input  oc_l1_req_t                       l1_pk_req_m2,
    input  logic          [       SET_W-1:0] l1_pk_set_m2,
    input  logic                             l1_pk_done_m2,
    // ---- re-entry into m2 ----
    output logic                             pk_l1_pick_valid_m1,
    output oc_l1_req_t                       pk_l1_pick_req_m1,
    output logic          [       SET_W-1:0] pk_l1_pick_set_m1,
    input  logic                             l1_pk_take_m1,
    // ---- state for admission ----
    output logic          [     COUNT_W-1:0] pk_l1_count_m,
    output logic                             pk_l1_leaving_m,
    output logic                             pk_l1_mshr_wait_m,
    output logic                             pk_l1_busy_m,
    // ---- wake events ----
    input  logic                             mshr_pk_free_m,
    input  logic                             ev_pk_fill_last_a,
    input  logic          [       SET_W-1:0] ev_pk_fill_set_a,
    input  logic                             ev_pk_serve_upd_m,
    input  logic          [       SET_W-1:0] ev_pk_serve_set_m,
    input  logic                             ev_pk_wr_rsp_a,
    input  logic          [       SET_W-1:0] ev_pk_wr_set_a,
    input  logic                             ev_pk_wr_room_a,
    input  logic                             ev_pk_excl_end_a,
    input  logic                             wr_pk_ready_m,
    input  logic          [OC_CTA_SLOTS-1:0] lc_pk_kill_l
);

  logic        [ENTRIES-1:0]              valid_q;
  logic        [ENTRIES-1:0]              in_m2_q;
  logic        [ENTRIES-1:0]              wake_q;
  oc_l1_wait_e [ENTRIES-1:0]              wait_q;
  oc_l1_req_t  [ENTRIES-1:0]              req_q;
  logic        [ENTRIES-1:0][  SET_W-1:0] set_q;
  // older_q[i][j]: entry j is older than entry i
  logic        [ENTRIES-1:0][ENTRIES-1:0] older_q;
  // ahead_q[i][j]: entry j is older than entry i and on the same line, or
  // both are stores
  logic        [ENTRIES-1:0][ENTRIES-1:0] ahead_q;

  logic        [ SLOT_W-1:0]              m2_slot_q;
  logic                                   m2_reentry_q;

  logic        [ENTRIES-1:0]              same_line;
  logic        [ENTRIES-1:0]              store;
  logic        [ENTRIES-1:0]              own_store;
  logic        [ENTRIES-1:0]              store_first;
  logic        [ENTRIES-1:0]              head;
  logic        [ENTRIES-1:0]              leaving;
  logic        [ENTRIES-1:0]              mshr_wait;
  logic        [ENTRIES-1:0]              parked;
  logic        [ENTRIES-1:0]              ready;
  logic        [ENTRIES-1:0]              candidate;
  logic        [ENTRIES-1:0]              pick_mask;
  logic        [ SLOT_W-1:0]              pick_slot;
  logic        [ SLOT_W-1:0]              free_slot;
  logic                                   mshr_claim;
  logic                                   fresh_park;
  logic                                   free_now;
  logic        [ENTRIES-1:0]              wake_set;

  logic                                   ev_fill_q;
  logic        [  SET_W-1:0]              ev_fill_set_q;
  logic                                   ev_serve_q;
  logic        [  SET_W-1:0]              ev_serve_set_q;
  logic                                   ev_wr_q;
  logic        [  SET_W-1:0]              ev_wr_set_q;
  logic                                   ev_room_q;
  logic                                   ev_excl_q;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  for (genvar i = 0; i < ENTRIES; i++) begin : g_state
    assign same_line[i] = valid_q[i] && (req_q[i].line == l1_pk_line_m2);
    assign store[i] = valid_q[i] && (req_q[i].kind == OC_L1_STORE);
    assign store_first[i] = (older_q[i] & store) == '0;
    assign head[i] = (ahead_q[i] & valid_q) == '0;
    assign parked[i] = valid_q[i] && !in_m2_q[i];
    assign mshr_wait[i] = valid_q[i] && (wait_q[i] == WAIT_MSHR);

    assign own_store[i] = same_line[i] && store[i] && (req_q[i].cta == l1_pk_req_m2.cta);

    // A killed CTA's loads, exclusive reads and stores leave by m2, which
    // answers or sends them. A killed store leaves only once no older store
    // is parked, so stores still reach AXI in port order, and one that waits
    // for write room leaves only once a tracker entry is free, so that it
    // does not come back into m2 every cycle.
    assign leaving[i] = valid_q[i] && lc_pk_kill_l[req_q[i].cta]
                     && ((req_q[i].kind inside {OC_L1_LOAD, OC_L1_ATOM_READ})
                         || ((req_q[i].kind == OC_L1_STORE) && store_first[i]
                             && ((wait_q[i] != WAIT_WRITE) || wake_q[i] || wr_pk_ready_m)));
  end

  assign pk_l1_line_parked_m2 = |same_line;
  assign pk_l1_store_parked_m2 = |store;
  assign pk_l1_own_store_m2 = |own_store;
  assign pk_l1_leaving_m = |leaving;
  assign pk_l1_mshr_wait_m = |mshr_wait;
  assign pk_l1_busy_m = |valid_q;
  assign pk_l1_reentry_m2 = m2_reentry_q;
  assign pk_l1_reentry_mshr_m2 = m2_reentry_q && (wait_q[m2_slot_q] == WAIT_MSHR);

  always_comb begin
    pk_l1_count_m = '0;
    for (int i = 0; i < ENTRIES; i++) pk_l1_count_m = pk_l1_count_m + COUNT_W'(valid_q[i]);
  end

  always_comb begin
    free_slot = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) free_slot = SLOT_W'(i);
    end
  end

  // ==========================================================================
  // Wake events
  // ==========================================================================

  // Events are registered, and a request that parks in the cycle of an event
  // is woken by it in the next, so no event is lost to a decision made on the
  // state before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_fill_q      <= 1'b0;
      ev_fill_set_q  <= '0;
      ev_serve_q     <= 1'b0;
      ev_serve_set_q <= '0;
      ev_wr_q        <= 1'b0;
      ev_wr_set_q    <= '0;
      ev_room_q      <= 1'b0;
      ev_excl_q      <= 1'b0;
    end else begin
      ev_fill_q      <= ev_pk_fill_last_a;
      ev_fill_set_q  <= ev_pk_fill_set_a;
      ev_serve_q     <= ev_pk_serve_upd_m;
      ev_serve_set_q <= ev_pk_serve_set_m;
      ev_wr_q        <= ev_pk_wr_rsp_a;
      ev_wr_set_q    <= ev_pk_wr_set_a;
      ev_room_q      <= ev_pk_wr_room_a || ev_pk_wr_rsp_a;
      ev_excl_q      <= ev_pk_excl_end_a;
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_wake
    always_comb begin
      case (wait_q[i])
        WAIT_LINE: begin
          wake_set[i] = ev_excl_q
                     || (ev_fill_q && ev_fill_set_q == set_q[i])
                     || (ev_serve_q && ev_serve_set_q == set_q[i])
                     || (ev_wr_q && ev_wr_set_q == set_q[i]);
        end
        WAIT_WRITE: wake_set[i] = ev_room_q;
        default: wake_set[i] = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // Re-entry pick
  // ==========================================================================

  // A freed MSHR goes to the oldest waiting miss, one at a time, so no later
  // request takes it first.
  assign mshr_claim = m2_reentry_q && (wait_q[m2_slot_q] == WAIT_MSHR);

  // Among waiting misses only the oldest may be picked.
  logic [ENTRIES-1:0] mshr_oldest;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      mshr_oldest[i] = (older_q[i] & mshr_wait) == '0;
    end
  end

  // The pick is made twice, as if the entry in m2 stays and as if it
  // completes this cycle, so the next entry of its line follows it into m2
  // without a gap. The outcome of m2 selects between them.
  logic [ENTRIES-1:0] going;
  logic [ENTRIES-1:0] head_after;
  logic [ENTRIES-1:0] ready_after;
  logic [ENTRIES-1:0] candidate_after;
  logic [ENTRIES-1:0] pick_mask_after;
  logic [ENTRIES-1:0] pick_mask_stay;

  always_comb begin
    going = '0;
    if (m2_reentry_q) going[m2_slot_q] = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      head_after[i] = (ahead_q[i] & valid_q & ~going) == '0;
      ready[i] = parked[i] && head[i]
              && (wake_q[i] || (wait_q[i] == WAIT_ORDER)
                  || ((wait_q[i] == WAIT_MSHR) && mshr_oldest[i] && mshr_pk_free_m
                      && !mshr_claim));
      ready_after[i] = parked[i] && head_after[i]
                    && (wake_q[i] || (wait_q[i] == WAIT_ORDER)
                        || ((wait_q[i] == WAIT_MSHR) && mshr_oldest[i] && mshr_pk_free_m
                            && !mshr_claim));
    end
    candidate = (leaving & parked) != '0 ? (leaving & parked) : ready;
    candidate_after = (leaving & parked) != '0 ? (leaving & parked) : ready_after;
    pick_mask_stay = '0;
    pick_mask_after = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (candidate[i] && ((older_q[i] & candidate) == '0)) pick_mask_stay[i] = 1'b1;
      if (candidate_after[i] && ((older_q[i] & candidate_after) == '0)) begin
        pick_mask_after[i] = 1'b1;
      end
    end
    pick_mask = (l1_pk_done_m2 && m2_reentry_q) ? pick_mask_after : pick_mask_stay;
  end

  always_comb begin
    pick_slot = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (pick_mask[i]) pick_slot = SLOT_W'(i);
    end
  end

  assign pk_l1_pick_valid_m1 = |pick_mask;
  assign pk_l1_pick_req_m1 = req_q[pick_slot];
  assign pk_l1_pick_set_m1 = set_q[pick_slot];

  // ==========================================================================
  // Queue update
  // ==========================================================================

  assign fresh_park = l1_pk_park_m2 && !m2_reentry_q;
  assign free_now = l1_pk_done_m2 && m2_reentry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      in_m2_q <= '0;
      wake_q  <= '0;
      for (int i = 0; i < ENTRIES; i++) wait_q[i] <= WAIT_ORDER;
      older_q      <= '0;
      ahead_q      <= '0;
      m2_slot_q    <= '0;
      m2_reentry_q <= 1'b0;
    end else begin
      // wake
      for (int i = 0; i < ENTRIES; i++) begin
        if (parked[i] && wake_set[i]) wake_q[i] <= 1'b1;
      end

      // m2 outcome of a re-entry
      if (free_now) begin
        valid_q[m2_slot_q] <= 1'b0;
        in_m2_q[m2_slot_q] <= 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          older_q[i][m2_slot_q] <= 1'b0;
          ahead_q[i][m2_slot_q] <= 1'b0;
        end
      end else if (l1_pk_park_m2 && m2_reentry_q) begin
        in_m2_q[m2_slot_q] <= 1'b0;
        wake_q[m2_slot_q]  <= 1'b0;
        wait_q[m2_slot_q]  <= l1_pk_wait_m2;
      end

      // new entry
      if (fresh_park) begin
        valid_q[free_slot] <= 1'b1;
        in_m2_q[free_slot] <= 1'b0;
        wake_q[free_slot]  <= 1'b0;
        wait_q[free_slot]  <= l1_pk_wait_m2;
        older_q[free_slot] <= valid_q;
        ahead_q[free_slot] <= (l1_pk_req_m2.kind == OC_L1_STORE) ? (same_line | store) : same_line;
      end

      // re-entry
      if (l1_pk_done_m2 || l1_pk_park_m2) m2_reentry_q <= 1'b0;
      if (l1_pk_take_m1) begin
        in_m2_q[pick_slot] <= 1'b1;
        wake_q[pick_slot]  <= 1'b0;
        m2_slot_q          <= pick_slot;
        m2_reentry_q       <= 1'b1;
      end
    end
  end

  // Request fields are written at park and read only while valid.
  always_ff @(posedge clk) begin
    if (fresh_park) begin
      req_q[free_slot]          <= l1_pk_req_m2;
      req_q[free_slot].bank_en  <= '0;
      req_q[free_slot].bank_row <= '0;
      set_q[free_slot]          <= l1_pk_set_m2;
    end
  end

endmodule
