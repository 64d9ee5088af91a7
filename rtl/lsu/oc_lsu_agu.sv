// ============================================================================
// oc_lsu_agu.sv : lane address generation and window checks
// ============================================================================

module oc_lsu_agu
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned ARRAY_KB     = 128
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic         [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_rec_t      [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    // CTA slot admitted, which frees its warps' check notes
    input  logic                            lc_all_cta_cfg_valid_l,
    input  oc_cta_t                         lc_all_cta_cfg_slot_l,
    // accepted request
    input  logic                            arb_agu_valid_m1,
    input  oc_lsu_acc_t                     arb_agu_m1,
    output logic                            agu_arb_ready_m1,
    // window lookup
    output oc_cta_t                         agu_cfg_cta_m1,
    output oc_space_e                       agu_cfg_space_m1,
    input  oc_lsu_win_t                     cfg_agu_win_m1,
    // checked instruction
    output logic                            agu_co_valid_m2,
    output oc_lsu_chk_t                     agu_co_m2,
    input  logic                            co_agu_ready_m2,
    // killed instruction that waits here
    output logic                            agu_dr_valid_m2,
    output oc_lsu_drop_t                    agu_dr_m2,
    output logic                            agu_dr_stall_m2,
    input  logic                            dr_agu_fire_m2,
    // kept instruction of a killed CTA, checked off the stream
    input  logic                            arb_kp_valid_m1,
    input  oc_lsu_acc_t                     arb_kp_m1,
    output logic                            agu_kp_ready_m1,
    output logic                            agu_side_m2,
    input  logic                            kp_agu_free,
    output logic                            agu_kp_load,
    output oc_lsu_acc_t                     agu_kp_acc,
    output oc_lsu_win_t                     agu_kp_win,
    // instruction in the kept engine and its check; the PC and lanes are
    // not read
    input  logic                            kp_agu_busy,
    // verilator lint_off UNUSEDSIGNAL
    input  oc_fault_t                       kp_agu_fault
    // verilator lint_on UNUSEDSIGNAL
);

  // ==========================================================================
  // m1: lane offsets
  // ==========================================================================

  // The kept register borrows m1 in a cycle in which the kept engine is free
  // and the m2 register does not hand it an instruction. The main register
  // then waits one cycle.
  logic        side_m2;
  logic        move_m2;
  logic        hold_m2;
  logic        killed_m2;
  logic        note_m2;
  logic        note_kp_m1;
  logic        sel_kp_m1;
  oc_lsu_acc_t src_m1;
  oc_lsu_acc_t eff_m1;

  assign sel_kp_m1        = arb_kp_valid_m1 && kp_agu_free && !move_m2;
  assign agu_kp_ready_m1  = sel_kp_m1;
  assign src_m1           = sel_kp_m1 ? arb_kp_m1 : arb_agu_m1;
  assign agu_cfg_cta_m1   = src_m1.cta;
  assign agu_cfg_space_m1 = src_m1.space;

  // The m2 register keeps the lane offsets in place of the addresses.
  always_comb begin
    eff_m1        = src_m1;
    eff_m1.offset = '0;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      eff_m1.addr[lane] = src_m1.addr[lane] + src_m1.offset;
    end
  end

  // ---- m2 register ----
  logic        valid_m2_q;
  oc_lsu_acc_t acc_m2_q;
  oc_lsu_win_t win_m2_q;
  logic        free_m2;
  logic        load_m2;

  assign free_m2          = !valid_m2_q || (side_m2 ? move_m2 : (co_agu_ready_m2 && !hold_m2));
  assign agu_arb_ready_m1 = free_m2 && !sel_kp_m1;
  assign load_m2          = arb_agu_valid_m1 && agu_arb_ready_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m2_q <= 1'b0;
    else if (free_m2) valid_m2_q <= load_m2;
    else if (dr_agu_fire_m2) valid_m2_q <= 1'b0;
  end

  // Payload is read only while valid_m2_q is set.
  always_ff @(posedge clk) begin
    if (load_m2) begin
      acc_m2_q <= eff_m1;
      win_m2_q <= cfg_agu_win_m1;
    end
  end

  // ==========================================================================
  // m2: checks
  // ==========================================================================

  oc_lsu_chk_t chk_m2;

  oc_lsu_check #(
      .ARRAY_KB(ARRAY_KB)
  ) u_check (
      .acc(acc_m2_q),
      .win(win_m2_q),
      .chk(chk_m2)
  );

  // ==========================================================================
  // Check notes
  // ==========================================================================

  // A failed check kills the CTA only when its fault has passed the fault
  // port and the launch unit, several cycles later. The warp's later memory
  // instructions must make no access meanwhile, so the failure is noted for
  // the warp where it is found, and every later instruction of the warp
  // that reaches m2 or the kept engine is dropped as the kill would drop it.
  // A note holds the warp's oldest failed sequence number. It stays until
  // the kill of its CTA ends at the release, or until the CTA slot is
  // admitted again.
  localparam int unsigned NOTE_WARPS = NUM_SUBCORES * OC_MAX_WARP_SLOTS;
  localparam int unsigned NOTE_W = $clog2(NOTE_WARPS);

  typedef logic [NOTE_W-1:0] note_idx_t;

  logic    [NOTE_WARPS-1:0] note_valid_q;
  oc_cta_t [NOTE_WARPS-1:0] note_cta_q;
  oc_seq_t [NOTE_WARPS-1:0] note_seq_q;

  // a is earlier than b in program order
  function automatic logic older(oc_seq_t a, oc_seq_t b);
    oc_seq_t distance;
    distance = b - a;
    return (distance != '0) && !distance[OC_SEQ_W-1];
  endfunction

  function automatic note_idx_t note_idx(oc_sc_t sc, oc_wslot_t wslot);
    return note_idx_t'({sc, wslot});
  endfunction

  // Only the identity is read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic note_covers(oc_lsu_acc_t acc);
    note_idx_t idx;
    idx = note_idx(acc.sc, acc.wslot);
    return note_valid_q[idx] && (note_cta_q[idx] == acc.cta) && older(note_seq_q[idx], acc.seq);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---- failures found in m2 and in the kept engine ----
  logic      set_m2;
  logic      set_kp;
  note_idx_t idx_m2;
  note_idx_t idx_kp;
  logic      owned_m2;
  logic      owned_kp;
  logic      keep_m2;
  logic      keep_kp;
  logic      kp_first;

  assign set_m2   = valid_m2_q && !killed_m2 && (chk_m2.cause != OC_CAUSE_NONE);
  assign set_kp   = kp_agu_busy && (kp_agu_fault.cause != OC_CAUSE_NONE);
  assign idx_m2   = note_idx(acc_m2_q.sc, acc_m2_q.wslot);
  assign idx_kp   = note_idx(kp_agu_fault.sc, kp_agu_fault.wslot);

  // A note of the same CTA that is already older than the new failure is
  // kept, and of two failures of one warp in a cycle the older is noted.
  assign owned_m2 = note_valid_q[idx_m2] && (note_cta_q[idx_m2] == acc_m2_q.cta);
  assign owned_kp = note_valid_q[idx_kp] && (note_cta_q[idx_kp] == kp_agu_fault.cta);
  assign keep_m2  = owned_m2 && older(note_seq_q[idx_m2], acc_m2_q.seq);
  assign keep_kp  = owned_kp && older(note_seq_q[idx_kp], kp_agu_fault.seq);
  assign kp_first = older(kp_agu_fault.seq, acc_m2_q.seq);

  // ---- CTA slots released or admitted ----
  logic [OC_CTA_SLOTS-1:0] kill_seen_q;
  logic [OC_CTA_SLOTS-1:0] slot_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_seen_q <= '0;
    else kill_seen_q <= lc_all_kill_l;
  end

  always_comb begin
    slot_free = kill_seen_q & ~lc_all_kill_l;
    if (lc_all_cta_cfg_valid_l) slot_free[lc_all_cta_cfg_slot_l] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid_q <= '0;
    end else begin
      for (int warp = 0; warp < NOTE_WARPS; warp++) begin
        if (slot_free[note_cta_q[warp]]) note_valid_q[warp] <= 1'b0;
      end
      if (set_m2) note_valid_q[idx_m2] <= 1'b1;
      if (set_kp) note_valid_q[idx_kp] <= 1'b1;
    end
  end

  // Payload is read only while the note is valid.
  always_ff @(posedge clk) begin
    if (set_m2 && !keep_m2 && !(set_kp && (idx_kp == idx_m2) && kp_first)) begin
      note_cta_q[idx_m2] <= acc_m2_q.cta;
      note_seq_q[idx_m2] <= acc_m2_q.seq;
    end
    if (set_kp && !keep_kp && !(set_m2 && (idx_kp == idx_m2) && !kp_first)) begin
      note_cta_q[idx_kp] <= kp_agu_fault.cta;
      note_seq_q[idx_kp] <= kp_agu_fault.seq;
    end
  end

  // ---- instructions that a note drops ----
  // The kept register's instruction is also dropped when an older
  // instruction of its warp fails its check in m2 in the same cycle.
  logic kp_warp_m2;
  logic engine_warp_m2;
  logic covered_kp_m1;
  logic failed_ahead_kp_m1;

  assign kp_warp_m2 = (arb_kp_m1.cta == acc_m2_q.cta) && (arb_kp_m1.sc == acc_m2_q.sc) &&
                      (arb_kp_m1.wslot == acc_m2_q.wslot);
  assign engine_warp_m2 = (kp_agu_fault.cta == acc_m2_q.cta) && (kp_agu_fault.sc == acc_m2_q.sc) &&
                          (kp_agu_fault.wslot == acc_m2_q.wslot);

  assign note_m2 = valid_m2_q && note_covers(acc_m2_q);
  assign covered_kp_m1 = note_covers(arb_kp_m1);
  assign failed_ahead_kp_m1 = set_m2 && kp_warp_m2 && older(acc_m2_q.seq, arb_kp_m1.seq);
  assign note_kp_m1 = covered_kp_m1 || failed_ahead_kp_m1;

  // ---- program order beside the kept engine ----
  // A kept instruction in the kept register or the engine may not be
  // checked yet, so a later instruction of its warp waits in m2 until that
  // check is done and noted.
  logic kp_ahead_m2;
  logic engine_ahead_m2;

  assign kp_ahead_m2 = arb_kp_valid_m1 && kp_warp_m2 && older(arb_kp_m1.seq, acc_m2_q.seq);
  assign engine_ahead_m2 = kp_agu_busy && engine_warp_m2 && older(kp_agu_fault.seq, acc_m2_q.seq);
  assign hold_m2 = valid_m2_q && !killed_m2 && (kp_ahead_m2 || engine_ahead_m2);

  // ==========================================================================
  // m2: kill and hand-off
  // ==========================================================================

  // A killed CTA's instruction makes no access, unless a fault of it, a bus
  // error included, could still replace the record. Such a kept instruction
  // leaves for the kept engine instead of the coalescer. An instruction that
  // a note covers is dropped as a killed one is.
  logic dead_m2;

  assign dead_m2 = oc_lsu_dead(
      lc_all_kill_l[acc_m2_q.cta],
      lc_all_rec_l[acc_m2_q.cta],
      acc_m2_q.sc,
      acc_m2_q.wslot,
      acc_m2_q.seq
  );
  assign killed_m2 = dead_m2 || note_m2;

  assign side_m2 = valid_m2_q && !note_m2 && oc_lsu_side(
      lc_all_kill_l[acc_m2_q.cta],
      lc_all_rec_l[acc_m2_q.cta],
      acc_m2_q.sc,
      acc_m2_q.wslot,
      acc_m2_q.seq,
      acc_m2_q.op,
      acc_m2_q.space
  );

  assign move_m2 = side_m2 && kp_agu_free && !hold_m2;
  assign agu_side_m2 = side_m2;

  assign agu_dr_valid_m2 = valid_m2_q && killed_m2;
  assign agu_dr_stall_m2 = !co_agu_ready_m2;
  assign agu_dr_m2 = oc_lsu_drop_of(acc_m2_q.sc, acc_m2_q.wslot, acc_m2_q.op, acc_m2_q.tag);

  // ---- kept engine load ----
  // A kept instruction that a note drops enters the engine without lanes,
  // so the engine retires it without an access.
  always_comb begin
    agu_kp_acc = move_m2 ? acc_m2_q : eff_m1;
    if (!move_m2 && note_kp_m1) agu_kp_acc.mask = '0;
  end

  assign agu_kp_load = move_m2 || sel_kp_m1;
  assign agu_kp_win  = move_m2 ? win_m2_q : cfg_agu_win_m1;

  // ---- checked instruction ----
  always_comb begin
    agu_co_m2 = chk_m2;
    if (killed_m2) begin
      agu_co_m2.path   = LSU_PATH_NONE;
      agu_co_m2.atomic = 1'b0;
      agu_co_m2.gatom  = 1'b0;
    end
    if (note_m2) begin
      agu_co_m2.cause       = OC_CAUSE_NONE;
      agu_co_m2.fault_lanes = '0;
    end
  end

  assign agu_co_valid_m2 = valid_m2_q && !side_m2 && !hold_m2;

endmodule
