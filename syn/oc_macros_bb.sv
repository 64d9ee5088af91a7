// ============================================================================
// oc_macros_bb.sv : black-box port lists of the ASAP7 RAM macros
// ============================================================================

(* blackbox *)
module fakeram7_256x256 (
    input  logic           clk,
    output logic [256-1:0] rd_out,
    input  logic           we_in,
    input  logic           ce_in,
    input  logic [  8-1:0] addr_in,
    input  logic [256-1:0] wd_in
);
endmodule

(* blackbox *)
module fakeram7_256x32 (
    input  logic          clk,
    output logic [32-1:0] rd_out,
    input  logic          we_in,
    input  logic          ce_in,
    input  logic [ 8-1:0] addr_in,
    input  logic [32-1:0] wd_in
);
endmodule

(* blackbox *)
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
endmodule

(* blackbox *)
module fakeregfile_64x64 (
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
endmodule
