// ============================================================================
// oc_l1_port.sv : L1 request port, hold, pass and kept registers, m2 register
// ============================================================================

module oc_l1_port
  import oc_pkg::*;
#(
    parameter  int unsigned SET_W        = 8,
    parameter  int unsigned PARK_ENTRIES = 8,
    localparam int unsigned SET_LO_W     = SET_W - 2,
    localparam int unsigned TAG_W        = OC_LINE_ADDR_W - SET_LO_W,
    localparam int unsigned PARK_COUNT_W = $clog2(PARK_ENTRIES + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // ---- request port ----
    input  logic                             lsu_l1_req_valid_m1,
    input  oc_l1_req_t                       lsu_l1_req_m1,
    output logic                             l1_lsu_req_ready_m1,
    output logic                             l1_lsu_kept_ready_m1,
    output logic                             l1_lsu_kept_store_ready_m1,
    input  logic          [             1:0] lc_l1_split_l,
    input  logic          [OC_CTA_SLOTS-1:0] lc_l1_kill_l,
    // ---- write tracker ----
    input  logic                             wr_port_ready_m,
    input  logic                             wr_port_rsp_a,
    input  oc_line_addr_t                    wr_port_rsp_line_a,
    input  oc_cta_t                          wr_port_rsp_cta_a,
    // ---- park queue ----
    input  logic                             pk_port_pick_valid_m1,
    input  oc_l1_req_t                       pk_port_pick_req_m1,
    input  logic          [       SET_W-1:0] pk_port_pick_set_m1,
    output logic                             port_pk_take_m1,
    input  logic          [PARK_COUNT_W-1:0] pk_port_count_m,
    input  logic                             pk_port_leaving_m,
    input  logic                             pk_port_reentry_m2,
    input  logic                             pk_port_store_parked_m2,
    // ---- m2 ----
    input  logic                             ctl_port_go_m2,
    input  logic                             ctl_port_park_m2,
    input  logic                             ctl_port_defer_m2,
    input  logic                             lk_port_probe_wait_m2,
    output logic                             port_lk_own_store_m2,
    output logic          [       SET_W-1:0] port_tag_rd_set_m1,
    output logic                             port_l1_valid_m2,
    output oc_l1_req_t                       port_l1_req_m2,
    output logic          [       SET_W-1:0] port_l1_set_m2,
    output logic          [       TAG_W-1:0] port_l1_tag_m2,
    output logic                             port_l1_busy_m
);

  localparam int unsigned DIGITS = (TAG_W + 1) / 2;

  // ---- set mapping ----
  // Three slices select by the line address above the set bits modulo 3,
  // computed as a sum of base-4 digits because 4 is 1 modulo 3.
  function automatic logic [1:0] mod3(logic [TAG_W-1:0] value);
    logic [2*DIGITS-1:0] padded;
    logic [7:0] sum;
    logic [3:0] folded;
    padded = '0;
    padded[TAG_W-1:0] = value;
    sum = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      sum = sum + 8'(padded[2*digit+:2]);
    end
    folded = 4'(sum[1:0]) + 4'(sum[3:2]) + 4'(sum[5:4]) + 4'(sum[7:6]);
    case (folded)
      4'd0, 4'd3, 4'd6, 4'd9, 4'd12: mod3 = 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10, 4'd13: mod3 = 2'd1;
      default: mod3 = 2'd2;
    endcase
  endfunction

  function automatic logic [SET_W-1:0] set_of(oc_line_addr_t line, logic [1:0] split);
    logic [TAG_W-1:0] upper;
    logic [1:0] slice;
    upper = line[OC_LINE_ADDR_W-1:SET_LO_W];
    case (split)
      2'd3: slice = 2'd0;
      2'd2: slice = {1'b0, upper[0]};
      default: slice = mod3(upper);
    endcase
    return {slice, line[SET_LO_W-1:0]};
  endfunction

  // ---- signals ----
  logic                         m2_valid_q;
  oc_l1_req_t                   m2_req_q;
  logic          [   SET_W-1:0] m2_set_q;
  logic          [   TAG_W-1:0] m2_tag_q;
  logic          [   SET_W-1:0] set_m1;
  logic          [   SET_W-1:0] tag_rd_set;
  logic                         m2_take;
  logic                         m2_leave;
  logic                         m2_swap;
  logic                         kept_swap;
  logic                         m2_probe_wait;
  logic                         m2_withdraw;
  logic                         m2_fresh_global;
  logic                         m2_load_park;
  logic                         m2_load_kept;
  logic                         m2_load_hold;
  logic                         m2_load_pass;
  logic                         m2_load_port;
  logic                         req_take_m1;
  logic                         pk_room;
  logic                         store_clear;
  logic                         hold_store_clear;
  logic                         hold_valid_q;
  oc_l1_req_t                   hold_req_q;
  logic          [   SET_W-1:0] hold_set_q;
  logic                         hold_stuck_q;
  logic                         hold_withdraw;
  logic                         hold_admit;
  logic                         hold_refill;
  logic                         pass_valid_q;
  oc_l1_req_t                   pass_req_q;
  logic          [   SET_W-1:0] pass_set_q;
  logic                         pass_admit;
  logic                         pass_fill;
  logic                         kept_valid_q;
  oc_l1_req_t                   kept_req_q;
  logic          [   SET_W-1:0] kept_set_q;
  logic                         kept_take_m1;
  logic                         kept_flow;
  logic                         kept_block;
  logic                         kept_next_valid_q;
  oc_l1_req_t                   kept_next_req_q;
  logic          [   SET_W-1:0] kept_next_set_q;
  logic                         kept_to_head;
  logic                         kept_to_next;
  logic                         kept_shift;
  logic                         own_kept_next;
  logic                         kept_admit;
  logic                         hold_store;
  logic                         pass_store;
  logic                         kept_go;
  logic                         hold_go;
  logic                         pass_go;
  logic                         killed_first;
  logic                         wr_free;
  logic                         pk_room_two;
  logic                         wait_valid_q;
  oc_cta_t                      wait_cta_q;
  oc_sc_t                       wait_sc_q;
  oc_wslot_t                    wait_wslot_q;
  oc_seq_t                      wait_seq_q;
  oc_line_addr_t                wait_line_q;
  logic          [OC_LDT_W-1:0] wait_ldt_q;
  oc_lane_mask_t                wait_lanes_q;
  oc_l1_req_t                   wait_req;
  logic          [   SET_W-1:0] wait_set_q;
  logic                         wait_wake_q;
  logic                         wait_go;
  logic                         wait_load;
  logic                         m2_load_wait;
  logic                         own_hold;
  logic                         own_pass;
  logic                         own_kept;

  assign set_m1 = set_of(lsu_l1_req_m1.line, lc_l1_split_l);

  // Load lines and shared passes, which never park
  function automatic logic flows(oc_l1_kind_e kind);
    return kind inside {OC_L1_LOAD, OC_L1_SMEM_READ, OC_L1_SMEM_WRITE};
  endfunction

  // ---- request hold register ----
  // Both readies come from flops, so the load-store unit never waits on the
  // m2 decision and the bank arbitration of the same cycle.
  assign l1_lsu_req_ready_m1 = (!hold_valid_q || (hold_stuck_q && !pass_valid_q)) && !kept_block;
  assign req_take_m1 = lsu_l1_req_valid_m1 && l1_lsu_req_ready_m1;

  // ---- kept register ----
  // Two entries, so that kept lines can follow each other into m2 in every
  // cycle although the kept ready comes from flops. A store taken here holds
  // the live ready low until it enters m2, so that no younger store passes it
  // and the write responses keep the order of the port. Every other kept
  // request enters as a load line does. A killed CTA's store is offered here
  // only on its own ready, which is set only while the store can enter m2
  // without waiting for a live store or a park slot, so a store never holds
  // the kept register for live work.
  assign l1_lsu_kept_ready_m1 = l1_lsu_req_ready_m1 || !kept_next_valid_q;
  assign l1_lsu_kept_store_ready_m1 = !kept_valid_q && !hold_store && !pass_store
                                   && (pk_room_two || store_clear);
  assign kept_take_m1 = lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1 && !kept_next_valid_q;
  assign kept_to_head = kept_take_m1 && (!kept_valid_q || m2_load_kept);
  assign kept_to_next = kept_take_m1 && !kept_to_head;
  assign kept_shift = m2_load_kept && kept_next_valid_q;
  assign kept_flow = kept_req_q.kind != OC_L1_STORE;
  assign kept_block = (kept_valid_q && !kept_flow)
                   || (kept_next_valid_q && (kept_next_req_q.kind == OC_L1_STORE));
  assign hold_store = hold_valid_q && (hold_req_q.kind == OC_L1_STORE);
  assign pass_store = pass_valid_q && (pass_req_q.kind == OC_L1_STORE);

  assign m2_leave = m2_valid_q && (ctl_port_go_m2 || ctl_port_park_m2 || ctl_port_defer_m2);
  assign m2_take = !m2_valid_q || m2_leave;

  // ---- swap of a killed CTA's request ----
  // A re-entered request is not swapped, because it keeps its park slot.
  function automatic logic withdrawable(oc_l1_kind_e kind, oc_cta_t cta,
                                        logic [OC_CTA_SLOTS-1:0] kill);
    return kill[cta] && flows(kind);
  endfunction

  assign hold_withdraw = withdrawable(hold_req_q.kind, hold_req_q.cta, lc_l1_kill_l);
  assign m2_withdraw = withdrawable(m2_req_q.kind, m2_req_q.cta, lc_l1_kill_l);
  // A kept load of a killed CTA that waits in m2 for a probe slot waits for
  // other killed CTAs' probe reads, so it changes places with a killed CTA's
  // request at the head of the kept register or in the hold register.
  assign m2_probe_wait = m2_valid_q && lk_port_probe_wait_m2 && !pk_port_reentry_m2;
  assign kept_swap = m2_probe_wait && kept_valid_q && kept_flow && !pk_port_leaving_m;
  assign m2_swap = m2_valid_q && !m2_leave && !pk_port_reentry_m2 && hold_valid_q && hold_withdraw
                && (!m2_withdraw || m2_probe_wait) && !kept_swap;

  // ---- admission into m2 ----
  // A request that might park enters only with a park slot sure to be free
  // for it, so a full queue holds requests in front of m2, never in it. The
  // exclusive write enters regardless, because parked stores may wait for
  // the end of its sequence. A killed CTA's store without a slot enters only
  // when no store is ahead of it and the store buffer and write tracker have
  // room, which only m2 can take, so it is written at once and never needs
  // to park.
  function automatic logic admit(oc_l1_kind_e kind, oc_cta_t cta, logic room, logic leaving,
                                 logic clear, logic [OC_CTA_SLOTS-1:0] kill);
    if (leaving) return 1'b0;
    if (kind inside {OC_L1_SMEM_READ, OC_L1_SMEM_WRITE, OC_L1_ATOM_WRITE}) return 1'b1;
    if (kill[cta] && (kind inside {OC_L1_LOAD, OC_L1_ATOM_READ})) return 1'b1;
    if (kill[cta] && (kind == OC_L1_STORE)) return clear || room;
    return room;
  endfunction

  assign wr_free = wr_port_ready_m && !(m2_valid_q && (m2_req_q.kind == OC_L1_ATOM_WRITE));
  assign store_clear = !pk_port_store_parked_m2 && !(m2_valid_q && (m2_req_q.kind == OC_L1_STORE))
                    && wr_free;
  assign hold_store_clear = store_clear && !(hold_req_q.kind == OC_L1_STORE);

  assign m2_fresh_global = m2_valid_q && !pk_port_reentry_m2
                        && !(m2_req_q.kind inside {OC_L1_SMEM_READ, OC_L1_SMEM_WRITE});
  assign pk_room = 32'(pk_port_count_m) + 32'(m2_fresh_global) < PARK_ENTRIES;

  // The request in m2 can park in the cycle the store is taken, so the kept
  // store ready asks for one slot more.
  assign pk_room_two = 32'(pk_port_count_m) + 32'(m2_fresh_global) + 1 < PARK_ENTRIES;
  assign hold_admit = admit(
      hold_req_q.kind, hold_req_q.cta, pk_room, pk_port_leaving_m, store_clear, lc_l1_kill_l
  );
  assign kept_admit = kept_flow ? !pk_port_leaving_m : (!hold_store && !pass_store && admit(
      kept_req_q.kind, kept_req_q.cta, pk_room, pk_port_leaving_m, store_clear, lc_l1_kill_l
  ));
  assign pass_admit = admit(
      pass_req_q.kind, pass_req_q.cta, 1'b0, pk_port_leaving_m, hold_store_clear, lc_l1_kill_l
  ) && !((pass_req_q.kind == OC_L1_ATOM_WRITE) && (pass_req_q.line == hold_req_q.line));

  // ---- killed requests ahead of re-entries ----
  // A killed CTA's request in the kept, hold or pass register that m2 admits
  // goes ahead of the parked re-entries, so live wake events never delay it.
  // A live held request ahead of a killed one in the pass register goes too.
  assign kept_go = kept_valid_q && kept_admit;
  assign hold_go = hold_valid_q && hold_admit;
  assign pass_go = pass_valid_q && pass_admit && !hold_go;
  assign killed_first = wait_go || kept_go
                     || (hold_go && (lc_l1_kill_l[hold_req_q.cta]
                                     || (pass_valid_q && lc_l1_kill_l[pass_req_q.cta])))
                     || (pass_go && lc_l1_kill_l[pass_req_q.cta]);

  assign m2_load_park = m2_take && pk_port_pick_valid_m1 && !killed_first;
  assign m2_load_wait = m2_take && !m2_load_park && wait_go;
  assign m2_load_kept = m2_take && !m2_load_park && !m2_load_wait && kept_go;
  assign m2_load_hold = m2_take && !m2_load_park && !m2_load_wait && !m2_load_kept && hold_go;
  assign m2_load_pass = m2_take && !m2_load_park && !m2_load_wait && !m2_load_kept && !m2_load_hold
                     && pass_go;
  assign m2_load_port = m2_take && !pk_port_pick_valid_m1 && !m2_load_wait && !m2_load_kept
                     && !hold_valid_q
                     && req_take_m1 && admit(
      lsu_l1_req_m1.kind, lsu_l1_req_m1.cta, pk_room, pk_port_leaving_m, store_clear, lc_l1_kill_l
  );

  // ---- hold and pass registers ----
  assign hold_refill = hold_valid_q ? (m2_load_hold && (pass_valid_q || req_take_m1))
                                    : (req_take_m1 && !m2_load_port);
  assign pass_fill = hold_valid_q && req_take_m1 && !m2_load_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_stuck_q <= 1'b0;
      pass_valid_q <= 1'b0;
    end else begin
      if (hold_valid_q) hold_valid_q <= !m2_load_hold || hold_refill;
      else hold_valid_q <= hold_refill;
      hold_stuck_q <= hold_valid_q && !m2_load_hold && !hold_admit && !m2_swap;
      if (pass_fill) pass_valid_q <= 1'b1;
      else if (m2_load_pass || (m2_load_hold && pass_valid_q)) pass_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid_q      <= 1'b0;
      kept_next_valid_q <= 1'b0;
    end else begin
      kept_valid_q      <= kept_to_head || kept_shift || (kept_valid_q && !m2_load_kept);
      kept_next_valid_q <= kept_to_next || (kept_next_valid_q && !kept_shift);
    end
  end

  // Kept fields are read only while their valid bit is set.
  always_ff @(posedge clk) begin
    if (kept_to_head) begin
      kept_req_q <= lsu_l1_req_m1;
      kept_set_q <= set_m1;
    end else if (kept_shift) begin
      kept_req_q <= kept_next_req_q;
      kept_set_q <= kept_next_set_q;
    end else if (kept_swap) begin
      kept_req_q <= m2_req_q;
      kept_set_q <= m2_set_q;
    end
    if (kept_to_next) begin
      kept_next_req_q <= lsu_l1_req_m1;
      kept_next_set_q <= set_m1;
    end
  end

  // Held fields are read only while their valid bit is set.
  always_ff @(posedge clk) begin
    if (m2_swap) begin
      hold_req_q <= m2_req_q;
      hold_set_q <= m2_set_q;
    end else if (hold_refill && hold_valid_q && pass_valid_q) begin
      hold_req_q <= pass_req_q;
      hold_set_q <= pass_set_q;
    end else if (hold_refill) begin
      hold_req_q <= lsu_l1_req_m1;
      hold_set_q <= set_m1;
    end
    if (pass_fill) begin
      pass_req_q <= lsu_l1_req_m1;
      pass_set_q <= set_m1;
    end
  end

  // ---- exclusive read wait register ----
  // A killed CTA's exclusive read that m2 defers waits here, off m2, for a
  // write response of its own CTA to its line. A response in the cycle of
  // the deferral also wakes it, as m2 decided on the tracker before it.
  // Only one exclusive read is in the L1 at a time.
  assign wait_load = m2_valid_q && ctl_port_defer_m2;
  assign wait_go   = wait_valid_q && wait_wake_q && !pk_port_leaving_m;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
      wait_wake_q  <= 1'b0;
    end else if (wait_load) begin
      wait_valid_q <= 1'b1;
      wait_wake_q  <= wr_port_rsp_a;
    end else if (m2_load_wait) begin
      wait_valid_q <= 1'b0;
      wait_wake_q  <= 1'b0;
    end else if (wait_valid_q && wr_port_rsp_a && (wr_port_rsp_line_a == wait_line_q)
                 && (wr_port_rsp_cta_a == wait_cta_q)) begin
      wait_wake_q <= 1'b1;
    end
  end

  // Wait fields are read only while wait_valid_q is set. An exclusive read
  // carries no data, so only its address and target fields are kept.
  always_ff @(posedge clk) begin
    if (wait_load) begin
      wait_cta_q   <= m2_req_q.cta;
      wait_sc_q    <= m2_req_q.sc;
      wait_wslot_q <= m2_req_q.wslot;
      wait_seq_q   <= m2_req_q.seq;
      wait_line_q  <= m2_req_q.line;
      wait_ldt_q   <= m2_req_q.ldt_idx;
      wait_lanes_q <= m2_req_q.lanes;
      wait_set_q   <= m2_set_q;
    end
  end

  always_comb begin
    wait_req         = '0;
    wait_req.kind    = OC_L1_ATOM_READ;
    wait_req.cta     = wait_cta_q;
    wait_req.sc      = wait_sc_q;
    wait_req.wslot   = wait_wslot_q;
    wait_req.seq     = wait_seq_q;
    wait_req.line    = wait_line_q;
    wait_req.ldt_idx = wait_ldt_q;
    wait_req.lanes   = wait_lanes_q;
  end

  // ---- own stores in front of m2 ----
  function automatic logic own_store(logic valid, oc_l1_kind_e kind, oc_cta_t cta,
                                     oc_line_addr_t line);
    return valid && (kind == OC_L1_STORE) && (cta == m2_req_q.cta) && (line == m2_req_q.line);
  endfunction

  assign own_hold = own_store(hold_valid_q, hold_req_q.kind, hold_req_q.cta, hold_req_q.line);
  assign own_pass = own_store(pass_valid_q, pass_req_q.kind, pass_req_q.cta, pass_req_q.line);
  assign own_kept = own_store(kept_valid_q, kept_req_q.kind, kept_req_q.cta, kept_req_q.line);
  assign own_kept_next = own_store(
      kept_next_valid_q, kept_next_req_q.kind, kept_next_req_q.cta, kept_next_req_q.line
  );
  assign port_lk_own_store_m2 = own_hold || own_pass || own_kept || own_kept_next;

  // A waiting request reads its tags again every cycle, so it never decides on
  // a tag that m2 rewrote in the cycle it was read.
  always_comb begin
    if (m2_load_park) tag_rd_set = pk_port_pick_set_m1;
    else if (m2_load_wait) tag_rd_set = wait_set_q;
    else if (m2_load_kept || kept_swap) tag_rd_set = kept_set_q;
    else if (m2_swap || m2_load_hold) tag_rd_set = hold_set_q;
    else if (m2_load_pass) tag_rd_set = pass_set_q;
    else if (m2_load_port) tag_rd_set = set_m1;
    else tag_rd_set = m2_set_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m2_valid_q <= 1'b0;
    else if (m2_take)
      m2_valid_q <= m2_load_park || m2_load_wait || m2_load_kept || m2_load_hold || m2_load_pass
                 || m2_load_port;
  end

  // Request fields are read only while m2_valid_q is set.
  always_ff @(posedge clk) begin
    if (m2_load_park) begin
      m2_req_q <= pk_port_pick_req_m1;
      m2_set_q <= pk_port_pick_set_m1;
      m2_tag_q <= pk_port_pick_req_m1.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end else if (m2_load_wait) begin
      m2_req_q <= wait_req;
      m2_set_q <= wait_set_q;
      m2_tag_q <= wait_line_q[OC_LINE_ADDR_W-1:SET_LO_W];
    end else if (m2_load_kept || kept_swap) begin
      m2_req_q <= kept_req_q;
      m2_set_q <= kept_set_q;
      m2_tag_q <= kept_req_q.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end else if (m2_swap || m2_load_hold) begin
      m2_req_q <= hold_req_q;
      m2_set_q <= hold_set_q;
      m2_tag_q <= hold_req_q.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end else if (m2_load_pass) begin
      m2_req_q <= pass_req_q;
      m2_set_q <= pass_set_q;
      m2_tag_q <= pass_req_q.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end else if (m2_load_port) begin
      m2_req_q <= lsu_l1_req_m1;
      m2_set_q <= set_m1;
      m2_tag_q <= lsu_l1_req_m1.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end
  end

  // ---- outputs ----
  assign port_pk_take_m1 = m2_load_park;
  assign port_tag_rd_set_m1 = tag_rd_set;
  assign port_l1_valid_m2 = m2_valid_q;
  assign port_l1_req_m2 = m2_req_q;
  assign port_l1_set_m2 = m2_set_q;
  assign port_l1_tag_m2 = m2_tag_q;
  assign port_l1_busy_m     = hold_valid_q || pass_valid_q || kept_valid_q || kept_next_valid_q
                           || wait_valid_q;

endmodule
