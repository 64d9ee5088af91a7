// ============================================================================
// oc_simt_stack_tb.sv : SIMT stack against an instruction-level stack model
// ============================================================================

module oc_simt_stack_tb;
  import oc_pkg::*;
  import oc_issue_pkg::*;

  localparam int unsigned WARPS = 4;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned OPS = 60000;
  localparam int unsigned TIMEOUT = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ==========================================================================
  // Device
  // ==========================================================================

  logic                      init_valid;
  oc_wslot_t                 init_wslot;
  oc_lane_mask_t             init_live;
  logic          [WARPS-1:0] flush;
  logic                      op_valid;
  oc_wslot_t                 op_wslot;
  oc_ss_op_e                 op;
  oc_pc_t                    op_pc;
  oc_lane_mask_t             op_mask;
  oc_pc_t                    op_target;
  oc_pc_t                    op_rpc;
  oc_pc_t        [WARPS-1:0] head_pc;
  oc_pc_t        [WARPS-1:0] head_target;
  oc_pc_t        [WARPS-1:0] head_rpc;
  logic          [WARPS-1:0] bar_release;
  oc_lane_mask_t [WARPS-1:0] active;
  logic          [WARPS-1:0] busy;
  logic          [WARPS-1:0] bar_wait;
  logic          [WARPS-1:0] ovf;
  logic                      retire_valid;
  oc_wslot_t                 retire_wslot;
  logic                      redir_valid;
  oc_redirect_t              redir;
  logic          [WARPS-1:0] rpc_valid;
  oc_pc_t        [WARPS-1:0] rpc;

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

  entry_t        stack          [WARPS] [$];
  oc_lane_mask_t live           [WARPS];
  oc_pc_t        pc             [WARPS];
  wstate_e       wstate         [WARPS];
  bit            expect_redir   [WARPS];
  oc_pc_t        expect_pc      [WARPS];
  bit            expect_retire  [WARPS];
  int            bar_cycles     [WARPS];
  int            pend_cycles    [WARPS];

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

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR @%0t: %s", $time, msg);
  endtask

  // Continue at next: pop while the top reconverges there or has no lanes.
  function automatic void resume(input int w, input oc_pc_t next, input bit need_redirect);
    bit popped;
    popped = 0;
    while ((stack[w].size() > 1) && (next == stack[w][$].rpc)) begin
      void'(stack[w].pop_back());
      stack[w][$].mask &= live[w];
      next   = stack[w][$].pc;
      popped = 1;
      n_pop++;
      while ((stack[w][$].mask == '0) && (stack[w].size() > 1)) begin
        void'(stack[w].pop_back());
        stack[w][$].mask &= live[w];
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
    resume(w, stack[w][$].pc, 1);
  endfunction

  // Top emptied by EXIT: pop until an entry keeps a lane, then resume there.
  function automatic void drop_empty(input int w);
    while ((stack[w][$].mask == '0) && (stack[w].size() > 1)) begin
      void'(stack[w].pop_back());
      stack[w][$].mask &= live[w];
    end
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
    @(posedge clk);
    #1;
    init_valid = 0;
    stack[w].delete();
    stack[w].push_back('{pc: 16'h0100, rpc: 16'hFFFF, mask: init_live});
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
      if (split_size(w, target, r) > DEPTH) begin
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

  task automatic settle(input int w);
    int t;
    t = 0;
    do begin
      @(negedge clk);
      op_valid = 0;
      t++;
    end while ((busy[w] || expect_redir[w]) && (t < TIMEOUT));
    if (active[w] != stack[w][$].mask)
      fail($sformatf("loop: active %08h expected %08h", active[w], stack[w][$].mask));
    if (32'(u_dut.sp_q[w]) > 1) fail($sformatf("loop: %0d entries", u_dut.sp_q[w] + 1));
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

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    {init_valid, op_valid}                                               = '0;
    flush                                                                = '0;
    bar_release                                                          = '0;
    {init_wslot, init_live, op_wslot, op_pc, op_mask, op_target, op_rpc} = '0;
    op                                                                   = SS_OP_SEQ;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    loop_test();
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

      // settled warps: compare the visible state
      for (int w = 0; w < WARPS; w++) begin
        if ((wstate[w] == W_RUN) && !busy[w] && !expect_redir[w]) begin
          if (active[w] != stack[w][$].mask)
            fail($sformatf("w%0d active %08h expected %08h", w, active[w], stack[w][$].mask));
          if (rpc_valid[w] != (stack[w].size() > 1)) fail($sformatf("w%0d rpc valid", w));
          if (rpc_valid[w] && (rpc[w] != stack[w][$].rpc)) fail($sformatf("w%0d rpc", w));
          if (ovf[w] != (split_size(w, head_target[w], head_rpc[w]) > DEPTH))
            fail($sformatf("w%0d overflow flag", w));
        end
      end

      // one operation for a random settled warp
      pickw = $urandom_range(WARPS - 1);
      if ((wstate[pickw] == W_RUN) && !busy[pickw] && !expect_redir[pickw] && !bar_release[pickw] &&
          ($urandom_range(
              3
          ) != 0)) begin
        drive_op(pickw);
        if (op_valid) ops_done++;
      end else if ((wstate[pickw] == W_DEAD) && !expect_retire[pickw]) begin
        start_warp(pickw);
      end else if ((wstate[pickw] == W_RUN) && ($urandom_range(2999) == 0)) begin
        // kill: the warp is dropped wherever it is and started again
        flush[pickw] = 1;
        @(posedge clk);
        #1;
        flush[pickw] = 0;
        expect_redir[pickw] = 0;
        start_warp(pickw);
      end
      new_candidates();
    end

    @(negedge clk);
    op_valid    = 0;
    bar_release = '0;
    repeat (TIMEOUT) @(posedge clk);
    $display(
        "simt: %0d ops, %0d splits, %0d pops, %0d exit pops, %0d overflows, %0d retires, depth %0d",
        ops_done, n_split, n_pop, n_exit_pop, n_ovf, n_retire, max_depth);
    $display("simt: %0d replaced tops, %0d splits with a child left out, %0d with both", n_replace,
             n_left_out, n_both_out);
    if ((errors == 0) && (n_split > 1000) && (n_pop > 1000) && (n_ovf > 10) && (n_retire > 10) &&
        (max_depth == DEPTH) && (n_replace > 100) && (n_left_out > 100) && (n_both_out > 10))
      $display("PASS oc_simt_stack_tb");
    else $fatal(1, "FAIL oc_simt_stack_tb: %0d errors", errors);
    $finish;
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
        if (expect_redir[w] || expect_retire[w]) begin
          if (++pend_cycles[w] > TIMEOUT) begin
            fail($sformatf("w%0d redirect or retire missing", w));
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
