// ============================================================================
// oc_l1_serve.sv : serve queue and two line buffers
// ============================================================================

module oc_l1_serve
  import oc_pkg::*;
#(
    parameter  int unsigned SET_W   = 8,
    parameter  int unsigned TARGETS = 4,
    parameter  int unsigned DEPTH   = OC_MSHRS,
    parameter  int unsigned TGT_W   = OC_LDT_W + OC_LANES,
    parameter  int unsigned GROUPS  = OC_AXI_BEATS,
    parameter  int unsigned LINE_W  = OC_LINE_W,
    localparam int unsigned IDX_W   = $clog2(DEPTH),
    localparam int unsigned SLOT_W  = $clog2(TARGETS),
    localparam int unsigned COUNT_W = $clog2(TARGETS + 1),
    localparam int unsigned GROUP_W = LINE_W / GROUPS
) (
    input  logic               clk,
    input  logic               rst_n,
    // ---- entries from the MSHRs, and their fields ----
    input  logic               mshr_sv_push_a,
    input  logic [  IDX_W-1:0] mshr_sv_idx_a,
    output logic [  IDX_W-1:0] sv_mshr_load_idx_m,
    input  logic [  SET_W-1:0] mshr_sv_load_set_m,
    input  logic [        1:0] mshr_sv_load_way_m,
    input  logic               mshr_sv_load_err_m,
    input  logic               mshr_sv_load_drop_m,
    input  logic [COUNT_W-1:0] mshr_sv_count_m,
    input  logic               mshr_sv_err_m,
    input  logic               mshr_sv_decerr_m,
    input  logic               l1_sv_inval_m,
    // ---- line read and tag update ----
    output logic               sv_l1_rd_req_m,
    output logic [ GROUPS-1:0] sv_l1_rd_groups_m,
    output logic               sv_l1_rd_urgent_m,
    output logic [  SET_W-1:0] sv_l1_set_m,
    output logic [        1:0] sv_l1_way_m,
    input  logic [ GROUPS-1:0] l1_sv_rd_gnt_m,
    input  logic [ LINE_W-1:0] l1_sv_rdata_m,
    output logic               sv_l1_upd_m,
    output logic               sv_l1_install_m,
    output logic [  IDX_W-1:0] sv_l1_upd_idx_m,
    // ---- targets ----
    output logic               sv_mshr_tgt_rd_m,
    output logic [  IDX_W-1:0] sv_mshr_tgt_idx_m,
    output logic [ SLOT_W-1:0] sv_mshr_tgt_slot_m,
    input  logic [  TGT_W-1:0] mshr_sv_tgt_m,
    output logic               sv_mshr_release_m,
    output logic [  IDX_W-1:0] sv_mshr_release_idx_m,
    // ---- responses ----
    output logic               sv_rsp_valid_m,
    output logic [  TGT_W-1:0] sv_rsp_tgt_m,
    output logic [ LINE_W-1:0] sv_rsp_data_m,
    output logic               sv_rsp_err_m,
    output logic               sv_rsp_decerr_m,
    input  logic               sv_rsp_ready_m,
    output logic               sv_busy_m
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned BUFFERS = 2;

  logic [DEPTH-1:0][IDX_W-1:0] idx_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] load_q;
  logic [PTR_W-1:0] tail_q;
  logic [PTR_W:0] fill_q;
  logic [1:0] ahead_q;
  logic [GROUPS-1:0] read_q;
  logic [GROUPS-1:0] capture_q;
  logic capture_buf_q;
  logic [BUFFERS-1:0][GROUPS-1:0][GROUP_W-1:0] buffer_q;
  logic [SLOT_W-1:0] slot_q;
  logic out_valid_q;
  logic out_buf_q;
  logic out_err_q;
  logic out_decerr_q;

  logic load_buf;
  logic buf_held;
  logic load_active;
  logic [GROUPS-1:0] read_need;
  logic load_done;
  logic out_accept;
  logic out_free;
  logic tgt_issue;
  logic last_tgt;
  logic pop;

  assign sv_busy_m = (fill_q != '0) || out_valid_q;

  // ==========================================================================
  // Line read into a free buffer
  // ==========================================================================

  // Entries alternate between the buffers by queue position, and at most the
  // head and the one behind it hold a buffer. A buffer whose last response is
  // still offered is not overwritten, because the response reads it directly.
  assign load_buf = load_q[0];
  assign buf_held = out_valid_q && !out_accept && (out_buf_q == load_buf);
  assign load_active = (fill_q != (PTR_W + 1)'(ahead_q)) && (ahead_q != 2'd2) && !buf_held;

  // Word groups are read as the fill leaves their banks free. A failed fill
  // reads nothing and releases its way at once.
  assign sv_mshr_load_idx_m = idx_q[load_q];
  assign read_need = mshr_sv_load_err_m ? '0 : ~read_q;
  assign sv_l1_rd_req_m = load_active && (read_need != '0);
  assign sv_l1_rd_groups_m = load_active ? read_need : '0;
  assign sv_l1_rd_urgent_m = sv_l1_rd_req_m && (ahead_q == 2'd0);
  assign sv_l1_set_m = mshr_sv_load_set_m;
  assign sv_l1_way_m = mshr_sv_load_way_m;
  assign load_done = load_active && ((read_need & ~l1_sv_rd_gnt_m) == '0);

  assign sv_l1_upd_m = load_done;
  assign sv_l1_install_m = !mshr_sv_load_err_m && !mshr_sv_load_drop_m && !l1_sv_inval_m;
  assign sv_l1_upd_idx_m = idx_q[load_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q        <= '0;
      capture_q     <= '0;
      capture_buf_q <= 1'b0;
    end else begin
      if (load_done) read_q <= '0;
      else if (load_active) read_q <= read_q | l1_sv_rd_gnt_m;
      capture_q     <= load_active ? l1_sv_rd_gnt_m : '0;
      capture_buf_q <= load_buf;
    end
  end

  // Read data arrives in the cycle after the grant.
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      always_ff @(posedge clk) begin
        if (capture_q[group] && capture_buf_q == 1'(b)) begin
          buffer_q[b][group] <= l1_sv_rdata_m[group*GROUP_W+:GROUP_W];
        end
      end
    end
  end

  // ==========================================================================
  // Targets, one a cycle from the head
  // ==========================================================================

  // The MSHR is released as its last target is read, and the response
  // follows in the next cycle.
  assign out_accept = out_valid_q && sv_rsp_ready_m;
  assign out_free = !out_valid_q || out_accept;
  assign tgt_issue = (ahead_q != 2'd0) && out_free;
  assign last_tgt = (COUNT_W'(slot_q) + COUNT_W'(1)) == mshr_sv_count_m;
  assign pop = tgt_issue && last_tgt;

  assign sv_mshr_tgt_rd_m = tgt_issue;
  assign sv_mshr_tgt_idx_m = idx_q[head_q];
  assign sv_mshr_tgt_slot_m = slot_q;
  assign sv_mshr_release_m = pop;
  assign sv_mshr_release_idx_m = idx_q[head_q];

  assign sv_rsp_valid_m = out_valid_q;
  assign sv_rsp_tgt_m = mshr_sv_tgt_m;
  assign sv_rsp_data_m = buffer_q[out_buf_q];
  assign sv_rsp_err_m = out_err_q;
  assign sv_rsp_decerr_m = out_decerr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q       <= '0;
      out_valid_q  <= 1'b0;
      out_buf_q    <= 1'b0;
      out_err_q    <= 1'b0;
      out_decerr_q <= 1'b0;
    end else begin
      if (tgt_issue) slot_q <= last_tgt ? '0 : slot_q + SLOT_W'(1);
      if (tgt_issue) out_valid_q <= 1'b1;
      else if (out_accept) out_valid_q <= 1'b0;
      if (tgt_issue) begin
        out_buf_q    <= head_q[0];
        out_err_q    <= mshr_sv_err_m;
        out_decerr_q <= mshr_sv_decerr_m;
      end
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      load_q  <= '0;
      tail_q  <= '0;
      fill_q  <= '0;
      ahead_q <= '0;
    end else begin
      if (mshr_sv_push_a) tail_q <= tail_q + PTR_W'(1);
      if (load_done) load_q <= load_q + PTR_W'(1);
      if (pop) head_q <= head_q + PTR_W'(1);
      if (mshr_sv_push_a && !pop) fill_q <= fill_q + (PTR_W + 1)'(1);
      else if (!mshr_sv_push_a && pop) fill_q <= fill_q - (PTR_W + 1)'(1);
      if (load_done && !pop) ahead_q <= ahead_q + 2'd1;
      else if (!load_done && pop) ahead_q <= ahead_q - 2'd1;
    end
  end

  // Written at the push and read only while queued.
  always_ff @(posedge clk) begin
    if (mshr_sv_push_a) idx_q[tail_q] <= mshr_sv_idx_a;
  end

endmodule
