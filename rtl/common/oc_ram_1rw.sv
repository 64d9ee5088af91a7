// ============================================================================
// oc_ram_1rw.sv : single-port RAM wrapper over fakeram7 macros
// ============================================================================

module oc_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              req_en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  // ---- macro tiling ----
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned MACRO_W = (WIDTH % 256 == 0) ? 256 : 32;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_W;

  logic [ROW_SEL_W-1:0]            row_sel;
  logic [ROW_SEL_W-1:0]            row_sel_q;
  logic [    PAD_W-1:0]            wr_data_pad;
  logic [     ROWS-1:0][PAD_W-1:0] rd_data_row;

  if (ROWS > 1) begin : g_row_sel
    assign row_sel = addr[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign row_sel = '0;
  end

  if (PAD_W > WIDTH) begin : g_pad
    assign wr_data_pad = {{(PAD_W - WIDTH){1'b0}}, wr_data};
  end else begin : g_exact
    assign wr_data_pad = wr_data;
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (MACRO_W == 256) begin : g_wide
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .rd_out (rd_data_row[row][col*MACRO_W+:MACRO_W]),
            .we_in  (wr_en),
            .ce_in  (req_en && (row_sel == ROW_SEL_W'(row))),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in  (wr_data_pad[col*MACRO_W+:MACRO_W])
        );
      end else begin : g_narrow
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .rd_out (rd_data_row[row][col*MACRO_W+:MACRO_W]),
            .we_in  (wr_en),
            .ce_in  (req_en && (row_sel == ROW_SEL_W'(row))),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in  (wr_data_pad[col*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  // ---- read row select ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_sel_q <= '0;
    else if (req_en && !wr_en) row_sel_q <= row_sel;
  end

  assign rd_data = rd_data_row[row_sel_q][WIDTH-1:0];

endmodule
