// ============================================================================
// oc_scoreboard_fv.sv : formal harness, no issue across RAW, WAW or WAR
// ============================================================================

module oc_scoreboard_fv
  import oc_pkg::*;
  import oc_scoreboard_fv_pkg::*;
#(
    parameter  int unsigned WARPS    = 2,
    localparam int unsigned IB_SLOTS = 2
) (
    input logic                                  clk,
    input logic                                  wr_valid_i,
    input oc_wslot_t                             wr_wslot_i,
    input logic           [                 1:0] wr_count_i,
    input small_instr_t   [        IB_SLOTS-1:0] wr_instr_i,
    input logic                                  issue_req_i,
    input oc_wslot_t                             issue_wslot_i,
    input logic           [OC_RELEASE_PORTS-1:0] rel_valid_i,
    input oc_sb_release_t [OC_RELEASE_PORTS-1:0] rel_i,
    input logic                                  rdone_valid_i,
    input oc_wslot_t                             rdone_wslot_i,
    input logic                                  init_valid_i,
    input oc_wslot_t                             init_wslot_i,
    input oc_epoch_t                             init_epoch_i
);

  // ---- reset in the first cycle ----
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- design: I-buffer and scoreboard as the issue stage connects them ----
  oc_instr_t      [      WARPS-1:0][IB_SLOTS-1:0] next_instr;
  logic           [      WARPS-1:0][IB_SLOTS-1:0] ready_d;
  logic           [      WARPS-1:0][IB_SLOTS-1:0] load_wait_d;
  logic           [      WARPS-1:0]               head_valid;
  oc_instr_t      [      WARPS-1:0]               head;
  logic           [      WARPS-1:0]               head_ready;
  logic           [      WARPS-1:0]               head_load_wait;
  logic           [      WARPS-1:0][         1:0] ibuf_free;
  logic           [      WARPS-1:0]               clear;
  logic           [      WARPS-1:0]               has_free;
  logic           [      WARPS-1:0]               reads_idle;
  logic           [      WARPS-1:0]               flush;
  logic           [OC_SB_IDX_W-1:0]               alloc_idx;
  logic                                           issue;
  logic                                           alloc;
  oc_instr_t                                      issue_instr;
  oc_reads_done_t                                 rdone;
  oc_mem_event_t                                  no_event;

  oc_instr_t      [   IB_SLOTS-1:0]               wr_instr;
  logic                                           pick_valid_q;
  oc_wslot_t                                      pick_wslot_q;

  // Register indices span R0 to R7 and the other fields stay zero, which
  // keeps the solver fast; the compare logic does not depend on the index.
  always_comb begin
    for (int d = 0; d < IB_SLOTS; d++) begin
      wr_instr[d]            = '0;
      wr_instr[d].opcode     = wr_instr_i[d].sel ? OC_OP_SEL : OC_OP_IADD;
      wr_instr[d].sub        = {2'b00, wr_instr_i[d].sel_pred};
      wr_instr[d].guard_en   = wr_instr_i[d].guard_en;
      wr_instr[d].guard_pred = wr_instr_i[d].guard_pred;
      wr_instr[d].rd         = oc_reg_t'(wr_instr_i[d].rd);
      wr_instr[d].ra         = oc_reg_t'(wr_instr_i[d].ra);
      wr_instr[d].rb         = oc_reg_t'(wr_instr_i[d].rb);
      wr_instr[d].rc         = oc_reg_t'(wr_instr_i[d].rc);
      wr_instr[d].rd_wr      = wr_instr_i[d].rd_wr;
      wr_instr[d].pd_wr      = wr_instr_i[d].pd_wr;
      wr_instr[d].pair       = wr_instr_i[d].pair;
      wr_instr[d].ra_rd      = wr_instr_i[d].ra_rd;
      wr_instr[d].rb_rd      = wr_instr_i[d].rb_rd;
      wr_instr[d].rc_rd      = wr_instr_i[d].rc_rd;
      wr_instr[d].cause      = wr_instr_i[d].fault ? OC_CAUSE_ILLEGAL : OC_CAUSE_NONE;
    end
  end

  assign issue_instr = head[pick_wslot_q[0]];
  assign rdone.wslot = rdone_wslot_i;
  assign no_event    = '0;

  always_comb begin
    for (int w = 0; w < WARPS; w++) flush[w] = init_valid_i && (init_wslot_i == oc_wslot_t'(w));
  end

  oc_ibuffer #(
      .WARP_SLOTS(WARPS)
  ) u_ibuffer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .de_ib_wr_valid_d      (wr_valid_i),
      .de_ib_wr_wslot_d      (wr_wslot_i),
      .de_ib_wr_count_d      (wr_count_i),
      .de_ib_wr_instr_d      (wr_instr),
      .ib_sb_next_d          (next_instr),
      .sb_ib_ready_d         (ready_d),
      .sb_ib_load_wait_d     (load_wait_d),
      .is_ib_pop_valid_i     (issue),
      .is_ib_pop_wslot_i     (pick_wslot_q),
      .is_ib_flush_i         (flush),
      .ib_is_head_valid_i    (head_valid),
      .ib_is_head_i          (head),
      .ib_is_head_ready_i    (head_ready),
      .ib_is_head_load_wait_i(head_load_wait),
      .de_fe_ibuf_free_d     (ibuf_free)
  );

  oc_scoreboard #(
      .WARP_SLOTS(WARPS),
      .MEM_CNT_W (2)
  ) u_scoreboard (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .lc_sb_init_valid_l      (init_valid_i),
      .lc_sb_init_wslot_l      (init_wslot_i),
      .lc_sb_init_epoch_l      (init_epoch_i),
      .lc_sb_free_valid_l      (1'b0),
      .lc_sb_free_wslot_l      ('0),
      .ib_sb_next_d            (next_instr),
      .sb_ib_ready_d           (ready_d),
      .sb_ib_load_wait_d       (load_wait_d),
      .ib_sb_head_i            (head),
      .ib_sb_head_ready_i      (head_ready),
      .sb_is_clear_i           (clear),
      .is_sb_alloc_valid_i     (alloc),
      .is_sb_alloc_wslot_i     (pick_wslot_q),
      .is_sb_alloc_instr_i     (issue_instr),
      .sb_is_alloc_idx_i       (alloc_idx),
      .sb_is_has_free_i        (has_free),
      .is_sb_coll_valid_i      (issue),
      .is_sb_coll_wslot_i      (pick_wslot_q),
      .is_sb_coll_load_i       (1'b0),
      .is_sb_coll_store_i      (1'b0),
      .is_sb_stack_valid_i     (1'b0),
      .is_sb_stack_wslot_i     ('0),
      .is_sb_stack_fill_i      (1'b0),
      .co_is_reads_done_valid_c(rdone_valid_i),
      .co_is_reads_done_c      (rdone),
      .wb_is_release_valid_w   (rel_valid_i),
      .wb_is_release_w         (rel_i),
      .lsu_sc_event_valid_m    (1'b0),
      .lsu_sc_event_m          (no_event),
      .sb_is_reads_idle_i      (reads_idle),
      .sb_is_entered_i         (),
      .sb_is_quiet_i           (),
      .sb_is_mem_full_i        (),
      .sb_is_busy_i            ()
  );

  // ---- issue rule of the issue stage: select, then issue ----
  // Select reads only the ready flops and masks the warp in issue. The ready
  // flop of a warp in issue is cleared, so its own allocation and reads reach
  // the flop before it can be picked again.
  logic [WARPS-1:0] ready_q;
  logic [WARPS-1:0] in_issue;
  logic             select;

  always_comb begin
    for (int w = 0; w < WARPS; w++) in_issue[w] = pick_valid_q && (pick_wslot_q == oc_wslot_t'(w));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q      <= '0;
      pick_valid_q <= 1'b0;
      pick_wslot_q <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        ready_q[w] <= head_valid[w] && clear[w] && reads_idle[w] && !in_issue[w] && !flush[w] &&
                      (head[w].cause == OC_CAUSE_NONE) &&
                      (!(head[w].rd_wr || head[w].pd_wr) || has_free[w]);
      end
      pick_valid_q <= select;
      if (select) pick_wslot_q <= issue_wslot_i;
    end
  end

  assign select = rst_n && issue_req_i && ready_q[issue_wslot_i[0]] && !in_issue[issue_wslot_i[0]];
  assign issue  = rst_n && pick_valid_q && !flush[pick_wslot_q[0]] && head_valid[pick_wslot_q[0]];
  assign alloc  = issue && (issue_instr.rd_wr || issue_instr.pd_wr);

  // ---- environment ----
  always_comb begin
    assume (wr_wslot_i < oc_wslot_t'(WARPS));
    assume (issue_wslot_i < oc_wslot_t'(WARPS));
    assume (init_wslot_i < oc_wslot_t'(WARPS));
    assume (rdone_wslot_i < oc_wslot_t'(WARPS));
    for (int p = 0; p < OC_RELEASE_PORTS; p++) assume (rel_i[p].wslot < oc_wslot_t'(WARPS));
    // decoded entries as the decoder builds them: one destination, even pairs
    for (int d = 0; d < IB_SLOTS; d++) begin
      assume (!(wr_instr_i[d].rd_wr && wr_instr_i[d].pd_wr));
      if (wr_instr_i[d].pair)
        assume (!wr_instr_i[d].rd[0] && !wr_instr_i[d].ra[0] && !wr_instr_i[d].rb[0] &&
                !wr_instr_i[d].rc[0]);
    end
    // fetch never sends more than the free entries
    if (wr_valid_i) assume (wr_count_i <= ibuf_free[wr_wslot_i[0]]);
    // reads complete only for an instruction that issued
    if (rdone_valid_i)
      assume (!reads_idle[rdone_wslot_i[0]] && !(issue && (pick_wslot_q == rdone_wslot_i)));
  end

  // ---- reference: pending writes as register and predicate sets ----
  typedef struct packed {
    logic                    valid;
    logic [OC_NUM_REGS-1:0]  regs;
    logic [OC_NUM_PREDS-1:0] preds;
  } pend_t;

  pend_t     [WARPS-1:0][OC_SB_ENTRIES-1:0] pend_q;
  oc_epoch_t [WARPS-1:0]                    epoch_q;
  logic      [WARPS-1:0][              1:0] reads_ref_q;

  function automatic logic [OC_NUM_REGS-1:0] regs_of(input oc_reg_t r, input logic pair);
    logic [OC_NUM_REGS-1:0] set;
    set = OC_NUM_REGS'(1) << r;
    if (pair) set = set | (OC_NUM_REGS'(1) << (r | oc_reg_t'(1)));
    return set;
  endfunction

  logic  [ OC_NUM_REGS-1:0] use_regs;
  logic  [OC_NUM_PREDS-1:0] use_preds;
  pend_t                    dest;

  always_comb begin
    use_regs  = '0;
    use_preds = '0;
    if (issue_instr.ra_rd) use_regs = use_regs | regs_of(issue_instr.ra, issue_instr.pair);
    if (issue_instr.rb_rd) use_regs = use_regs | regs_of(issue_instr.rb, issue_instr.pair);
    if (issue_instr.rc_rd) use_regs = use_regs | regs_of(issue_instr.rc, issue_instr.pair);
    if (issue_instr.guard_en) use_preds = use_preds | (OC_NUM_PREDS'(1) << issue_instr.guard_pred);
    if (issue_instr.opcode == OC_OP_SEL)
      use_preds = use_preds | (OC_NUM_PREDS'(1) << issue_instr.sub[OC_PRED_W-1:0]);
    dest.valid = issue_instr.rd_wr || issue_instr.pd_wr;
    dest.regs  = issue_instr.rd_wr ? regs_of(issue_instr.rd, issue_instr.pair) : '0;
    dest.preds = issue_instr.pd_wr ? (OC_NUM_PREDS'(1) << issue_instr.rd[OC_PRED_W-1:0]) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q      <= '0;
      epoch_q     <= '0;
      reads_ref_q <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        reads_ref_q[w] <= reads_ref_q[w] + 2'(issue && (pick_wslot_q == oc_wslot_t'(w))) -
                          2'(rdone_valid_i && (rdone_wslot_i == oc_wslot_t'(w)));
        if (init_valid_i && (init_wslot_i == oc_wslot_t'(w))) reads_ref_q[w] <= '0;
      end
      for (int p = 0; p < OC_RELEASE_PORTS; p++) begin
        if (rel_valid_i[p] && (rel_i[p].epoch == epoch_q[rel_i[p].wslot[0]]) &&
            (32'(rel_i[p].sb_idx) < OC_SB_ENTRIES))
          pend_q[rel_i[p].wslot[0]][rel_i[p].sb_idx].valid <= 1'b0;
      end
      if (alloc) pend_q[pick_wslot_q[0]][alloc_idx] <= dest;
      if (init_valid_i) begin
        pend_q[init_wslot_i[0]]  <= '0;
        epoch_q[init_wslot_i[0]] <= init_epoch_i;
      end
    end
  end

  // ---- properties ----
  logic raw;
  logic waw;

  always_comb begin
    raw = 1'b0;
    waw = 1'b0;
    for (int e = 0; e < OC_SB_ENTRIES; e++) begin
      if (pend_q[pick_wslot_q[0]][e].valid) begin
        raw = raw || ((pend_q[pick_wslot_q[0]][e].regs & use_regs) != '0) ||
              ((pend_q[pick_wslot_q[0]][e].preds & use_preds) != '0);
        waw = waw || ((pend_q[pick_wslot_q[0]][e].regs & dest.regs) != '0) ||
              ((pend_q[pick_wslot_q[0]][e].preds & dest.preds) != '0);
      end
    end
  end

  always_comb begin
    if (rst_n && issue) begin
      a_no_raw : assert (!raw);
      a_no_waw : assert (!waw);
      a_no_war : assert (reads_ref_q[pick_wslot_q[0]] == '0);
    end
    if (rst_n && alloc) begin
      a_alloc_free : assert (!pend_q[pick_wslot_q[0]][alloc_idx].valid);
    end
  end

endmodule
