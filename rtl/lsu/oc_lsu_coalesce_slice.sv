// ============================================================================
// oc_lsu_coalesce_slice.sv : shared banks and atomic lanes of one slice
// ============================================================================

module oc_lsu_coalesce_slice
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned FIRST = 0  // first lane and first shared bank of the slice
) (
    input logic clk,

    // m3 instruction
    // The slice reads the lane fields of its own lanes and the bank fields of
    // every lane.
    // verilator lint_off UNUSEDSIGNAL
    input oc_lsu_chk_t   instr_m3_q,
    // verilator lint_on UNUSEDSIGNAL
    input oc_lane_mask_t remain_m3_q,

    // shared pass, banks of the slice
    output logic          [LSU_CO_SLICE_LANES-1:0]                     bank_en,
    output logic          [LSU_CO_SLICE_LANES-1:0][OC_ARRAY_ROW_W-1:0] bank_row,
    output oc_lane_mask_t                                              bank_leaders,

    // shared pass, lanes of the slice on the row of their bank
    input  oc_lsu_rows_t                          all_bank_row,
    output logic         [LSU_CO_SLICE_LANES-1:0] pass_lanes,

    // new words of the slice's lanes
    input  logic                                         atom_data_m3,
    input  logic [LSU_CO_SLICE_LANES-1:0][OC_WORD_W-1:0] ret_co_old_m5,
    output logic [LSU_CO_SLICE_LANES-1:0][OC_WORD_W-1:0] atom_new_q
);

  localparam int unsigned LANES = LSU_CO_SLICE_LANES;
  localparam int unsigned LAST = FIRST + LANES - 1;

  // ==========================================================================
  // Shared pass: one row per bank, the lowest remaining lane's row
  // ==========================================================================

  logic [LAST:FIRST][      OC_LANES-1:0] in_bank_m3;
  logic [LAST:FIRST][      OC_LANES-1:0] bank_leader_m3;
  logic [LAST:FIRST]                     bank_en_m3;
  logic [LAST:FIRST][OC_ARRAY_ROW_W-1:0] bank_row_m3;

  always_comb begin
    bank_leaders = '0;
    for (int bank = FIRST; bank <= LAST; bank++) begin
      for (int lane = 0; lane < OC_LANES; lane++) begin
        in_bank_m3[bank][lane] = remain_m3_q[lane] && (instr_m3_q.wofs[lane] == LSU_WOFS_W'(bank));
      end
      bank_leader_m3[bank] = oc_lsu_first_one(in_bank_m3[bank]);
      bank_en_m3[bank]     = in_bank_m3[bank] != '0;
      bank_row_m3[bank]    = '0;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        bank_row_m3[bank] |= bank_leader_m3[bank][lane] ? instr_m3_q.key[lane][OC_ARRAY_ROW_W-1:0] : '0;
      end
      bank_leaders |= bank_leader_m3[bank];
    end
  end

  assign bank_en  = bank_en_m3;
  assign bank_row = bank_row_m3;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pass_lanes[lane] = remain_m3_q[FIRST+lane] &&
                         (instr_m3_q.key[FIRST+lane][OC_ARRAY_ROW_W-1:0] ==
                          all_bank_row[instr_m3_q.wofs[FIRST+lane]]);
    end
  end

  // ==========================================================================
  // New words of the pass lanes; one lane per bank, so no lane shares a word
  // ==========================================================================

  logic [LANES-1:0][OC_WORD_W-1:0] atom_new_m3;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      atom_new_m3[lane] = oc_lsu_atom_op(
        instr_m3_q.atom,
        instr_m3_q.atom_unsigned,
        ret_co_old_m5[lane],
        instr_m3_q.data[FIRST+lane],
        instr_m3_q.cmp[FIRST+lane]
      );
    end
  end

  // Written before the write pass reads it.
  always_ff @(posedge clk) begin
    if (atom_data_m3) atom_new_q <= atom_new_m3;
  end

endmodule
