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
    output logic [  IDX_W-1:0] sv_mshr_head_idx_m,
    input  logic [COUNT_W-1:0] mshr_sv_count_m,
    input  logic [TARGETS-1:0] mshr_sv_done_m,
    input  logic               mshr_sv_err_m,
    input  logic               mshr_sv_decerr_m,
    input  logic               mshr_sv_dead_valid_m,
    input  logic [  IDX_W-1:0] mshr_sv_dead_idx_m,
    input  logic [ SLOT_W-1:0] mshr_sv_dead_slot_m,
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
    output logic               sv_mshr_tgt_dead_m,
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
    output logic               sv_rsp_dead_m,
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
  logic out_valid_q;
  logic out_buf_q;
  logic out_err_q;
  logic out_decerr_q;
  logic out_dead_q;

  logic load_buf;
  logic buf_held;
  logic load_active;
  logic [GROUPS-1:0] read_need;
  logic load_done;
  logic out_accept;
  logic out_free;
  logic dead_issue;
  logic tgt_issue;
  logic [TARGETS-1:0] remain;
  logic [SLOT_W-1:0] first_slot;
  logic last_tgt;
  logic pop;

  assign sv_busy_m = (fill_q != '0) || out_valid_q;

  // ==========================================================================
  // Line read into a free buffer
  // ==========================================================================

  // Entries alternate between the buffers by queue position, and at most the
  // head and the one behind it hold a buffer. A buffer whose last response is
  // still offered is not overwritten, because the response reads it directly.
  // The load waits even in the cycle in which that response is taken, so the
  // response port's ready does not reach the bank arbitration and the request
  // port's ready behind it.
  assign load_buf = load_q[0];
  assign buf_held = out_valid_q && !out_dead_q && (out_buf_q == load_buf);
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

  // A killed CTA's target is read ahead of the head, once its line has had
  // its last beat, and answered without data. The head skips the targets
  // already answered, and a head with none left is popped without a read.
  assign sv_mshr_head_idx_m = idx_q[head_q];
  assign remain = TARGETS'((1 << mshr_sv_count_m) - 1) & ~mshr_sv_done_m;

  always_comb begin
    first_slot = '0;
    for (int slot = TARGETS - 1; slot >= 0; slot--) begin
      if (remain[slot]) first_slot = SLOT_W'(slot);
    end
  end

  assign out_accept = out_valid_q && sv_rsp_ready_m;
  assign out_free = !out_valid_q || out_accept;
  assign dead_issue = mshr_sv_dead_valid_m && out_free;
  assign tgt_issue = (ahead_q != 2'd0) && out_free && !dead_issue && (remain != '0);
  assign last_tgt = (remain & (remain - TARGETS'(1))) == '0;
  assign pop = (ahead_q != 2'd0) && ((tgt_issue && last_tgt) || (remain == '0));

  // The MSHR is released with its last target, or alone when none is left,
  // and a response follows its read in the next cycle.
  assign sv_mshr_tgt_rd_m = dead_issue || tgt_issue;
  assign sv_mshr_tgt_dead_m = dead_issue;
  assign sv_mshr_tgt_idx_m = dead_issue ? mshr_sv_dead_idx_m : idx_q[head_q];
  assign sv_mshr_tgt_slot_m = dead_issue ? mshr_sv_dead_slot_m : first_slot;
  assign sv_mshr_release_m = pop;
  assign sv_mshr_release_idx_m = idx_q[head_q];

  assign sv_rsp_valid_m = out_valid_q;
  assign sv_rsp_tgt_m = mshr_sv_tgt_m;
  assign sv_rsp_data_m = out_dead_q ? '0 : buffer_q[out_buf_q];
  assign sv_rsp_err_m = out_err_q;
  assign sv_rsp_decerr_m = out_decerr_q;
  assign sv_rsp_dead_m = out_dead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_buf_q    <= 1'b0;
      out_err_q    <= 1'b0;
      out_decerr_q <= 1'b0;
      out_dead_q   <= 1'b0;
    end else begin
      if (sv_mshr_tgt_rd_m) out_valid_q <= 1'b1;
      else if (out_accept) out_valid_q <= 1'b0;
      if (sv_mshr_tgt_rd_m) begin
        out_buf_q    <= head_q[0];
        out_err_q    <= mshr_sv_err_m;
        out_decerr_q <= mshr_sv_decerr_m;
        out_dead_q   <= dead_issue;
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
