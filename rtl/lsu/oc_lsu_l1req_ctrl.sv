// ============================================================================
// oc_lsu_l1req_ctrl.sv : control of the in-order L1 request port
// ============================================================================

module oc_lsu_l1req_ctrl
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic          [ OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_rec_t       [ OC_CTA_SLOTS-1:0] lc_all_rec_l,
    // lines and passes
    input  logic                              co_l1q_valid_m3,
    input  logic                              co_l1q_kept_m3,
    input  oc_lsu_beat_t                      co_l1q_m3,
    output logic                              l1q_co_ready_m3,
    // write tracker
    input  logic                              wt_l1q_ready_m4,
    output logic                              l1q_wt_push_m4,
    output oc_lsu_wr_t                        l1q_wt_m4,
    // L1 request port
    output logic                              lsu_l1_req_valid_m1,
    output oc_l1_req_t                        lsu_l1_req_m1,
    input  logic                              l1_lsu_req_ready_m1,
    input  logic                              l1_lsu_kept_ready_m1,
    input  logic                              l1_lsu_kept_store_ready_m1,
    output logic                              lsu_lc_smem_pass_m,
    // global atomic sequencer
    output logic                              l1q_at_enter_m5,
    output oc_line_addr_t                     l1q_at_line_m5,
    input  logic                              at_l1q_hazard_m5,
    input  logic                              at_l1q_req_valid,
    // The data and byte enables go to the word slices.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_l1_req_t                        at_l1q_req,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              l1q_at_req_ready,
    // kept load lines of killed CTAs
    input  logic                              kp_l1q_req_valid,
    input  oc_l1_req_t                        kp_l1q_req,
    output logic                              l1q_kp_req_ready,
    // instructions that perform no access
    input  logic                              fault_ok_m5,
    input  logic                              ret_ok_m5,
    output logic                              l1q_fault_fire_m5,
    output oc_fault_t                         l1q_fault_m5,
    output logic                              l1q_ret_own_m5,
    // lanes of a killed CTA's line withdrawn from the port
    output logic                              l1q_ret_abort_m5,
    output logic          [     OC_LDT_W-1:0] l1q_ret_idx_m5,
    output oc_lane_mask_t                     l1q_ret_lanes_m5,
    input  logic                              ret_l1q_ready_m5,
    output logic                              l1q_ret_fire_m5,
    output oc_sc_t                            l1q_ret_sc_m5,
    output oc_ld_rsp_t                        l1q_ret_m5,
    // entered and shared-store events
    output logic                              l1q_ev_valid_m5,
    output oc_sc_t                            l1q_ev_sc_m5,
    output oc_mem_event_t                     l1q_ev_m5,
    // word slices
    output oc_lane_mask_t                     beat_lanes_m4,
    output oc_lsu_wofs_t                      beat_wofs_m4,
    output oc_warp_data_t                     beat_data_m4,
    output logic                              beat_store_m4,
    output logic                              move_m4,
    output logic                              pick_at,
    output logic                              word_zero_m1,
    output logic                              word_m4_m1,
    input  logic          [    OC_LINE_W-1:0] port_data_m1,
    input  logic          [OC_LINE_BYTES-1:0] port_byte_en_m1,
    // stage registers, read by the testbench
    output logic                              valid_m4_q,
    output logic                              valid_m5_q,
    output oc_lsu_out_t                       out_m5_q
);

  // ==========================================================================
  // m4 beat register
  // ==========================================================================

  oc_lsu_beat_t beat_m4_q;
  logic         ready_m4;
  logic         ready_m5;
  logic         retire_m5;
  logic         bypass_m4;
  logic         withdraw_m4;
  logic         main_ready_m3;
  logic         side_load_m3;
  logic         side_valid_q;
  logic         pick_side;

  // A kept load line that m4 cannot take goes to the side register instead,
  // unless m4 holds a line that passes m5 itself, and while the side register
  // is full the next kept line follows it there. The side register thus
  // always holds the youngest kept line, and the port takes the killed CTAs'
  // requests oldest first: m5, the side register, m4.
  logic         side_open_m3;
  logic         m4_take_m3;
  logic         kept_line_m4;
  logic         atom_pass_m4;

  assign main_ready_m3 = !valid_m4_q || move_m4 || bypass_m4 || withdraw_m4;
  assign m4_take_m3 = main_ready_m3 && !(co_l1q_kept_m3 && side_valid_q);
  assign side_open_m3    = co_l1q_kept_m3 && (!side_valid_q || pick_side) && !kept_line_m4 &&
                           !atom_pass_m4;
  assign side_load_m3 = co_l1q_valid_m3 && side_open_m3 && !m4_take_m3;
  assign l1q_co_ready_m3 = m4_take_m3 || side_open_m3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m4_q <= 1'b0;
    else if (main_ready_m3) valid_m4_q <= co_l1q_valid_m3 && m4_take_m3;
  end

  // Payload is read only while valid_m4_q is set.
  always_ff @(posedge clk) begin
    if (co_l1q_valid_m3 && m4_take_m3) beat_m4_q <= co_l1q_m3;
  end

  // ==========================================================================
  // m4: line address
  // ==========================================================================

  oc_l1_req_t req_m4;
  logic       global_store_m4;

  always_comb begin
    req_m4.cta      = beat_m4_q.id.cta;
    req_m4.sc       = beat_m4_q.id.sc;
    req_m4.wslot    = beat_m4_q.id.wslot;
    req_m4.seq      = beat_m4_q.id.seq;
    req_m4.line     = beat_m4_q.base_line + OC_LINE_ADDR_W'(beat_m4_q.key);
    req_m4.ldt_idx  = beat_m4_q.ldt_idx;
    req_m4.lanes    = beat_m4_q.lanes;
    req_m4.byte_en  = '0;  // in the word slices
    req_m4.bank_en  = (beat_m4_q.path == LSU_PATH_SHARED) ? beat_m4_q.bank_en : '0;
    req_m4.bank_row = beat_m4_q.bank_row;
    req_m4.data     = '0;  // in the word slices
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

  // ---- to the word slices ----
  assign beat_lanes_m4   = beat_m4_q.lanes;
  assign beat_wofs_m4    = beat_m4_q.wofs;
  assign beat_data_m4    = beat_m4_q.data;
  assign beat_store_m4   = beat_m4_q.store;

  // ==========================================================================
  // m5 request register
  // ==========================================================================

  logic access_m5;
  logic noacc_go_m5;
  logic line_kind_m5;
  logic stream_go_m5;
  logic taken_m5;
  logic dead_m5;
  logic dead_m5_q;
  logic killed_m5_q;
  logic pick_kp;
  logic side_event;
  logic hazard_m5_q;
  logic withdraw_ok_m5;
  logic withdraw_m5;

  assign access_m5 = out_m5_q.path != LSU_PATH_NONE;
  assign noacc_go_m5 = (fault_ok_m5 || (out_m5_q.cause == OC_CAUSE_NONE)) &&
                       (ret_ok_m5 || !out_m5_q.load);

  // ---- exclusive accesses and kept lines share the port ----
  // The sequencer's requests go first, kept load lines next and the stream
  // last. A request of a killed CTA may also go on the kept ready, so it
  // passes a live request that the live ready holds. A killed CTA's store
  // line goes on the kept store ready instead, which the L1 sets only while
  // the store cannot wait in its kept register behind live stores. A global line of the
  // stream that meets an atomic line without a result waits. A killed CTA's
  // load line does not, because its data is discarded.
  logic [OC_CTA_SLOTS-1:0] kill_q;
  logic                    at_killed;
  logic                    at_ready;
  logic                    stream_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_q <= '0;
    else kill_q <= lc_all_kill_l;
  end

  assign at_killed = kill_q[at_l1q_req.cta];
  assign at_ready = l1_lsu_req_ready_m1 || (at_killed && l1_lsu_kept_ready_m1);
  assign stream_ready = l1_lsu_req_ready_m1 ||
                        (killed_m5_q && ((out_m5_q.req.kind == OC_L1_STORE) ?
                                         l1_lsu_kept_store_ready_m1 : l1_lsu_kept_ready_m1));

  assign line_kind_m5 = (out_m5_q.req.kind == OC_L1_STORE) ||
                        ((out_m5_q.req.kind == OC_L1_LOAD) && !killed_m5_q);
  assign stream_go_m5 = valid_m5_q && access_m5 && !(line_kind_m5 && hazard_m5_q) &&
                        !withdraw_ok_m5;
  assign pick_at = at_l1q_req_valid && at_ready;
  assign pick_kp = kp_l1q_req_valid && !pick_at && l1_lsu_kept_ready_m1;
  assign l1q_at_req_ready = pick_at;
  assign l1q_kp_req_ready = pick_kp;

  // ---- atomic line hazard, a cycle ahead ----
  // The sequencer checks the line that m5 will hold in the next cycle, and
  // the result is registered, so the port's ready chain never starts at the
  // sequencer's line compare. A hazard that clears is seen a cycle late,
  // which only holds a line one cycle more. A new hazard for a younger line
  // appears only when an atomic's marker leaves m5, so the line after a
  // marker always waits one cycle and is then checked against the entered
  // atomic.
  assign l1q_at_line_m5 = move_m4 ? req_m4.line : out_m5_q.req.line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hazard_m5_q <= 1'b0;
    else hazard_m5_q <= at_l1q_hazard_m5 || l1q_at_enter_m5;
  end

  // ---- killed CTA's line or pass past a held request ----
  // A kept load line or a shared atomic pass of a killed CTA in m4 goes to
  // the port on the kept ready while m5 holds a request that does not leave,
  // so neither waits for live work. Load data is discarded, and neither
  // pushes into the write tracker. A dead load line and any other shared
  // pass of a killed CTA are withdrawn from m4 instead.
  logic killed_m4_q;
  logic dead_m4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed_m4_q <= 1'b0;
      dead_m4_q   <= 1'b0;
    end else if (co_l1q_valid_m3 && m4_take_m3) begin
      killed_m4_q <= lc_all_kill_l[co_l1q_m3.id.cta];
      dead_m4_q   <= oc_lsu_id_dead(lc_all_kill_l, lc_all_rec_l, co_l1q_m3.id);
    end else begin
      killed_m4_q <= lc_all_kill_l[beat_m4_q.id.cta];
      dead_m4_q   <= oc_lsu_id_dead(lc_all_kill_l, lc_all_rec_l, beat_m4_q.id);
    end
  end

  assign kept_line_m4 = valid_m4_q && killed_m4_q && !dead_m4_q &&
                        (beat_m4_q.path == LSU_PATH_GLOBAL) && beat_m4_q.load &&
                        !beat_m4_q.store && !beat_m4_q.atomic && !beat_m4_q.gatom;
  assign atom_pass_m4 = valid_m4_q && killed_m4_q && (beat_m4_q.path == LSU_PATH_SHARED) &&
                        beat_m4_q.atomic;
  assign bypass_m4 = (kept_line_m4 || atom_pass_m4) && valid_m5_q && !retire_m5 &&
                     l1_lsu_kept_ready_m1 && !pick_at && !pick_kp && !pick_side;

  // ---- killed CTA's request withdrawn ----
  // A load line or shared pass of a killed CTA that the L1 has not taken is
  // withdrawn from the port and retires as a beat without access, its lanes
  // dropped through the load table. The L1 ready never depends on the
  // request, so a withdrawn request leaves the L1 unchanged. Atomic passes
  // and global store lines stay, as the coalescer keeps them.
  // Loaded from the kill inputs a cycle ahead, as the rest of the unit
  // registers them, so the port's ready chain never starts at those inputs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_m5_q   <= 1'b0;
      killed_m5_q <= 1'b0;
    end else if (move_m4) begin
      dead_m5_q   <= oc_lsu_id_dead(lc_all_kill_l, lc_all_rec_l, beat_m4_q.id);
      killed_m5_q <= lc_all_kill_l[beat_m4_q.id.cta];
    end else begin
      dead_m5_q   <= oc_lsu_id_dead(lc_all_kill_l, lc_all_rec_l, out_m5_q.id);
      killed_m5_q <= lc_all_kill_l[out_m5_q.id.cta];
    end
  end

  assign dead_m5 = valid_m5_q && dead_m5_q;
  assign withdraw_ok_m5 = dead_m5 && access_m5 && !out_m5_q.atomic && !out_m5_q.gatom &&
                          (out_m5_q.req.kind inside {OC_L1_LOAD, OC_L1_SMEM_READ,
                                                     OC_L1_SMEM_WRITE});
  assign withdraw_m5 = withdraw_ok_m5 && (!out_m5_q.load || ret_l1q_ready_m5);

  // ---- killed CTA's beat retired from m4 ----
  // A dead load line, a shared pass or a beat without access of a killed
  // CTA in m4 retires there while m5 holds a global line or a live shared
  // pass, so it waits neither for live work nor for another killed CTA's
  // line. m5 is not offered in that cycle, which leaves it the event, abort,
  // fault and empty-return ports. m5 then never holds an earlier pass of a
  // killed shared store, whose done event must follow it. A kept global
  // atomic's marker stays, because the sequencer starts its sequence only
  // after the marker leaves m5. A dropped atomic's marker leaves from m4 and
  // enters its sequencer entry there, which then returns its lanes without
  // an access. m5 holds an access then, so no older marker is left to enter.
  logic dead_line_m4;
  logic killed_pass_m4;
  logic killed_noacc_m4;
  logic held_m5;
  logic withdraw_ok_m4;
  logic noacc_go_m4;
  logic store_done_m4;

  assign dead_line_m4 = valid_m4_q && dead_m4_q && (beat_m4_q.path == LSU_PATH_GLOBAL) &&
                        beat_m4_q.load && !beat_m4_q.store && !beat_m4_q.atomic &&
                        !beat_m4_q.gatom;
  assign killed_pass_m4 = valid_m4_q && killed_m4_q && (beat_m4_q.path == LSU_PATH_SHARED) &&
                          !beat_m4_q.atomic;
  assign killed_noacc_m4 = valid_m4_q && killed_m4_q && (beat_m4_q.path == LSU_PATH_NONE) &&
                           (!beat_m4_q.gatom || dead_m4_q);
  assign held_m5 = valid_m5_q && access_m5 && !withdraw_ok_m5 &&
                   !(killed_m5_q && (out_m5_q.path == LSU_PATH_SHARED));
  assign withdraw_ok_m4 = (dead_line_m4 || killed_pass_m4 || killed_noacc_m4) && held_m5;
  assign noacc_go_m4 = (fault_ok_m5 || (beat_m4_q.cause == OC_CAUSE_NONE)) &&
                       (ret_ok_m5 || !beat_m4_q.load);
  assign withdraw_m4 = withdraw_ok_m4 &&
                       (killed_noacc_m4 ? noacc_go_m4 : (!beat_m4_q.load || ret_l1q_ready_m5));
  assign store_done_m4 = beat_m4_q.last && beat_m4_q.store && !beat_m4_q.atomic &&
                         (beat_m4_q.path != LSU_PATH_GLOBAL);

  assign l1q_ret_abort_m5 = (withdraw_ok_m5 && out_m5_q.load) ||
                            (withdraw_ok_m4 && !killed_noacc_m4 && beat_m4_q.load);
  assign l1q_ret_idx_m5 = withdraw_ok_m4 ? beat_m4_q.ldt_idx : out_m5_q.req.ldt_idx;
  assign l1q_ret_lanes_m5 = withdraw_ok_m4 ? beat_m4_q.lanes : out_m5_q.req.lanes;

  assign taken_m5 = stream_go_m5 && !pick_at && !pick_kp && !pick_side && !withdraw_ok_m4 &&
                    stream_ready;
  assign retire_m5 = valid_m5_q && (access_m5 ? (taken_m5 || withdraw_m5) :
                                                (noacc_go_m5 && !side_event));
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

  // ==========================================================================
  // Side register: kept load lines beside m4
  // ==========================================================================

  // A kept load line of a killed CTA that m4 cannot take waits here and goes
  // to the port on the kept ready, so it never waits for the requests held in
  // m4 and m5. Its data is discarded and it pushes nothing into the write
  // tracker, so it may pass them.
  oc_lsu_side_t side_q;
  oc_l1_req_t   side_req;
  logic         side_event_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) side_valid_q <= 1'b0;
    else if (side_load_m3) side_valid_q <= 1'b1;
    else if (pick_side) side_valid_q <= 1'b0;
  end

  // Payload is read only while side_valid_q is set.
  always_ff @(posedge clk) begin
    if (side_load_m3) begin
      side_q.id        <= co_l1q_m3.id;
      side_q.first     <= co_l1q_m3.first;
      side_q.ldt_idx   <= co_l1q_m3.ldt_idx;
      side_q.lanes     <= co_l1q_m3.lanes;
      side_q.base_line <= co_l1q_m3.base_line;
      side_q.key       <= co_l1q_m3.key;
    end
  end

  always_comb begin
    side_req         = '0;
    side_req.kind    = OC_L1_LOAD;
    side_req.cta     = side_q.id.cta;
    side_req.sc      = side_q.id.sc;
    side_req.wslot   = side_q.id.wslot;
    side_req.seq     = side_q.id.seq;
    side_req.line    = side_q.base_line + OC_LINE_ADDR_W'(side_q.key);
    side_req.ldt_idx = side_q.ldt_idx;
    side_req.lanes   = side_q.lanes;
  end

  // A first line sends its entered event. It goes ahead of an instruction
  // without access in m5, which would otherwise hold it for as long as such
  // instructions follow, and it waits for a withdrawal, whose lane abort
  // does not wait.
  assign side_event_busy = withdraw_ok_m4 || (valid_m5_q && access_m5 && withdraw_m5);
  assign pick_side = side_valid_q && l1_lsu_kept_ready_m1 && !pick_at && !pick_kp &&
                     !(killed_m5_q && stream_go_m5) && !(side_q.first && side_event_busy);
  assign side_event = pick_side && side_q.first;

  // Every request is offered only in a cycle in which the L1 takes it, so an
  // exclusive request or kept line can pass a stream request that the L1
  // holds off. Both readies come from flops and never depend on the request.
  // A killed CTA's request may go on the kept ready alone, so live work in
  // the L1 never holds its drain.
  assign lsu_l1_req_valid_m1 = pick_at || pick_kp || pick_side || taken_m5 || bypass_m4;
  assign word_zero_m1 = pick_kp || pick_side || (bypass_m4 && (beat_m4_q.path == LSU_PATH_GLOBAL));
  assign word_m4_m1 = bypass_m4;

  always_comb begin
    if (pick_at) lsu_l1_req_m1 = at_l1q_req;
    else if (pick_kp) lsu_l1_req_m1 = kp_l1q_req;
    else if (pick_side) lsu_l1_req_m1 = side_req;
    else if (bypass_m4) lsu_l1_req_m1 = req_m4;
    else lsu_l1_req_m1 = out_m5_q.req;
    lsu_l1_req_m1.data    = port_data_m1;
    lsu_l1_req_m1.byte_en = port_byte_en_m1;
  end

  assign lsu_lc_smem_pass_m = (taken_m5 && (out_m5_q.path == LSU_PATH_SHARED)) ||
                              (bypass_m4 && (beat_m4_q.path == LSU_PATH_SHARED));

  // ==========================================================================
  // m5: retirement side effects
  // ==========================================================================

  // ---- fault and empty return of an instruction without access ----
  // A beat without access that retires from m4 uses the ports in a cycle in
  // which m5 holds a request with access.
  logic noacc_m4;

  assign noacc_m4 = withdraw_ok_m4 && killed_noacc_m4;
  assign l1q_fault_fire_m5 = (retire_m5 && !access_m5 && (out_m5_q.cause != OC_CAUSE_NONE)) ||
                             (withdraw_m4 && noacc_m4 && (beat_m4_q.cause != OC_CAUSE_NONE));
  assign l1q_ret_own_m5 = (valid_m5_q && !access_m5 && out_m5_q.load) ||
                          (noacc_m4 && beat_m4_q.load);
  assign l1q_ret_fire_m5 = (retire_m5 && !access_m5 && out_m5_q.load) ||
                           (withdraw_m4 && noacc_m4 && beat_m4_q.load);
  assign l1q_ret_sc_m5 = noacc_m4 ? beat_m4_q.id.sc : out_m5_q.id.sc;
  assign l1q_at_enter_m5 = (retire_m5 && out_m5_q.gatom) || (withdraw_m4 && beat_m4_q.gatom);

  always_comb begin
    l1q_ret_m5          = '0;
    l1q_ret_m5.last     = 1'b1;
    l1q_ret_m5.to_stack = noacc_m4 ? beat_m4_q.to_stack : out_m5_q.to_stack;
    l1q_ret_m5.tag      = noacc_m4 ? beat_m4_q.tag : out_m5_q.tag;
  end

  always_comb begin
    if (noacc_m4) begin
      l1q_fault_m5 = oc_lsu_fault_of(beat_m4_q.id, beat_m4_q.cause, beat_m4_q.fault_lanes);
    end else begin
      l1q_fault_m5 = oc_lsu_fault_of(out_m5_q.id, out_m5_q.cause, out_m5_q.fault_lanes);
    end
  end

  // ---- events ----
  // A shared store is done when its last pass is accepted; an instruction
  // without access is entered and, for a store, done at once. A line or pass
  // that leaves from m4 or the side register sends its events from there, in
  // a cycle in which m5 sends none.
  logic stream_store_done_m5;
  logic leave_m4;

  assign stream_store_done_m5 = out_m5_q.last && out_m5_q.store && !out_m5_q.atomic &&
                                (out_m5_q.path != LSU_PATH_GLOBAL);
  assign leave_m4 = bypass_m4 || withdraw_m4;
  assign l1q_ev_valid_m5 = (retire_m5 && (out_m5_q.first || stream_store_done_m5)) ||
                           (leave_m4 && (beat_m4_q.first || store_done_m4)) || side_event;

  always_comb begin
    if (side_event) l1q_ev_sc_m5 = side_q.id.sc;
    else if (leave_m4) l1q_ev_sc_m5 = beat_m4_q.id.sc;
    else l1q_ev_sc_m5 = out_m5_q.id.sc;
  end

  always_comb begin
    l1q_ev_m5.load_done = 1'b0;
    if (side_event) begin
      l1q_ev_m5.entered    = 1'b1;
      l1q_ev_m5.store_done = 1'b0;
      l1q_ev_m5.wslot      = side_q.id.wslot;
    end else if (leave_m4) begin
      l1q_ev_m5.entered    = beat_m4_q.first;
      l1q_ev_m5.store_done = store_done_m4;
      l1q_ev_m5.wslot      = beat_m4_q.id.wslot;
    end else begin
      l1q_ev_m5.entered    = out_m5_q.first;
      l1q_ev_m5.store_done = stream_store_done_m5;
      l1q_ev_m5.wslot      = out_m5_q.id.wslot;
    end
  end

endmodule
