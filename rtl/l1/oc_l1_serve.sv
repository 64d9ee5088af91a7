// ============================================================================
// oc_l1_serve.sv : serve queue and one-row line buffer
// ============================================================================

module oc_l1_serve
  import oc_pkg::*;
#(
    parameter  int unsigned SET_W   = 8,
    parameter  int unsigned TARGETS = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned SLOT_W  = $clog2(TARGETS),
    localparam int unsigned COUNT_W = $clog2(TARGETS + 1),
    localparam int unsigned TGT_W   = OC_LDT_W + OC_LANES
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // ---- entries from the MSHRs ----
    output logic                       sv_mshr_ready_a,
    input  logic                       mshr_sv_push_a,
    input  logic       [OC_MSHR_W-1:0] mshr_sv_idx_a,
    input  logic       [  COUNT_W-1:0] mshr_sv_count_a,
    input  logic       [    SET_W-1:0] mshr_sv_set_a,
    input  logic       [          1:0] mshr_sv_way_a,
    input  logic                       mshr_sv_err_a,
    input  logic                       mshr_sv_decerr_a,
    input  logic                       mshr_sv_drop_a,
    input  logic                       l1_sv_inval_m,
    // ---- line read and tag update ----
    output logic                       sv_l1_rd_req_m,
    output logic       [    SET_W-1:0] sv_l1_set_m,
    output logic       [          1:0] sv_l1_way_m,
    input  logic                       l1_sv_rd_gnt_m,
    input  logic       [OC_LINE_W-1:0] l1_sv_rdata_m,
    output logic                       sv_l1_upd_m,
    output logic                       sv_l1_install_m,
    // ---- targets ----
    output logic                       sv_mshr_tgt_rd_m,
    output logic       [OC_MSHR_W-1:0] sv_mshr_tgt_idx_m,
    output logic       [   SLOT_W-1:0] sv_mshr_tgt_slot_m,
    input  logic       [    TGT_W-1:0] mshr_sv_tgt_m,
    output logic                       sv_mshr_release_m,
    output logic       [OC_MSHR_W-1:0] sv_mshr_release_idx_m,
    // ---- responses ----
    output logic                       sv_rsp_valid_m,
    output oc_l1_rsp_t                 sv_rsp_m,
    input  logic                       sv_rsp_ready_m,
    output logic                       sv_busy_m
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef enum logic [1:0] {
    SV_LOAD    = 2'd0,
    SV_CAPTURE = 2'd1,
    SV_TARGET  = 2'd2
  } serve_state_e;

  logic         [    DEPTH-1:0][OC_MSHR_W-1:0] idx_q;
  logic         [    DEPTH-1:0][  COUNT_W-1:0] count_q;
  logic         [    DEPTH-1:0][    SET_W-1:0] set_q;
  logic         [    DEPTH-1:0][          1:0] way_q;
  logic         [    DEPTH-1:0]                err_q;
  logic         [    DEPTH-1:0]                decerr_q;
  logic         [    DEPTH-1:0]                drop_q;
  logic         [    PTR_W-1:0]                head_q;
  logic         [    PTR_W-1:0]                tail_q;
  logic         [      PTR_W:0]                fill_q;
  serve_state_e                                state_q;
  logic         [  COUNT_W-1:0]                slot_q;
  logic                                        out_valid_q;
  logic         [OC_LINE_W-1:0]                buffer_q;
  logic                                        head_valid;
  logic                                        out_accept;
  logic                                        out_free;
  logic                                        tgt_issue;
  logic                                        finish;
  logic                                        pop;
  logic         [    PTR_W-1:0]                load_ptr;
  logic                                        load_active;

  assign head_valid = (fill_q != '0);
  assign sv_mshr_ready_a = (fill_q != (PTR_W + 1)'(DEPTH));
  assign sv_busy_m = head_valid;

  // ---- line read ----
  // The next entry reads its line in the cycle the last target of the
  // current one is taken, so the buffer is free when the read data arrives.
  assign load_ptr = finish ? head_q + PTR_W'(1) : head_q;
  assign load_active = finish ? (fill_q > (PTR_W + 1)'(1)) : (head_valid && state_q == SV_LOAD);
  assign sv_l1_rd_req_m = load_active && !err_q[load_ptr];
  assign sv_l1_set_m = set_q[load_ptr];
  assign sv_l1_way_m = way_q[load_ptr];

  // A failed fill skips the read and releases its way at once.
  assign sv_l1_upd_m = load_active && (err_q[load_ptr] || l1_sv_rd_gnt_m);
  assign sv_l1_install_m = !err_q[load_ptr] && !drop_q[load_ptr] && !l1_sv_inval_m;

  // ---- targets ----
  assign out_accept = out_valid_q && sv_rsp_ready_m;
  assign out_free = !out_valid_q || out_accept;
  assign tgt_issue = head_valid && state_q != SV_LOAD && slot_q != count_q[head_q] && out_free;
  assign finish = head_valid && state_q == SV_TARGET && slot_q == count_q[head_q] && out_free;
  assign pop = finish;

  assign sv_mshr_tgt_rd_m = tgt_issue;
  assign sv_mshr_tgt_idx_m = idx_q[head_q];
  assign sv_mshr_tgt_slot_m = SLOT_W'(slot_q);
  assign sv_mshr_release_m = finish;
  assign sv_mshr_release_idx_m = idx_q[head_q];

  assign sv_rsp_valid_m = out_valid_q;
  assign sv_rsp_m.ldt_idx = mshr_sv_tgt_m[OC_LANES+:OC_LDT_W];
  assign sv_rsp_m.lanes = mshr_sv_tgt_m[OC_LANES-1:0];
  assign sv_rsp_m.smem = 1'b0;
  assign sv_rsp_m.err = err_q[head_q];
  assign sv_rsp_m.decerr = decerr_q[head_q];
  assign sv_rsp_m.exokay = 1'b0;
  assign sv_rsp_m.data = buffer_q;

  // ---- queue ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
    end else begin
      if (mshr_sv_push_a) tail_q <= tail_q + PTR_W'(1);
      if (pop) head_q <= head_q + PTR_W'(1);
      if (mshr_sv_push_a && !pop) fill_q <= fill_q + (PTR_W + 1)'(1);
      else if (!mshr_sv_push_a && pop) fill_q <= fill_q - (PTR_W + 1)'(1);
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic push_here;
    assign push_here = mshr_sv_push_a && tail_q == PTR_W'(i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) drop_q[i] <= 1'b0;
      else if (push_here) drop_q[i] <= mshr_sv_drop_a;
      else if (l1_sv_inval_m) drop_q[i] <= 1'b1;
    end

    // Entry fields are read only while the entry is queued.
    always_ff @(posedge clk) begin
      if (push_here) begin
        idx_q[i]    <= mshr_sv_idx_a;
        count_q[i]  <= mshr_sv_count_a;
        set_q[i]    <= mshr_sv_set_a;
        way_q[i]    <= mshr_sv_way_a;
        err_q[i]    <= mshr_sv_err_a;
        decerr_q[i] <= mshr_sv_decerr_a;
      end
    end
  end

  // ---- head state ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= SV_LOAD;
      slot_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (sv_l1_upd_m) state_q <= err_q[load_ptr] ? SV_TARGET : SV_CAPTURE;
      else if (finish) state_q <= SV_LOAD;
      else if (state_q == SV_CAPTURE) state_q <= SV_TARGET;
      if (sv_l1_upd_m) slot_q <= '0;
      else if (tgt_issue) slot_q <= slot_q + COUNT_W'(1);
      if (tgt_issue) out_valid_q <= 1'b1;
      else if (out_accept) out_valid_q <= 1'b0;
    end
  end

  // Written in the cycle after the line read and read only by this entry's targets.
  always_ff @(posedge clk) begin
    if (state_q == SV_CAPTURE) buffer_q <= l1_sv_rdata_m;
  end

endmodule
