// ============================================================================
// oc_l1.sv : interface stub, body not written yet
// ============================================================================

module oc_l1
  import oc_pkg::*;
#(
    parameter int unsigned ARRAY_KB = 128
) (
    input logic clk,
    input logic rst_n,
    input logic lsu_l1_req_valid_m1,
    input oc_l1_req_t lsu_l1_req_m1,
    output logic l1_lsu_req_ready_m1,
    output logic l1_lsu_rsp_valid_m4,
    output oc_l1_rsp_t l1_lsu_rsp_m4,
    input logic lsu_l1_rsp_ready_m4,
    output logic l1_lsu_wr_rsp_valid_a,
    output oc_l1_wr_rsp_t l1_lsu_wr_rsp_a,
    input logic ic_l1_refill_valid_f1,
    input oc_ic_refill_req_t ic_l1_refill_f1,
    output logic l1_ic_refill_ready_a,
    output logic l1_ic_beat_valid_a,
    output oc_ic_refill_beat_t l1_ic_beat_a,
    input logic lc_l1_zero_valid_l,
    input logic [OC_SMEM_ROW_W-1:0] lc_l1_zero_row_l,
    output logic l1_lc_zero_ready_m,
    input logic [1:0] lc_l1_split_l,
    input logic lc_l1_inval_req_l,
    output logic l1_lc_inval_done_m,
    output logic l1_lc_idle_m,
    input logic [7:0] lc_l1_atom_retry_l,
    output logic l1_lc_hit_m,
    output logic l1_lc_miss_m,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [OC_AXI_ID_W-1:0] m_axi_awid,
    output logic [OC_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [OC_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [OC_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [OC_AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [OC_AXI_ID_W-1:0] m_axi_arid,
    output logic [OC_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [OC_AXI_ID_W-1:0] m_axi_rid,
    input logic [OC_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast
);

  assign l1_lsu_req_ready_m1 = '0;
  assign l1_lsu_rsp_valid_m4 = '0;
  assign l1_lsu_rsp_m4 = '0;
  assign l1_lsu_wr_rsp_valid_a = '0;
  assign l1_lsu_wr_rsp_a = '0;
  assign l1_ic_refill_ready_a = '0;
  assign l1_ic_beat_valid_a = '0;
  assign l1_ic_beat_a = '0;
  assign l1_lc_zero_ready_m = '0;
  assign l1_lc_inval_done_m = '0;
  assign l1_lc_idle_m = '0;
  assign l1_lc_hit_m = '0;
  assign l1_lc_miss_m = '0;
  assign m_axi_awvalid = '0;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awlock = '0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_wvalid = '0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = '0;
  assign m_axi_bready = '0;
  assign m_axi_arvalid = '0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arlock = '0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_rready = '0;

endmodule
