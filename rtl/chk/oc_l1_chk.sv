// ============================================================================
// oc_l1_chk.sv : L1 handshake, AXI and table assertions
// ============================================================================

module oc_l1_chk
  import oc_pkg::*;
#(
    parameter  int unsigned TARGETS = 4,
    parameter  int unsigned SET_W   = 8,
    localparam int unsigned SLOT_W  = $clog2(TARGETS),
    localparam int unsigned COUNT_W = $clog2(TARGETS + 1),
    localparam int unsigned BEAT_W  = $clog2(OC_AXI_BEATS),
    localparam int unsigned TGT_W   = OC_LDT_W + OC_LANES
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           lsu_l1_req_valid_m1,
    // Only the kind and byte enables of a request are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input oc_l1_req_t                     lsu_l1_req_m1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           l1_lsu_req_ready_m1,
    input logic                           l1_lsu_kept_ready_m1,
    input logic                           l1_lsu_kept_store_ready_m1,
    input logic                           l1_lsu_rsp_valid_m4,
    input oc_l1_rsp_t                     l1_lsu_rsp_m4,
    input logic                           lsu_l1_rsp_ready_m4,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic       [  OC_AXI_ID_W-1:0] m_axi_arid,
    input logic       [OC_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic       [OC_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic       [OC_AXI_DATA_W-1:0] m_axi_wdata,
    input logic                           m_axi_wlast,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_bready,
    input logic       [  OC_AXI_ID_W-1:0] m_axi_bid,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready,
    input logic       [  OC_AXI_ID_W-1:0] m_axi_rid,
    input logic                           m_axi_rlast,
    input logic       [              1:0] m_axi_rresp,
    input logic                           m4_valid_q,
    input logic                           rsp_in_ready,
    input logic       [              3:0] valid_m2,
    input logic       [              3:0] reserved_m2,
    input logic                           hold_valid_q,
    input logic                           m2_swap,
    input logic                           m2_load_hold,
    input logic                           pass_valid_q,
    input logic                           hold_admit,
    input oc_cta_t                        hold_cta,
    input oc_cta_t                        pass_cta,
    input logic                           pass_admit,
    input logic                           m2_load_pass,
    input logic                           kept_admit,
    input logic                           hold_store,
    input logic                           pass_store,
    input logic                           m2_atom_read,
    input logic                           pk_pick_valid,
    input logic                           pk_leaving,
    input logic                           kept_valid_q,
    input logic                           kept_flow,
    input logic                           kept_block,
    input logic                           kept_next_valid_q,
    input logic                           kept_swap,
    input oc_cta_t                        kept_next_cta,
    input oc_cta_t                        kept_cta,
    input logic                           m2_load_kept,
    input logic                           wait_valid_q,
    input logic                           wait_load,
    input logic                           wait_go,
    input logic                           m2_load_wait,
    input logic                           m2_defer,
    input logic                           m2_ok,
    input logic                           m2_own_order,
    input logic                           m2_atom_read_kind,
    input logic                           m2_valid_q,
    input logic                           m2_go,
    input logic                           m2_park,
    input logic                           m2_alloc,
    input logic                           m2_merge,
    input logic                           m2_store,
    input logic                           m2_kill,
    input logic                           m2_plain_store,
    input logic                           pk_reentry,
    input logic                           pk_store_parked,
    input logic                           m2_drop_fill,
    input logic                           m2_atom_write,
    input logic                           m2_hit,
    input logic       [              1:0] m2_hit_way,
    input logic       [        SET_W-1:0] m2_set,
    input logic                           tag_inv,
    input logic       [        SET_W-1:0] tag_inv_set,
    input logic       [              1:0] tag_inv_way,
    input logic       [     OC_MSHRS-1:0] mshr_line_eq,
    input logic                           mshr_hit_m2,
    input logic                           mshr_full_m2,
    input logic                           wr_pending_m2,
    input logic                           m2_reserved,
    // ---- MSHRs and serve queue ----
    input logic                           lc_l1_inval_req_l,
    input logic       [ OC_CTA_SLOTS-1:0] lc_l1_kill_l,
    input logic       [    OC_MSHR_W-1:0] mshr_idx,
    input logic       [        TGT_W-1:0] mshr_target,
    input oc_cta_t                        mshr_cta,
    input logic                           mshr_busy,
    input logic                           fill_valid,
    input logic       [       BEAT_W-1:0] fill_beat,
    input logic                           sv_push,
    input logic       [    OC_MSHR_W-1:0] sv_idx,
    input logic                           sv_upd,
    input logic       [    OC_MSHR_W-1:0] sv_upd_idx,
    input logic                           sv_install,
    input logic                           sv_tgt_rd,
    input logic                           sv_tgt_dead,
    input logic       [    OC_MSHR_W-1:0] sv_tgt_idx,
    input logic       [       SLOT_W-1:0] sv_tgt_slot,
    input logic                           sv_release,
    input logic       [    OC_MSHR_W-1:0] sv_release_idx,
    input logic                           sv_rsp_valid,
    input logic                           sv_rsp_accept,
    input logic       [        TGT_W-1:0] sv_rsp_tgt,
    input logic                           sv_rsp_err,
    input logic                           sv_rsp_dead,
    input logic       [    OC_LINE_W-1:0] sv_rsp_data,
    input logic                           sv_busy,
    input logic                           fill_starve,
    input logic                           fill_yield_q
);

  localparam int unsigned IDS = 1 << OC_AXI_ID_W;

  logic [IDS-1:0] id_busy_q;

  // Probe reads share one ID, so it counts its reads in flight.
  logic [7:0] probe_reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q     <= '0;
      probe_reads_q <= '0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) id_busy_q[m_axi_arid] <= 1'b1;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) id_busy_q[m_axi_rid] <= 1'b0;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && (m_axi_rid == OC_AXI_ID_PROBE)
          && (probe_reads_q > 8'd1)) begin
        id_busy_q[m_axi_rid] <= 1'b1;
      end
      probe_reads_q <= probe_reads_q
          + 8'(m_axi_arvalid && m_axi_arready && (m_axi_arid == OC_AXI_ID_PROBE))
          - 8'(m_axi_rvalid && m_axi_rready && m_axi_rlast && (m_axi_rid == OC_AXI_ID_PROBE));
    end
  end

  // ---- kept ready covers the live ready ----
  a_kept_ready :
  assert property (@(posedge clk) disable iff (!rst_n) l1_lsu_req_ready_m1 |-> l1_lsu_kept_ready_m1);

  // ---- kept register ----
  // The load-store unit offers a request on the kept ready alone only for a
  // killed CTA.
  a_kept_alone_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1
      |-> l1_lsu_kept_ready_m1 && lc_l1_kill_l[lsu_l1_req_m1.cta]);

  // A killed CTA's store goes on the kept path only with its own ready, so
  // it never holds the kept register behind live stores.
  a_kept_store_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1 && (lsu_l1_req_m1.kind == OC_L1_STORE)
      |-> l1_lsu_kept_store_ready_m1);

  a_kept_store_ready_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_lsu_kept_store_ready_m1 |-> l1_lsu_kept_ready_m1);

  a_kept_holds_killed :
  assert property (@(posedge clk) disable iff (!rst_n) kept_valid_q |-> lc_l1_kill_l[kept_cta]);

  a_kept_next_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_next_valid_q |-> kept_valid_q && lc_l1_kill_l[kept_next_cta]);

  a_kept_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) !kept_next_valid_q |-> l1_lsu_kept_ready_m1);

  a_kept_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_block |-> kept_valid_q && !l1_lsu_req_ready_m1);

  // A kept load or shared pass waits only for killed entries leaving the
  // queue and for m2, never for a live re-entry.
  logic m2_free;
  logic kept_go;
  assign m2_free = !m2_valid_q || m2_go || m2_park;
  assign kept_go = kept_valid_q && kept_admit;

  a_kept_flow_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_valid_q && kept_flow && !pk_leaving && !wait_go && m2_free |-> m2_load_kept);

  // A killed CTA's request in the hold or pass register that m2 admits
  // waits only for the kept register and m2, never for a live re-entry.
  a_killed_hold_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid_q && lc_l1_kill_l[hold_cta] && hold_admit && !kept_go && !wait_go && m2_free
      |-> m2_load_hold);

  a_killed_pass_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid_q && lc_l1_kill_l[pass_cta] && pass_admit && !kept_go && !wait_go && m2_free
      |-> m2_load_hold || m2_load_pass);

  // A kept store waits only for the live stores held ahead of it, and then
  // enters as from the hold register.
  a_kept_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_go && !wait_go && m2_free |-> m2_load_kept);

  a_kept_writes_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_load_kept && !kept_flow |-> !hold_store && !pass_store);

  // ---- exclusive read wait register ----
  // Only a killed CTA's exclusive read steps aside, and only one at a time.
  a_wait_killed_read :
  assert property (@(posedge clk) disable iff (!rst_n) m2_defer |-> m2_kill && m2_atom_read_kind);

  a_wait_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wait_load |-> !wait_valid_q);

  a_wait_enters :
  assert property (@(posedge clk) disable iff (!rst_n) wait_go && m2_free |-> m2_load_wait);

  // A killed CTA's exclusive read is sent only behind every store of its
  // own CTA to the line, and after their write responses.
  a_killed_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_go && m2_atom_read && m2_kill |-> !m2_own_order);

  // A killed CTA's store never waits in m2 for write room.
  a_killed_store_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_valid_q && m2_kill && m2_plain_store |-> m2_ok || m2_park);

  c_wait_used :
  cover property (@(posedge clk) disable iff (!rst_n) m2_load_wait);

  c_killed_store_parks :
  cover property (@(posedge clk) disable iff (!rst_n)
      m2_valid_q && m2_kill && m2_plain_store && m2_park && !pk_reentry);

  c_kept_alone :
  cover property (@(posedge clk) disable iff (!rst_n) lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1);

  c_kept_write_waits :
  cover property (@(posedge clk) disable iff (!rst_n) kept_block && (hold_valid_q || pass_valid_q));

  // A kept load that waits in m2 for a probe slot gives m2 to the kept head.
  a_kept_swap_waits :
  assert property (@(posedge clk) disable iff (!rst_n) kept_swap |-> !m2_go && !m2_park && !m2_swap);

  c_kept_swap :
  cover property (@(posedge clk) disable iff (!rst_n) kept_swap);

  c_kept_two :
  cover property (@(posedge clk) disable iff (!rst_n) kept_next_valid_q && m2_load_kept);

  // ---- request hold register ----
  a_req_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_lsu_req_ready_m1 |-> !hold_valid_q || !pass_valid_q);

  a_pass_behind_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid_q |-> hold_valid_q);

  a_hold_behind_m2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid_q && !m2_valid_q && hold_admit && !pk_pick_valid |=> m2_valid_q);

  a_hold_to_m2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid_q && m2_load_hold && !pass_valid_q && !l1_lsu_req_ready_m1
      |=> m2_valid_q && !hold_valid_q);

  a_swap_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_swap |-> !m2_go && !m2_park && hold_valid_q);

  // ---- response port ----
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_lsu_rsp_valid_m4 && !lsu_l1_rsp_ready_m4 |=> l1_lsu_rsp_valid_m4 && $stable(
      l1_lsu_rsp_m4
  ));

  a_rsp_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) m4_valid_q |-> rsp_in_ready);

  // Stores come from word accesses, so every word is written whole or not at all.
  for (genvar word = 0; word < OC_LINE_WORDS; word++) begin : g_word
    a_word_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
        lsu_l1_req_valid_m1 && lsu_l1_req_m1.kind == OC_L1_STORE
        |-> lsu_l1_req_m1.byte_en[word*4+:4] inside {4'h0, 4'hF});
  end

  // ---- AXI master ----
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && (m_axi_arid != OC_AXI_ID_PROBE) |-> !id_busy_q[m_axi_arid]);

  // Checked in the clocked block, because the last beat clears the same
  // entry at this edge.
  always_ff @(posedge clk) begin
    if (rst_n && m_axi_rvalid && m_axi_rready) begin
      a_r_id_known :
      assert (id_busy_q[m_axi_rid])
      else
        $error("R beat with id %02x, no read outstanding on it (last %0d)", m_axi_rid, m_axi_rlast);
    end
  end

  // Ordinary writes use ID 0 and the exclusive write of an atomic the ID after the MSHRs.
  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> m_axi_bid inside {'0, OC_AXI_ID_W'(OC_MSHRS)});

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready);

  // rready drops only for one cycle after a reader lost two cycles in a row to fills.
  a_rready_yield :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (m_axi_rready == !fill_yield_q));

  // ---- tables ----
  a_valid_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) m2_valid_q |-> (valid_m2 & reserved_m2) == '0);

  a_alloc_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_go && m2_alloc |-> !mshr_hit_m2 && !wr_pending_m2 && !m2_reserved);

  a_merge_room :
  assert property (@(posedge clk) disable iff (!rst_n) m2_go && m2_merge |-> mshr_hit_m2 && !mshr_full_m2);

  a_store_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_go && m2_store && !m2_kill |-> !mshr_hit_m2 && !m2_reserved);

  // A store from the port is written only with no older store parked.
  a_store_port_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_go && m2_plain_store && !pk_reentry |-> !pk_store_parked);

  // A killed CTA's store or exclusive read, or any exclusive write, sent
  // past a fill of its line leaves it not to install.
  a_store_past_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_go && ((m2_store || m2_atom_read) && m2_kill || m2_atom_write)
      && (mshr_hit_m2 || m2_reserved) |-> m2_drop_fill);

  // ---- exclusive write leaves no line of its own in the L1 ----
  a_excl_write_inv :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_go && m2_atom_write && m2_hit
      |-> tag_inv && (tag_inv_set == m2_set) && (tag_inv_way == m2_hit_way));

  // ==========================================================================
  // MSHR and serve queue: every target answered once
  // ==========================================================================

  // ---- mirror of every MSHR from allocation to release ----
  // A target is read at most once, after its line was read or, for a killed
  // CTA, after its last beat. The MSHR is released once every target was
  // read and its line was read, a served response carries the target that
  // was read, and nothing is owed once both units are idle.
  logic    [ OC_MSHRS-1:0]                         busy_m;
  logic    [ OC_MSHRS-1:0][COUNT_W-1:0]            count_m;
  logic    [ OC_MSHRS-1:0][TARGETS-1:0][TGT_W-1:0] target_m;
  oc_cta_t [ OC_MSHRS-1:0][TARGETS-1:0]            cta_m;
  logic    [ OC_MSHRS-1:0][TARGETS-1:0]            dead_m;
  logic    [ OC_MSHRS-1:0][TARGETS-1:0]            dead_prev_q;
  logic                                            dead_waiting;
  logic                                            expect_dead_q;
  logic    [  TARGETS-1:0]                         release_after;
  logic    [  TARGETS-1:0]                         release_mask;
  logic    [ OC_MSHRS-1:0][TARGETS-1:0]            issued_m;
  logic    [ OC_MSHRS-1:0][ BEAT_W-1:0]            beats_m;
  logic    [ OC_MSHRS-1:0]                         last_m;
  logic    [ OC_MSHRS-1:0]                         err_m;
  logic    [ OC_MSHRS-1:0]                         inval_m;
  logic    [ OC_MSHRS-1:0]                         drop_m;
  logic    [ OC_MSHRS-1:0]                         upd_m;
  logic                                            expect_valid_q;
  logic    [    TGT_W-1:0]                         expect_tgt_q;
  logic                                            expect_err_q;
  logic    [          1:0]                         starve_run_q;
  logic                                            mshr_alloc;
  logic                                            mshr_merge;
  logic    [OC_MSHR_W-1:0]                         r_idx;
  logic                                            r_bad;
  logic    [  TARGETS-1:0]                         issued_after;

  assign mshr_alloc = m2_go && m2_alloc;
  assign mshr_merge = m2_go && m2_merge;
  assign r_idx = OC_MSHR_W'(m_axi_rid);
  assign r_bad = (m_axi_rresp == OC_AXI_SLVERR) || (m_axi_rresp == OC_AXI_DECERR);
  assign issued_after = issued_m[sv_tgt_idx] | (TARGETS'(1) << sv_tgt_slot);
  assign release_after = issued_m[sv_release_idx]
      | ((sv_tgt_rd && sv_tgt_idx == sv_release_idx) ? (TARGETS'(1) << sv_tgt_slot) : '0);
  assign release_mask = TARGETS'((1 << count_m[sv_release_idx]) - 1);

  // Targets of killed CTAs that are owed and whose line has had its last beat
  always_comb begin
    for (int m = 0; m < OC_MSHRS; m++) begin
      for (int slot = 0; slot < TARGETS; slot++) begin
        dead_m[m][slot] = busy_m[m] && last_m[m] && (COUNT_W'(slot) < count_m[m])
                       && !issued_m[m][slot] && lc_l1_kill_l[cta_m[m][slot]];
      end
    end
  end

  assign dead_waiting = (dead_m & dead_prev_q) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_m         <= '0;
      count_m        <= '0;
      issued_m       <= '0;
      beats_m        <= '0;
      last_m         <= '0;
      err_m          <= '0;
      inval_m        <= '0;
      drop_m         <= '0;
      upd_m          <= '0;
      expect_valid_q <= 1'b0;
      expect_tgt_q   <= '0;
      expect_err_q   <= 1'b0;
      expect_dead_q  <= 1'b0;
      dead_prev_q    <= '0;
      starve_run_q   <= '0;
    end else begin
      dead_prev_q <= dead_m;
      if (lc_l1_inval_req_l) inval_m <= inval_m | (busy_m & ~upd_m);
      if (m2_go && m2_drop_fill) drop_m <= drop_m | (busy_m & mshr_line_eq);
      if (mshr_alloc) begin
        busy_m[mshr_idx]      <= 1'b1;
        count_m[mshr_idx]     <= COUNT_W'(1);
        target_m[mshr_idx][0] <= mshr_target;
        cta_m[mshr_idx][0]    <= mshr_cta;
        issued_m[mshr_idx]    <= '0;
        beats_m[mshr_idx]     <= '0;
        last_m[mshr_idx]      <= 1'b0;
        err_m[mshr_idx]       <= 1'b0;
        inval_m[mshr_idx]     <= lc_l1_inval_req_l;
        drop_m[mshr_idx]      <= 1'b0;
        upd_m[mshr_idx]       <= 1'b0;
      end
      if (mshr_merge) begin
        target_m[mshr_idx][SLOT_W'(count_m[mshr_idx])] <= mshr_target;
        cta_m[mshr_idx][SLOT_W'(count_m[mshr_idx])] <= mshr_cta;
        count_m[mshr_idx] <= count_m[mshr_idx] + COUNT_W'(1);
      end
      if (fill_valid) begin
        beats_m[r_idx] <= beats_m[r_idx] + BEAT_W'(1);
        if (r_bad) err_m[r_idx] <= 1'b1;
        if (m_axi_rlast) last_m[r_idx] <= 1'b1;
      end
      if (sv_upd) upd_m[sv_upd_idx] <= 1'b1;
      if (sv_tgt_rd) issued_m[sv_tgt_idx] <= issued_after;
      if (sv_release) busy_m[sv_release_idx] <= 1'b0;
      if (sv_tgt_rd) begin
        expect_valid_q <= 1'b1;
        expect_tgt_q   <= target_m[sv_tgt_idx][sv_tgt_slot];
        expect_err_q   <= err_m[sv_tgt_idx];
        expect_dead_q  <= sv_tgt_dead;
      end else if (sv_rsp_accept) begin
        expect_valid_q <= 1'b0;
      end
      starve_run_q <= fill_starve ? starve_run_q + 2'd1 : 2'd0;
    end
  end

  a_mshr_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc |-> !busy_m[mshr_idx]);

  a_mshr_merge_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_merge |-> busy_m[mshr_idx] && !last_m[mshr_idx]
      && (count_m[mshr_idx] < COUNT_W'(TARGETS)));

  a_fill_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> busy_m[r_idx] && !last_m[r_idx] && (fill_beat == beats_m[r_idx])
      && (m_axi_rlast == (beats_m[r_idx] == BEAT_W'(OC_AXI_BEATS - 1))));

  a_serve_push_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_push |-> fill_valid && m_axi_rlast && (sv_idx == r_idx));

  a_install_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_upd |-> busy_m[sv_upd_idx] && last_m[sv_upd_idx] && !upd_m[sv_upd_idx]
      && (sv_install == !(err_m[sv_upd_idx] || inval_m[sv_upd_idx] || lc_l1_inval_req_l
                          || drop_m[sv_upd_idx])));

  a_target_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_tgt_rd |-> busy_m[sv_tgt_idx] && last_m[sv_tgt_idx] && (upd_m[sv_tgt_idx] || sv_tgt_dead)
      && (COUNT_W'(sv_tgt_slot) < count_m[sv_tgt_idx]) && !issued_m[sv_tgt_idx][sv_tgt_slot]);

  a_dead_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_tgt_rd && sv_tgt_dead |-> lc_l1_kill_l[cta_m[sv_tgt_idx][sv_tgt_slot]]);

  // A killed CTA's target goes ahead of every served one, one cycle after
  // both its kill and its last beat are seen.
  a_dead_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      dead_waiting && (!sv_rsp_valid || sv_rsp_accept) |-> sv_tgt_rd && sv_tgt_dead);

  a_release_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_release |-> busy_m[sv_release_idx] && upd_m[sv_release_idx]
      && (release_after == release_mask));

  a_response_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_rsp_valid |-> expect_valid_q && (sv_rsp_tgt == expect_tgt_q) && (sv_rsp_err == expect_err_q)
      && (sv_rsp_dead == expect_dead_q) && (!sv_rsp_dead || (sv_rsp_data == '0)));

  a_starve_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (starve_run_q == 2'd2) |-> !fill_starve);

  a_nothing_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mshr_busy && !sv_busy |-> (busy_m == '0) && !expect_valid_q);

  // ---- coverage of the waits ----
  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) m2_go && m2_merge);

  c_dead_read :
  cover property (@(posedge clk) disable iff (!rst_n) sv_tgt_rd && sv_tgt_dead);

  c_store_waits :
  cover property (@(posedge clk) disable iff (!rst_n) m2_valid_q && !m2_go && (mshr_hit_m2 || m2_reserved));

  c_rready_low :
  cover property (@(posedge clk) disable iff (!rst_n) !m_axi_rready);

  c_fill_yield :
  cover property (@(posedge clk) disable iff (!rst_n) fill_yield_q && m_axi_rvalid);

  c_ready_port :
  cover property (@(posedge clk) disable iff (!rst_n) lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1);

  c_hold_full :
  cover property (@(posedge clk) disable iff (!rst_n) hold_valid_q && !m2_go);

  c_killed_store_behind :
  cover property (@(posedge clk) disable iff (!rst_n)
      m2_park && m2_plain_store && m2_kill && pk_store_parked);

  c_hold_swap :
  cover property (@(posedge clk) disable iff (!rst_n) m2_swap);

  c_mshr_full :
  cover property (@(posedge clk) disable iff (!rst_n) m2_valid_q && mshr_full_m2);

endmodule
