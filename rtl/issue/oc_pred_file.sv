// ============================================================================
// oc_pred_file.sv : four lane-mask predicates per warp
// ============================================================================

module oc_pred_file
  import oc_pkg::*;
#(
    parameter int unsigned WARP_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic      lc_pf_init_valid_l,
    input oc_wslot_t lc_pf_init_wslot_l,
    input oc_epoch_t lc_pf_init_epoch_l,

    input logic        wb_is_pred_wr_valid_w,
    input oc_pred_wr_t wb_is_pred_wr_w,

    output oc_lane_mask_t [WARP_SLOTS-1:0][OC_NUM_PREDS-1:0] pf_is_pred_i
);

  localparam int unsigned SLOT_W = (WARP_SLOTS > 1) ? $clog2(WARP_SLOTS) : 1;

  oc_lane_mask_t [WARP_SLOTS-1:0][OC_NUM_PREDS-1:0] pred_q;
  oc_epoch_t     [WARP_SLOTS-1:0]                   epoch_q;
  logic                                             wr_live;

  // Writes from a freed or reused slot carry an old epoch and are dropped.
  assign wr_live = wb_is_pred_wr_valid_w && (wb_is_pred_wr_w.epoch == epoch_q[SLOT_W'(wb_is_pred_wr_w.wslot)]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_q  <= '0;
      epoch_q <= '0;
    end else begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if (lc_pf_init_valid_l && (lc_pf_init_wslot_l == oc_wslot_t'(w))) begin
          pred_q[w]  <= '0;
          epoch_q[w] <= lc_pf_init_epoch_l;
        end else if (wr_live && (wb_is_pred_wr_w.wslot == oc_wslot_t'(w))) begin
          pred_q[w][wb_is_pred_wr_w.pd] <= (pred_q[w][wb_is_pred_wr_w.pd] & ~wb_is_pred_wr_w.mask) |
                                           (wb_is_pred_wr_w.value & wb_is_pred_wr_w.mask);
        end
      end
    end
  end

  assign pf_is_pred_i = pred_q;

endmodule
