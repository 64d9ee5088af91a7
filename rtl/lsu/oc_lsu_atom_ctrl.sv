// ============================================================================
// oc_lsu_atom_ctrl.sv : global atomic sequencer control
// ============================================================================

module oc_lsu_atom_ctrl
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic              [  OC_CTA_SLOTS-1:0]                   lc_all_kill_l,
    input  oc_rec_t           [  OC_CTA_SLOTS-1:0]                   lc_all_rec_l,
    input  logic              [               7:0]                   lc_lsu_atom_retry_l,
    // instruction from the coalescer
    input  logic                                                     co_at_valid_m3,
    input  oc_lsu_atom_head_t                                        co_at_head_m3,
    output logic                                                     at_co_ready_m3,
    // the instruction's place in the request stream has reached the L1
    input  logic                                                     l1q_at_enter_m5,
    // same-line check of the request stream
    input  oc_line_addr_t                                            l1q_at_line_m5,
    output logic                                                     at_l1q_hazard_m5,
    // exclusive accesses to the L1 port
    output logic                                                     at_l1q_req_valid,
    output oc_l1_req_t                                               at_l1q_req,
    input  logic                                                     l1q_at_req_ready,
    // exclusive responses
    input  logic                                                     l1_lsu_atom_rsp_valid_a,
    // The sequencer keeps the line's lanes and load-table entry itself, and
    // the slices take the data.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_l1_rsp_t                                               l1_lsu_atom_rsp_a,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                     l1_lsu_atom_wr_rsp_valid_a,
    input  oc_l1_wr_rsp_t                                            l1_lsu_atom_wr_rsp_a,
    // lane results to the return stage
    output logic                                                     at_ret_valid_m4,
    output oc_lsu_gatom_ret_t                                        at_ret_m4,
    input  logic                                                     ret_at_ready_m4,
    // fault, sent before the last lane result
    output logic                                                     at_fault_valid,
    output oc_fault_t                                                at_fault,
    input  logic                                                     at_fault_ok,
    // sequencer state for the checker
    output logic                                                     at_busy,
    // slices
    output logic                                                     queue_load,
    output logic              [LSU_ATOM_QUEUE-1:0][LSU_ATOM_QUEUE:0] queue_src,
    output logic                                                     take,
    output oc_lsu_atom_head_t                                        instr_q,
    input  oc_lsu_keys_t                                             instr_key,
    output oc_lane_mask_t                                            calc_q,
    output logic                                                     calc_en,
    input  logic              [ OC_LINE_WORDS-1:0][    OC_LANES-1:0] word_leader,
    input  logic              [ OC_LINE_WORDS-1:0]                   word_busy,
    output logic                                                     read_done,
    input  logic              [ OC_LINE_WORDS-1:0][   OC_WORD_W-1:0] words_q,
    output oc_lane_mask_t                                            step_lanes,
    input  oc_warp_data_t                                            old_q,
    output logic              [     LSU_KEY_W-1:0]                   leader_key,
    output logic              [     LSU_KEY_W-1:0]                   instr_offset_key,
    output logic              [LSU_ATOM_QUEUE-1:0][   LSU_KEY_W-1:0] queue_offset_key,
    input  oc_lane_mask_t                                            leader_hit,
    input  oc_lane_mask_t                                            instr_hit,
    input  logic              [LSU_ATOM_QUEUE-1:0][    OC_LANES-1:0] queue_hit
);

  typedef enum logic [2:0] {
    AT_IDLE   = 3'd0,  // free for the next waiting instruction
    AT_ENTER  = 3'd1,  // earlier requests still ahead in the stream
    AT_LINE   = 3'd2,  // pick the next line
    AT_READ   = 3'd3,  // exclusive read request, then its line
    AT_CALC   = 3'd4,  // lanes applied in lane order, one per word a cycle
    AT_WRITE  = 3'd5,  // exclusive write request, then its response
    AT_RESULT = 3'd6,  // line lanes to the load table
    AT_STOP   = 3'd7   // remaining lanes to the load table without data
  } at_state_e;

  localparam int unsigned RETRY_W = 8;
  localparam int unsigned QUEUE_DEPTH = LSU_ATOM_QUEUE;
  localparam int unsigned SLOT_W = $clog2(QUEUE_DEPTH);

  // ==========================================================================
  // Instruction and sequence state
  // ==========================================================================

  at_state_e                         state_q;
  logic                              sent_q;  // request accepted, response due
  oc_lane_mask_t                     remain_q;  // lanes without a result yet
  oc_lane_mask_t                     line_lanes_q;
  oc_line_addr_t                     line_q;
  logic          [OC_LINE_WORDS-1:0] touched_q;
  logic          [      RETRY_W-1:0] retry_q;
  logic                              success_q;
  oc_lane_mask_t                     fail_lanes_q;
  logic                              decerr_q;
  logic                              atomic_q;
  logic                              fault_sent_q;

  logic                              killed;
  logic                              dead;
  logic                              write_done;
  logic                              final_ret;
  logic                              need_fault;
  logic                              seq_ret_valid;
  logic                              ret_fire;
  oc_lane_mask_t                     remain_next;
  logic                              take_entered;

  assign killed = lc_all_kill_l[instr_q.id.cta];
  assign dead = oc_lsu_dead(
      killed, lc_all_rec_l[instr_q.id.cta], instr_q.id.sc, instr_q.id.wslot, instr_q.id.seq
  );
  assign write_done = (state_q == AT_WRITE) && sent_q && l1_lsu_atom_wr_rsp_valid_a;
  assign remain_next = remain_q & ~((state_q == AT_STOP) ? remain_q : line_lanes_q);
  assign final_ret = ((state_q == AT_RESULT) || (state_q == AT_STOP)) && (remain_next == '0);
  assign need_fault = ((fail_lanes_q != '0) || atomic_q) && !fault_sent_q;
  assign ret_fire = seq_ret_valid && ret_at_ready_m4;
  assign at_busy = state_q != AT_IDLE;

  // ==========================================================================
  // Waiting instructions
  // ==========================================================================

  // Global atomics wait here in order, so the stream behind them goes on. An
  // entry is entered once its marker has left the request port, and markers
  // leave in the order of the entries, after the sequencer's own.
  oc_lsu_atom_head_t [QUEUE_DEPTH-1:0] queue_q;
  logic              [QUEUE_DEPTH-1:0] queue_valid_q;
  logic              [QUEUE_DEPTH-1:0] queue_entered_q;

  oc_lsu_atom_head_t [QUEUE_DEPTH-1:0] queue_next;
  logic              [QUEUE_DEPTH-1:0] queue_valid_next;
  logic              [QUEUE_DEPTH-1:0] queue_entered_next;
  logic              [QUEUE_DEPTH-1:0] enter_hit;
  logic              [QUEUE_DEPTH-1:0] drop_pick;
  logic              [QUEUE_DEPTH-1:0] remove;
  logic              [     SLOT_W-1:0] slot;
  logic                                enter_found;
  logic                                drop_valid;
  logic                                drop_fire;
  logic                                push;

  // ---- marker of the oldest entry not yet entered ----
  always_comb begin
    enter_hit   = '0;
    enter_found = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (queue_valid_q[entry] && !queue_entered_q[entry] && !enter_found) begin
        enter_hit[entry] = l1q_at_enter_m5 && (state_q != AT_ENTER);
        enter_found      = 1'b1;
      end
    end
  end

  // ---- killed entries ----
  // An entered entry of a killed CTA returns its lanes without data at once,
  // so its drain never waits for the sequence ahead of it. An entry whose
  // fault could still replace the record runs its sequence as if alive.
  always_comb begin
    drop_pick = '0;
    for (int entry = QUEUE_DEPTH - 1; entry >= 0; entry--) begin
      if (queue_valid_q[entry] && queue_entered_q[entry] && oc_lsu_dead(
              lc_all_kill_l[queue_q[entry].id.cta],
              lc_all_rec_l[queue_q[entry].id.cta],
              queue_q[entry].id.sc,
              queue_q[entry].id.wslot,
              queue_q[entry].id.seq
          )) begin
        drop_pick = '0;
        drop_pick[entry] = 1'b1;
      end
    end
  end

  assign drop_valid   = drop_pick != '0;
  assign drop_fire    = drop_valid && !seq_ret_valid && ret_at_ready_m4;
  assign push         = co_at_valid_m3;
  assign take         = (state_q == AT_IDLE) && queue_valid_q[0] && !(drop_fire && drop_pick[0]);
  assign take_entered = queue_entered_q[0] || enter_hit[0];
  assign remove       = (drop_fire ? drop_pick : '0) | QUEUE_DEPTH'(take);

  // ---- survivors move up, then the new entry ----
  // The slices move their lane part of every entry by the same source picks.
  always_comb begin
    queue_next         = queue_q;
    queue_valid_next   = '0;
    queue_entered_next = '0;
    queue_src          = '0;
    slot               = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (queue_valid_q[entry] && !remove[entry]) begin
        queue_next[slot]         = queue_q[entry];
        queue_valid_next[slot]   = 1'b1;
        queue_entered_next[slot] = queue_entered_q[entry] || enter_hit[entry];
        queue_src[slot][entry]   = 1'b1;
        slot                     = slot + SLOT_W'(1);
      end
    end
    if (push) begin
      queue_next[slot]             = co_at_head_m3;
      queue_valid_next[slot]       = 1'b1;
      queue_src[slot][QUEUE_DEPTH] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q   <= '0;
      queue_entered_q <= '0;
    end else if (push || (remove != '0) || (enter_hit != '0)) begin
      queue_valid_q   <= queue_valid_next;
      queue_entered_q <= queue_entered_next;
    end
  end

  assign queue_load = push || (remove != '0);

  // Payload is read only while its valid bit is set.
  always_ff @(posedge clk) begin
    if (queue_load) queue_q <= queue_next;
  end

  assign at_co_ready_m3 = !queue_valid_q[QUEUE_DEPTH-1];

  // ==========================================================================
  // Next line: every remaining lane on the lowest remaining lane's line
  // ==========================================================================

  // The slices compare every lane's line index with the leader's.
  oc_lane_mask_t leader;
  oc_lane_mask_t next_lanes;

  assign leader = oc_lsu_first_one(remain_q);

  always_comb begin
    leader_key = '0;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      leader_key |= leader[lane] ? instr_key[lane] : '0;
    end
  end

  assign next_lanes = remain_q & leader_hit;

  // ==========================================================================
  // Lane-order application, in the slices
  // ==========================================================================

  // Every lane steps with the leader of its own word.
  always_comb begin
    step_lanes = '0;
    for (int word = 0; word < OC_LINE_WORDS; word++) begin
      step_lanes |= word_leader[word];
    end
  end

  assign calc_en   = state_q == AT_CALC;
  assign read_done = (state_q == AT_READ) && sent_q && l1_lsu_atom_rsp_valid_a;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= AT_IDLE;
      sent_q       <= 1'b0;
      remain_q     <= '0;
      line_lanes_q <= '0;
      calc_q       <= '0;
      touched_q    <= '0;
      retry_q      <= '0;
      success_q    <= 1'b0;
      fail_lanes_q <= '0;
      decerr_q     <= 1'b0;
      atomic_q     <= 1'b0;
      fault_sent_q <= 1'b0;
    end else begin
      if (at_fault_valid && at_fault_ok) fault_sent_q <= 1'b1;
      if (at_l1q_req_valid && l1q_at_req_ready) sent_q <= 1'b1;

      case (state_q)
        AT_IDLE: begin
          if (take) begin
            state_q      <= take_entered ? AT_LINE : AT_ENTER;
            remain_q     <= queue_q[0].mask;
            fail_lanes_q <= '0;
            decerr_q     <= 1'b0;
            atomic_q     <= 1'b0;
            fault_sent_q <= 1'b0;
          end
        end

        AT_ENTER: begin
          if (l1q_at_enter_m5) state_q <= AT_LINE;
        end

        // A kill stops the sequence before its next exclusive read.
        AT_LINE: begin
          line_lanes_q <= next_lanes;
          retry_q      <= '0;
          sent_q       <= 1'b0;
          state_q      <= dead ? AT_STOP : AT_READ;
        end

        // A request that the L1 has not taken yet is dropped at a kill.
        AT_READ: begin
          if (dead && !sent_q) begin
            state_q <= AT_STOP;
          end else if (read_done) begin
            sent_q <= 1'b0;
            if (l1_lsu_atom_rsp_a.err) begin
              fail_lanes_q <= fail_lanes_q | line_lanes_q;
              decerr_q     <= decerr_q || l1_lsu_atom_rsp_a.decerr;
              success_q    <= 1'b0;
              state_q      <= AT_RESULT;
            end else if (!l1_lsu_atom_rsp_a.exokay) begin
              atomic_q <= 1'b1;
              state_q  <= AT_STOP;
            end else if (dead) begin
              state_q <= AT_STOP;
            end else begin
              calc_q    <= line_lanes_q;
              touched_q <= '0;
              state_q   <= AT_CALC;
            end
          end
        end

        // A kill also stops the sequence before its exclusive write.
        AT_CALC: begin
          calc_q    <= calc_q & ~step_lanes;
          touched_q <= touched_q | word_busy;
          if ((calc_q & ~step_lanes) == '0) state_q <= dead ? AT_STOP : AT_WRITE;
        end

        AT_WRITE: begin
          if (dead && !sent_q) begin
            state_q <= AT_STOP;
          end else if (write_done) begin
            sent_q <= 1'b0;
            if (l1_lsu_atom_wr_rsp_a.err) begin
              fail_lanes_q <= fail_lanes_q | line_lanes_q;
              decerr_q     <= decerr_q || l1_lsu_atom_wr_rsp_a.decerr;
              success_q    <= 1'b0;
              state_q      <= AT_RESULT;
            end else if (l1_lsu_atom_wr_rsp_a.exokay) begin
              success_q <= 1'b1;
              state_q   <= AT_RESULT;
            end else if (retry_q == lc_lsu_atom_retry_l) begin
              atomic_q <= 1'b1;
              state_q  <= AT_STOP;
            end else if (dead) begin
              state_q <= AT_STOP;
            end else begin
              retry_q <= retry_q + 1'b1;
              state_q <= AT_READ;
            end
          end
        end

        default: begin
          if (ret_fire) begin
            remain_q <= remain_next;
            state_q  <= (remain_next == '0) ? AT_IDLE : AT_LINE;
          end
        end
      endcase
    end
  end

  // Payload registers are read only in the states that load them first.
  always_ff @(posedge clk) begin
    if (take) instr_q <= queue_q[0];
    if (state_q == AT_LINE) line_q <= instr_q.base_line + OC_LINE_ADDR_W'(leader_key);
  end

  // ==========================================================================
  // Exclusive requests
  // ==========================================================================

  logic [OC_LINE_BYTES-1:0] byte_en;

  always_comb begin
    for (int word = 0; word < OC_LINE_WORDS; word++) begin
      byte_en[word*4+:4] = {4{touched_q[word]}};
    end
  end

  // Dropped at a kill until taken. The request port offers it to the L1 only
  // in a cycle in which the L1 takes it.
  assign at_l1q_req_valid = ((state_q == AT_READ) || (state_q == AT_WRITE)) && !sent_q && !dead;

  always_comb begin
    at_l1q_req         = '0;
    at_l1q_req.kind    = (state_q == AT_WRITE) ? OC_L1_ATOM_WRITE : OC_L1_ATOM_READ;
    at_l1q_req.cta     = instr_q.id.cta;
    at_l1q_req.sc      = instr_q.id.sc;
    at_l1q_req.wslot   = instr_q.id.wslot;
    at_l1q_req.seq     = instr_q.id.seq;
    at_l1q_req.line    = line_q;
    at_l1q_req.ldt_idx = instr_q.ldt_idx;
    at_l1q_req.lanes   = line_lanes_q;
    at_l1q_req.byte_en = (state_q == AT_WRITE) ? byte_en : '0;
    at_l1q_req.data    = words_q;
  end

  // ==========================================================================
  // Same-line check
  // ==========================================================================

  // A later stream request waits while any lane of an atomic without a
  // result names its line, so it neither passes the exclusive write nor
  // refills the line with the value from before it. Requests at m5 before an
  // atomic's own place are older and never wait for it.
  // The slices compare the lanes' line indices with the offsets.
  oc_line_addr_t                   offset_line;
  logic                            in_window;
  oc_lane_mask_t                   key_hit;
  oc_line_addr_t [QUEUE_DEPTH-1:0] queue_offset;
  logic          [QUEUE_DEPTH-1:0] queue_hazard;

  assign offset_line      = l1q_at_line_m5 - instr_q.base_line;
  assign in_window        = offset_line[OC_LINE_ADDR_W-1:LSU_KEY_W] == '0;
  assign instr_offset_key = offset_line[LSU_KEY_W-1:0];
  assign key_hit          = remain_q & instr_hit;

  // ---- waiting entries, all lanes ----
  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      queue_offset[entry]     = l1q_at_line_m5 - queue_q[entry].base_line;
      queue_offset_key[entry] = queue_offset[entry][LSU_KEY_W-1:0];
      queue_hazard[entry]     = (queue_q[entry].mask & queue_hit[entry]) != '0;
      queue_hazard[entry] &= queue_valid_q[entry] && queue_entered_q[entry] &&
                             (queue_offset[entry][OC_LINE_ADDR_W-1:LSU_KEY_W] == '0);
    end
  end

  assign at_l1q_hazard_m5 = (at_busy && (state_q != AT_ENTER) && in_window && (key_hit != '0)) ||
                            (queue_hazard != '0);

  // ==========================================================================
  // Lane results and fault
  // ==========================================================================

  assign at_fault_valid = final_ret && need_fault;
  assign seq_ret_valid = ((state_q == AT_RESULT) || (state_q == AT_STOP)) && !(final_ret && need_fault);
  assign at_ret_valid_m4 = seq_ret_valid || drop_valid;

  // A dropped entry takes the port only when the sequencer leaves it free.
  always_comb begin
    at_ret_m4.ldt_idx = instr_q.ldt_idx;
    at_ret_m4.lanes   = (state_q == AT_STOP) ? remain_q : line_lanes_q;
    at_ret_m4.write   = (state_q == AT_RESULT) && success_q && !killed;
    at_ret_m4.data    = old_q;
    if (!seq_ret_valid) begin
      at_ret_m4.write = 1'b0;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (drop_pick[entry]) begin
          at_ret_m4.ldt_idx = queue_q[entry].ldt_idx;
          at_ret_m4.lanes   = queue_q[entry].mask;
        end
      end
    end
  end

  assign at_fault = oc_lsu_fault_of(
      instr_q.id,
      atomic_q ? OC_CAUSE_ATOMIC : (decerr_q ? OC_CAUSE_DECERR : OC_CAUSE_SLVERR),
      atomic_q ? instr_q.mask : fail_lanes_q
  );

endmodule
