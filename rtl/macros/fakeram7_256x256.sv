// ============================================================================
// fakeram7_256x256.sv : simulation model of the ASAP7 fakeram7_256x256 macro
// ============================================================================

// Single port, no write mask, registered read data. Read data holds its
// value on a write cycle and while ce_in is low.
module fakeram7_256x256 (
    input  logic           clk,
    output logic [256-1:0] rd_out,
    input  logic           we_in,
    input  logic           ce_in,
    input  logic [  8-1:0] addr_in,
    input  logic [256-1:0] wd_in
);

  logic [256-1:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule
