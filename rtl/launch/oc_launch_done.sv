// ============================================================================
// oc_launch_done.sv : completion stream and error-record queue
// ============================================================================

module oc_launch_done
  import oc_pkg::*;
  import oc_launch_pkg::*;
#(
    parameter int unsigned DONE_DEPTH   = 4,
    parameter int unsigned RECORD_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // rejected descriptor
    input  logic             in_dn_rej_valid_l,
    input  logic      [31:0] in_dn_rej_tag_l,
    input  oc_cause_e        in_dn_rej_cause_l,
    output logic             dn_in_rej_ack_l,

    // finished CTAs
    input  logic          [OC_CTA_SLOTS-1:0]       al_dn_push_req_l,
    output logic          [OC_CTA_SLOTS-1:0]       dn_al_push_ack_l,
    input  logic          [OC_CTA_SLOTS-1:0]       lc_all_kill_l,
    input  logic          [OC_CTA_SLOTS-1:0][31:0] al_all_tag_l,
    input  oc_lc_record_t [OC_CTA_SLOTS-1:0]       ct_dn_record_l,

    // record queue to APB
    output logic                                        dn_ap_rec_valid_l,
    output oc_err_record_t                              dn_ap_rec_head_l,
    output logic           [$clog2(RECORD_DEPTH+1)-1:0] dn_ap_rec_count_l,
    input  logic                                        ap_dn_rec_pop_l,
    output logic                                        dn_ap_rec_pushed_l,
    output logic                                        dn_ap_rejected_l,

    // completion stream
    output logic                      m_axis_done_tvalid,
    input  logic                      m_axis_done_tready,
    output logic [OC_AXIS_DATA_W-1:0] m_axis_done_tdata
);

  logic                                      done_ready;
  logic                                      rec_ready;
  logic           [        OC_CTA_SLOTS-1:0] eligible;
  logic           [        OC_CTA_SLOTS-1:0] grant;
  logic                                      rej_go;
  logic                                      done_push;
  oc_done_t                                  done_in;
  logic                                      rec_push;
  oc_err_record_t                            rec_in;
  oc_done_t                                  done_out;
  // The completion queue needs no occupancy beyond its ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(DONE_DEPTH+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- push arbitration ----
  // A rejection goes first because it holds the descriptor stream.
  assign rej_go = in_dn_rej_valid_l && done_ready && rec_ready;

  always_comb begin
    for (int c = 0; c < OC_CTA_SLOTS; c++) begin
      eligible[c] = al_dn_push_req_l[c] && done_ready && (rec_ready || !lc_all_kill_l[c]);
    end
  end

  assign grant            = rej_go ? '0 : (eligible & (~eligible + 1'b1));
  assign dn_al_push_ack_l = grant;
  assign dn_in_rej_ack_l  = rej_go;

  always_comb begin
    done_in   = '0;
    rec_in    = '0;
    done_push = rej_go || (grant != '0);
    rec_push  = rej_go;
    if (rej_go) begin
      done_in.tag    = in_dn_rej_tag_l;
      done_in.status = OC_DONE_REJECTED;
      done_in.cause  = in_dn_rej_cause_l;
      rec_in.tag     = in_dn_rej_tag_l;
      rec_in.cause   = in_dn_rej_cause_l;
    end
    for (int c = 0; c < OC_CTA_SLOTS; c++) begin
      if (grant[c]) begin
        done_in.tag     = al_all_tag_l[c];
        done_in.status  = lc_all_kill_l[c] ? OC_DONE_FAULT : OC_DONE_OK;
        done_in.cause   = lc_all_kill_l[c] ? ct_dn_record_l[c].cause : OC_CAUSE_NONE;
        rec_push        = lc_all_kill_l[c];
        rec_in.tag      = al_all_tag_l[c];
        rec_in.warp     = ct_dn_record_l[c].warp;
        rec_in.cause    = ct_dn_record_l[c].cause;
        rec_in.pc_bytes = {13'd0, ct_dn_record_l[c].pc, 3'd0};
        rec_in.lanes    = ct_dn_record_l[c].lanes;
      end
    end
  end

  // ---- queues ----
  oc_fifo #(
      .T    (oc_done_t),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_ready (done_ready),
      .in_data  (done_in),
      .out_valid(m_axis_done_tvalid),
      .out_ready(m_axis_done_tready),
      .out_data (done_out),
      .count    (done_count)
  );

  oc_fifo #(
      .T    (oc_err_record_t),
      .DEPTH(RECORD_DEPTH)
  ) u_record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_push),
      .in_ready (rec_ready),
      .in_data  (rec_in),
      .out_valid(dn_ap_rec_valid_l),
      .out_ready(ap_dn_rec_pop_l),
      .out_data (dn_ap_rec_head_l),
      .count    (dn_ap_rec_count_l)
  );

  assign m_axis_done_tdata  = done_out;
  assign dn_ap_rec_pushed_l = rec_push;
  assign dn_ap_rejected_l   = rej_go;

endmodule
