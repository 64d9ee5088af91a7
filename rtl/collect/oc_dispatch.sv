// ============================================================================
// oc_dispatch.sv : collector dispatch to the execution units
// ============================================================================

module oc_dispatch
  import oc_pkg::*;
  import oc_collect_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [OC_CTA_SLOTS-1:0] lc_all_kill_l,

    // allocation order
    input logic                 alloc_valid_i,
    input logic [CU_UNIT_W-1:0] alloc_unit_i,

    // collector units
    input  logic          [    CU_UNITS-1:0]               cu_busy_q,
    input  logic          [    CU_UNITS-1:0]               cu_ready_c,
    input  oc_issue_t     [    CU_UNITS-1:0]               cu_issue_q,
    input  oc_warp_data_t [    CU_UNITS-1:0][CU_SLOTS-1:0] cu_operand_q,
    input  logic          [CU_ALU_UNITS-1:0]               alu_ready_d,
    input  logic          [CU_ALU_UNITS-1:0]               alu_landing_q,
    output logic          [    CU_UNITS-1:0]               cu_finish_c,
    output logic          [CU_ALU_UNITS-1:0]               alu_first_next_c,

    // execution units
    output logic        co_alu_req_valid_c,
    output oc_alu_req_t co_alu_req_c,
    output logic        co_sfu_req_valid_c,
    output oc_sfu_req_t co_sfu_req_c,
    input  logic        sfu_co_req_ready_c,
    output logic        co_var_req_valid_c,
    output oc_var_req_t co_var_req_c,
    input  logic        var_co_req_ready_c,
    output logic        co_lsu_req_valid_c,
    output oc_lsu_req_t co_lsu_req_c,
    output logic        co_lsu_req_killed_c,
    input  logic        lsu_co_req_ready_c
);

  logic          [       CU_ALU_W-1:0] alu_sel_c;
  logic                                alu_half_c;
  logic                                lsu_sel_c;
  logic          [                2:0] var_chunk_q;
  logic                                var_pair_c;
  oc_half_data_t [CU_NARROW_SLOTS-1:0] alu_word_c;
  oc_warp_data_t [CU_NARROW_SLOTS-1:0] lsu_word_c;
  oc_var_words_t [CU_NARROW_SLOTS-1:0] var_word_c;

  // ==========================================================================
  // Picks, chunk counts and requests
  // ==========================================================================

  oc_dispatch_ctrl u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .lc_all_kill_l      (lc_all_kill_l),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_unit_i       (alloc_unit_i),
      .cu_busy_q          (cu_busy_q),
      .cu_ready_c         (cu_ready_c),
      .cu_issue_q         (cu_issue_q),
      .sfu_operand_q      (cu_operand_q[CU_SFU_UNIT][SLOT_A]),
      .alu_ready_d        (alu_ready_d),
      .alu_landing_q      (alu_landing_q),
      .cu_finish_c        (cu_finish_c),
      .alu_first_next_c   (alu_first_next_c),
      .alu_sel_c          (alu_sel_c),
      .alu_half_c         (alu_half_c),
      .lsu_sel_c          (lsu_sel_c),
      .var_chunk_q        (var_chunk_q),
      .var_pair_c         (var_pair_c),
      .alu_word_c         (alu_word_c),
      .lsu_word_c         (lsu_word_c),
      .var_word_c         (var_word_c),
      .co_alu_req_valid_c (co_alu_req_valid_c),
      .co_alu_req_c       (co_alu_req_c),
      .co_sfu_req_valid_c (co_sfu_req_valid_c),
      .co_sfu_req_c       (co_sfu_req_c),
      .sfu_co_req_ready_c (sfu_co_req_ready_c),
      .co_var_req_valid_c (co_var_req_valid_c),
      .co_var_req_c       (co_var_req_c),
      .var_co_req_ready_c (var_co_req_ready_c),
      .co_lsu_req_valid_c (co_lsu_req_valid_c),
      .co_lsu_req_c       (co_lsu_req_c),
      .co_lsu_req_killed_c(co_lsu_req_killed_c),
      .lsu_co_req_ready_c (lsu_co_req_ready_c)
  );

  // ==========================================================================
  // Operand words, one slice per source slot
  // ==========================================================================

  for (genvar slot = 0; slot < CU_NARROW_SLOTS; slot++) begin : g_slice
    oc_warp_data_t [CU_ALU_UNITS-1:0] alu_operand_q;
    oc_warp_data_t [             1:0] lsu_operand_q;

    for (genvar unit = 0; unit < CU_ALU_UNITS; unit++) begin : g_alu
      assign alu_operand_q[unit] = cu_operand_q[CU_ALU_BASE+unit][slot];
    end
    for (genvar unit = 0; unit < 2; unit++) begin : g_lsu
      assign lsu_operand_q[unit] = cu_operand_q[CU_LSU_BASE+unit][slot];
    end

    oc_dispatch_slice u_slice (
        .alu_sel_c       (alu_sel_c),
        .alu_half_c      (alu_half_c),
        .lsu_sel_c       (lsu_sel_c),
        .var_chunk_c     (var_chunk_q),
        .var_pair_c      (var_pair_c),
        .alu_operand_q   (alu_operand_q),
        .lsu_operand_q   (lsu_operand_q),
        .var_operand_q   (cu_operand_q[CU_VAR_UNIT][slot]),
        .var_operand_hi_q(cu_operand_q[CU_VAR_UNIT][slot+SLOT_A_HI]),
        .alu_word_c      (alu_word_c[slot]),
        .lsu_word_c      (lsu_word_c[slot]),
        .var_word_c      (var_word_c[slot])
    );
  end

endmodule
