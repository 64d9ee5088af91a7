// ============================================================================
// oc_l1_park_fv.sv : formal harness for the park queue
// ============================================================================

module oc_l1_park_fv
  import oc_pkg::*;
  import oc_l1_pkg::*;
#(
    parameter  int unsigned ENTRIES     = 2,
    parameter  int unsigned LEAVE_BOUND = 6,
    localparam int unsigned IDS         = 8,
    localparam int unsigned SET_W       = 1,
    localparam int unsigned ID_W        = 3,
    localparam int unsigned LINE_SEL_W  = 2,
    localparam int unsigned COUNT_W     = $clog2(ENTRIES + 1),
    localparam int unsigned STAMP_W     = 4,
    localparam int unsigned BOUND_W     = 4
) (
    input logic                         clk,
    input logic                         new_valid_i,
    input logic        [LINE_SEL_W-1:0] new_line_i,
    input logic                         new_store_i,
    input logic                         new_cta_i,
    input logic                         go_i,
    input logic                         park_i,
    input oc_l1_wait_e                  wait_i,
    input logic                         kill_i,
    input logic                         kill_cta_i,
    input logic                         mshr_free_i,
    input logic                         fill_last_i,
    input logic                         fill_set_i,
    input logic                         serve_upd_i,
    input logic                         serve_set_i,
    input logic                         wr_rsp_i,
    input logic                         wr_set_i,
    input logic                         wr_room_i,
    input logic                         excl_end_i
);

  // ---- reset in the first cycle ----
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // m2 as the L1 drives it
  // ==========================================================================

  logic                      m2_valid_q;
  oc_l1_req_t                m2_req_q;
  logic                      m2_killed;
  logic                      m2_go;
  logic                      m2_park;
  logic                      m2_take;
  logic                      m2_fresh;
  logic                      load_park;
  logic                      load_new;
  logic                      room;
  logic        [   ID_W-1:0] next_id_q;
  logic        [        1:0] killed_q;
  logic        [    IDS-1:0] owed_q;
  oc_l1_req_t                new_req;

  logic                      line_parked;
  logic                      store_parked;
  logic                      m2_order;
  logic                      reentry;
  logic                      reentry_mshr;
  logic                      pick_valid;
  oc_l1_req_t                pick_req;
  logic        [  SET_W-1:0] pick_set;
  logic        [COUNT_W-1:0] count;
  logic                      leaving_any;
  logic                      own_store;
  logic                      mshr_wait;
  logic                      busy;
  oc_l1_wait_e               wait_m2;

  assign m2_killed = m2_valid_q && killed_q[m2_req_q.cta];
  assign m2_fresh  = m2_valid_q && !reentry;

  // A new store with an older parked store parks behind it, killed or not.
  // Otherwise a killed CTA's request never parks and completes at once. A
  // new live request with an older parked one on its line parks behind it.
  // Otherwise the outcome is free.
  // A live request waits in m2 (for m3) at most one cycle at a time.
  logic m2_waited_q;
  logic m2_store_order;

  assign m2_store_order = m2_fresh && (m2_req_q.kind == OC_L1_STORE) && store_parked;
  assign m2_order = m2_store_order || (m2_fresh && line_parked && !m2_killed);
  assign m2_go = m2_valid_q && !m2_order && (m2_killed || go_i || (m2_waited_q && !park_i));
  assign m2_park = m2_valid_q && !m2_go && (m2_order || (!m2_killed && park_i));
  assign wait_m2 = m2_order ? WAIT_ORDER : wait_i;
  assign m2_take = !m2_valid_q || m2_go || m2_park;

  // A new request enters only while a slot is sure to be free for it, and
  // none while a killed CTA's entries leave.
  assign room = 32'(count) + 32'(m2_fresh) < ENTRIES;

  always_comb begin
    new_req         = '0;
    new_req.kind    = new_store_i ? OC_L1_STORE : OC_L1_LOAD;
    new_req.cta     = OC_CTA_W'(new_cta_i);
    new_req.line    = OC_LINE_ADDR_W'(new_line_i);
    new_req.ldt_idx = OC_LDT_W'(next_id_q);
  end

  assign load_park = m2_take && pick_valid;
  assign load_new = m2_take && !pick_valid && new_valid_i && room && !leaving_any
                 && !killed_q[new_cta_i] && !owed_q[next_id_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m2_valid_q <= 1'b0;
      m2_waited_q <= 1'b0;
      next_id_q <= '0;
      killed_q <= '0;
    end else begin
      if (kill_i) killed_q[kill_cta_i] <= 1'b1;
      m2_waited_q <= m2_valid_q && !m2_take;
      if (m2_take) m2_valid_q <= load_park || load_new;
      if (load_park) m2_req_q <= pick_req;
      else if (load_new) m2_req_q <= new_req;
      if (load_new) next_id_q <= next_id_q + 1'b1;
    end
  end

  // ==========================================================================
  // Design: park queue
  // ==========================================================================

  oc_l1_park #(
      .SET_W  (SET_W),
      .ENTRIES(ENTRIES)
  ) u_park (
      .clk                  (clk),
      .rst_n                (rst_n),
      .l1_pk_line_m2        (m2_req_q.line),
      .pk_l1_line_parked_m2 (line_parked),
      .pk_l1_store_parked_m2(store_parked),
      .pk_l1_own_store_m2   (own_store),
      .pk_l1_reentry_m2     (reentry),
      .pk_l1_reentry_mshr_m2(reentry_mshr),
      .l1_pk_park_m2        (m2_park),
      .l1_pk_wait_m2        (wait_m2),
      .l1_pk_req_m2         (m2_req_q),
      .l1_pk_set_m2         (m2_req_q.line[0]),
      .l1_pk_done_m2        (m2_go),
      .pk_l1_pick_valid_m1  (pick_valid),
      .pk_l1_pick_req_m1    (pick_req),
      .pk_l1_pick_set_m1    (pick_set),
      .l1_pk_take_m1        (load_park),
      .pk_l1_count_m        (count),
      .pk_l1_leaving_m      (leaving_any),
      .pk_l1_mshr_wait_m    (mshr_wait),
      .pk_l1_busy_m         (busy),
      .mshr_pk_free_m       (mshr_free_i),
      .ev_pk_fill_last_a    (fill_last_i),
      .ev_pk_fill_set_a     (fill_set_i),
      .ev_pk_serve_upd_m    (serve_upd_i),
      .ev_pk_serve_set_m    (serve_set_i),
      .ev_pk_wr_rsp_a       (wr_rsp_i),
      .ev_pk_wr_set_a       (wr_set_i),
      .ev_pk_wr_room_a      (wr_room_i),
      .ev_pk_excl_end_a     (excl_end_i),
      .wr_pk_ready_m        (1'b1),
      .lc_pk_kill_l         (OC_CTA_SLOTS'(killed_q))
  );

  // ==========================================================================
  // Reference: the set of parked requests
  // ==========================================================================

  logic [    IDS-1:0]                 parked_q;
  logic [    IDS-1:0][LINE_SEL_W-1:0] line_q;
  logic [    IDS-1:0]                 cta_q;
  logic [    IDS-1:0]                 store_q;
  logic [    IDS-1:0]                 store_behind;
  logic [    IDS-1:0][   STAMP_W-1:0] stamp_q;
  logic [    IDS-1:0][   BOUND_W-1:0] leave_wait_q;
  logic [STAMP_W-1:0]                 stamp_next_q;
  logic [   ID_W-1:0]                 m2_id;
  logic [   ID_W-1:0]                 pick_id;
  logic [COUNT_W-1:0]                 parked_count;
  logic                               pick_older_line;
  logic                               pick_leaving;
  logic                               pick_older_store;

  assign m2_id = ID_W'(m2_req_q.ldt_idx);
  assign pick_id = ID_W'(pick_req.ldt_idx);
  assign pick_leaving = killed_q[pick_req.cta];

  always_comb begin
    parked_count = '0;
    pick_older_line = 1'b0;
    pick_older_store = 1'b0;
    store_behind = '0;
    for (int id = 0; id < IDS; id++) begin
      for (int older = 0; older < IDS; older++) begin
        if (parked_q[id] && store_q[id] && parked_q[older] && store_q[older] && (older != id)
            && ($signed(
                stamp_q[older] - stamp_q[id]
            ) < 0)) begin
          store_behind[id] = 1'b1;
        end
      end
      if (parked_q[id] && store_q[id] && (ID_W'(id) != pick_id)
          && (pick_req.kind == OC_L1_STORE)
          && !(reentry && m2_go && (ID_W'(id) == m2_id))
          && ($signed(
              stamp_q[id] - stamp_q[pick_id]
          ) < 0)) begin
        pick_older_store = 1'b1;
      end
      parked_count = parked_count + COUNT_W'(parked_q[id]);
      if (parked_q[id] && (ID_W'(id) != pick_id) && (line_q[id] == line_q[pick_id])
          && !(reentry && m2_go && (ID_W'(id) == m2_id))
          && ($signed(
              stamp_q[id] - stamp_q[pick_id]
          ) < 0) && (!pick_leaving || killed_q[cta_q[id]])) begin
        pick_older_line = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q       <= '0;
      parked_q     <= '0;
      stamp_next_q <= '0;
      leave_wait_q <= '0;
    end else begin
      if (load_new) owed_q[next_id_q] <= 1'b1;
      if (m2_go) owed_q[m2_id] <= 1'b0;
      if (m2_park && !reentry) begin
        parked_q[m2_id] <= 1'b1;
        line_q[m2_id]   <= LINE_SEL_W'(m2_req_q.line);
        cta_q[m2_id]    <= m2_req_q.cta[0];
        store_q[m2_id]  <= (m2_req_q.kind == OC_L1_STORE);
        stamp_q[m2_id]  <= stamp_next_q;
        stamp_next_q    <= stamp_next_q + 1'b1;
      end
      if (m2_go && reentry) parked_q[m2_id] <= 1'b0;
      for (int id = 0; id < IDS; id++) begin
        if (!(parked_q[id] && killed_q[cta_q[id]]) || store_behind[id]) leave_wait_q[id] <= '0;
        else if (leave_wait_q[id] != '1) leave_wait_q[id] <= leave_wait_q[id] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      // nothing lost or duplicated: the queue holds exactly the parked set
      assert (count == parked_count);
      assert (busy == (parked_q != '0));

      // a new request parks only into a free slot
      if (m2_park && !reentry) assert (!parked_q[m2_id] && (count < COUNT_W'(ENTRIES)));

      // a re-entering request is one that parked, and keeps its slot
      if (reentry) assert (m2_valid_q && parked_q[m2_id]);
      if (load_park) begin
        assert (parked_q[pick_id] && !(reentry && m2_valid_q && !m2_take && (pick_id == m2_id)));
        assert (LINE_SEL_W'(pick_req.line) == line_q[pick_id]);
        assert (pick_set == pick_req.line[0]);
        // per-line order, among a killed CTA's own entries for those leaving
        assert (!pick_older_line);
        // stores in park order, a killed CTA's included
        assert (!pick_older_store);
      end

      // a killed CTA's parked entries leave within the bound
      for (int id = 0; id < IDS; id++) assert (leave_wait_q[id] <= BOUND_W'(LEAVE_BOUND));
    end
  end

  // ---- reachability ----
  always_comb begin
    if (rst_n) begin
      // the queue fills
      cover (count == COUNT_W'(ENTRIES) && m2_valid_q && reentry);
      // a request parks behind one of its line and re-enters after it
      cover (load_park && (wait_m2 == WAIT_ORDER) && m2_go);
      // a re-entered request parks again in its slot
      cover (reentry && m2_park);
      // a killed CTA's entry leaves past a live one of its line
      cover (load_park && pick_leaving && (count == COUNT_W'(ENTRIES)));
    end
  end

  // Wait outputs and the own-store match are checked in simulation. Write
  // room is always free here, so a killed store that parked for it leaves
  // at the kill like any other.
  logic unused;
  assign unused = ^{reentry_mshr, mshr_wait, own_store};

endmodule
