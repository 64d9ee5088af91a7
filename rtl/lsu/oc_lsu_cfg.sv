// ============================================================================
// oc_lsu_cfg.sv : per-CTA window and shared-memory tables
// ============================================================================

module oc_lsu_cfg
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        lc_all_cta_cfg_valid_l,
    input  oc_cta_t     lc_all_cta_cfg_slot_l,
    // The row count is the launch unit's allocation, not an access limit.
    // verilator lint_off UNUSEDSIGNAL
    input  oc_cta_cfg_t lc_all_cta_cfg_l,
    // verilator lint_on UNUSEDSIGNAL
    input  oc_cta_t     agu_cfg_cta_m1,
    input  oc_space_e   agu_cfg_space_m1,
    output oc_lsu_win_t cfg_agu_win_m1
);

  // ==========================================================================
  // Tables, one entry per CTA slot
  // ==========================================================================

  // Limits and permissions, bases and shared-memory fields sit in separate
  // arrays so each stays below the RAM-wrapper threshold.
  logic          [ OC_CTA_SLOTS-1:0][     LSU_NUM_WIN-1:0][OC_WIN_SIZE_W-1:0] limit_q;
  logic          [ OC_CTA_SLOTS-1:0][     LSU_NUM_WIN-1:0]                    limit_ok_q;
  logic          [ OC_CTA_SLOTS-1:0][     LSU_NUM_WIN-1:0]                    read_q;
  logic          [ OC_CTA_SLOTS-1:0][     LSU_NUM_WIN-1:0]                    write_q;
  oc_line_addr_t [ OC_CTA_SLOTS-1:0][     LSU_NUM_WIN-1:0]                    base_q;
  logic          [ OC_CTA_SLOTS-1:0][LSU_SMEM_LIMIT_W-1:0]                    smem_limit_q;
  logic          [ OC_CTA_SLOTS-1:0]                                          smem_ok_q;
  logic          [ OC_CTA_SLOTS-1:0][   OC_SMEM_ROW_W-1:0]                    smem_row_base_q;

  // ---- next entry from the descriptor ----
  logic          [  LSU_NUM_WIN-1:0][   OC_WIN_SIZE_W-1:0]                    limit_d;
  logic          [  LSU_NUM_WIN-1:0]                                          limit_ok_d;
  logic          [  LSU_NUM_WIN-1:0]                                          read_d;
  logic          [  LSU_NUM_WIN-1:0]                                          write_d;
  oc_line_addr_t [  LSU_NUM_WIN-1:0]                                          base_d;
  logic          [OC_WIN_SIZE_W-1:0]                                          stack_size;

  // The stack region covers the largest CTA (32 warps); the per-warp bound is
  // the SIMT stack's own check.
  assign stack_size = OC_WIN_SIZE_W'({lc_all_cta_cfg_l.desc.stack_bytes, 5'b0});

  always_comb begin
    for (int win = 0; win < OC_NUM_GWIN; win++) begin
      limit_d[win]    = lc_all_cta_cfg_l.desc.gwin[win].size - LSU_WORD_BYTES;
      limit_ok_d[win] = lc_all_cta_cfg_l.desc.gwin[win].size >= LSU_WORD_BYTES;
      read_d[win]     = lc_all_cta_cfg_l.desc.gwin[win].read;
      write_d[win]    = lc_all_cta_cfg_l.desc.gwin[win].write;
      base_d[win]     = lc_all_cta_cfg_l.desc.gwin[win].base[OC_ADDR_W-1:OC_LINE_OFS_W];
    end
    limit_d[LSU_NUM_WIN-1]    = stack_size - LSU_WORD_BYTES;
    limit_ok_d[LSU_NUM_WIN-1] = stack_size >= LSU_WORD_BYTES;
    read_d[LSU_NUM_WIN-1]     = 1'b1;
    write_d[LSU_NUM_WIN-1]    = 1'b1;
    base_d[LSU_NUM_WIN-1]     = lc_all_cta_cfg_l.desc.stack_base[OC_ADDR_W-1:OC_LINE_OFS_W];
  end

  // ---- table write at admission ----
  // Only limit_ok, smem_ok and the permissions gate an access, so only those
  // are reset; the wide fields are written before a CTA can use its slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_ok_q <= '0;
      read_q     <= '0;
      write_q    <= '0;
      smem_ok_q  <= '0;
    end else if (lc_all_cta_cfg_valid_l) begin
      limit_ok_q[lc_all_cta_cfg_slot_l] <= limit_ok_d;
      read_q[lc_all_cta_cfg_slot_l]     <= read_d;
      write_q[lc_all_cta_cfg_slot_l]    <= write_d;
      smem_ok_q[lc_all_cta_cfg_slot_l]  <= lc_all_cta_cfg_l.desc.smem_bytes >= LSU_SMEM_LIMIT_W'(4);
    end
  end

  always_ff @(posedge clk) begin
    if (lc_all_cta_cfg_valid_l) begin
      limit_q[lc_all_cta_cfg_slot_l] <= limit_d;
      base_q[lc_all_cta_cfg_slot_l] <= base_d;
      smem_limit_q[lc_all_cta_cfg_slot_l]    <= lc_all_cta_cfg_l.desc.smem_bytes - LSU_SMEM_LIMIT_W'(4);
      smem_row_base_q[lc_all_cta_cfg_slot_l] <= lc_all_cta_cfg_l.smem_row_base;
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================

  logic [LSU_WIN_W-1:0] win_m1;

  assign win_m1 = (agu_cfg_space_m1 == OC_SPACE_LOCAL) ? LSU_WIN_STACK : LSU_WIN_W'(agu_cfg_space_m1[1:0]);

  always_comb begin
    cfg_agu_win_m1.global_space  = agu_cfg_space_m1 inside {OC_SPACE_G0, OC_SPACE_G1, OC_SPACE_G2,
                                                            OC_SPACE_G3, OC_SPACE_LOCAL};
    cfg_agu_win_m1.shared_space = agu_cfg_space_m1 == OC_SPACE_SHARED;
    cfg_agu_win_m1.limit = limit_q[agu_cfg_cta_m1][win_m1];
    cfg_agu_win_m1.limit_ok = limit_ok_q[agu_cfg_cta_m1][win_m1];
    cfg_agu_win_m1.read = read_q[agu_cfg_cta_m1][win_m1];
    cfg_agu_win_m1.write = write_q[agu_cfg_cta_m1][win_m1];
    cfg_agu_win_m1.base_line = base_q[agu_cfg_cta_m1][win_m1];
    cfg_agu_win_m1.smem_limit = smem_limit_q[agu_cfg_cta_m1];
    cfg_agu_win_m1.smem_ok = smem_ok_q[agu_cfg_cta_m1];
    cfg_agu_win_m1.smem_row_base = smem_row_base_q[agu_cfg_cta_m1];
  end

endmodule
