// ============================================================================
// oc_gls_reset_tb.sv : netlist reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module oc_gls_reset_tb;

  // Port widths of oc_sm. Icarus cannot read oc_pkg, so they are repeated
  // here, and the make target fails on any port width warning.
  localparam int AXIS_DATA_W = 64;
  localparam int AXI_ID_W = 8;
  localparam int AXI_ADDR_W = 48;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 64;
  localparam int NUM_CONTROLS = 10;

  // ==========================================================================
  // Clock, reset and idle inputs
  // ==========================================================================

  reg clk = 1'b0;
  reg rst_n;
  always #1.25 clk = ~clk;

  wire                   s_axis_cta_tready;
  wire                   m_axis_done_tvalid;
  wire [AXIS_DATA_W-1:0] m_axis_done_tdata;

  wire                   m_axi_awvalid;
  wire [   AXI_ID_W-1:0] m_axi_awid;
  wire [ AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [            7:0] m_axi_awlen;
  wire [            2:0] m_axi_awsize;
  wire [            1:0] m_axi_awburst;
  wire                   m_axi_awlock;
  wire [            3:0] m_axi_awcache;
  wire [            2:0] m_axi_awprot;
  wire                   m_axi_wvalid;
  wire [ AXI_DATA_W-1:0] m_axi_wdata;
  wire [ AXI_STRB_W-1:0] m_axi_wstrb;
  wire                   m_axi_wlast;
  wire                   m_axi_bready;
  wire                   m_axi_arvalid;
  wire [   AXI_ID_W-1:0] m_axi_arid;
  wire [ AXI_ADDR_W-1:0] m_axi_araddr;
  wire [            7:0] m_axi_arlen;
  wire [            2:0] m_axi_arsize;
  wire [            1:0] m_axi_arburst;
  wire                   m_axi_arlock;
  wire [            3:0] m_axi_arcache;
  wire [            2:0] m_axi_arprot;
  wire                   m_axi_rready;

  wire                   s_apb_pready;
  wire [ APB_DATA_W-1:0] s_apb_prdata;
  wire                   s_apb_pslverr;
  wire                   irq;

  oc_sm u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_cta_tvalid (1'b0),
      .s_axis_cta_tready (s_axis_cta_tready),
      .s_axis_cta_tdata  ({AXIS_DATA_W{1'b0}}),
      .s_axis_cta_tlast  (1'b0),
      .m_axis_done_tvalid(m_axis_done_tvalid),
      .m_axis_done_tready(1'b1),
      .m_axis_done_tdata (m_axis_done_tdata),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (1'b1),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (1'b1),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (1'b0),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         ({AXI_ID_W{1'b0}}),
      .m_axi_bresp       (2'b00),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (1'b1),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_rvalid      (1'b0),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         ({AXI_ID_W{1'b0}}),
      .m_axi_rdata       ({AXI_DATA_W{1'b0}}),
      .m_axi_rresp       (2'b00),
      .m_axi_rlast       (1'b0),
      .s_apb_psel        (1'b0),
      .s_apb_penable     (1'b0),
      .s_apb_pwrite      (1'b0),
      .s_apb_paddr       ({APB_ADDR_W{1'b0}}),
      .s_apb_pwdata      ({APB_DATA_W{1'b0}}),
      .s_apb_pstrb       (4'h0),
      .s_apb_pprot       (3'b000),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  wire [NUM_CONTROLS-1:0] controls = {
    s_axis_cta_tready,
    m_axis_done_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  task automatic report_controls(input integer cycle);
    $display("cycle %0d after reset: s_axis_cta_tready=%b m_axis_done_tvalid=%b m_axi_awvalid=%b",
             cycle, s_axis_cta_tready, m_axis_done_tvalid, m_axi_awvalid);
    $display("  m_axi_wvalid=%b m_axi_bready=%b m_axi_arvalid=%b m_axi_rready=%b", m_axi_wvalid,
             m_axi_bready, m_axi_arvalid, m_axi_rready);
    $display("  s_apb_pready=%b s_apb_pslverr=%b irq=%b", s_apb_pready, s_apb_pslverr, irq);
  endtask

  // Flops, macro outputs and the reset input start unknown. Reset is held
  // for RESET_CYCLES with every input idle, then every control output is
  // sampled on each of the next CHECK_CYCLES cycles.
  integer errors = 0;
  initial begin
    #0.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ((^controls) === 1'bx) begin
        errors = errors + 1;
        report_controls(cycle);
      end
    end
    report_controls(CHECK_CYCLES);
    if (errors == 0) $display("PASS: every control output known after reset");
    else $display("FAIL: a control output unknown in %0d of %0d cycles", errors, CHECK_CYCLES);
    $finish;
  end

endmodule
