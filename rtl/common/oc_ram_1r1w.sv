// ============================================================================
// oc_ram_1r1w.sv : one-read one-write RAM wrapper over fakeregfile macros
// ============================================================================

module oc_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ WIDTH-1:0] wr_mask
);

  // ---- macro tiling ----
  localparam int unsigned MACRO_DEPTH = (DEPTH % 128 == 0) ? 128 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_W;

  logic [ROW_SEL_W-1:0]            rd_row_sel;
  logic [ROW_SEL_W-1:0]            wr_row_sel;
  logic [ROW_SEL_W-1:0]            rd_row_sel_q;
  logic [    PAD_W-1:0]            wr_data_pad;
  logic [    PAD_W-1:0]            wr_mask_pad;
  logic [     ROWS-1:0][PAD_W-1:0] rd_data_row;

  if (ROWS > 1) begin : g_row_sel
    assign rd_row_sel = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    assign wr_row_sel = wr_addr[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign rd_row_sel = '0;
    assign wr_row_sel = '0;
  end

  if (PAD_W > WIDTH) begin : g_pad
    assign wr_data_pad = {{(PAD_W - WIDTH){1'b0}}, wr_data};
    assign wr_mask_pad = {{(PAD_W - WIDTH){1'b0}}, wr_mask};
  end else begin : g_exact
    assign wr_data_pad = wr_data;
    assign wr_mask_pad = wr_mask;
  end

  // The unused rclk/wclk split is kept: both ports run on the core clock.
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (MACRO_DEPTH == 128) begin : g_deep
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(rd_data_row[row][col*MACRO_W+:MACRO_W]),
            .wen_in   (wr_en && (wr_row_sel == ROW_SEL_W'(row))),
            .ren_in   (rd_en && (rd_row_sel == ROW_SEL_W'(row))),
            .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
            .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
            .wdata_in (wr_data_pad[col*MACRO_W+:MACRO_W]),
            .wmask_in (wr_mask_pad[col*MACRO_W+:MACRO_W])
        );
      end else begin : g_shallow
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(rd_data_row[row][col*MACRO_W+:MACRO_W]),
            .wen_in   (wr_en && (wr_row_sel == ROW_SEL_W'(row))),
            .ren_in   (rd_en && (rd_row_sel == ROW_SEL_W'(row))),
            .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
            .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
            .wdata_in (wr_data_pad[col*MACRO_W+:MACRO_W]),
            .wmask_in (wr_mask_pad[col*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  // ---- read row select ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_row_sel_q <= '0;
    else if (rd_en) rd_row_sel_q <= rd_row_sel;
  end

  assign rd_data = rd_data_row[rd_row_sel_q][WIDTH-1:0];

endmodule
