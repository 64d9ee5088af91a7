// ============================================================================
// oc_lsu_l1req.sv : line assembly and the in-order L1 request port
// ============================================================================

module oc_lsu_l1req
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic          [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_rec_t       [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    // lines and passes
    input  logic                             co_l1q_valid_m3,
    input  oc_lsu_beat_t                     co_l1q_m3,
    output logic                             l1q_co_ready_m3,
    // write tracker
    input  logic                             wt_l1q_ready_m4,
    output logic                             l1q_wt_push_m4,
    output oc_lsu_wr_t                       l1q_wt_m4,
    // L1 request port
    output logic                             lsu_l1_req_valid_m1,
    output oc_l1_req_t                       lsu_l1_req_m1,
    input  logic                             l1_lsu_req_ready_m1,
    input  logic                             l1_lsu_kept_ready_m1,
    output logic                             lsu_lc_smem_pass_m,
    // global atomic sequencer
    output logic                             l1q_at_enter_m5,
    output oc_line_addr_t                    l1q_at_line_m5,
    input  logic                             at_l1q_hazard_m5,
    input  logic                             at_l1q_req_valid,
    input  oc_l1_req_t                       at_l1q_req,
    output logic                             l1q_at_req_ready,
    // kept load lines of killed CTAs
    input  logic                             kp_l1q_req_valid,
    input  oc_l1_req_t                       kp_l1q_req,
    output logic                             l1q_kp_req_ready,
    // instructions that perform no access
    input  logic                             fault_ok_m5,
    input  logic                             ret_ok_m5,
    output logic                             l1q_fault_fire_m5,
    output oc_fault_t                        l1q_fault_m5,
    output logic                             l1q_ret_own_m5,
    // lanes of a killed CTA's line withdrawn from the port
    output logic                             l1q_ret_abort_m5,
    output logic          [    OC_LDT_W-1:0] l1q_ret_idx_m5,
    output oc_lane_mask_t                    l1q_ret_lanes_m5,
    input  logic                             ret_l1q_ready_m5,
    output logic                             l1q_ret_fire_m5,
    output oc_sc_t                           l1q_ret_sc_m5,
    output oc_ld_rsp_t                       l1q_ret_m5,
    // entered and shared-store events
    output logic                             l1q_ev_valid_m5,
    output oc_sc_t                           l1q_ev_sc_m5,
    output oc_mem_event_t                    l1q_ev_m5
);

  // ==========================================================================
  // m4 beat register
  // ==========================================================================

  logic         valid_m4_q;
  oc_lsu_beat_t beat_m4_q;
  logic         ready_m4;
  logic         move_m4;
  logic         ready_m5;

  assign l1q_co_ready_m3 = !valid_m4_q || move_m4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m4_q <= 1'b0;
    else if (l1q_co_ready_m3) valid_m4_q <= co_l1q_valid_m3;
  end

  // Payload is read only while valid_m4_q is set.
  always_ff @(posedge clk) begin
    if (co_l1q_valid_m3 && l1q_co_ready_m3) beat_m4_q <= co_l1q_m3;
  end

  // ==========================================================================
  // m4: line address and store data
  // ==========================================================================

  logic       [OC_LINE_WORDS-1:0][ OC_LANES-1:0] word_lanes_m4;
  logic       [OC_LINE_WORDS-1:0][ OC_LANES-1:0] word_writer_m4;
  logic       [OC_LINE_WORDS-1:0]                word_en_m4;
  logic       [OC_LINE_WORDS-1:0][OC_WORD_W-1:0] word_data_m4;
  logic       [OC_LINE_BYTES-1:0]                byte_en_m4;
  oc_l1_req_t                                    req_m4;
  logic                                          global_store_m4;

  // Lanes storing to one word: the highest lane's data is written, as if the
  // lanes stored one after another in lane order.
  always_comb begin
    for (int word = 0; word < OC_LINE_WORDS; word++) begin
      for (int lane = 0; lane < OC_LANES; lane++) begin
        word_lanes_m4[word][lane] = beat_m4_q.lanes[lane] && (beat_m4_q.wofs[lane] == LSU_WOFS_W'(word));
      end
      word_en_m4[word]     = word_lanes_m4[word] != '0;
      word_writer_m4[word] = oc_lsu_last_one(word_lanes_m4[word]);
      word_data_m4[word]   = '0;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        word_data_m4[word] |= word_writer_m4[word][lane] ? beat_m4_q.data[lane] : '0;
      end
      byte_en_m4[word*4+:4] = {4{word_en_m4[word] && beat_m4_q.store}};
    end
  end

  always_comb begin
    req_m4.cta      = beat_m4_q.id.cta;
    req_m4.sc       = beat_m4_q.id.sc;
    req_m4.wslot    = beat_m4_q.id.wslot;
    req_m4.seq      = beat_m4_q.id.seq;
    req_m4.line     = beat_m4_q.base_line + OC_LINE_ADDR_W'(beat_m4_q.key);
    req_m4.ldt_idx  = beat_m4_q.ldt_idx;
    req_m4.lanes    = beat_m4_q.lanes;
    req_m4.byte_en  = byte_en_m4;
    req_m4.bank_en  = (beat_m4_q.path == LSU_PATH_SHARED) ? beat_m4_q.bank_en : '0;
    req_m4.bank_row = beat_m4_q.bank_row;
    req_m4.data     = word_data_m4;
    if (beat_m4_q.path == LSU_PATH_SHARED) begin
      req_m4.kind = beat_m4_q.store ? OC_L1_SMEM_WRITE : OC_L1_SMEM_READ;
    end else begin
      req_m4.kind = beat_m4_q.store ? OC_L1_STORE : OC_L1_LOAD;
    end
  end

  // ---- write tracker entry ----
  assign global_store_m4 = (beat_m4_q.path == LSU_PATH_GLOBAL) && beat_m4_q.store;
  assign ready_m4        = !global_store_m4 || wt_l1q_ready_m4;
  assign move_m4         = valid_m4_q && ready_m4 && ready_m5;
  assign l1q_wt_push_m4  = move_m4 && global_store_m4;
  assign l1q_wt_m4.id    = beat_m4_q.id;
  assign l1q_wt_m4.lanes = beat_m4_q.lanes;
  assign l1q_wt_m4.last  = beat_m4_q.last;

  // ==========================================================================
  // m5 request register
  // ==========================================================================

  logic        valid_m5_q;
  oc_lsu_out_t out_m5_q;
  logic        access_m5;
  logic        retire_m5;
  logic        noacc_go_m5;
  logic        line_kind_m5;
  logic        stream_go_m5;
  logic        taken_m5;
  logic        pick_at;
  logic        pick_kp;
  logic        dead_m5;
  logic        withdraw_ok_m5;
  logic        withdraw_m5;

  assign access_m5 = out_m5_q.path != LSU_PATH_NONE;
  assign noacc_go_m5 = (fault_ok_m5 || (out_m5_q.cause == OC_CAUSE_NONE)) && (ret_ok_m5 || !out_m5_q.load);

  // ---- exclusive accesses and kept lines share the port ----
  // The sequencer's requests go first and kept load lines next. A global
  // line of the stream that meets an atomic line without a result waits. A
  // kept line does not, because its data is discarded.
  assign line_kind_m5 = out_m5_q.req.kind inside {OC_L1_LOAD, OC_L1_STORE};
  assign stream_go_m5 = valid_m5_q && access_m5 && !(line_kind_m5 && at_l1q_hazard_m5) &&
                        !withdraw_ok_m5;
  assign pick_at = at_l1q_req_valid;
  assign pick_kp = kp_l1q_req_valid && !at_l1q_req_valid;
  assign l1q_at_req_ready = pick_at && l1_lsu_req_ready_m1;
  assign l1q_kp_req_ready = pick_kp && l1_lsu_kept_ready_m1;
  assign l1q_at_line_m5 = out_m5_q.req.line;

  // ---- killed CTA's request withdrawn ----
  // A load line or shared pass of a killed CTA that the L1 has not taken is
  // withdrawn from the port and retires as a beat without access, its lanes
  // dropped through the load table. The L1 ready never depends on the
  // request, so a withdrawn request leaves the L1 unchanged. Atomic passes
  // and global store lines stay, as the coalescer keeps them.
  // Loaded from the kill inputs a cycle ahead, as the rest of the unit
  // registers them, so the port's ready chain never starts at those inputs.
  logic dead_m5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dead_m5_q <= 1'b0;
    else if (move_m4) dead_m5_q <= oc_lsu_id_dead(lc_all_kill_l, lc_all_rec_l, beat_m4_q.id);
    else dead_m5_q <= oc_lsu_id_dead(lc_all_kill_l, lc_all_rec_l, out_m5_q.id);
  end

  assign dead_m5 = valid_m5_q && dead_m5_q;
  assign withdraw_ok_m5 = dead_m5 && access_m5 && !out_m5_q.atomic && !out_m5_q.gatom &&
                          (out_m5_q.req.kind inside {OC_L1_LOAD, OC_L1_SMEM_READ, OC_L1_SMEM_WRITE});
  assign withdraw_m5 = withdraw_ok_m5 && (!out_m5_q.load || ret_l1q_ready_m5);
  assign l1q_ret_abort_m5 = withdraw_ok_m5 && out_m5_q.load;
  assign l1q_ret_idx_m5 = out_m5_q.req.ldt_idx;
  assign l1q_ret_lanes_m5 = out_m5_q.req.lanes;

  assign taken_m5 = stream_go_m5 && !pick_at && !pick_kp && l1_lsu_req_ready_m1;
  assign retire_m5 = valid_m5_q && (access_m5 ? (taken_m5 || withdraw_m5) : noacc_go_m5);
  assign ready_m5 = !valid_m5_q || retire_m5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m5_q <= 1'b0;
    else if (ready_m5) valid_m5_q <= valid_m4_q && ready_m4;
  end

  // Payload is read only while valid_m5_q is set.
  always_ff @(posedge clk) begin
    if (move_m4) begin
      out_m5_q.id          <= beat_m4_q.id;
      out_m5_q.path        <= beat_m4_q.path;
      out_m5_q.load        <= beat_m4_q.load;
      out_m5_q.store       <= beat_m4_q.store;
      out_m5_q.atomic      <= beat_m4_q.atomic;
      out_m5_q.gatom       <= beat_m4_q.gatom;
      out_m5_q.to_stack    <= beat_m4_q.to_stack;
      out_m5_q.tag         <= beat_m4_q.tag;
      out_m5_q.first       <= beat_m4_q.first;
      out_m5_q.last        <= beat_m4_q.last;
      out_m5_q.cause       <= beat_m4_q.cause;
      out_m5_q.fault_lanes <= beat_m4_q.fault_lanes;
      out_m5_q.req         <= req_m4;
    end
  end

  // Every request is offered only in a cycle in which the L1 takes it, so an
  // exclusive request or kept line can pass a stream request that the L1
  // holds off, and the L1 can let it through ahead of a held live request.
  // The L1 ready comes from a flop and never depends on the request. A kept
  // line has a ready of its own, so live work in the L1 does not hold it.
  assign lsu_l1_req_valid_m1 = (l1_lsu_req_ready_m1 && (pick_at || stream_go_m5)) ||
                               (l1_lsu_kept_ready_m1 && pick_kp);
  assign lsu_l1_req_m1 = pick_at ? at_l1q_req : pick_kp ? kp_l1q_req : out_m5_q.req;
  assign lsu_lc_smem_pass_m = taken_m5 && (out_m5_q.path == LSU_PATH_SHARED);

  // ==========================================================================
  // m5: retirement side effects
  // ==========================================================================

  // ---- fault and empty return of an instruction without access ----
  assign l1q_fault_fire_m5 = retire_m5 && !access_m5 && (out_m5_q.cause != OC_CAUSE_NONE);
  assign l1q_ret_own_m5 = valid_m5_q && !access_m5 && out_m5_q.load;
  assign l1q_ret_fire_m5 = retire_m5 && !access_m5 && out_m5_q.load;
  assign l1q_ret_sc_m5 = out_m5_q.id.sc;
  assign l1q_at_enter_m5 = retire_m5 && out_m5_q.gatom;

  always_comb begin
    l1q_ret_m5          = '0;
    l1q_ret_m5.last     = 1'b1;
    l1q_ret_m5.to_stack = out_m5_q.to_stack;
    l1q_ret_m5.tag      = out_m5_q.tag;
  end

  assign l1q_fault_m5 = oc_lsu_fault_of(out_m5_q.id, out_m5_q.cause, out_m5_q.fault_lanes);

  // ---- events ----
  // A shared store is done when its last pass is accepted; an instruction
  // without access is entered and, for a store, done at once.
  logic stream_store_done_m5;

  assign stream_store_done_m5 = out_m5_q.last && out_m5_q.store && !out_m5_q.atomic &&
                                (out_m5_q.path != LSU_PATH_GLOBAL);
  assign l1q_ev_valid_m5 = retire_m5 && (out_m5_q.first || stream_store_done_m5);
  assign l1q_ev_sc_m5 = out_m5_q.id.sc;

  always_comb begin
    l1q_ev_m5.entered    = out_m5_q.first;
    l1q_ev_m5.load_done  = 1'b0;
    l1q_ev_m5.store_done = stream_store_done_m5;
    l1q_ev_m5.wslot      = out_m5_q.id.wslot;
  end

endmodule
