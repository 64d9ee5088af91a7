// ============================================================================
// oc_scoreboard_chk.sv : scoreboard hazard and counter assertions
// ============================================================================

module oc_scoreboard_chk
  import oc_pkg::*;
#(
    // Checkers watch whole structs and read a few fields.
    /* verilator lint_off UNUSEDSIGNAL */
    parameter int unsigned WARP_SLOTS = 16,
    parameter int unsigned ENTRY_W    = 9
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic           [WARP_SLOTS-1:0][OC_SB_ENTRIES-1:0][ENTRY_W-1:0] entry_q,
    input logic           [WARP_SLOTS-1:0][OC_SB_ENTRIES-1:0]              release_hit,
    input logic                                                            is_sb_alloc_valid_i,
    input oc_wslot_t                                                       is_sb_alloc_wslot_i,
    input logic           [WARP_SLOTS-1:0]                                 sb_is_has_free_i,
    input logic                                                            is_sb_coll_valid_i,
    input oc_wslot_t                                                       is_sb_coll_wslot_i,
    input oc_instr_t                                                       is_sb_alloc_instr_i,
    input logic           [WARP_SLOTS-1:0][              1:0]              reads_q,
    input logic                                                            co_is_reads_done_valid_c,
    input oc_reads_done_t                                                  co_is_reads_done_c
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Entry layout: valid, load, pred, pair, index
  localparam int unsigned VALID_BIT = ENTRY_W - 1;
  localparam int unsigned PRED_BIT = ENTRY_W - 3;
  localparam int unsigned PAIR_BIT = ENTRY_W - 4;

  // ---- register footprint of the issued instruction ----
  // Registers and predicates are expanded to one-hot sets, an encoding
  // independent of the design's index compare.
  function automatic logic [OC_NUM_REGS-1:0] regs_of(input oc_reg_t r, input logic pair);
    logic [OC_NUM_REGS-1:0] set;
    set = '0;
    set[r] = 1'b1;
    if (pair) set[r|oc_reg_t'(1)] = 1'b1;
    return set;
  endfunction

  logic [ OC_NUM_REGS-1:0] use_regs;
  logic [OC_NUM_PREDS-1:0] use_preds;

  always_comb begin
    use_regs  = '0;
    use_preds = '0;
    if (is_sb_alloc_instr_i.ra_rd)
      use_regs |= regs_of(is_sb_alloc_instr_i.ra, is_sb_alloc_instr_i.pair);
    if (is_sb_alloc_instr_i.rb_rd)
      use_regs |= regs_of(is_sb_alloc_instr_i.rb, is_sb_alloc_instr_i.pair);
    if (is_sb_alloc_instr_i.rc_rd)
      use_regs |= regs_of(is_sb_alloc_instr_i.rc, is_sb_alloc_instr_i.pair);
    if (is_sb_alloc_instr_i.rd_wr)
      use_regs |= regs_of(is_sb_alloc_instr_i.rd, is_sb_alloc_instr_i.pair);
    if (is_sb_alloc_instr_i.pd_wr) use_preds[is_sb_alloc_instr_i.rd[OC_PRED_W-1:0]] = 1'b1;
    if (is_sb_alloc_instr_i.guard_en) use_preds[is_sb_alloc_instr_i.guard_pred] = 1'b1;
    if (is_sb_alloc_instr_i.opcode == OC_OP_SEL)
      use_preds[is_sb_alloc_instr_i.sub[OC_PRED_W-1:0]] = 1'b1;
  end

  logic conflict;

  always_comb begin
    conflict = 1'b0;
    for (int e = 0; e < OC_SB_ENTRIES; e++) begin
      logic [ENTRY_W-1:0] ent;
      ent = entry_q[is_sb_coll_wslot_i][e];
      if (ent[VALID_BIT]) begin
        if (ent[PRED_BIT]) conflict |= use_preds[ent[OC_PRED_W-1:0]];
        else conflict |= ((regs_of(ent[OC_REG_W-1:0], ent[PAIR_BIT]) & use_regs) != '0);
      end
    end
  end

  // ---- hazards ----
  a_no_raw_waw :
  assert property (@(posedge clk) disable iff (!rst_n) is_sb_coll_valid_i |-> !conflict);

  a_alloc_has_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_sb_alloc_valid_i |-> sb_is_has_free_i[is_sb_alloc_wslot_i]);

  a_alloc_is_coll :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_sb_alloc_valid_i |-> is_sb_coll_valid_i && (is_sb_coll_wslot_i == is_sb_alloc_wslot_i));

  // ---- releases and reads ----
  for (genvar w = 0; w < WARP_SLOTS; w++) begin : g_warp
    for (genvar e = 0; e < OC_SB_ENTRIES; e++) begin : g_entry
      a_release_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          release_hit[w][e] |-> entry_q[w][e][VALID_BIT]);
    end

    a_reads_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (co_is_reads_done_valid_c && (co_is_reads_done_c.wslot == oc_wslot_t'(w))) |->
        (reads_q[w] != '0));

    // One instruction at a time may have reads outstanding per warp.
    a_reads_single :
    assert property (@(posedge clk) disable iff (!rst_n) reads_q[w] <= 2'd1);
  end

endmodule
