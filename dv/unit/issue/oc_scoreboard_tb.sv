// ============================================================================
// oc_scoreboard_tb.sv : scoreboard against a pending-write model
// ============================================================================

module oc_scoreboard_tb;
  import oc_pkg::*;

  localparam int unsigned WARPS = 4;
  localparam int unsigned IB_SLOTS = 2;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned REG_SPAN = 8;  // small register range so that hits are frequent

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ==========================================================================
  // Device
  // ==========================================================================

  logic                                                init_valid;
  oc_wslot_t                                           init_wslot;
  oc_epoch_t                                           init_epoch;
  logic                                                free_valid;
  oc_wslot_t                                           free_wslot;
  oc_instr_t      [           WARPS-1:0][IB_SLOTS-1:0] next_instr;
  logic           [           WARPS-1:0][IB_SLOTS-1:0] ready_d;
  logic           [           WARPS-1:0][IB_SLOTS-1:0] load_wait_d;
  oc_instr_t      [           WARPS-1:0]               head_instr;
  logic           [           WARPS-1:0]               head_ready;
  logic           [           WARPS-1:0]               clear;
  logic                                                alloc_valid;
  oc_wslot_t                                           alloc_wslot;
  oc_instr_t                                           alloc_instr;
  logic           [     OC_SB_IDX_W-1:0]               alloc_idx;
  logic           [           WARPS-1:0]               has_free;
  logic                                                coll_valid;
  logic                                                coll_load;
  logic                                                coll_store;
  logic                                                rdone_valid;
  oc_reads_done_t                                      rdone;
  logic           [OC_RELEASE_PORTS-1:0]               rel_valid;
  oc_sb_release_t [OC_RELEASE_PORTS-1:0]               rel;
  logic                                                ev_valid;
  oc_mem_event_t                                       ev;
  logic           [           WARPS-1:0]               reads_idle;
  logic           [           WARPS-1:0]               entered;
  logic           [           WARPS-1:0]               quiet;
  logic           [           WARPS-1:0]               mem_full;
  logic           [           WARPS-1:0]               busy;

  oc_scoreboard #(
      .WARP_SLOTS(WARPS),
      .MEM_CNT_W (3)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .lc_sb_init_valid_l      (init_valid),
      .lc_sb_init_wslot_l      (init_wslot),
      .lc_sb_init_epoch_l      (init_epoch),
      .lc_sb_free_valid_l      (free_valid),
      .lc_sb_free_wslot_l      (free_wslot),
      .ib_sb_next_d            (next_instr),
      .sb_ib_ready_d           (ready_d),
      .sb_ib_load_wait_d       (load_wait_d),
      .ib_sb_head_i            (head_instr),
      .ib_sb_head_ready_i      (head_ready),
      .sb_is_clear_i           (clear),
      .is_sb_alloc_valid_i     (alloc_valid),
      .is_sb_alloc_wslot_i     (alloc_wslot),
      .is_sb_alloc_instr_i     (alloc_instr),
      .sb_is_alloc_idx_i       (alloc_idx),
      .sb_is_has_free_i        (has_free),
      .is_sb_coll_valid_i      (coll_valid),
      .is_sb_coll_wslot_i      (alloc_wslot),
      .is_sb_coll_load_i       (coll_load),
      .is_sb_coll_store_i      (coll_store),
      .is_sb_stack_valid_i     (1'b0),
      .is_sb_stack_wslot_i     ('0),
      .is_sb_stack_fill_i      (1'b0),
      .co_is_reads_done_valid_c(rdone_valid),
      .co_is_reads_done_c      (rdone),
      .wb_is_release_valid_w   (rel_valid),
      .wb_is_release_w         (rel),
      .lsu_sc_event_valid_m    (ev_valid),
      .lsu_sc_event_m          (ev),
      .sb_is_reads_idle_i      (reads_idle),
      .sb_is_entered_i         (entered),
      .sb_is_quiet_i           (quiet),
      .sb_is_mem_full_i        (mem_full),
      .sb_is_busy_i            (busy)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  // Pending writes as register and predicate sets
  typedef struct {
    bit                      valid;
    bit                      load;
    logic [OC_NUM_REGS-1:0]  regs;
    logic [OC_NUM_PREDS-1:0] preds;
  } pend_t;

  pend_t     pend       [WARPS] [OC_SB_ENTRIES];
  oc_epoch_t epoch      [WARPS];
  int        reads      [WARPS];
  int        not_entered[WARPS];
  int        loads      [WARPS];
  int        stores     [WARPS];
  bit        last_valid;
  int        last_warp;
  pend_t     last_pend;

  function automatic logic [OC_NUM_REGS-1:0] reg_set(input oc_reg_t r, input bit pair);
    logic [OC_NUM_REGS-1:0] s;
    s = '0;
    s[r] = 1'b1;
    if (pair) s[r^6'd1] = 1'b1;
    return s;
  endfunction

  // Sources and destination of an instruction as sets
  function automatic void uses(input oc_instr_t in, output logic [OC_NUM_REGS-1:0] regs,
                               output logic [OC_NUM_PREDS-1:0] preds);
    regs  = '0;
    preds = '0;
    if (in.ra_rd) regs |= reg_set(in.ra, in.pair);
    if (in.rb_rd) regs |= reg_set(in.rb, in.pair);
    if (in.rc_rd) regs |= reg_set(in.rc, in.pair);
    if (in.rd_wr) regs |= reg_set(in.rd, in.pair);
    if (in.pd_wr) preds[in.rd[1:0]] = 1'b1;
    if (in.guard_en) preds[in.guard_pred] = 1'b1;
    if (in.opcode == OC_OP_SEL) preds[in.sub[1:0]] = 1'b1;
  endfunction

  function automatic bit hits(input oc_instr_t in, input pend_t p);
    logic [ OC_NUM_REGS-1:0] regs;
    logic [OC_NUM_PREDS-1:0] preds;
    uses(in, regs, preds);
    return p.valid && (in.cause == OC_CAUSE_NONE) && (((regs & p.regs) != 0) || ((preds & p.preds) != 0));
  endfunction

  function automatic pend_t dest(input oc_instr_t in);
    pend_t p;
    p.valid = in.rd_wr || in.pd_wr;
    p.load  = (in.opcode == OC_OP_LD) || (in.opcode == OC_OP_ATOM);
    p.regs  = in.rd_wr ? reg_set(in.rd, in.pair) : '0;
    p.preds = '0;
    if (in.pd_wr) p.preds[in.rd[1:0]] = 1'b1;
    return p;
  endfunction

  function automatic oc_instr_t rand_instr();
    oc_instr_t in;
    in = '0;
    in.pair = ($urandom_range(7) == 0);
    in.opcode = in.pair ? OC_OP_DFMA : oc_opcode_e'($urandom_range(3) == 0 ? OC_OP_LD : OC_OP_IADD);
    if ($urandom_range(9) == 0) in.opcode = OC_OP_SEL;
    in.ra = 6'($urandom_range(REG_SPAN - 1));
    in.rb = 6'($urandom_range(REG_SPAN - 1));
    in.rc = 6'($urandom_range(REG_SPAN - 1));
    in.rd = 6'($urandom_range(REG_SPAN - 1));
    if (in.pair) begin
      in.ra[0] = 0;
      in.rb[0] = 0;
      in.rc[0] = 0;
      in.rd[0] = 0;
    end
    in.ra_rd      = $urandom_range(1);
    in.rb_rd      = $urandom_range(1);
    in.rc_rd      = $urandom_range(1);
    in.pd_wr      = ($urandom_range(4) == 0);
    in.rd_wr      = !in.pd_wr && ($urandom_range(5) != 0);
    in.guard_en   = $urandom_range(1);
    in.guard_pred = 2'($urandom);
    in.sub        = 4'($urandom);
    in.cause      = ($urandom_range(30) == 0) ? OC_CAUSE_ILLEGAL : OC_CAUSE_NONE;
    return in;
  endfunction

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  int errors = 0;
  int n_alloc = 0;
  int n_block = 0;
  int n_release = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR @%0t: %s", $time, msg);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // clean start: every warp initialized once
    {init_valid, free_valid, alloc_valid, coll_valid, rdone_valid, ev_valid} = '0;
    rel_valid = '0;
    {init_wslot, init_epoch, free_wslot, alloc_wslot, alloc_instr, rdone, ev, rel} = '0;
    next_instr = '0;
    head_instr = '0;
    head_ready = '0;
    {coll_load, coll_store} = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int w = 0; w < WARPS; w++) begin
      @(negedge clk);
      init_valid = 1;
      init_wslot = oc_wslot_t'(w);
      init_epoch = oc_epoch_t'(w);
      @(posedge clk);
      epoch[w]       = oc_epoch_t'(w);
      reads[w]       = 0;
      not_entered[w] = 0;
      loads[w]       = 0;
      stores[w]      = 0;
      foreach (pend[w][e]) pend[w][e].valid = 0;
    end
    @(negedge clk);
    init_valid = 0;
    last_valid = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit                     rel_hit  [WARPS][OC_SB_ENTRIES];
      int                     free_e;
      logic [OC_SB_IDX_W-1:0] want_idx;

      // ---- drive ----
      @(negedge clk);
      foreach (rel_hit[w, e]) rel_hit[w][e] = 0;
      for (int w = 0; w < WARPS; w++) begin
        for (int s = 0; s < IB_SLOTS; s++) next_instr[w][s] = rand_instr();
        head_instr[w] = rand_instr();
        head_ready[w] = $urandom_range(1);
      end

      // releases of pending entries, some with a stale epoch
      rel_valid = '0;
      for (int p = 0; p < OC_RELEASE_PORTS; p++) begin
        int w;
        int e;
        w = $urandom_range(WARPS - 1);
        e = $urandom_range(OC_SB_ENTRIES - 1);
        if (pend[w][e].valid && !rel_hit[w][e] && ($urandom_range(3) == 0)) begin
          rel_valid[p]  = 1;
          rel[p].wslot  = oc_wslot_t'(w);
          rel[p].sb_idx = OC_SB_IDX_W'(e);
          rel[p].epoch  = epoch[w];
          if ($urandom_range(9) == 0) rel[p].epoch = epoch[w] + 1'b1;
          else rel_hit[w][e] = 1;
        end
      end

      // issue of a hazard-free instruction of a warp with no reads outstanding
      alloc_valid = 0;
      coll_valid = 0;
      alloc_wslot = oc_wslot_t'($urandom_range(WARPS - 1));
      alloc_instr = rand_instr();
      alloc_instr.cause = OC_CAUSE_NONE;
      begin
        bit blocked;
        blocked = (reads[alloc_wslot] != 0);
        foreach (pend[alloc_wslot][e]) blocked |= hits(alloc_instr, pend[alloc_wslot][e]);
        if (last_valid && (last_warp == int'(alloc_wslot))) blocked |= hits(alloc_instr, last_pend);
        free_e = -1;
        for (int e = OC_SB_ENTRIES - 1; e >= 0; e--) if (!pend[alloc_wslot][e].valid) free_e = e;
        if (dest(alloc_instr).valid && (free_e < 0)) blocked = 1;
        if ((alloc_instr.opcode == OC_OP_LD) &&
            ((loads[alloc_wslot] == 7) || (not_entered[alloc_wslot] == 7)))
          blocked = 1;
        if ($urandom_range(1) && !blocked) begin
          coll_valid  = 1;
          alloc_valid = dest(alloc_instr).valid;
        end
        if (blocked) n_block++;
      end
      coll_load   = (alloc_instr.opcode == OC_OP_LD);
      coll_store  = 0;

      // reads done for a warp with reads outstanding
      rdone_valid = 0;
      rdone.wslot = oc_wslot_t'($urandom_range(WARPS - 1));
      if ((reads[rdone.wslot] > 0) && $urandom_range(1)) rdone_valid = 1;

      // memory events
      ev_valid = 0;
      ev       = '0;
      ev.wslot = oc_wslot_t'($urandom_range(WARPS - 1));
      if ((not_entered[ev.wslot] > 0) && $urandom_range(1)) begin
        ev_valid   = 1;
        ev.entered = 1;
      end
      if ((loads[ev.wslot] > not_entered[ev.wslot]) && $urandom_range(1)) begin
        ev_valid     = 1;
        ev.load_done = 1;
      end

      // occasional warp restart
      init_valid = ($urandom_range(499) == 0);
      init_wslot = oc_wslot_t'($urandom_range(WARPS - 1));
      init_epoch = epoch[init_wslot] + 1'b1;
      if (init_valid) begin
        alloc_valid = alloc_valid && (alloc_wslot != init_wslot);
        coll_valid  = coll_valid && (alloc_wslot != init_wslot);
        rdone_valid = rdone_valid && (rdone.wslot != init_wslot);
        ev_valid    = ev_valid && (ev.wslot != init_wslot);
        for (int p = 0; p < OC_RELEASE_PORTS; p++) begin
          if (rel_valid[p] && (rel[p].wslot == init_wslot)) begin
            rel_valid[p] = 0;
            rel_hit[init_wslot][rel[p].sb_idx] = 0;
          end
        end
      end

      // ---- compare combinational outputs ----
      #1;
      for (int w = 0; w < WARPS; w++) begin
        for (int s = 0; s < IB_SLOTS; s++) begin
          bit want_ready;
          bit want_load;
          want_ready = 1;
          want_load  = 0;
          for (int e = 0; e < OC_SB_ENTRIES; e++) begin
            if (!rel_hit[w][e] && hits(next_instr[w][s], pend[w][e])) begin
              want_ready = 0;
              if (pend[w][e].load) want_load = 1;
            end
          end
          if (ready_d[w][s] != want_ready) fail($sformatf("ready w%0d s%0d", w, s));
          if (load_wait_d[w][s] != want_load) fail($sformatf("load wait w%0d s%0d", w, s));
        end
        begin
          bit want_clear;
          want_clear = head_ready[w] &&
              !(last_valid && (last_warp == w) && hits(head_instr[w], last_pend));
          if (clear[w] != want_clear) fail($sformatf("head clear w%0d", w));
        end
        begin
          bit any_free;
          bit any_pend;
          any_free = 0;
          any_pend = 0;
          foreach (pend[w][e]) begin
            any_free |= !pend[w][e].valid;
            any_pend |= pend[w][e].valid;
          end
          if (has_free[w] != any_free) fail($sformatf("has free w%0d", w));
          if (reads_idle[w] != (reads[w] == 0)) fail($sformatf("reads idle w%0d", w));
          if (entered[w] != (not_entered[w] == 0)) fail($sformatf("entered w%0d", w));
          if (quiet[w] != (!any_pend && (reads[w] == 0) && (not_entered[w] == 0) && (loads[w] == 0) &&
                           (stores[w] == 0)))
            fail($sformatf("quiet w%0d", w));
          if (mem_full[w] != ((not_entered[w] == 7) || (loads[w] == 7)))
            fail($sformatf("mem full w%0d", w));
          if (busy[w] != !quiet[w]) fail($sformatf("busy w%0d", w));
        end
      end
      want_idx = OC_SB_IDX_W'(free_e);
      if (alloc_valid && (alloc_idx != want_idx)) fail("allocation index");

      // ---- model update at the edge ----
      @(posedge clk);
      for (int w = 0; w < WARPS; w++)
      for (int e = 0; e < OC_SB_ENTRIES; e++)
      if (rel_hit[w][e]) begin
        pend[w][e].valid = 0;
        n_release++;
      end
      if (alloc_valid) begin
        pend[alloc_wslot][free_e] = dest(alloc_instr);
        n_alloc++;
      end
      last_valid = alloc_valid;
      last_warp  = int'(alloc_wslot);
      last_pend  = dest(alloc_instr);
      if (coll_valid) begin
        reads[alloc_wslot]++;
        if (coll_load) begin
          not_entered[alloc_wslot]++;
          loads[alloc_wslot]++;
        end
      end
      if (rdone_valid) reads[rdone.wslot]--;
      if (ev_valid && ev.entered) not_entered[ev.wslot]--;
      if (ev_valid && ev.load_done) loads[ev.wslot]--;
      if (init_valid) begin
        epoch[init_wslot]       = init_epoch;
        reads[init_wslot]       = 0;
        not_entered[init_wslot] = 0;
        loads[init_wslot]       = 0;
        stores[init_wslot]      = 0;
        foreach (pend[init_wslot][e]) pend[init_wslot][e].valid = 0;
      end
      // Loads stop at the counter limit, as the issue stage would stop them.
      for (int w = 0; w < WARPS; w++)
      if (loads[w] > 7 || not_entered[w] > 7) fail("model counter limit");
    end

    $display("scoreboard: %0d allocations, %0d releases, %0d blocked issues", n_alloc, n_release,
             n_block);
    if ((errors == 0) && (n_alloc > 1000) && (n_block > 1000)) $display("PASS oc_scoreboard_tb");
    else $fatal(1, "FAIL oc_scoreboard_tb: %0d errors", errors);
    $finish;
  end

endmodule
