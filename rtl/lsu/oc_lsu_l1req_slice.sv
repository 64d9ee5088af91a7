// ============================================================================
// oc_lsu_l1req_slice.sv : store words of a line, one group of words
// ============================================================================

module oc_lsu_l1req_slice
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned FIRST_WORD = 0,
    parameter int unsigned WORDS      = 8
) (
    input  logic                                       clk,
    // m4 beat
    input  oc_lane_mask_t                              beat_lanes_m4,
    input  oc_lsu_wofs_t                               beat_wofs_m4,
    input  oc_warp_data_t                              beat_data_m4,
    input  logic                                       beat_store_m4,
    input  logic                                       move_m4,
    // L1 request port
    input  logic                                       pick_at,
    input  logic                                       pick_kp,
    input  logic                                       pick_m4,
    input  logic          [  WORDS-1:0][OC_WORD_W-1:0] at_data,
    input  logic          [WORDS*4-1:0]                at_byte_en,
    output logic          [  WORDS-1:0][OC_WORD_W-1:0] lsu_l1_data_m1,
    output logic          [WORDS*4-1:0]                lsu_l1_byte_en_m1
);

  // ==========================================================================
  // m4: words of the line
  // ==========================================================================

  logic [  WORDS-1:0][ OC_LANES-1:0] word_lanes_m4;
  logic [  WORDS-1:0][ OC_LANES-1:0] word_writer_m4;
  logic [  WORDS-1:0]                word_en_m4;
  logic [  WORDS-1:0][OC_WORD_W-1:0] word_data_m4;
  logic [WORDS*4-1:0]                byte_en_m4;

  // Lanes storing to one word: the highest lane's data is written, as if the
  // lanes stored one after another in lane order.
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < OC_LANES; lane++) begin
        word_lanes_m4[word][lane] = beat_lanes_m4[lane] &&
                                    (beat_wofs_m4[lane] == LSU_WOFS_W'(FIRST_WORD + word));
      end
      word_en_m4[word]     = word_lanes_m4[word] != '0;
      word_writer_m4[word] = oc_lsu_last_one(word_lanes_m4[word]);
      word_data_m4[word]   = '0;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        word_data_m4[word] |= word_writer_m4[word][lane] ? beat_data_m4[lane] : '0;
      end
      byte_en_m4[word*4+:4] = {4{word_en_m4[word] && beat_store_m4}};
    end
  end

  // ==========================================================================
  // m5 register and the port
  // ==========================================================================

  logic [  WORDS-1:0][OC_WORD_W-1:0] data_m5_q;
  logic [WORDS*4-1:0]                byte_en_m5_q;

  // Payload is read only while the request port holds a request.
  always_ff @(posedge clk) begin
    if (move_m4) begin
      data_m5_q    <= word_data_m4;
      byte_en_m5_q <= byte_en_m4;
    end
  end

  // A kept line carries neither data nor byte enables.
  always_comb begin
    if (pick_at) begin
      lsu_l1_data_m1    = at_data;
      lsu_l1_byte_en_m1 = at_byte_en;
    end else if (pick_kp) begin
      lsu_l1_data_m1    = '0;
      lsu_l1_byte_en_m1 = '0;
    end else if (pick_m4) begin
      lsu_l1_data_m1    = word_data_m4;
      lsu_l1_byte_en_m1 = byte_en_m4;
    end else begin
      lsu_l1_data_m1    = data_m5_q;
      lsu_l1_byte_en_m1 = byte_en_m5_q;
    end
  end

endmodule
