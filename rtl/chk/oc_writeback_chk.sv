// ============================================================================
// oc_writeback_chk.sv : write-back order, bound and release assertions
// ============================================================================

module oc_writeback_chk
  import oc_pkg::*;
(
    // The checker watches whole packets and checks only some fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  alu_wb_rsp_valid_e4,
    input oc_alu_rsp_t                                           alu_wb_rsp_e4,
    input logic                                                  alu_alive_w,
    input logic                                                  alu_hold_valid_q,
    input oc_rf_addr_t                                           alu_hold_loc_q,
    input logic                                                  sfu_wb_rsp_valid_e8,
    input oc_sfu_rsp_t                                           sfu_wb_rsp_e8,
    input logic                                                  wb_sfu_rsp_ready_w,
    input logic                                                  var_wb_rsp_valid_e8,
    input oc_var_rsp_t                                           var_wb_rsp_e8,
    input logic                                                  wb_var_rsp_ready_w,
    input logic                                                  lsu_sc_ld_rsp_valid_m7,
    input oc_ld_rsp_t                                            lsu_sc_ld_rsp_m7,
    input logic                                                  sc_lsu_ld_rsp_ready_w,
    input logic                                                  lc_sc_rf_zero_valid_l,
    input oc_rf_zero_t                                           lc_sc_rf_zero_l,
    input logic                                                  sc_lc_rf_zero_ready_w,
    input logic          [     OC_RF_BANKS-1:0]                  bank_wr_valid_w,
    input logic          [     OC_RF_BANKS-1:0][OC_RF_ROW_W-1:0] bank_wr_row_w,
    input oc_lane_mask_t [     OC_RF_BANKS-1:0]                  bank_wr_mask_w,
    input logic          [     OC_RF_BANKS-1:0]                  wb_rf_wr_valid_w,
    input logic          [     OC_RF_BANKS-1:0][OC_RF_ROW_W-1:0] wb_rf_wr_row_w,
    input oc_lane_mask_t [     OC_RF_BANKS-1:0]                  wb_rf_wr_mask_w,
    input logic          [OC_RELEASE_PORTS-1:0]                  wb_is_release_valid_w,
    input logic                                                  wb_is_pred_wr_valid_w,
    input logic          [                 3:0]                  head_valid_w,
    input logic          [                 3:0]                  head_go_w
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Waits allowed by the write-back bound
  localparam int unsigned HEAD_WAIT_MAX = 7;
  localparam int unsigned PORT_WAIT_MAX = 8;
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned SOURCES = 4;
  localparam int unsigned PORTS = 3;

  logic alu_first_write;
  logic alu_second_write;

  assign alu_first_write  = alu_alive_w && alu_wb_rsp_e4.tag.rd_wr && !alu_wb_rsp_e4.half;
  assign alu_second_write = alu_alive_w && alu_wb_rsp_e4.tag.rd_wr && alu_wb_rsp_e4.half;

  // ---- halves written together ----
  a_alu_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_wb_rsp_valid_e4 && !alu_wb_rsp_e4.half |=>
      alu_wb_rsp_valid_e4 && alu_wb_rsp_e4.half && (alu_wb_rsp_e4.tag == $past(
      alu_wb_rsp_e4.tag
  )));
  a_alu_second_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_second_write |-> alu_hold_valid_q && (alu_hold_loc_q == alu_wb_rsp_e4.tag.rd_loc));
  a_alu_second_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_second_write |->
      bank_wr_valid_w[alu_wb_rsp_e4.tag.rd_loc.bank] &&
      (bank_wr_row_w[alu_wb_rsp_e4.tag.rd_loc.bank] == alu_wb_rsp_e4.tag.rd_loc.row) &&
      (bank_wr_mask_w[alu_wb_rsp_e4.tag.rd_loc.bank] ==
       {alu_wb_rsp_e4.mask, $past(
      alu_first_write
  ) ? $past(
      alu_wb_rsp_e4.mask
  ) : 16'h0}));
  a_alu_first_writes :
  assert property (@(posedge clk) disable iff (!rst_n) alu_first_write |=> bank_wr_valid_w[$past(
      alu_wb_rsp_e4.tag.rd_loc.bank
  )] && (bank_wr_row_w[$past(
      alu_wb_rsp_e4.tag.rd_loc.bank
  )] == $past(
      alu_wb_rsp_e4.tag.rd_loc.row
  )) && (bank_wr_mask_w[$past(
      alu_wb_rsp_e4.tag.rd_loc.bank
  )][15:0] == $past(
      alu_wb_rsp_e4.mask
  )));
  a_alu_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_is_release_valid_w[0] |-> alu_wb_rsp_valid_e4 && alu_wb_rsp_e4.last);
  a_alu_pred :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_is_pred_wr_valid_w |-> alu_wb_rsp_valid_e4 && alu_wb_rsp_e4.tag.pd_wr);
  a_alu_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_wb_rsp_valid_e4 && !alu_alive_w |-> !wb_is_release_valid_w[0] && !wb_is_pred_wr_valid_w);

  // ---- bounded wait of every source ----
  logic [SOURCES-1:0][WAIT_W-1:0] head_wait_q;
  logic [  PORTS-1:0][WAIT_W-1:0] port_wait_q;
  logic [  PORTS-1:0]             port_valid;
  logic [  PORTS-1:0]             port_ready;

  assign port_valid = {lsu_sc_ld_rsp_valid_m7, var_wb_rsp_valid_e8, sfu_wb_rsp_valid_e8};
  assign port_ready = {sc_lsu_ld_rsp_ready_w, wb_var_rsp_ready_w, wb_sfu_rsp_ready_w};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
      port_wait_q <= '0;
    end else begin
      for (int src = 0; src < SOURCES; src++) begin
        if (!head_valid_w[src] || head_go_w[src]) head_wait_q[src] <= '0;
        else if (head_wait_q[src] != '1) head_wait_q[src] <= head_wait_q[src] + 1'b1;
      end
      for (int port = 0; port < PORTS; port++) begin
        if (!port_valid[port] || port_ready[port]) port_wait_q[port] <= '0;
        else if (port_wait_q[port] != '1) port_wait_q[port] <= port_wait_q[port] + 1'b1;
      end
    end
  end

  for (genvar src = 0; src < SOURCES; src++) begin : g_head_bound
    a_head_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_w[src] && !head_go_w[src] |-> head_wait_q[src] < WAIT_W'(HEAD_WAIT_MAX));
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port_bound
    a_port_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_valid[port] && !port_ready[port] |-> port_wait_q[port] < WAIT_W'(PORT_WAIT_MAX));
  end

  // ---- write register ----
  for (genvar bank = 0; bank < OC_RF_BANKS; bank++) begin : g_write
    a_write_register :
    assert property (@(posedge clk) disable iff (!rst_n) wb_rf_wr_valid_w[bank] == $past(
        bank_wr_valid_w[bank]
    ));
    a_write_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_wr_valid_w[bank] |=>
        (wb_rf_wr_row_w[bank] == $past(
        bank_wr_row_w[bank]
    )) && (wb_rf_wr_mask_w[bank] == $past(
        bank_wr_mask_w[bank]
    )));
  end

  // ---- queued sources hold until accepted ----
  a_sfu_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfu_wb_rsp_valid_e8 && !wb_sfu_rsp_ready_w |=> sfu_wb_rsp_valid_e8 && $stable(
      sfu_wb_rsp_e8
  ));
  a_var_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      var_wb_rsp_valid_e8 && !wb_var_rsp_ready_w |=> var_wb_rsp_valid_e8 && $stable(
      var_wb_rsp_e8
  ));
  a_ld_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_sc_ld_rsp_valid_m7 && !sc_lsu_ld_rsp_ready_w |=>
      lsu_sc_ld_rsp_valid_m7 && $stable(
      lsu_sc_ld_rsp_m7
  ));
  a_zero_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_sc_rf_zero_valid_l && !sc_lc_rf_zero_ready_w |=>
      lc_sc_rf_zero_valid_l && $stable(
      lc_sc_rf_zero_l
  ));

endmodule
