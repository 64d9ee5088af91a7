// ============================================================================
// oc_lsu_atom_slice.sv : global atomic lanes and line words of one slice
// ============================================================================

module oc_lsu_atom_slice
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned FIRST = 0  // first lane and first line word of the slice
) (
    input logic clk,

    // waiting entries
    input  oc_lsu_atom_lane_t [LSU_ATOM_SLICE_LANES-1:0]                   co_at_lane_m3,
    input  logic                                                           queue_load,
    input  logic              [      LSU_ATOM_QUEUE-1:0][LSU_ATOM_QUEUE:0] queue_src,
    input  logic                                                           take,
    output oc_lsu_atom_lane_t [LSU_ATOM_SLICE_LANES-1:0]                   instr_lane_q,

    // lane-order application over every lane of the instruction
    input  oc_atom_e                                               instr_atom,
    input  logic                                                   instr_atom_unsigned,
    input  oc_lsu_wofs_t                                           instr_wofs,
    input  oc_warp_data_t                                          instr_data,
    input  oc_warp_data_t                                          instr_cmp,
    input  oc_lane_mask_t                                          calc_q,
    input  logic                                                   calc_en,
    output logic          [LSU_ATOM_SLICE_LANES-1:0][OC_LANES-1:0] word_leader,
    output logic          [LSU_ATOM_SLICE_LANES-1:0]               word_busy,

    // line words of the slice
    input  logic                                           read_done,
    input  logic [LSU_ATOM_SLICE_LANES-1:0][OC_WORD_W-1:0] read_words,
    output logic [LSU_ATOM_SLICE_LANES-1:0][OC_WORD_W-1:0] words_q,

    // old value of each lane of the slice
    input  logic [LSU_ATOM_SLICE_LANES-1:0]                step_lanes,
    input  logic [       OC_LINE_WORDS-1:0][OC_WORD_W-1:0] line_words_q,
    output logic [LSU_ATOM_SLICE_LANES-1:0][OC_WORD_W-1:0] old_q,

    // line index tests of the slice's lanes
    input  logic [           LSU_KEY_W-1:0]                           leader_key,
    input  logic [           LSU_KEY_W-1:0]                           instr_offset_key,
    input  logic [      LSU_ATOM_QUEUE-1:0][           LSU_KEY_W-1:0] queue_offset_key,
    output logic [LSU_ATOM_SLICE_LANES-1:0]                           leader_hit,
    output logic [LSU_ATOM_SLICE_LANES-1:0]                           instr_hit,
    output logic [      LSU_ATOM_QUEUE-1:0][LSU_ATOM_SLICE_LANES-1:0] queue_hit
);

  localparam int unsigned LANES = LSU_ATOM_SLICE_LANES;

  // ==========================================================================
  // Lane payload of the waiting entries and the instruction
  // ==========================================================================

  oc_lsu_atom_lane_t [LSU_ATOM_QUEUE-1:0][LANES-1:0] queue_lane_q;
  oc_lsu_atom_lane_t [LSU_ATOM_QUEUE-1:0][LANES-1:0] queue_lane_next;

  always_comb begin
    queue_lane_next = queue_lane_q;
    for (int slot = 0; slot < LSU_ATOM_QUEUE; slot++) begin
      for (int source = 0; source < LSU_ATOM_QUEUE; source++) begin
        if (queue_src[slot][source]) queue_lane_next[slot] = queue_lane_q[source];
      end
      if (queue_src[slot][LSU_ATOM_QUEUE]) queue_lane_next[slot] = co_at_lane_m3;
    end
  end

  // Payload is read only while its valid bit is set.
  always_ff @(posedge clk) begin
    if (queue_load) queue_lane_q <= queue_lane_next;
    if (take) instr_lane_q <= queue_lane_q[0];
  end

  // ==========================================================================
  // Lane-order application, the lowest waiting lane of each word
  // ==========================================================================

  logic [LANES-1:0][ OC_LANES-1:0] in_word;
  logic [LANES-1:0][OC_WORD_W-1:0] word_value;
  logic [LANES-1:0][OC_WORD_W-1:0] word_compare;
  logic [LANES-1:0][OC_WORD_W-1:0] word_new;

  always_comb begin
    for (int word = 0; word < LANES; word++) begin
      for (int lane = 0; lane < OC_LANES; lane++) begin
        in_word[word][lane] = calc_q[lane] && (instr_wofs[lane] == LSU_WOFS_W'(FIRST + word));
      end
      word_leader[word]  = oc_lsu_first_one(in_word[word]);
      word_busy[word]    = in_word[word] != '0;
      word_value[word]   = '0;
      word_compare[word] = '0;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        word_value[word] |= word_leader[word][lane] ? instr_data[lane] : '0;
        word_compare[word] |= word_leader[word][lane] ? instr_cmp[lane] : '0;
      end
      word_new[word] = oc_lsu_atom_op(instr_atom, instr_atom_unsigned, words_q[word],
                                      word_value[word], word_compare[word]);
    end
  end

  // Read data and new words are loaded in different states.
  always_ff @(posedge clk) begin
    if (read_done) words_q <= read_words;
    if (calc_en) begin
      for (int word = 0; word < LANES; word++) begin
        if (word_busy[word]) words_q[word] <= word_new[word];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (step_lanes[lane]) old_q[lane] <= line_words_q[instr_lane_q[lane].wofs];
      end
    end
  end

  // ==========================================================================
  // Line index tests
  // ==========================================================================

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      leader_hit[lane] = instr_lane_q[lane].key == leader_key;
      instr_hit[lane]  = instr_lane_q[lane].key == instr_offset_key;
      for (int entry = 0; entry < LSU_ATOM_QUEUE; entry++) begin
        queue_hit[entry][lane] = queue_lane_q[entry][lane].key == queue_offset_key[entry];
      end
    end
  end

endmodule
