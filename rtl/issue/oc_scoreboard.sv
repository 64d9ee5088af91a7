// ============================================================================
// oc_scoreboard.sv : per-warp pending writes and memory counters
// ============================================================================

module oc_scoreboard
  import oc_pkg::*;
#(
    parameter  int unsigned WARP_SLOTS = 16,
    parameter  int unsigned MEM_CNT_W  = 8,
    localparam int unsigned IB_SLOTS   = 2
) (
    input logic clk,
    input logic rst_n,

    // warp setup
    input logic      lc_sb_init_valid_l,
    input oc_wslot_t lc_sb_init_wslot_l,
    input oc_epoch_t lc_sb_init_epoch_l,
    input logic      lc_sb_free_valid_l,
    input oc_wslot_t lc_sb_free_wslot_l,

    // ready terms for the I-buffer, next contents in, registered there
    input  oc_instr_t [WARP_SLOTS-1:0][IB_SLOTS-1:0] ib_sb_next_d,
    output logic      [WARP_SLOTS-1:0][IB_SLOTS-1:0] sb_ib_ready_d,
    output logic      [WARP_SLOTS-1:0][IB_SLOTS-1:0] sb_ib_load_wait_d,

    // head check against the previous cycle's reservation
    input  oc_instr_t [WARP_SLOTS-1:0] ib_sb_head_i,
    input  logic      [WARP_SLOTS-1:0] ib_sb_head_ready_i,
    output logic      [WARP_SLOTS-1:0] sb_is_clear_i,

    // allocation at issue
    input  logic                        is_sb_alloc_valid_i,
    input  oc_wslot_t                   is_sb_alloc_wslot_i,
    input  oc_instr_t                   is_sb_alloc_instr_i,
    output logic      [OC_SB_IDX_W-1:0] sb_is_alloc_idx_i,
    output logic      [ WARP_SLOTS-1:0] sb_is_has_free_i,

    // issue to a collector
    input logic      is_sb_coll_valid_i,
    input oc_wslot_t is_sb_coll_wslot_i,
    input logic      is_sb_coll_load_i,
    input logic      is_sb_coll_store_i,

    // stack spill or fill accepted by the load-store unit
    input logic      is_sb_stack_valid_i,
    input oc_wslot_t is_sb_stack_wslot_i,
    input logic      is_sb_stack_fill_i,

    // completions
    input logic                                  co_is_reads_done_valid_c,
    input oc_reads_done_t                        co_is_reads_done_c,
    input logic           [OC_RELEASE_PORTS-1:0] wb_is_release_valid_w,
    input oc_sb_release_t [OC_RELEASE_PORTS-1:0] wb_is_release_w,
    input logic                                  lsu_sc_event_valid_m,
    input oc_mem_event_t                         lsu_sc_event_m,

    // per-warp status
    output logic [WARP_SLOTS-1:0] sb_is_reads_idle_i,
    output logic [WARP_SLOTS-1:0] sb_is_entered_i,
    output logic [WARP_SLOTS-1:0] sb_is_quiet_i,
    output logic [WARP_SLOTS-1:0] sb_is_mem_full_i,
    output logic [WARP_SLOTS-1:0] sb_is_busy_i
);

  localparam int unsigned READS_W = 2;
  localparam int unsigned SLOT_W = (WARP_SLOTS > 1) ? $clog2(WARP_SLOTS) : 1;

  typedef struct packed {
    logic    valid;
    logic    load;
    logic    pred;
    logic    pair;
    oc_reg_t idx;
  } sb_entry_t;

  sb_entry_t [WARP_SLOTS-1:0][OC_SB_ENTRIES-1:0] entry_q;
  oc_epoch_t [WARP_SLOTS-1:0]                    epoch_q;
  logic      [WARP_SLOTS-1:0][      READS_W-1:0] reads_q;
  logic      [WARP_SLOTS-1:0][    MEM_CNT_W-1:0] not_entered_q;
  logic      [WARP_SLOTS-1:0][    MEM_CNT_W-1:0] loads_q;
  logic      [WARP_SLOTS-1:0][    MEM_CNT_W-1:0] stores_q;
  sb_entry_t                                     last_q;
  oc_wslot_t                                     last_wslot_q;

  // ---- hazard rules ----
  // The helpers take whole entries and instructions and read a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic reg_hit(input sb_entry_t e, input oc_reg_t r, input logic r_pair);
    logic same;
    same = (e.pair || r_pair) ? (e.idx[OC_REG_W-1:1] == r[OC_REG_W-1:1]) : (e.idx == r);
    return e.valid && !e.pred && same;
  endfunction

  function automatic logic pred_hit(input sb_entry_t e, input oc_pred_t p);
    return e.valid && e.pred && (e.idx[OC_PRED_W-1:0] == p);
  endfunction

  function automatic logic entry_hit(input oc_instr_t in, input sb_entry_t e);
    logic hit;
    hit = (in.ra_rd && reg_hit(e, in.ra, in.pair)) || (in.rb_rd && reg_hit(e, in.rb, in.pair)) ||
        (in.rc_rd && reg_hit(e, in.rc, in.pair)) || (in.rd_wr && reg_hit(e, in.rd, in.pair)) ||
        (in.pd_wr && pred_hit(e, in.rd[OC_PRED_W-1:0])) ||
        (in.guard_en && pred_hit(e, in.guard_pred)) ||
        ((in.opcode == OC_OP_SEL) && pred_hit(e, in.sub[OC_PRED_W-1:0]));
    // A faulting entry is taken at issue without touching a register.
    return hit && (in.cause == OC_CAUSE_NONE);
  endfunction

  function automatic sb_entry_t dest_of(input oc_instr_t in);
    sb_entry_t e;
    e.valid = in.rd_wr || in.pd_wr;
    e.load  = (in.opcode == OC_OP_LD) || (in.opcode == OC_OP_ATOM);
    e.pred  = in.pd_wr;
    e.pair  = in.pair;
    e.idx   = in.pd_wr ? oc_reg_t'(in.rd[OC_PRED_W-1:0]) : in.rd;
    return e;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- releases seen this cycle ----
  logic [WARP_SLOTS-1:0][OC_SB_ENTRIES-1:0] release_hit;

  always_comb begin
    release_hit = '0;
    for (int p = 0; p < OC_RELEASE_PORTS; p++) begin
      if (wb_is_release_valid_w[p] &&
          (wb_is_release_w[p].epoch == epoch_q[SLOT_W'(wb_is_release_w[p].wslot)]) &&
          (32'(wb_is_release_w[p].sb_idx) < OC_SB_ENTRIES)) begin
        release_hit[SLOT_W'(wb_is_release_w[p].wslot)][wb_is_release_w[p].sb_idx] = 1'b1;
      end
    end
  end

  // ---- ready terms for the next I-buffer contents ----
  // Entries released this cycle no longer block, so a dependent instruction
  // is ready in the cycle after the release.
  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      for (int s = 0; s < IB_SLOTS; s++) begin
        sb_ib_ready_d[w][s]     = 1'b1;
        sb_ib_load_wait_d[w][s] = 1'b0;
        for (int e = 0; e < OC_SB_ENTRIES; e++) begin
          if (!release_hit[w][e] && entry_hit(ib_sb_next_d[w][s], entry_q[w][e])) begin
            sb_ib_ready_d[w][s] = 1'b0;
            if (entry_q[w][e].load) sb_ib_load_wait_d[w][s] = 1'b1;
          end
        end
      end
    end
  end

  // ---- head check against last cycle's allocation ----
  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      sb_is_clear_i[w] = ib_sb_head_ready_i[w] &&
          !((last_wslot_q == oc_wslot_t'(w)) && entry_hit(ib_sb_head_i[w], last_q));
    end
  end

  // ---- allocation ----
  logic      [WARP_SLOTS-1:0][OC_SB_IDX_W-1:0] free_idx;
  sb_entry_t                                   alloc_entry;

  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      free_idx[w]         = '0;
      sb_is_has_free_i[w] = 1'b0;
      for (int e = OC_SB_ENTRIES - 1; e >= 0; e--) begin
        if (!entry_q[w][e].valid) begin
          free_idx[w]         = OC_SB_IDX_W'(e);
          sb_is_has_free_i[w] = 1'b1;
        end
      end
    end
  end

  assign sb_is_alloc_idx_i = free_idx[SLOT_W'(is_sb_alloc_wslot_i)];
  assign alloc_entry       = dest_of(is_sb_alloc_instr_i);

  // ---- entry state ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        for (int e = 0; e < OC_SB_ENTRIES; e++) begin
          if ((lc_sb_init_valid_l && (lc_sb_init_wslot_l == oc_wslot_t'(w))) ||
              (lc_sb_free_valid_l && (lc_sb_free_wslot_l == oc_wslot_t'(w)))) begin
            entry_q[w][e] <= '0;
          end else if (is_sb_alloc_valid_i && alloc_entry.valid &&
                       (is_sb_alloc_wslot_i == oc_wslot_t'(w)) &&
                       (free_idx[w] == OC_SB_IDX_W'(e))) begin
            entry_q[w][e] <= alloc_entry;
          end else if (release_hit[w][e]) begin
            entry_q[w][e].valid <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q       <= '0;
      last_wslot_q <= '0;
    end else begin
      last_q.valid <= is_sb_alloc_valid_i && alloc_entry.valid;
      if (is_sb_alloc_valid_i) begin
        last_q.load  <= alloc_entry.load;
        last_q.pred  <= alloc_entry.pred;
        last_q.pair  <= alloc_entry.pair;
        last_q.idx   <= alloc_entry.idx;
        last_wslot_q <= is_sb_alloc_wslot_i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) epoch_q <= '0;
    else if (lc_sb_init_valid_l) epoch_q[SLOT_W'(lc_sb_init_wslot_l)] <= lc_sb_init_epoch_l;
  end

  // ---- counters ----
  logic [WARP_SLOTS-1:0] issue_here;
  logic [WARP_SLOTS-1:0] done_here;
  logic [WARP_SLOTS-1:0] event_here;
  logic [WARP_SLOTS-1:0] stack_here;

  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      issue_here[w] = is_sb_coll_valid_i && (is_sb_coll_wslot_i == oc_wslot_t'(w));
      done_here[w]  = co_is_reads_done_valid_c && (co_is_reads_done_c.wslot == oc_wslot_t'(w));
      event_here[w] = lsu_sc_event_valid_m && (lsu_sc_event_m.wslot == oc_wslot_t'(w));
      stack_here[w] = is_sb_stack_valid_i && (is_sb_stack_wslot_i == oc_wslot_t'(w));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q       <= '0;
      not_entered_q <= '0;
      loads_q       <= '0;
      stores_q      <= '0;
    end else begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if ((lc_sb_init_valid_l && (lc_sb_init_wslot_l == oc_wslot_t'(w))) ||
            (lc_sb_free_valid_l && (lc_sb_free_wslot_l == oc_wslot_t'(w)))) begin
          reads_q[w]       <= '0;
          not_entered_q[w] <= '0;
          loads_q[w]       <= '0;
          stores_q[w]      <= '0;
        end else begin
          reads_q[w] <= reads_q[w] + READS_W'(issue_here[w]) - READS_W'(done_here[w]);
          not_entered_q[w] <= not_entered_q[w]
              + MEM_CNT_W'(issue_here[w] && (is_sb_coll_load_i || is_sb_coll_store_i))
              + MEM_CNT_W'(stack_here[w])
              - MEM_CNT_W'(event_here[w] && lsu_sc_event_m.entered);
          loads_q[w] <= loads_q[w] + MEM_CNT_W'(issue_here[w] && is_sb_coll_load_i)
              + MEM_CNT_W'(stack_here[w] && is_sb_stack_fill_i)
              - MEM_CNT_W'(event_here[w] && lsu_sc_event_m.load_done);
          stores_q[w] <= stores_q[w] + MEM_CNT_W'(issue_here[w] && is_sb_coll_store_i)
              + MEM_CNT_W'(stack_here[w] && !is_sb_stack_fill_i)
              - MEM_CNT_W'(event_here[w] && lsu_sc_event_m.store_done);
        end
      end
    end
  end

  // ---- status ----
  localparam logic [MEM_CNT_W-1:0] CNT_MAX = '1;

  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      logic pending;
      pending = 1'b0;
      for (int e = 0; e < OC_SB_ENTRIES; e++) pending |= entry_q[w][e].valid;
      sb_is_reads_idle_i[w] = (reads_q[w] == '0);
      sb_is_entered_i[w] = (not_entered_q[w] == '0);
      sb_is_quiet_i[w]      = !pending && (reads_q[w] == '0) && (not_entered_q[w] == '0) &&
                              (loads_q[w] == '0) && (stores_q[w] == '0);
      sb_is_mem_full_i[w]   = (not_entered_q[w] == CNT_MAX) || (loads_q[w] == CNT_MAX) ||
                              (stores_q[w] == CNT_MAX);
      sb_is_busy_i[w] = !sb_is_quiet_i[w];
    end
  end

endmodule
