// ============================================================================
// oc_lsu_return_slice.sv : load return lanes of one slice
// ============================================================================

module oc_lsu_return_slice
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned FIRST        = 0   // first lane and first line word of the slice
) (
    input logic clk,
    input logic rst_n,

    // m4: line words of the slice into the response register
    input  logic                                          accept_m4,
    input  logic                                          at_m4,
    input  logic [LSU_RET_SLICE_LANES-1:0][OC_WORD_W-1:0] l1_words_m4,
    input  logic [LSU_RET_SLICE_LANES-1:0][OC_WORD_W-1:0] at_words_m4,
    output logic [LSU_RET_SLICE_LANES-1:0][OC_WORD_W-1:0] words_m5_q,

    // m5: lane extraction and buffer write
    input  logic                                           direct_m5_q,
    input  logic [      OC_LINE_WORDS-1:0][ OC_WORD_W-1:0] line_words_m5,
    input  logic [LSU_RET_SLICE_LANES-1:0][LSU_WOFS_W-1:0] wofs_m5,
    output logic [LSU_RET_SLICE_LANES-1:0][ OC_WORD_W-1:0] lane_data_m5,
    input  logic                                           write_m5,
    input  logic [           OC_LDT_W-1:0]                 idx_m5_q,
    input  logic [LSU_RET_SLICE_LANES-1:0]                 lane_mask_m5,

    // lanes held per load-table entry
    input  logic [OC_LDT_ENTRIES-1:0]                          ret_ldt_free_m6,
    output logic [OC_LDT_ENTRIES-1:0][LSU_RET_SLICE_LANES-1:0] have_q,
    // A kept entry has no row, and its lanes are never read.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  NUM_SUBCORES-1:0][           OC_LDT_W-1:0] pick_idx_m6,
    // verilator lint_on UNUSEDSIGNAL
    output logic [  NUM_SUBCORES-1:0][LSU_RET_SLICE_LANES-1:0] pick_have_m6,

    // m6: buffer read, m7: return data queues
    input  logic                                                            read_m6,
    // Only live entries are read.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [    OC_LDT_W-1:0]                                         read_idx_m6,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [NUM_SUBCORES-1:0]                                         data_m7_q,
    input  logic [NUM_SUBCORES-1:0]                                         out_push,
    input  logic [NUM_SUBCORES-1:0]                                         out_pop,
    output logic [NUM_SUBCORES-1:0][LSU_RET_SLICE_LANES-1:0][OC_WORD_W-1:0] out_data
);

  localparam int unsigned LANES = LSU_RET_SLICE_LANES;
  localparam int unsigned DATA_W = LANES * OC_WORD_W;

  typedef logic [LANES-1:0][OC_WORD_W-1:0] lane_words_t;

  // ==========================================================================
  // m5 response words
  // ==========================================================================

  // Payload is read only while the response register is valid.
  always_ff @(posedge clk) begin
    if (accept_m4) words_m5_q <= at_m4 ? at_words_m4 : l1_words_m4;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_data_m5[lane] = direct_m5_q ? line_words_m5[FIRST+lane] : line_words_m5[wofs_m5[lane]];
    end
  end

  // ==========================================================================
  // Return buffer columns of the slice
  // ==========================================================================

  logic [DATA_W-1:0] write_mask_m5;
  logic [DATA_W-1:0] read_data_m7;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      write_mask_m5[lane*OC_WORD_W+:OC_WORD_W] = {OC_WORD_W{lane_mask_m5[lane]}};
    end
  end

  oc_ram_1r1w #(
      .DEPTH(OC_LDT_ENTRIES),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_m6),
      .rd_addr(read_idx_m6[LSU_LDT_LIVE_W-1:0]),
      .rd_data(read_data_m7),
      .wr_en  (write_m5),
      .wr_addr(idx_m5_q[LSU_LDT_LIVE_W-1:0]),
      .wr_data(lane_data_m5),
      .wr_mask(write_mask_m5)
  );

  // ---- lanes written per entry ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_q <= '0;
    end else begin
      for (int entry = 0; entry < OC_LDT_ENTRIES; entry++) begin
        if (ret_ldt_free_m6[entry]) have_q[entry] <= '0;
        else if (write_m5 && (idx_m5_q == OC_LDT_W'(entry)))
          have_q[entry] <= have_q[entry] | lane_mask_m5;
      end
    end
  end

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_pick
    assign pick_have_m6[sc] = have_q[pick_idx_m6[sc][LSU_LDT_LIVE_W-1:0]];
  end

  // ==========================================================================
  // Return data queues, in step with the control part's queues
  // ==========================================================================

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_queue
    lane_words_t data_in;

    assign data_in = data_m7_q[sc] ? read_data_m7 : '0;

    // The control part's queue of the same pushes and pops holds the
    // handshakes.
    // verilator lint_off PINCONNECTEMPTY
    oc_fifo #(
        .T    (lane_words_t),
        .DEPTH(LSU_RET_DEPTH)
    ) u_data_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push[sc]),
        .in_ready (),
        .in_data  (data_in),
        .out_valid(),
        .out_ready(out_pop[sc]),
        .out_data (out_data[sc]),
        .count    ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

endmodule
