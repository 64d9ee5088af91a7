// ============================================================================
// oc_lsu_coalesce_ctrl.sv : coalescer control and global lines
// ============================================================================

module oc_lsu_coalesce_ctrl
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic              [ OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_rec_t           [ OC_CTA_SLOTS-1:0] lc_all_rec_l,
    // checked instruction
    input  logic                                  agu_co_valid_m2,
    input  oc_lsu_chk_t                           agu_co_m2,
    output logic                                  co_agu_ready_m2,
    // load table allocation
    input  logic                                  ldt_co_free_m2,
    input  logic              [     OC_LDT_W-1:0] ldt_co_free_idx_m2,
    output logic                                  co_ldt_alloc_m2,
    // global store credits
    input  logic                                  wt_co_credit_ok_m2,
    output logic                                  co_wt_credit_take_m2,
    // lines and passes
    output logic                                  co_l1q_valid_m3,
    output logic                                  co_l1q_kept_m3,
    output oc_lsu_beat_t                          co_l1q_m3,
    input  logic                                  l1q_co_ready_m3,
    // beat without access of a killed instruction, retired by the drop unit
    output logic                                  co_dr_valid_m3,
    output oc_lsu_drop_t                          co_dr_m3,
    output logic                                  co_dr_stall_m3,
    output logic                                  co_dr_fault_m3,
    output oc_fault_t                             co_dr_flt_m3,
    input  logic                                  dr_co_fire_m3,
    // global atomic to the exclusive sequencer
    output logic                                  co_at_valid_m3,
    output oc_lsu_gatom_t                         co_at_m3,
    input  logic                                  at_co_ready_m3,
    // atomic read data and abort
    input  logic                                  ret_co_valid_m5,
    input  logic              [     OC_LDT_W-1:0] ret_co_idx_m5,
    output logic                                  co_ret_abort_valid_m3,
    output logic              [     OC_LDT_W-1:0] co_ret_abort_idx_m3,
    output oc_lane_mask_t                         co_ret_abort_lanes_m3,
    input  logic                                  ret_co_abort_ready_m3,
    // m3 state, also to the slices
    output logic                                  valid_m3_q,
    output oc_lsu_chk_t                           instr_m3_q,
    output oc_lane_mask_t                         remain_m3_q,
    output oc_lsu_atom_pass_e                     atom_state_q,
    // slices
    input  logic              [OC_SMEM_BANKS-1:0] bank_en_m3,
    input  oc_lsu_rows_t                          bank_row_m3,
    input  oc_lane_mask_t     [LSU_CO_SLICES-1:0] bank_leaders,
    input  oc_lane_mask_t                         pass_lanes_m3,
    output logic                                  atom_data_m3,
    input  oc_warp_data_t                         atom_new_q
);

  // ==========================================================================
  // m3 instruction register
  // ==========================================================================

  logic                         first_m3_q;
  logic          [OC_LDT_W-1:0] ldt_idx_m3_q;

  logic                         need_ldt_m2;
  logic                         need_credit_m2;
  logic                         resources_m2;
  logic                         done_m3;
  logic                         load_m3;
  logic                         beat_m3;
  logic                         step_m3;
  logic                         lanes_m3;
  logic                         ends_m3;
  logic                         beat_valid_m3;
  logic                         abort_m3;
  logic                         gatom_drop_m3;
  logic                         consume_m3;
  oc_lane_mask_t                served_m3;
  oc_lane_mask_t                remain_next_m3;

  assign need_ldt_m2 = agu_co_m2.load && (agu_co_m2.path != LSU_PATH_NONE);
  assign need_credit_m2 = agu_co_m2.store && (agu_co_m2.path == LSU_PATH_GLOBAL);
  assign resources_m2 = (!need_ldt_m2 || ldt_co_free_m2) && (!need_credit_m2 || wt_co_credit_ok_m2);

  // ---- kill ----
  // A killed CTA's load drops its remaining lanes through the return path
  // once its first beat has gone, which sends the entered event. An unstarted
  // load sends that beat without access. An atomic finishes a pass pair it
  // has started. A killed shared store ends with one beat without access,
  // which sends its done event.
  logic dead_m3;
  logic killed_m3;
  logic cut_load_m3;
  logic cut_store_m3;
  logic skip_m3;

  // The kill flags are loaded from the kill inputs a cycle ahead, as the
  // rest of the unit registers them, so the stall chain behind this stage
  // never starts at the record inputs.
  logic dead_m3_q;
  logic kill_m3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_m3_q <= 1'b0;
      kill_m3_q <= 1'b0;
    end else if (load_m3) begin
      dead_m3_q <= oc_lsu_id_dead(lc_all_kill_l, lc_all_rec_l, agu_co_m2.id);
      kill_m3_q <= lc_all_kill_l[agu_co_m2.id.cta];
    end else begin
      dead_m3_q <= oc_lsu_id_dead(lc_all_kill_l, lc_all_rec_l, instr_m3_q.id);
      kill_m3_q <= lc_all_kill_l[instr_m3_q.id.cta];
    end
  end

  assign dead_m3 = valid_m3_q && dead_m3_q;

  // A global access whose bus error could still replace the record goes on.
  assign killed_m3 = dead_m3 || (valid_m3_q && kill_m3_q && (instr_m3_q.path != LSU_PATH_GLOBAL));
  assign cut_load_m3  = killed_m3 && instr_m3_q.load && !instr_m3_q.gatom &&
                        (instr_m3_q.path != LSU_PATH_NONE) &&
                        (!instr_m3_q.atomic || (atom_state_q == ATOM_READ));
  assign cut_store_m3 = killed_m3 && instr_m3_q.store && (instr_m3_q.path == LSU_PATH_SHARED);

  // ---- atomic sequencing ----
  // A killed CTA's global atomic does not wait for room at the sequencer. Its
  // marker enters the stream alone and its lanes are then aborted like a
  // shared atomic's, so its drain never waits for another CTA's sequence.
  // One whose fault could still replace the record goes to the sequencer.
  assign gatom_drop_m3 = dead_m3 && instr_m3_q.gatom;
  assign abort_m3 = (cut_load_m3 || gatom_drop_m3) && !first_m3_q;
  assign atom_data_m3   = valid_m3_q && instr_m3_q.atomic && (atom_state_q == ATOM_WAIT) &&
                          ret_co_valid_m5 && (ret_co_idx_m5 == ldt_idx_m3_q);
  assign beat_valid_m3  = valid_m3_q && !abort_m3 &&
                          !(instr_m3_q.atomic && (atom_state_q == ATOM_WAIT)) &&
                          !(instr_m3_q.gatom && !at_co_ready_m3 && !gatom_drop_m3);
  assign beat_m3 = beat_valid_m3 && l1q_co_ready_m3;

  // ---- beats without access that skip the stream ----
  // While the next stage holds, a killed instruction's beat without access
  // goes to the drop unit, which sends the same events. A kept one takes its
  // check fault along, so the fault never waits for live work at the port. A beat that leaves
  // this way ends the instruction at the clock edge, so the AGU ready never
  // waits on the drop unit. A started shared store keeps its last beat in
  // the stream: its done event must follow its passes into the array, or the
  // CTA's rows could be freed and given to another CTA under a late pass.
  assign skip_m3 = cut_load_m3 || (cut_store_m3 && first_m3_q) || gatom_drop_m3 ||
                   (killed_m3 && (instr_m3_q.path == LSU_PATH_NONE));
  assign co_dr_valid_m3 = valid_m3_q && skip_m3 && !abort_m3;
  assign co_dr_stall_m3 = !l1q_co_ready_m3;
  assign step_m3 = beat_m3 || dr_co_fire_m3;
  assign co_dr_fault_m3 = !dead_m3 && (instr_m3_q.path == LSU_PATH_NONE) &&
                          (instr_m3_q.cause != OC_CAUSE_NONE);

  assign co_dr_flt_m3 = oc_lsu_fault_of(instr_m3_q.id, instr_m3_q.cause, instr_m3_q.fault_lanes);

  always_comb begin
    co_dr_m3          = '0;
    co_dr_m3.sc       = instr_m3_q.id.sc;
    co_dr_m3.wslot    = instr_m3_q.id.wslot;
    co_dr_m3.entered  = co_l1q_m3.first;
    co_dr_m3.load     = co_l1q_m3.load;
    co_dr_m3.store    = co_l1q_m3.last && co_l1q_m3.store && !co_l1q_m3.atomic;
    co_dr_m3.to_stack = co_l1q_m3.to_stack;
    co_dr_m3.tag      = co_l1q_m3.tag;
  end

  // A beat that removes lanes: every beat except an atomic read pass and the
  // entered beat of a killed load or global atomic
  assign lanes_m3 = !(instr_m3_q.atomic && (atom_state_q == ATOM_READ)) && !cut_load_m3 &&
                    !gatom_drop_m3;
  assign ends_m3 = lanes_m3 &&
                   ((instr_m3_q.path == LSU_PATH_NONE) || cut_store_m3 || (remain_next_m3 == '0));
  assign consume_m3 = step_m3 && lanes_m3;
  assign remain_next_m3 = remain_m3_q & ~served_m3;
  assign done_m3 = (beat_m3 && ends_m3) || (abort_m3 && ret_co_abort_ready_m3);

  assign co_agu_ready_m2 = (!valid_m3_q || done_m3) && resources_m2;
  assign load_m3 = agu_co_valid_m2 && co_agu_ready_m2;
  assign co_ldt_alloc_m2 = load_m3 && need_ldt_m2;
  assign co_wt_credit_take_m2 = load_m3 && need_credit_m2;

  assign co_ret_abort_valid_m3 = abort_m3;
  assign co_ret_abort_idx_m3 = ldt_idx_m3_q;
  assign co_ret_abort_lanes_m3 = remain_m3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m3_q <= 1'b0;
    end else if (load_m3 || done_m3 || (dr_co_fire_m3 && ends_m3)) begin
      valid_m3_q <= load_m3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remain_m3_q <= '0;
      first_m3_q  <= 1'b0;
    end else if (load_m3) begin
      remain_m3_q <= agu_co_m2.mask;
      first_m3_q  <= 1'b1;
    end else if (step_m3) begin
      if (consume_m3) remain_m3_q <= remain_next_m3;
      first_m3_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_state_q <= ATOM_READ;
    end else if (load_m3) begin
      atom_state_q <= ATOM_READ;
    end else if (valid_m3_q && instr_m3_q.atomic && !cut_load_m3) begin
      case (atom_state_q)
        ATOM_READ: if (beat_m3) atom_state_q <= ATOM_WAIT;
        ATOM_WAIT: if (atom_data_m3) atom_state_q <= ATOM_WRITE;
        default:   if (beat_m3) atom_state_q <= ATOM_READ;
      endcase
    end
  end

  // Payload is read only while valid_m3_q is set.
  always_ff @(posedge clk) begin
    if (load_m3) begin
      instr_m3_q   <= agu_co_m2;
      ldt_idx_m3_q <= ldt_co_free_idx_m2;
    end
  end

  // ==========================================================================
  // Global line: every remaining lane on the leader's line
  // ==========================================================================

  oc_lsu_line_t                  line_m3;
  logic          [LSU_KEY_W-1:0] leader_key_m3;
  oc_lane_mask_t                 line_lanes_m3;

  assign line_m3       = oc_lsu_line_of(remain_m3_q, instr_m3_q.key);
  assign leader_key_m3 = line_m3.key;
  assign line_lanes_m3 = line_m3.lanes;

  // ==========================================================================
  // Shared pass: one row per bank, in the slices
  // ==========================================================================

  oc_lane_mask_t atom_lanes_m3;

  always_comb begin
    atom_lanes_m3 = '0;
    for (int part = 0; part < LSU_CO_SLICES; part++) begin
      atom_lanes_m3 |= bank_leaders[part];
    end
  end

  // ==========================================================================
  // Beat out
  // ==========================================================================

  // An atomic pass takes the lowest remaining lane of each bank, so lanes on
  // one word go one pass pair at a time in lane order. The write pass finds
  // the same lanes because remain_m3_q changes only after it.
  always_comb begin
    case (instr_m3_q.path)
      LSU_PATH_GLOBAL: served_m3 = instr_m3_q.gatom ? remain_m3_q : line_lanes_m3;
      LSU_PATH_SHARED:
      served_m3 = cut_store_m3 ? remain_m3_q : instr_m3_q.atomic ? atom_lanes_m3 : pass_lanes_m3;
      default: served_m3 = remain_m3_q;
    endcase
  end

  // A global atomic leaves the stream as one beat without access, which
  // marks its place for the sequencer and sends its entered event.
  always_comb begin
    co_l1q_m3.id = instr_m3_q.id;
    co_l1q_m3.path        = (instr_m3_q.gatom || cut_load_m3 || cut_store_m3) ? LSU_PATH_NONE :
                                                                                instr_m3_q.path;
    co_l1q_m3.load = instr_m3_q.load && !instr_m3_q.gatom && !cut_load_m3;
    co_l1q_m3.store       = (instr_m3_q.store || (instr_m3_q.atomic && (atom_state_q == ATOM_WRITE)))
                            && !cut_load_m3;
    co_l1q_m3.atomic = instr_m3_q.atomic;
    co_l1q_m3.gatom = instr_m3_q.gatom && !gatom_drop_m3;
    co_l1q_m3.to_stack = instr_m3_q.to_stack;
    co_l1q_m3.tag = instr_m3_q.tag;
    co_l1q_m3.first = first_m3_q;
    co_l1q_m3.last        = !cut_load_m3 && ((instr_m3_q.path == LSU_PATH_NONE) || cut_store_m3 ||
                                             (remain_next_m3 == '0));
    co_l1q_m3.cause = instr_m3_q.cause;
    co_l1q_m3.fault_lanes = instr_m3_q.fault_lanes;
    co_l1q_m3.ldt_idx = ldt_idx_m3_q;
    co_l1q_m3.lanes = served_m3;
    co_l1q_m3.base_line = instr_m3_q.base_line;
    co_l1q_m3.key = leader_key_m3;
    co_l1q_m3.bank_en = bank_en_m3;
    co_l1q_m3.bank_row = bank_row_m3;
    co_l1q_m3.wofs = instr_m3_q.wofs;
    co_l1q_m3.data = instr_m3_q.atomic ? atom_new_q : instr_m3_q.data;
  end

  assign co_l1q_valid_m3 = beat_valid_m3;

  // A kept global load line may wait beside m4 instead of behind it.
  assign co_l1q_kept_m3 = valid_m3_q && kill_m3_q && !dead_m3_q &&
                          (instr_m3_q.path == LSU_PATH_GLOBAL) && instr_m3_q.load &&
                          !instr_m3_q.store && !instr_m3_q.atomic && !instr_m3_q.gatom;

  // ==========================================================================
  // Global atomic hand-off
  // ==========================================================================

  assign co_at_valid_m3  = beat_m3 && instr_m3_q.gatom && !gatom_drop_m3;

  always_comb begin
    co_at_m3.id            = instr_m3_q.id;
    co_at_m3.atom          = instr_m3_q.atom;
    co_at_m3.atom_unsigned = instr_m3_q.atom_unsigned;
    co_at_m3.ldt_idx       = ldt_idx_m3_q;
    co_at_m3.mask          = remain_m3_q;
    co_at_m3.base_line     = instr_m3_q.base_line;
    co_at_m3.key           = instr_m3_q.key;
    co_at_m3.wofs          = instr_m3_q.wofs;
    co_at_m3.data          = instr_m3_q.data;
    co_at_m3.cmp           = instr_m3_q.cmp;
  end

endmodule
