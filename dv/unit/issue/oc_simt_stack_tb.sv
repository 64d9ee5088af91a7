// ============================================================================
// oc_simt_stack_tb.sv : SIMT stack against an instruction-level stack model
// ============================================================================

module oc_simt_stack_tb;
  import oc_pkg::*;
  import oc_issue_pkg::*;

  localparam int unsigned WARPS = 4;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned OPS = 60000;
  localparam int unsigned TIMEOUT = 200;
  localparam int unsigned GROUP = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ==========================================================================
  // Device
  // ==========================================================================

  logic                            init_valid;
  oc_wslot_t                       init_wslot;
  oc_lane_mask_t                   init_live;
  logic          [WARPS-1:0]       flush;
  logic                            op_valid;
  oc_wslot_t                       op_wslot;
  oc_ss_op_e                       op;
  oc_pc_t                          op_pc;
  oc_lane_mask_t                   op_mask;
  oc_pc_t                          op_target;
  oc_pc_t                          op_rpc;
  oc_pc_t        [WARPS-1:0]       head_pc;
  oc_pc_t        [WARPS-1:0]       head_target;
  oc_pc_t        [WARPS-1:0]       head_rpc;
  logic          [WARPS-1:0]       bar_release;
  oc_lane_mask_t [WARPS-1:0]       active;
  logic          [WARPS-1:0]       busy;
  logic          [WARPS-1:0]       bar_wait;
  logic          [WARPS-1:0]       ovf;
  logic                            retire_valid;
  oc_wslot_t                       retire_wslot;
  logic                            redir_valid;
  oc_redirect_t                    redir;
  logic          [WARPS-1:0]       rpc_valid;
  oc_pc_t        [WARPS-1:0]       rpc;

  oc_seq_t                         op_seq;
  oc_cta_t       [WARPS-1:0]       cta;
  oc_epoch_t     [WARPS-1:0]       epoch;
  oc_cta_warp_t  [WARPS-1:0]       cta_warp;
  logic          [WARPS-1:0][15:0] stack_bytes;
  logic                            lsu_req_valid;
  oc_lsu_req_t                     lsu_req;
  logic                            lsu_ready;
  logic                            fill_valid;
  oc_ld_rsp_t                      fill_rsp;

  oc_simt_stack #(
      .WARP_SLOTS(WARPS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lc_ss_init_valid_l    (init_valid),
      .lc_ss_init_wslot_l    (init_wslot),
      .lc_ss_init_live_l     (init_live),
      .is_ss_flush_i         (flush),
      .is_ss_op_valid_i      (op_valid),
      .is_ss_op_wslot_i      (op_wslot),
      .is_ss_op_i            (op),
      .is_ss_op_pc_i         (op_pc),
      .is_ss_op_mask_i       (op_mask),
      .is_ss_op_target_i     (op_target),
      .is_ss_op_rpc_i        (op_rpc),
      .is_ss_head_pc_i       (head_pc),
      .is_ss_head_target_i   (head_target),
      .is_ss_head_rpc_i      (head_rpc),
      .lc_sc_bar_release_l   (bar_release),
      .is_ss_op_seq_i        (op_seq),
      .is_ss_cta_i           (cta),
      .is_ss_epoch_i         (epoch),
      .is_ss_cta_warp_i      (cta_warp),
      .is_ss_stack_bytes_i   (stack_bytes),
      .ss_lsu_req_valid_i    (lsu_req_valid),
      .ss_lsu_req_i          (lsu_req),
      .lsu_ss_req_ready_i    (lsu_ready),
      .wb_ss_fill_valid_w    (fill_valid),
      .wb_ss_fill_w          (fill_rsp),
      .lsu_ss_event_valid_m  (1'b0),
      .lsu_ss_event_m        ('0),
      .ss_is_active_i        (active),
      .ss_is_busy_i          (busy),
      .ss_is_bar_wait_i      (bar_wait),
      .ss_is_ovf_i           (ovf),
      .ss_is_retire_valid_i  (retire_valid),
      .ss_is_retire_wslot_i  (retire_wslot),
      .is_fe_redirect_valid_i(redir_valid),
      .is_fe_redirect_i      (redir),
      .ss_fe_rpc_valid_i     (rpc_valid),
      .ss_fe_rpc_i           (rpc)
  );

  // ==========================================================================
  // Model: the stack as the instruction set describes it
  // ==========================================================================

  typedef struct {
    oc_pc_t        pc;
    oc_pc_t        rpc;
    oc_lane_mask_t mask;
  } entry_t;

  typedef enum int {
    W_DEAD,
    W_RUN,
    W_BAR
  } wstate_e;

  entry_t        stack            [WARPS] [$];
  oc_lane_mask_t live             [WARPS];
  oc_pc_t        pc               [WARPS];
  wstate_e       wstate           [WARPS];
  bit            expect_redir     [WARPS];
  oc_pc_t        expect_pc        [WARPS];
  bit            expect_retire    [WARPS];
  int            bar_cycles       [WARPS];
  int            pend_cycles      [WARPS];

  // spilled entries (a multiple of four) and region capacity in entries
  int            spilled          [WARPS];
  int            capacity         [WARPS];
  int            exp_spill        [WARPS] [$];
  int            exp_fill         [WARPS] [$];
  entry_t        exp_group        [WARPS] [$];
  bit            hung             [WARPS];
  int            kill_at          [WARPS];
  int            cycle = 0;

  int            errors = 0;
  int            n_split = 0;
  int            n_pop = 0;
  int            n_ovf = 0;
  int            n_retire = 0;
  int            n_exit_pop = 0;
  int            max_depth = 0;
  int            n_replace = 0;
  int            n_left_out = 0;
  int            n_both_out = 0;
  int            n_spill = 0;
  int            n_fill = 0;
  int            n_spill_err = 0;
  int            n_fill_err = 0;
  int            n_kill_spill = 0;
  int            n_kill_fill = 0;
  int            n_stale = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR @%0t: %s", $time, msg);
  endtask

  // A pop that reveals a spilled entry fills its group back first.
  function automatic void pop(input int w);
    void'(stack[w].pop_back());
    if (stack[w].size() <= spilled[w]) begin
      spilled[w] -= GROUP;
      exp_fill[w].push_back(spilled[w] / GROUP);
    end
    stack[w][$].mask &= live[w];
  endfunction

  // A split that leaves eight entries on chip spills the oldest group when
  // the region has room for it.
  function automatic void spill_check(input int w);
    if ((stack[w].size() - spilled[w] >= DEPTH) && (spilled[w] + GROUP <= capacity[w])) begin
      exp_spill[w].push_back(spilled[w] / GROUP);
      for (int k = 0; k < GROUP; k++) exp_group[w].push_back(stack[w][spilled[w]+k]);
      spilled[w] += GROUP;
    end
  endfunction

  // Continue at next: pop while the top reconverges there or has no lanes.
  function automatic void resume(input int w, input oc_pc_t next, input bit need_redirect);
    bit popped;
    popped = 0;
    while ((stack[w].size() > 1) && (next == stack[w][$].rpc)) begin
      pop(w);
      next   = stack[w][$].pc;
      popped = 1;
      n_pop++;
      while ((stack[w][$].mask == '0) && (stack[w].size() > 1)) begin
        pop(w);
        next = stack[w][$].pc;
      end
    end
    pc[w] = next;
    if (popped || need_redirect) begin
      expect_redir[w] = 1;
      expect_pc[w]    = next;
    end
  endfunction

  // Children of a split at pc[w]: a child at its own reconvergence PC is left
  // out, and a top reconverging at r is replaced instead of kept.
  function automatic bit is_replace(input int w, input oc_pc_t r);
    return (stack[w].size() > 1) && (stack[w][$].rpc == r);
  endfunction

  function automatic int split_size(input int w, input oc_pc_t target, input oc_pc_t r);
    return stack[w].size() - int'(is_replace(w, r)) + int'(target != r) + int'((pc[w] + 1'b1) != r);
  endfunction

  function automatic void split(input int w, input oc_lane_mask_t not_taken,
                                input oc_lane_mask_t taken, input oc_pc_t target, input oc_pc_t r);
    bit keep_taken;
    bit keep_not_taken;
    keep_taken     = (target != r);
    keep_not_taken = ((pc[w] + 1'b1) != r);
    n_split++;
    if (!keep_taken || !keep_not_taken) n_left_out++;
    if (!keep_taken && !keep_not_taken) begin
      // both children at r: the warp continues there
      n_both_out++;
      if (is_replace(w, r)) n_replace++;
      resume(w, r, 1);
      return;
    end
    if (is_replace(w, r)) begin
      void'(stack[w].pop_back());
      n_replace++;
    end else begin
      stack[w][$].pc = r;
    end
    if (keep_not_taken) stack[w].push_back('{pc: pc[w] + 1'b1, rpc: r, mask: not_taken});
    if (keep_taken) stack[w].push_back('{pc: target, rpc: r, mask: taken});
    if (stack[w].size() > max_depth) max_depth = stack[w].size();
    spill_check(w);
    resume(w, stack[w][$].pc, 1);
  endfunction

  // Top emptied by EXIT: pop until an entry keeps a lane, then resume there.
  function automatic void drop_empty(input int w);
    while ((stack[w][$].mask == '0) && (stack[w].size() > 1)) pop(w);
    n_exit_pop++;
    pc[w] = stack[w][$].pc;
    // The revealed entry may sit at its own reconvergence PC.
    resume(w, pc[w], 1);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic oc_lane_mask_t rand_subset(input oc_lane_mask_t of);
    case ($urandom_range(
        5
    ))
      0: return of;
      1: return '0;
      2: return of & (oc_lane_mask_t'(1) << $urandom_range(31));
      3: return of & ~(oc_lane_mask_t'(1) << $urandom_range(31));
      default: return of & $urandom;
    endcase
  endfunction

  task automatic start_warp(input int w, input oc_lane_mask_t want = '0);
    @(negedge clk);
    init_valid = 1;
    init_wslot = oc_wslot_t'(w);
    init_live  = $urandom;
    if ($urandom_range(3) == 0) init_live = '1;
    if (init_live == '0) init_live = 1;
    if (want != '0) init_live = want;
    epoch[w] = epoch[w] + 1'b1;
    @(posedge clk);
    #1;
    init_valid = 0;
    stack[w].delete();
    // The bottom entry carries reconvergence PC 0, as the design stores it.
    stack[w].push_back('{pc: 16'h0100, rpc: 16'h0000, mask: init_live});
    spilled[w]  = 0;
    capacity[w] = int'(stack_bytes[w]) / 8;
    exp_spill[w].delete();
    exp_fill[w].delete();
    exp_group[w].delete();
    hung[w]          = 0;
    kill_at[w]       = 0;
    live[w]          = init_live;
    pc[w]            = 16'h0100;
    wstate[w]        = W_RUN;
    expect_redir[w]  = 0;
    expect_retire[w] = 0;
  endtask

  // Branch operands that each warp would present next. Reconvergence just
  // ahead or shared with the enclosing branch, targets near the PC so that
  // paths meet their reconvergence points often.
  function automatic void new_candidates();
    for (int w = 0; w < WARPS; w++) begin
      oc_pc_t r;
      r = pc[w] + oc_pc_t'($urandom_range(1, 5));
      // Far reconvergence keeps entries longer, so warps with a region spill.
      if ((capacity[w] != 0) && ($urandom_range(2) == 0))
        r = pc[w] + oc_pc_t'($urandom_range(8, 40));
      if ((stack[w].size() > 1) && ($urandom_range(2) == 0)) r = stack[w][$].rpc;
      head_pc[w]     = pc[w];
      head_rpc[w]    = r;
      head_target[w] = ($urandom_range(3) == 0) ? r : pc[w] + oc_pc_t'($urandom_range(1, 6));
    end
  endfunction

  // Branch with taken lanes t; an overflowing split is not sent
  task automatic drive_branch(input int w, input oc_lane_mask_t t, input oc_pc_t target,
                              input oc_pc_t r);
    oc_lane_mask_t a;
    a         = stack[w][$].mask;
    op_valid  = 1;
    op_wslot  = oc_wslot_t'(w);
    op_pc     = pc[w];
    op        = SS_OP_BRA;
    op_mask   = (t & a) | ($urandom & ~a);  // lanes outside the active mask are ignored
    op_target = target;
    op_rpc    = r;
    t         = t & a;
    if ((t != '0) && (t != a)) begin
      if (split_size(w, target, r) > DEPTH + capacity[w]) begin
        if (!ovf[w]) fail($sformatf("w%0d overflow flag low at depth %0d", w, stack[w].size()));
        n_ovf++;
        op_valid = 0;
        return;
      end
      split(w, a & ~t, t, target, r);
    end else begin
      resume(w, (t == a) ? target : pc[w] + 1'b1, 1);
    end
  endtask

  // One random operation for warp w, applied to the model
  task automatic drive_op(input int w);
    int     kind;
    oc_pc_t target;
    oc_pc_t r;
    kind      = $urandom_range(9);
    op_valid  = 1;
    op_wslot  = oc_wslot_t'(w);
    op_pc     = pc[w];
    op_mask   = '0;
    op_target = '0;
    op_rpc    = '0;

    r         = head_rpc[w];
    target    = head_target[w];

    if (kind <= 3) begin
      op = SS_OP_SEQ;
      resume(w, pc[w] + 1'b1, 0);
    end else if (kind == 4) begin
      op = SS_OP_NEXT;
      resume(w, pc[w] + 1'b1, 1);
    end else if (kind <= 7) begin
      drive_branch(w, rand_subset(stack[w][$].mask), target, r);
    end else if (kind == 8) begin
      oc_lane_mask_t e;
      e = rand_subset(stack[w][$].mask);
      if ($urandom_range(5) != 0) e = e & ~(oc_lane_mask_t'(1) << $urandom_range(31));
      op      = SS_OP_EXIT;
      op_mask = e;
      live[w] &= ~e;
      stack[w][$].mask &= ~e;
      if (live[w] == '0) begin
        expect_retire[w] = 1;
        wstate[w]        = W_DEAD;
      end else if (stack[w][$].mask == '0) begin
        drop_empty(w);
      end else begin
        resume(w, pc[w] + 1'b1, 1);
      end
    end else begin
      op            = SS_OP_BAR;
      wstate[w]     = W_BAR;
      bar_cycles[w] = $urandom_range(1, 6);
    end
  endtask

  // ==========================================================================
  // Sequence and checks
  // ==========================================================================

  int ops_done = 0;

  // ---- loop where lane l runs l + 1 iterations ----
  // Body at 0x100, the branch back at 0x101 reconverges at 0x102, where the
  // not-taken lanes already are, so the loop never needs a third entry.
  localparam oc_pc_t LOOP_BODY = 16'h0100;
  localparam oc_pc_t LOOP_EXIT = 16'h0102;

  task automatic settle(input int w, input bit check_sp = 1);
    int t;
    t = 0;
    do begin
      @(negedge clk);
      op_valid = 0;
      t++;
    end while ((busy[w] || expect_redir[w]) && (t < TIMEOUT) && (kill_at[w] == 0));
    if (kill_at[w] != 0) return;
    if (active[w] != stack[w][$].mask)
      fail($sformatf("loop: active %08h expected %08h", active[w], stack[w][$].mask));
    if (check_sp && (32'(u_dut.sp_q[w]) > 1))
      fail($sformatf("loop: %0d entries", u_dut.sp_q[w] + 1));
  endtask

  task automatic loop_test();
    start_warp(0, '1);
    for (int i = 0; i < OC_LANES; i++) begin
      @(negedge clk);
      op_valid = 1;
      op_wslot = '0;
      op_pc    = pc[0];
      op       = SS_OP_SEQ;
      resume(0, pc[0] + 1'b1, 0);
      @(negedge clk);
      drive_branch(0, '1 << (i + 1), LOOP_BODY, LOOP_EXIT);
      if (stack[0].size() > 2) fail($sformatf("loop model: %0d entries", stack[0].size()));
      settle(0);
    end
    if ((stack[0].size() != 1) || (pc[0] != LOOP_EXIT) || (active[0] != '1))
      fail("loop: no reconvergence after the last iteration");
  endtask

  // ---- kill: the warp is dropped wherever it is and started again ----
  task automatic kill_warp(input int w);
    flush[w] = 1;
    @(posedge clk);
    #1;
    flush[w] = 0;
    expect_redir[w] = 0;
    expect_retire[w] = 0;
    start_warp(w);
  endtask

  // ---- all 32 lanes on distinct paths ----
  // Every level sends the running lanes above k on and leaves lane k on the
  // stack, all with one reconvergence PC, so each level replaces the top and
  // adds one entry: 33 entries, 25 of them spilled. Then odd lanes exit and
  // even lanes branch to the reconvergence PC, so the warp pops and fills its
  // way back down with exited lanes in the filled entries.
  localparam oc_pc_t PATHS_RPC = 16'h0F00;

  task automatic paths_test();
    stack_bytes[1] = 16'd224;
    start_warp(1, '1);
    for (int k = 0; k < OC_LANES - 1; k++) begin
      @(negedge clk);
      drive_branch(1, ~((oc_lane_mask_t'(2) << k) - 1'b1), pc[1] + 16'd2, PATHS_RPC);
      settle(1, 0);
    end
    if ((stack[1].size() != OC_LANES + 1) || (32'(u_dut.groups_q[1]) != spilled[1] / GROUP))
      fail($sformatf("paths: %0d entries, %0d groups", stack[1].size(), u_dut.groups_q[1]));
    while (stack[1].size() > 1) begin
      int lane;
      lane = $clog2(stack[1][$].mask);
      @(negedge clk);
      if (lane[0]) begin
        op_valid = 1;
        op_wslot = 1;
        op_pc    = pc[1];
        op       = SS_OP_EXIT;
        op_mask  = stack[1][$].mask;
        live[1] &= ~op_mask;
        stack[1][$].mask = '0;
        drop_empty(1);
      end else begin
        drive_branch(1, '1, PATHS_RPC, 16'h0F80);
      end
      settle(1, 0);
    end
    if ((pc[1] != PATHS_RPC) || (active[1] != 32'h5555_5555) || (u_dut.groups_q[1] != '0))
      fail($sformatf("paths: pc %0h active %08h after the last path", pc[1], active[1]));
  endtask

  // ---- deep nesting, spilled and filled back many times ----
  // Each round nests two-sided splits with random masks to the region's
  // limit (one more is an overflow), then leaves every level by a uniform
  // branch to its reconvergence PC. A bus error or kill ends the round.
  task automatic deep_test(input int w, input int rounds);
    for (int round = 0; round < rounds; round++) begin
      start_warp(w, '1);
      for (int level = 0; level < 40; level++) begin
        oc_lane_mask_t a;
        oc_lane_mask_t t;
        a = stack[w][$].mask;
        if (($countones(a) < 2) || (kill_at[w] != 0)) break;
        // Half the levels drop one lane, so the nest reaches the region's limit.
        if ($urandom_range(1) == 0) begin
          do t = a & ~(oc_lane_mask_t'(1) << $urandom_range(31)); while (t == a);
        end else begin
          do t = a & $urandom; while ((t == '0) || (t == a));
        end
        @(negedge clk);
        drive_branch(w, t, pc[w] + 16'd2, 16'h0E00 - oc_pc_t'(level));
        if (!op_valid) break;
        settle(w, 0);
      end
      while ((stack[w].size() > 1) && (kill_at[w] == 0)) begin
        @(negedge clk);
        drive_branch(w, '1, stack[w][$].rpc, 16'h0FFF);
        settle(w, 0);
      end
      if (kill_at[w] != 0) begin
        while (cycle < kill_at[w]) @(negedge clk);
        kill_warp(w);
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    {init_valid, op_valid}                                               = '0;
    flush                                                                = '0;
    bar_release                                                          = '0;
    {init_wslot, init_live, op_wslot, op_pc, op_mask, op_target, op_rpc} = '0;
    op                                                                   = SS_OP_SEQ;
    op_seq                                                               = '0;
    // Warp 0 has no region, the others one, two and three groups.
    for (int w = 0; w < WARPS; w++) begin
      cta[w]         = oc_cta_t'(w % 2);
      epoch[w]       = '0;
      cta_warp[w]    = oc_cta_warp_t'(w);
      stack_bytes[w] = 16'(32 * w);
      capacity[w]    = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    loop_test();
    paths_test();
    for (int w = 1; w < WARPS; w++) deep_test(w, 60);
    stack_bytes[1] = 16'd32;
    for (int w = 0; w < WARPS; w++) start_warp(w);
    new_candidates();

    while (ops_done < OPS) begin
      int pickw;
      @(negedge clk);
      op_valid    = 0;
      bar_release = '0;
      flush       = '0;

      // barrier releases
      for (int w = 0; w < WARPS; w++) begin
        if ((wstate[w] == W_BAR) && (--bar_cycles[w] == 0)) begin
          bar_release[w] = 1;
          wstate[w]      = W_RUN;
          resume(w, pc[w] + 1'b1, 1);
        end
      end

      // a warp whose spill or fill failed waits for its kill; a kill takes
      // cycles, so no operation is driven in the same step
      begin
        bit killed;
        killed = 0;
        for (int w = 0; w < WARPS; w++) begin
          if (!killed && (kill_at[w] != 0) && (cycle >= kill_at[w])) begin
            if (hung[w] && (!busy[w] || (redir_valid && (int'(redir.wslot) == w))))
              fail($sformatf("w%0d moved on after a failed fill", w));
            kill_warp(w);
            killed = 1;
          end
        end
        if (killed) continue;
      end

      // settled warps: compare the visible state
      for (int w = 0; w < WARPS; w++) begin
        if ((wstate[w] == W_RUN) && !hung[w] && !busy[w] && !expect_redir[w]) begin
          if (active[w] != stack[w][$].mask)
            fail($sformatf("w%0d active %08h expected %08h", w, active[w], stack[w][$].mask));
          if (rpc_valid[w] != (stack[w].size() > 1)) fail($sformatf("w%0d rpc valid", w));
          if (rpc_valid[w] && (rpc[w] != stack[w][$].rpc)) fail($sformatf("w%0d rpc", w));
          if (ovf[w] != (split_size(w, head_target[w], head_rpc[w]) > DEPTH + capacity[w]))
            fail($sformatf("w%0d overflow flag", w));
        end
      end

      // one operation for a random settled warp
      pickw  = $urandom_range(WARPS - 1);
      op_seq = op_seq + 1'b1;
      if ((wstate[pickw] == W_RUN) && !hung[pickw] && (kill_at[pickw] == 0) && !busy[pickw] &&
          !expect_redir[pickw] && !bar_release[pickw] &&
          ($urandom_range(
              3
          ) != 0)) begin
        drive_op(pickw);
        if (op_valid) ops_done++;
      end else if ((wstate[pickw] == W_DEAD) && !expect_retire[pickw]) begin
        start_warp(pickw);
      end else if ((wstate[pickw] == W_RUN) && ($urandom_range(2999) == 0)) begin
        kill_warp(pickw);
      end
      new_candidates();
    end

    @(negedge clk);
    op_valid    = 0;
    bar_release = '0;
    repeat (TIMEOUT) @(posedge clk);

    // Every fill asked for was answered and consumed, and no spill is left.
    if ((fills.size() != 0) || u_dut.u_spill.fill_out_q || lsu_req_valid)
      fail("local-memory traffic left at the end");
    for (int w = 0; w < WARPS; w++) begin
      if (!hung[w] && (kill_at[w] == 0) && (exp_spill[w].size() + exp_fill[w].size() != 0))
        fail($sformatf(
             "w%0d: %0d spills and %0d fills not seen", w, exp_spill[w].size(), exp_fill[w].size()
             ));
    end

    $display(
        "simt: %0d ops, %0d splits, %0d pops, %0d exit pops, %0d overflows, %0d retires, depth %0d",
        ops_done, n_split, n_pop, n_exit_pop, n_ovf, n_retire, max_depth);
    $display("simt: %0d replaced tops, %0d splits with a child left out, %0d with both", n_replace,
             n_left_out, n_both_out);
    $display("simt: %0d spills, %0d fills, %0d spill and %0d fill bus errors", n_spill, n_fill,
             n_spill_err, n_fill_err);
    $display("simt: %0d kills during a spill, %0d with a fill in flight, %0d stale requests",
             n_kill_spill, n_kill_fill, n_stale);
    if ((errors == 0) && (n_split > 1000) && (n_pop > 1000) && (n_ovf > 10) && (n_retire > 10) &&
        (max_depth >= 20) && (n_replace > 100) && (n_left_out > 100) && (n_both_out > 10) &&
        (n_spill > 200) && (n_fill > 200) && (n_spill_err > 3) && (n_fill_err > 3) &&
        (n_kill_spill > 3) && (n_kill_fill > 3))
      $display("PASS oc_simt_stack_tb");
    else $fatal(1, "FAIL oc_simt_stack_tb: %0d errors", errors);
    $finish;
  end

  // ==========================================================================
  // Local memory: the region image, with random backpressure and latency
  // ==========================================================================

  typedef struct {
    int        w;
    oc_epoch_t epoch;
    int        offset;
    int        due;
    bit        err;
  } fill_t;

  logic  [31:0] region[int];
  fill_t        fills [$];

  function automatic int group_offset(input int w, input int g);
    return int'(cta_warp[w]) * int'(stack_bytes[w]) + 32 * g;
  endfunction

  always @(negedge clk) begin
    lsu_ready  = ($urandom_range(3) != 0);
    fill_valid = 0;
    fill_rsp   = '0;
    if ((fills.size() != 0) && (cycle >= fills[0].due)) begin
      fill_t f;
      f                  = fills.pop_front();
      fill_valid         = 1;
      fill_rsp.mask      = f.err ? '0 : 32'h0000_00FF;
      fill_rsp.last      = 1;
      fill_rsp.to_stack  = 1;
      fill_rsp.tag.wslot = oc_wslot_t'(f.w);
      fill_rsp.tag.epoch = f.epoch;
      for (int lane = 0; lane < 8; lane++) begin
        fill_rsp.data[lane] = region.exists(f.offset + 4 * lane) ? region[f.offset+4*lane] : 'x;
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n && lsu_req_valid && lsu_ready) begin
      int w;
      w = int'(lsu_req.wslot);
      if ((lsu_req.space != OC_SPACE_LOCAL) || (lsu_req.mask != 32'h0000_00FF) ||
          (lsu_req.cta != cta[w]) || (lsu_req.tag.wslot != lsu_req.wslot) ||
          (lsu_req.tag.epoch != lsu_req.epoch))
        fail($sformatf("w%0d malformed local-memory request", w));
      for (int lane = 0; lane < 8; lane++) begin
        if (lsu_req.addr[lane] != 32'(4 * lane)) fail($sformatf("w%0d lane %0d address", w, lane));
      end
      if (lsu_req.epoch != epoch[w]) begin
        // accepted in the cycle of its kill
        n_stale++;
        if (lsu_req.op == OC_MEM_FILL)
          fills.push_back('{w: w, epoch: lsu_req.epoch, offset: int'(lsu_req.offset),
                          due: cycle + $urandom_range(1, 30), err: 0});
      end else if (lsu_req.op == OC_MEM_SPILL) begin
        int g;
        n_spill++;
        if (exp_spill[w].size() == 0) begin
          fail($sformatf("w%0d unexpected spill", w));
        end else begin
          g = exp_spill[w].pop_front();
          if (int'(lsu_req.offset) != group_offset(w, g))
            fail($sformatf(
                 "w%0d spill offset %0h expected %0h", w, lsu_req.offset, group_offset(w, g)));
          for (int k = 0; k < GROUP; k++) begin
            entry_t e;
            e = exp_group[w].pop_front();
            if ((lsu_req.data[2*k] != {e.rpc, e.pc}) || (lsu_req.data[2*k+1] != e.mask))
              fail($sformatf(
                   "w%0d spill of group %0d entry %0d: %08h %08h expected %04h%04h %08h",
                   w,
                   g,
                   k,
                   lsu_req.data[2*k],
                   lsu_req.data[2*k+1],
                   e.rpc,
                   e.pc,
                   e.mask
                   ));
          end
          for (int lane = 0; lane < 8; lane++)
          region[int'(lsu_req.offset)+4*lane] = lsu_req.data[lane];
        end
        // a bus error on the write kills the warp a little later
        if ((kill_at[w] == 0) && ($urandom_range(39) == 0)) begin
          n_spill_err++;
          kill_at[w] = cycle + $urandom_range(1, 20);
        end
      end else begin
        int g;
        bit err;
        n_fill++;
        if (exp_fill[w].size() == 0) begin
          fail($sformatf("w%0d unexpected fill", w));
        end else begin
          g = exp_fill[w].pop_front();
          if (int'(lsu_req.offset) != group_offset(w, g))
            fail($sformatf(
                 "w%0d fill offset %0h expected %0h", w, lsu_req.offset, group_offset(w, g)));
        end
        err = (kill_at[w] == 0) && ($urandom_range(39) == 0);
        fills.push_back('{w: w, epoch: lsu_req.epoch, offset: int'(lsu_req.offset),
                        due: cycle + $urandom_range(1, 30), err: err});
        if (err) begin
          n_fill_err++;
          hung[w]         = 1;
          expect_redir[w] = 0;
          kill_at[w]      = fills[$].due + $urandom_range(5, 40);
        end else if ((kill_at[w] == 0) && ($urandom_range(19) == 0)) begin
          n_kill_fill++;
          kill_at[w] = cycle + $urandom_range(1, 20);
        end
      end
    end

    // kill while a spill is waiting to be sent
    if (rst_n && lsu_req_valid && (lsu_req.op == OC_MEM_SPILL) && !lsu_ready &&
        (kill_at[int'(lsu_req.wslot)] == 0) && ($urandom_range(
            5
        ) == 0)) begin
      n_kill_spill++;
      kill_at[int'(lsu_req.wslot)] = cycle + 1;
    end
  end

  // ---- redirects and retires ----
  always @(posedge clk) begin
    if (rst_n) begin
      if (redir_valid) begin
        int w;
        w = int'(redir.wslot);
        if (!expect_redir[w]) fail($sformatf("w%0d unexpected redirect to %0d", w, redir.pc));
        else if (redir.pc != expect_pc[w])
          fail($sformatf("w%0d redirect to %0d expected %0d", w, redir.pc, expect_pc[w]));
        expect_redir[w] = 0;
      end
      if (retire_valid) begin
        int w;
        w = int'(retire_wslot);
        if (!expect_retire[w]) fail($sformatf("w%0d unexpected retire", w));
        expect_retire[w] = 0;
        n_retire++;
      end
      for (int w = 0; w < WARPS; w++) begin
        if ((expect_redir[w] || expect_retire[w]) && (kill_at[w] == 0)) begin
          if (++pend_cycles[w] > TIMEOUT) begin
            fail($sformatf(
                 "w%0d redirect or retire missing: %0d on chip, %0d groups",
                 w,
                 u_dut.sp_q[w] + 1,
                 u_dut.groups_q[w]
                 ));
            $display("  model: %0d entries, %0d spilled", stack[w].size(), spilled[w]);
            expect_redir[w]  = 0;
            expect_retire[w] = 0;
          end
        end else begin
          pend_cycles[w] = 0;
        end
      end
    end
  end

endmodule
