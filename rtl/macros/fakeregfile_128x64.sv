// ============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 fakeregfile_128x64 macro
// ============================================================================

// One read port and one write port with a per-bit write mask. Read data is
// registered; a read of the row being written returns the old contents.
module fakeregfile_128x64 (
    input  logic          rclk,
    input  logic          wclk,
    output logic [64-1:0] rdata_out,
    input  logic          wen_in,
    input  logic          ren_in,
    input  logic [ 7-1:0] raddr_in,
    input  logic [ 7-1:0] waddr_in,
    input  logic [64-1:0] wdata_in,
    input  logic [64-1:0] wmask_in
);

  logic [64-1:0] mem[128];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
