// ============================================================================
// oc_simt_spill.sv : SIMT stack spill and fill through local memory
// ============================================================================

module oc_simt_spill
  import oc_pkg::*;
  import oc_issue_pkg::*;
#(
    parameter  int unsigned WARP_SLOTS = 16,
    parameter  int unsigned RAM_ADDR_W = 6,
    parameter  int unsigned GROUP      = SS_GROUP,
    parameter  int unsigned GRP_W      = SS_GRP_W,
    localparam int unsigned SLOT_W     = (WARP_SLOTS > 1) ? $clog2(WARP_SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // work from the stack
    input logic [WARP_SLOTS-1:0]            ss_sp_spill_req_i,
    input logic [WARP_SLOTS-1:0]            ss_sp_fill_req_i,
    input logic [WARP_SLOTS-1:0][GRP_W-1:0] ss_sp_groups_i,
    input logic [WARP_SLOTS-1:0]            is_ss_flush_i,

    // warp context
    input oc_cta_t      [WARP_SLOTS-1:0]       is_ss_cta_i,
    input oc_epoch_t    [WARP_SLOTS-1:0]       is_ss_epoch_i,
    input oc_cta_warp_t [WARP_SLOTS-1:0]       is_ss_cta_warp_i,
    input logic         [WARP_SLOTS-1:0][15:0] is_ss_stack_bytes_i,
    input oc_seq_t      [WARP_SLOTS-1:0]       ss_sp_seq_i,
    input oc_pc_t       [WARP_SLOTS-1:0]       ss_sp_pc_i,

    // stack RAM, read for a spill and written by a fill
    output logic                                          sp_ss_rd_en_i,
    output logic         [RAM_ADDR_W-1:0]                 sp_ss_rd_addr_i,
    input  oc_ss_entry_t [           1:0]                 ss_sp_rd_data_i,
    input  logic         [           1:0]                 ss_sp_wr_busy_i,
    output logic         [           1:0]                 sp_ss_wr_en_i,
    output logic         [           1:0][RAM_ADDR_W-1:0] sp_ss_wr_addr_i,
    output oc_ss_entry_t [           1:0]                 sp_ss_wr_data_i,

    // progress back to the stack
    output logic      sp_ss_spill_done_i,
    output logic      sp_ss_fill_sent_i,
    output logic      sp_ss_fill_done_i,
    output oc_wslot_t sp_ss_wslot_i,
    output oc_wslot_t sp_ss_fill_wslot_i,

    // local memory
    output logic        ss_lsu_req_valid_i,
    output oc_lsu_req_t ss_lsu_req_i,
    input  logic        lsu_ss_req_ready_i,
    input  logic        wb_ss_fill_valid_w,
    // Fill data is recognized by its tag; the flag only routed it here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  oc_ld_rsp_t  wb_ss_fill_w
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WORDS = 2 * GROUP;
  localparam int unsigned ROWS = GROUP / 2;
  localparam int unsigned GROUP_SHIFT = SS_GROUP_SHIFT + $clog2(GROUP) - $clog2(SS_GROUP);
  localparam int unsigned OFFSET_W = 24;
  localparam oc_lane_mask_t GROUP_LANES = oc_lane_mask_t'((1 << WORDS) - 1);

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_ADDR,
    ENG_RD_LO,
    ENG_RD_HI,
    ENG_RD_END,
    ENG_REQ
  } eng_state_e;

  // ==========================================================================
  // Engine: one spill or fill request at a time
  // ==========================================================================

  eng_state_e                                   state_q;
  oc_wslot_t                                    eng_wslot_q;
  logic                                         eng_fill_q;
  logic                                         eng_half_q;
  logic         [     GRP_W-1:0]                eng_group_q;
  oc_cta_warp_t                                 eng_cta_warp_q;
  logic         [          15:0]                eng_bytes_q;
  oc_cta_t                                      eng_cta_q;
  oc_epoch_t                                    eng_epoch_q;
  oc_seq_t                                      eng_seq_q;
  oc_pc_t                                       eng_pc_q;
  logic         [  OFFSET_W-1:0]                eng_offset_q;
  logic         [     WORDS-1:0][OC_WORD_W-1:0] eng_data_q;

  logic                                         fill_out_q;
  logic         [WARP_SLOTS-1:0]                pick_req;
  logic         [WARP_SLOTS-1:0]                pick_grant;
  logic                                         pick;
  oc_wslot_t                                    pick_wslot;
  logic         [    SLOT_W-1:0]                pick_slot;
  logic         [    SLOT_W-1:0]                eng_slot;
  logic                                         eng_flush;
  logic                                         accept;

  assign eng_slot = SLOT_W'(eng_wslot_q);
  assign eng_flush = is_ss_flush_i[eng_slot];

  // A fill waits while another is in flight, because its data needs the
  // single fill buffer.
  assign pick_req  = (ss_sp_spill_req_i | (ss_sp_fill_req_i & {WARP_SLOTS{!fill_out_q}})) &
                     ~is_ss_flush_i;
  assign pick = (state_q == ENG_IDLE) && (pick_req != '0);

  oc_rr_arb #(
      .N(WARP_SLOTS)
  ) u_pick_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pick_req),
      .advance(pick),
      .grant  (pick_grant)
  );

  always_comb begin
    pick_wslot = '0;
    for (int w = 0; w < WARP_SLOTS; w++) begin
      if (pick_grant[w]) pick_wslot = oc_wslot_t'(w);
    end
  end

  assign pick_slot = SLOT_W'(pick_wslot);
  assign accept    = (state_q == ENG_REQ) && lsu_ss_req_ready_i;

  // ---- rows of a group ----
  // A group of two entries is one row of both banks, a group of four two rows.
  logic rd_row;

  assign rd_row = (ROWS > 1) && (state_q == ENG_RD_END);

  function automatic logic [RAM_ADDR_W-1:0] group_row(input oc_wslot_t w, input logic half,
                                                      input logic row);
    if (ROWS > 1) return {w, half, row};
    return RAM_ADDR_W'({w, half});
  endfunction

  // ---- state ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENG_IDLE;
    end else begin
      case (state_q)
        ENG_IDLE: begin
          if (pick) state_q <= ss_sp_spill_req_i[pick_slot] ? ENG_RD_LO : ENG_ADDR;
        end
        ENG_ADDR: state_q <= eng_flush ? ENG_IDLE : ENG_REQ;
        ENG_RD_LO: state_q <= eng_flush ? ENG_IDLE : ((ROWS > 1) ? ENG_RD_HI : ENG_RD_END);
        ENG_RD_HI: state_q <= eng_flush ? ENG_IDLE : ENG_RD_END;
        ENG_RD_END: state_q <= eng_flush ? ENG_IDLE : ENG_REQ;
        ENG_REQ: begin
          if (accept || eng_flush) state_q <= ENG_IDLE;
        end
        default: state_q <= ENG_IDLE;
      endcase
    end
  end

  // ---- context of the picked warp ----
  // The group below the spilled count is the one written by a spill (already
  // counted) and read by a fill (still counted).
  always_ff @(posedge clk) begin
    if (pick) begin
      eng_wslot_q    <= pick_wslot;
      eng_fill_q     <= !ss_sp_spill_req_i[pick_slot];
      eng_group_q    <= ss_sp_groups_i[pick_slot] - GRP_W'(1);
      eng_half_q     <= !ss_sp_groups_i[pick_slot][0];
      eng_cta_warp_q <= is_ss_cta_warp_i[pick_slot];
      eng_bytes_q    <= is_ss_stack_bytes_i[pick_slot];
      eng_cta_q      <= is_ss_cta_i[pick_slot];
      eng_epoch_q    <= is_ss_epoch_i[pick_slot];
      eng_seq_q      <= ss_sp_seq_i[pick_slot];
      eng_pc_q       <= ss_sp_pc_i[pick_slot];
    end
    if ((state_q == ENG_ADDR) || (state_q == ENG_RD_LO)) begin
      eng_offset_q <= OFFSET_W'(eng_cta_warp_q) * OFFSET_W'(eng_bytes_q) +
          (OFFSET_W'(eng_group_q) << GROUP_SHIFT);
    end
    // Row r of the group returns entries 2r and 2r + 1.
    for (int b = 0; b < 2; b++) begin
      if ((state_q == ENG_RD_HI) || (state_q == ENG_RD_END)) begin
        eng_data_q[4*rd_row+2*b]   <= {ss_sp_rd_data_i[b].rpc, ss_sp_rd_data_i[b].pc};
        eng_data_q[4*rd_row+2*b+1] <= ss_sp_rd_data_i[b].mask;
      end
    end
  end

  // ---- group read: even entries in bank 0, odd in bank 1 ----
  assign sp_ss_rd_en_i   = (state_q == ENG_RD_LO) || (state_q == ENG_RD_HI);
  assign sp_ss_rd_addr_i = group_row(eng_wslot_q, eng_half_q, state_q == ENG_RD_HI);

  // ==========================================================================
  // Local-memory request
  // ==========================================================================

  // Entry k of the group is lanes 2k (PC and reconvergence PC) and 2k + 1
  // (mask), so the group is eight words in one 32-byte block.
  always_comb begin
    ss_lsu_req_i           = '0;
    ss_lsu_req_i.op        = eng_fill_q ? OC_MEM_FILL : OC_MEM_SPILL;
    ss_lsu_req_i.space     = OC_SPACE_LOCAL;
    ss_lsu_req_i.cta       = eng_cta_q;
    ss_lsu_req_i.wslot     = eng_wslot_q;
    ss_lsu_req_i.epoch     = eng_epoch_q;
    ss_lsu_req_i.seq       = eng_seq_q;
    ss_lsu_req_i.pc        = eng_pc_q;
    ss_lsu_req_i.mask      = GROUP_LANES;
    ss_lsu_req_i.offset    = 32'(eng_offset_q);
    ss_lsu_req_i.tag.wslot = eng_wslot_q;
    ss_lsu_req_i.tag.epoch = eng_epoch_q;
    for (int lane = 0; lane < WORDS; lane++) begin
      ss_lsu_req_i.addr[lane] = lane * 4;
      ss_lsu_req_i.data[lane] = eng_data_q[lane];
    end
  end

  assign ss_lsu_req_valid_i = (state_q == ENG_REQ);

  assign sp_ss_spill_done_i = accept && !eng_fill_q;
  assign sp_ss_fill_sent_i  = accept && eng_fill_q;
  assign sp_ss_wslot_i      = eng_wslot_q;

  // ==========================================================================
  // Fill in flight and its data
  // ==========================================================================

  oc_wslot_t                                fill_wslot_q;
  oc_epoch_t                                fill_epoch_q;
  logic                                     fill_dead_q;
  logic                                     fill_half_q;
  oc_lane_mask_t                            fill_lanes_q;
  logic          [WORDS-1:0][OC_WORD_W-1:0] fill_data_q;
  logic          [      1:0][     ROWS-1:0] fill_wr_pend_q;
  logic                                     fill_rsp;
  logic                                     fill_flush;
  logic                                     fill_ok;
  logic          [      1:0]                fill_wr_go;
  logic          [      1:0]                fill_wr_row;
  logic          [      1:0][     ROWS-1:0] fill_wr_left;

  assign fill_flush = is_ss_flush_i[SLOT_W'(fill_wslot_q)];
  assign fill_rsp   = wb_ss_fill_valid_w && fill_out_q && (fill_wr_pend_q == '0) &&
                      (wb_ss_fill_w.tag.wslot == fill_wslot_q) &&
                      (wb_ss_fill_w.tag.epoch == fill_epoch_q);
  // A line with a bus error returns no lanes, so the warp waits for its kill.
  assign fill_ok = ((fill_lanes_q | wb_ss_fill_w.mask) & GROUP_LANES) == GROUP_LANES;

  function automatic oc_ss_entry_t word_entry(input logic [OC_WORD_W-1:0] pcs,
                                              input logic [OC_WORD_W-1:0] mask);
    return '{pc: pcs[15:0], rpc: pcs[31:16], mask: mask};
  endfunction

  // ---- writes into the free cycles of each bank ----
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      fill_wr_row[b]  = (ROWS > 1) && !fill_wr_pend_q[b][0];
      fill_wr_go[b]   = (fill_wr_pend_q[b] != '0) && !ss_sp_wr_busy_i[b];
      fill_wr_left[b] = fill_wr_pend_q[b];
      if (fill_wr_go[b]) fill_wr_left[b][fill_wr_row[b]] = 1'b0;
      sp_ss_wr_en_i[b] = fill_wr_go[b] && !fill_flush;
      sp_ss_wr_addr_i[b] = group_row(fill_wslot_q, fill_half_q, fill_wr_row[b]);
      sp_ss_wr_data_i[b] =
          word_entry(fill_data_q[4*fill_wr_row[b]+2*b], fill_data_q[4*fill_wr_row[b]+2*b+1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_out_q     <= 1'b0;
      fill_dead_q    <= 1'b0;
      fill_wr_pend_q <= '0;
      fill_lanes_q   <= '0;
    end else begin
      if (sp_ss_fill_sent_i) begin
        fill_out_q   <= 1'b1;
        fill_dead_q  <= eng_flush;
        fill_lanes_q <= '0;
      end else if (fill_out_q && (fill_wr_pend_q != '0)) begin
        if (fill_flush) begin
          fill_out_q     <= 1'b0;
          fill_wr_pend_q <= '0;
        end else begin
          fill_wr_pend_q <= fill_wr_left;
          if (fill_wr_left == '0) fill_out_q <= 1'b0;
        end
      end else if (fill_rsp) begin
        fill_lanes_q <= fill_lanes_q | wb_ss_fill_w.mask;
        if (wb_ss_fill_w.last) begin
          if (fill_dead_q || fill_flush || !fill_ok) fill_out_q <= 1'b0;
          else fill_wr_pend_q <= '1;
        end
      end else if (fill_out_q && fill_flush) begin
        fill_dead_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sp_ss_fill_sent_i) begin
      fill_wslot_q <= eng_wslot_q;
      fill_epoch_q <= eng_epoch_q;
      fill_half_q  <= eng_half_q;
    end
    if (fill_rsp) begin
      for (int lane = 0; lane < WORDS; lane++) begin
        if (wb_ss_fill_w.mask[lane]) fill_data_q[lane] <= wb_ss_fill_w.data[lane];
      end
    end
  end

  assign sp_ss_fill_done_i  = fill_out_q && (fill_wr_pend_q != '0) && (fill_wr_left == '0) &&
                              !fill_flush;
  assign sp_ss_fill_wslot_i = fill_wslot_q;

endmodule
