// ============================================================================
// oc_writeback.sv : result write-back onto the register-file banks
// ============================================================================

module oc_writeback
  import oc_pkg::*;
#(
    parameter int unsigned WARP_SLOTS = 16
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   lc_sc_warp_init_valid_l,
    // Write-back takes only the slot and epoch of a warp setup.
    /* verilator lint_off UNUSEDSIGNAL */
    input  oc_warp_init_t                                          lc_sc_warp_init_l,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   lc_sc_warp_free_valid_l,
    input  oc_wslot_t                                              lc_sc_warp_free_wslot_l,
    input  logic                                                   alu_wb_rsp_valid_e4,
    input  oc_alu_rsp_t                                            alu_wb_rsp_e4,
    input  logic                                                   sfu_wb_rsp_valid_e8,
    input  oc_sfu_rsp_t                                            sfu_wb_rsp_e8,
    output logic                                                   wb_sfu_rsp_ready_w,
    input  logic                                                   var_wb_rsp_valid_e8,
    input  oc_var_rsp_t                                            var_wb_rsp_e8,
    output logic                                                   wb_var_rsp_ready_w,
    input  logic                                                   lsu_sc_ld_rsp_valid_m7,
    input  oc_ld_rsp_t                                             lsu_sc_ld_rsp_m7,
    output logic                                                   sc_lsu_ld_rsp_ready_w,
    input  logic                                                   lc_sc_rf_zero_valid_l,
    input  oc_rf_zero_t                                            lc_sc_rf_zero_l,
    output logic                                                   sc_lc_rf_zero_ready_w,
    output logic           [     OC_RF_BANKS-1:0]                  wb_rf_wr_valid_w,
    output logic           [     OC_RF_BANKS-1:0][OC_RF_ROW_W-1:0] wb_rf_wr_row_w,
    output oc_lane_mask_t  [     OC_RF_BANKS-1:0]                  wb_rf_wr_mask_w,
    output oc_warp_data_t  [     OC_RF_BANKS-1:0]                  wb_rf_wr_data_w,
    output logic           [OC_RELEASE_PORTS-1:0]                  wb_is_release_valid_w,
    output oc_sb_release_t [OC_RELEASE_PORTS-1:0]                  wb_is_release_w,
    output logic                                                   wb_is_pred_wr_valid_w,
    output oc_pred_wr_t                                            wb_is_pred_wr_w,
    output logic                                                   wb_is_fill_valid_w,
    output oc_ld_rsp_t                                             wb_is_fill_w
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned SOURCES = 4;  // queued sources, in rotation order below
  localparam int unsigned SRC_SFU = 0;
  localparam int unsigned SRC_VAR = 1;
  localparam int unsigned SRC_LD = 2;
  localparam int unsigned SRC_ZERO = 3;
  localparam int unsigned REL_ALU = 0;
  localparam int unsigned REL_SFU = 1;
  localparam int unsigned REL_VAR = 2;
  localparam int unsigned REL_LD = 3;
  localparam int unsigned FP64_CHUNK_LANES = 4;

  // ==========================================================================
  // Warp slot epochs
  // ==========================================================================

  logic      [WARP_SLOTS-1:0] slot_live_q;
  oc_epoch_t [WARP_SLOTS-1:0] slot_epoch_q;
  logic                       run_q;

  for (genvar slot = 0; slot < WARP_SLOTS; slot++) begin : g_slot
    logic init_hit_l;
    logic free_hit_l;

    assign init_hit_l = lc_sc_warp_init_valid_l && (lc_sc_warp_init_l.wslot == OC_WSLOT_W'(slot));
    assign free_hit_l = lc_sc_warp_free_valid_l && (lc_sc_warp_free_wslot_l == OC_WSLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_live_q[slot]  <= 1'b0;
        slot_epoch_q[slot] <= '0;
      end else if (init_hit_l) begin
        slot_live_q[slot]  <= 1'b1;
        slot_epoch_q[slot] <= lc_sc_warp_init_l.epoch;
      end else if (free_hit_l) begin
        slot_live_q[slot] <= 1'b0;
      end
    end
  end

  function automatic logic tag_alive(oc_wslot_t wslot, oc_epoch_t tag_epoch,
                                     logic [WARP_SLOTS-1:0] live,
                                     oc_epoch_t [WARP_SLOTS-1:0] epoch);
    logic alive;
    alive = 1'b0;
    for (int slot = 0; slot < WARP_SLOTS; slot++) begin
      if (wslot == OC_WSLOT_W'(slot)) alive = live[slot] && (epoch[slot] == tag_epoch);
    end
    return alive;
  endfunction

  // Inputs take no transfer until the cycle after reset ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // ==========================================================================
  // Source queues
  // ==========================================================================

  logic        [SOURCES-1:0] head_valid_w;
  logic        [   SRC_LD:0] queue_ready_w;
  logic        [SOURCES-1:0] head_go_w;
  oc_sfu_rsp_t               sfu_head_w;
  oc_var_rsp_t               var_head_w;
  oc_ld_rsp_t                ld_head_w;
  oc_rf_zero_t               zero_head_w;

  // Queue occupancy is not used; the ready outputs follow from in_ready.
  /* verilator lint_off PINCONNECTEMPTY */
  oc_fifo #(
      .T    (oc_sfu_rsp_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_sfu_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sfu_wb_rsp_valid_e8 && run_q),
      .in_ready (queue_ready_w[SRC_SFU]),
      .in_data  (sfu_wb_rsp_e8),
      .out_valid(head_valid_w[SRC_SFU]),
      .out_ready(head_go_w[SRC_SFU]),
      .out_data (sfu_head_w),
      .count    ()
  );

  oc_fifo #(
      .T    (oc_var_rsp_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_var_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (var_wb_rsp_valid_e8 && run_q),
      .in_ready (queue_ready_w[SRC_VAR]),
      .in_data  (var_wb_rsp_e8),
      .out_valid(head_valid_w[SRC_VAR]),
      .out_ready(head_go_w[SRC_VAR]),
      .out_data (var_head_w),
      .count    ()
  );

  oc_fifo #(
      .T    (oc_ld_rsp_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_ld_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lsu_sc_ld_rsp_valid_m7 && run_q),
      .in_ready (queue_ready_w[SRC_LD]),
      .in_data  (lsu_sc_ld_rsp_m7),
      .out_valid(head_valid_w[SRC_LD]),
      .out_ready(head_go_w[SRC_LD]),
      .out_data (ld_head_w),
      .count    ()
  );

  // A zero row is taken only in the cycle its write is granted, so launch can
  // start the warp as soon as its last row is accepted.
  assign head_valid_w[SRC_ZERO] = lc_sc_rf_zero_valid_l && run_q;
  assign zero_head_w            = lc_sc_rf_zero_l;

  /* verilator lint_on PINCONNECTEMPTY */

  assign wb_sfu_rsp_ready_w     = queue_ready_w[SRC_SFU] && run_q;
  assign wb_var_rsp_ready_w     = queue_ready_w[SRC_VAR] && run_q;
  assign sc_lsu_ld_rsp_ready_w  = queue_ready_w[SRC_LD] && run_q;
  assign sc_lc_rf_zero_ready_w  = head_go_w[SRC_ZERO];

  // ==========================================================================
  // Bank demand
  // ==========================================================================

  logic                                    alu_alive_w;
  logic                                    alu_write_w;
  logic [OC_RF_BANKS-1:0]                  alu_banks_w;
  logic [    SOURCES-1:0]                  head_alive_w;
  logic [    SOURCES-1:0]                  head_write_w;
  logic [    SOURCES-1:0][OC_RF_BANKS-1:0] head_banks_w;
  logic                                    var_pair_w;

  // The compute build returns FP64 pairs, the inference build single words.
  assign var_pair_w = (OC_BUILD_VARIANT == OC_VARIANT_COMPUTE);

  assign alu_alive_w = alu_wb_rsp_valid_e4 && tag_alive(
      alu_wb_rsp_e4.tag.wslot, alu_wb_rsp_e4.tag.epoch, slot_live_q, slot_epoch_q
  );
  assign alu_write_w = alu_alive_w && alu_wb_rsp_e4.tag.rd_wr;

  // ---- first half held for the second ----
  // The second half always follows its first in the next cycle, so the two
  // are written together and the lanes claim a bank in at most every other
  // cycle. That leaves the queued sources a bank cycle without stalling the
  // fixed-latency lanes.
  logic          alu_hold_valid_q;
  oc_rf_addr_t   alu_hold_loc_q;
  oc_half_mask_t alu_hold_mask_q;
  oc_half_data_t alu_hold_data_q;
  logic          alu_hold_take_w;
  logic          alu_second_write_w;

  assign alu_hold_take_w    = alu_write_w && !alu_wb_rsp_e4.half;
  assign alu_second_write_w = alu_write_w && alu_wb_rsp_e4.half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alu_hold_valid_q <= 1'b0;
    else alu_hold_valid_q <= alu_hold_take_w;
  end

  // Payload registers need no reset: they are read only under the valid.
  always_ff @(posedge clk) begin
    if (alu_hold_take_w) begin
      alu_hold_loc_q  <= alu_wb_rsp_e4.tag.rd_loc;
      alu_hold_mask_q <= alu_wb_rsp_e4.mask;
      alu_hold_data_q <= alu_wb_rsp_e4.data;
    end
  end

  logic [OC_RF_BANKS-1:0] alu_first_banks_w;
  logic [OC_RF_BANKS-1:0] alu_second_banks_w;

  always_comb begin
    alu_first_banks_w  = '0;
    alu_second_banks_w = '0;
    if (alu_hold_valid_q) alu_first_banks_w[alu_hold_loc_q.bank] = 1'b1;
    if (alu_second_write_w) alu_second_banks_w[alu_wb_rsp_e4.tag.rd_loc.bank] = 1'b1;
  end

  // The second half writes the bank of its first half, which has been held
  // since the cycle before. The bank claim is therefore taken from the hold
  // register alone, and the ALU response reaches only the write payload.
  assign alu_banks_w = alu_first_banks_w;

  always_comb begin
    head_alive_w[SRC_SFU] =
        tag_alive(sfu_head_w.tag.wslot, sfu_head_w.tag.epoch, slot_live_q, slot_epoch_q);
    head_alive_w[SRC_VAR] =
        tag_alive(var_head_w.tag.wslot, var_head_w.tag.epoch, slot_live_q, slot_epoch_q);
    head_alive_w[SRC_LD] = tag_alive(ld_head_w.tag.wslot, ld_head_w.tag.epoch, slot_live_q,
                                     slot_epoch_q) && !ld_head_w.to_stack;
    head_alive_w[SRC_ZERO] = 1'b1;

    head_write_w[SRC_SFU] = head_alive_w[SRC_SFU] && sfu_head_w.tag.rd_wr;
    head_write_w[SRC_VAR] = head_alive_w[SRC_VAR] && var_head_w.tag.rd_wr;
    head_write_w[SRC_LD] = head_alive_w[SRC_LD] && ld_head_w.tag.rd_wr && (ld_head_w.mask != '0);
    head_write_w[SRC_ZERO] = 1'b1;

    head_banks_w = '0;
    if (head_write_w[SRC_SFU]) head_banks_w[SRC_SFU][sfu_head_w.tag.rd_loc.bank] = 1'b1;
    if (head_write_w[SRC_VAR]) begin
      head_banks_w[SRC_VAR][var_head_w.tag.rd_loc.bank] = 1'b1;
      if (var_pair_w) head_banks_w[SRC_VAR][var_head_w.tag.rd_hi_loc.bank] = 1'b1;
    end
    if (head_write_w[SRC_LD]) head_banks_w[SRC_LD][ld_head_w.tag.rd_loc.bank] = 1'b1;
    head_banks_w[SRC_ZERO][zero_head_w.loc.bank] = 1'b1;
  end

  // ==========================================================================
  // Bank grant: ALU first, then the queues in rotating order
  // ==========================================================================

  localparam int unsigned SRC_W = $clog2(SOURCES);

  logic [  SRC_W-1:0]                  rotate_q;
  logic [SOURCES-1:0]                  step_valid_w;
  logic [SOURCES-1:0]                  step_go_w;
  logic [SOURCES-1:0][OC_RF_BANKS-1:0] step_banks_w;
  logic [SOURCES-1:0][OC_RF_BANKS-1:0] step_used_w;

  // Rotate the sources into priority order, grant down a four-step chain,
  // then rotate the grants back.
  assign step_used_w[0] = alu_banks_w;

  for (genvar step = 0; step < SOURCES; step++) begin : g_step
    assign step_valid_w[step] = head_valid_w[rotate_q+SRC_W'(step)];
    assign step_banks_w[step] = head_banks_w[rotate_q+SRC_W'(step)];
    assign step_go_w[step] = step_valid_w[step] && ((step_banks_w[step] & step_used_w[step]) == '0);
    if (step < SOURCES - 1) begin : g_used
      assign step_used_w[step+1] = step_used_w[step] | (step_go_w[step] ? step_banks_w[step] : '0);
    end
  end

  for (genvar src = 0; src < SOURCES; src++) begin : g_src
    assign head_go_w[src] = step_go_w[SRC_W'(src)-rotate_q];
  end

  // The rotation stops on a first-ranked source that waits, and the lanes
  // never claim a bank in two cycles running, so every queued head is
  // written within a bounded number of cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rotate_q <= '0;
    else if (!step_valid_w[0] || step_go_w[0]) rotate_q <= rotate_q + 1'b1;
  end

  // ==========================================================================
  // Bank write ports
  // ==========================================================================

  oc_lane_mask_t alu_mask_w;
  oc_lane_mask_t alu_pred_w;
  oc_warp_data_t alu_data_w;
  oc_lane_mask_t sfu_mask_w;
  oc_warp_data_t sfu_data_w;
  oc_lane_mask_t var_mask_w;
  oc_warp_data_t var_lo_data_w;
  oc_warp_data_t var_hi_data_w;

  // Narrow results are repeated across the warp; the lane mask picks the lanes.
  always_comb begin
    alu_mask_w = alu_wb_rsp_e4.half ? {alu_wb_rsp_e4.mask, OC_HALF_LANES'(0)}
                                    : {OC_HALF_LANES'(0), alu_wb_rsp_e4.mask};
    alu_pred_w = alu_wb_rsp_e4.half ? {alu_wb_rsp_e4.pred, OC_HALF_LANES'(0)}
                                    : {OC_HALF_LANES'(0), alu_wb_rsp_e4.pred};
    alu_data_w = {alu_wb_rsp_e4.data, alu_hold_data_q};

    for (int lane = 0; lane < OC_LANES; lane++) begin
      sfu_mask_w[lane] = sfu_head_w.mask[lane%OC_SFU_LANES] &&
                         (sfu_head_w.chunk == 3'(lane / OC_SFU_LANES));
      sfu_data_w[lane] = sfu_head_w.data[lane%OC_SFU_LANES];
      if (var_pair_w) begin
        var_mask_w[lane]    = var_head_w.mask[2*(lane%FP64_CHUNK_LANES)] &&
                              (var_head_w.chunk == 3'(lane / FP64_CHUNK_LANES));
        var_lo_data_w[lane] = var_head_w.data[2*(lane%FP64_CHUNK_LANES)];
        var_hi_data_w[lane] = var_head_w.data[2*(lane%FP64_CHUNK_LANES)+1];
      end else begin
        var_mask_w[lane]    = var_head_w.mask[lane%OC_VAR_SLOTS] &&
                              (var_head_w.chunk[0] == 1'(lane / OC_VAR_SLOTS));
        var_lo_data_w[lane] = var_head_w.data[lane%OC_VAR_SLOTS];
        var_hi_data_w[lane] = var_head_w.data[lane%OC_VAR_SLOTS];
      end
    end
  end

  logic          [OC_RF_BANKS-1:0]                  bank_wr_valid_w;
  logic          [OC_RF_BANKS-1:0][OC_RF_ROW_W-1:0] bank_wr_row_w;
  oc_lane_mask_t [OC_RF_BANKS-1:0]                  bank_wr_mask_w;
  oc_warp_data_t [OC_RF_BANKS-1:0]                  bank_wr_data_w;

  always_comb begin
    for (int bank = 0; bank < OC_RF_BANKS; bank++) begin
      bank_wr_valid_w[bank] = 1'b0;
      bank_wr_row_w[bank]   = '0;
      bank_wr_mask_w[bank]  = '0;
      bank_wr_data_w[bank]  = '0;
      if (alu_banks_w[bank]) begin
        bank_wr_valid_w[bank] = 1'b1;
        bank_wr_row_w[bank] = alu_second_banks_w[bank] ? alu_wb_rsp_e4.tag.rd_loc.row
                                                         : alu_hold_loc_q.row;
        bank_wr_mask_w[bank] = {
          alu_second_banks_w[bank] ? alu_wb_rsp_e4.mask : OC_HALF_LANES'(0),
          alu_first_banks_w[bank] ? alu_hold_mask_q : OC_HALF_LANES'(0)
        };
        bank_wr_data_w[bank] = alu_data_w;
      end else if (head_go_w[SRC_SFU] && head_banks_w[SRC_SFU][bank]) begin
        bank_wr_valid_w[bank] = 1'b1;
        bank_wr_row_w[bank]   = sfu_head_w.tag.rd_loc.row;
        bank_wr_mask_w[bank]  = sfu_mask_w;
        bank_wr_data_w[bank]  = sfu_data_w;
      end else if (head_go_w[SRC_VAR] && head_banks_w[SRC_VAR][bank]) begin
        bank_wr_valid_w[bank] = 1'b1;
        bank_wr_mask_w[bank]  = var_mask_w;
        if (var_pair_w && (var_head_w.tag.rd_hi_loc.bank == OC_RF_BANK_W'(bank))) begin
          bank_wr_row_w[bank]  = var_head_w.tag.rd_hi_loc.row;
          bank_wr_data_w[bank] = var_hi_data_w;
        end else begin
          bank_wr_row_w[bank]  = var_head_w.tag.rd_loc.row;
          bank_wr_data_w[bank] = var_lo_data_w;
        end
      end else if (head_go_w[SRC_LD] && head_banks_w[SRC_LD][bank]) begin
        bank_wr_valid_w[bank] = 1'b1;
        bank_wr_row_w[bank]   = ld_head_w.tag.rd_loc.row;
        bank_wr_mask_w[bank]  = ld_head_w.mask;
        bank_wr_data_w[bank]  = ld_head_w.data;
      end else if (head_go_w[SRC_ZERO] && head_banks_w[SRC_ZERO][bank]) begin
        bank_wr_valid_w[bank] = 1'b1;
        bank_wr_row_w[bank]   = zero_head_w.loc.row;
        bank_wr_mask_w[bank]  = '1;
      end
    end
  end

  // ---- write register ----
  // The bank writes leave from flops, because the grant chain above and the
  // macros' write pins do not fit one cycle together. A write lands one cycle
  // after its scoreboard release, which is safe: a dependant's operand read
  // follows the release by the scoreboard, selection, issue and bank
  // arbitration stages.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_rf_wr_valid_w <= '0;
    else wb_rf_wr_valid_w <= bank_wr_valid_w;
  end

  // Payload registers need no reset: the banks read them only under the valid.
  for (genvar bank = 0; bank < OC_RF_BANKS; bank++) begin : g_write
    always_ff @(posedge clk) begin
      if (bank_wr_valid_w[bank]) begin
        wb_rf_wr_row_w[bank]  <= bank_wr_row_w[bank];
        wb_rf_wr_mask_w[bank] <= bank_wr_mask_w[bank];
        wb_rf_wr_data_w[bank] <= bank_wr_data_w[bank];
      end
    end
  end

  // ==========================================================================
  // Predicates, scoreboard release and stack fills
  // ==========================================================================

  always_comb begin
    wb_is_pred_wr_valid_w = alu_alive_w && alu_wb_rsp_e4.tag.pd_wr;
    wb_is_pred_wr_w.wslot = alu_wb_rsp_e4.tag.wslot;
    wb_is_pred_wr_w.epoch = alu_wb_rsp_e4.tag.epoch;
    wb_is_pred_wr_w.pd = alu_wb_rsp_e4.tag.pd;
    wb_is_pred_wr_w.mask = alu_mask_w;
    wb_is_pred_wr_w.value = alu_pred_w;

    wb_is_release_valid_w[REL_ALU] = alu_alive_w && alu_wb_rsp_e4.last &&
                                     (alu_wb_rsp_e4.tag.rd_wr || alu_wb_rsp_e4.tag.pd_wr);
    wb_is_release_valid_w[REL_SFU] = head_go_w[SRC_SFU] && head_alive_w[SRC_SFU] &&
                                     sfu_head_w.last && sfu_head_w.tag.rd_wr;
    wb_is_release_valid_w[REL_VAR] = head_go_w[SRC_VAR] && head_alive_w[SRC_VAR] &&
                                     var_head_w.last && var_head_w.tag.rd_wr;
    wb_is_release_valid_w[REL_LD]  = head_go_w[SRC_LD] && head_alive_w[SRC_LD] &&
                                     ld_head_w.last && (ld_head_w.tag.rd_wr || ld_head_w.tag.pd_wr);

    wb_is_release_w[REL_ALU] = '{
        wslot: alu_wb_rsp_e4.tag.wslot,
        epoch: alu_wb_rsp_e4.tag.epoch,
        sb_idx: alu_wb_rsp_e4.tag.sb_idx
    };
    wb_is_release_w[REL_SFU] = '{
        wslot: sfu_head_w.tag.wslot,
        epoch: sfu_head_w.tag.epoch,
        sb_idx: sfu_head_w.tag.sb_idx
    };
    wb_is_release_w[REL_VAR] = '{
        wslot: var_head_w.tag.wslot,
        epoch: var_head_w.tag.epoch,
        sb_idx: var_head_w.tag.sb_idx
    };
    wb_is_release_w[REL_LD] = '{
        wslot: ld_head_w.tag.wslot,
        epoch: ld_head_w.tag.epoch,
        sb_idx: ld_head_w.tag.sb_idx
    };
  end

  assign wb_is_fill_valid_w = head_go_w[SRC_LD] && ld_head_w.to_stack;
  assign wb_is_fill_w       = ld_head_w;

endmodule
