// ============================================================================
// fakeregfile_64x64.sv : proof model of the macro, low rows only
// ============================================================================

// The proof reads this model in place of the simulation model. It keeps the
// low ROWS rows that the proof size addresses and fails on any other row, so
// the solver does not carry the 60 rows that no warp can reach.
module fakeregfile_64x64 #(
    parameter int unsigned ROWS = 4
) (
    input  logic          rclk,
    input  logic          wclk,
    output logic [64-1:0] rdata_out,
    input  logic          wen_in,
    input  logic          ren_in,
    input  logic [ 6-1:0] raddr_in,
    input  logic [ 6-1:0] waddr_in,
    input  logic [64-1:0] wdata_in,
    input  logic [64-1:0] wmask_in
);

  localparam int unsigned ROW_W = $clog2(ROWS);

  logic [64-1:0] mem[ROWS];

  always_comb begin
    if (wen_in) a_write_row : assert (32'(waddr_in) < ROWS);
    if (ren_in) a_read_row : assert (32'(raddr_in) < ROWS);
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in[ROW_W-1:0]] <= (mem[waddr_in[ROW_W-1:0]] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in[ROW_W-1:0]];
  end

endmodule
