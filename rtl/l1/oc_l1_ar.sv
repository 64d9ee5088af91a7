// ============================================================================
// oc_l1_ar.sv : L1 read address arbiter and read data by ID
// ============================================================================

module oc_l1_ar
  import oc_pkg::*;
  import oc_l1_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // ---- read sources ----
    input  logic                     ex_ar_valid_a,
    input  logic [OC_AXI_ADDR_W-1:0] ex_ar_addr_a,
    output logic                     ar_ex_ready_a,
    input  logic                     pr_ar_valid_a,
    input  logic [OC_AXI_ADDR_W-1:0] pr_ar_addr_a,
    output logic                     ar_pr_ready_a,
    input  logic                     mshr_ar_valid_a,
    input  logic [  OC_AXI_ID_W-1:0] mshr_ar_id_a,
    input  logic [OC_AXI_ADDR_W-1:0] mshr_ar_addr_a,
    input  logic                     mshr_ar_lock_a,
    output logic                     ar_mshr_ready_a,
    // ---- read data owners ----
    output logic                     ar_ex_rbeat_a,
    output logic                     ar_pr_rbeat_a,
    output logic                     ar_mshr_rvalid_a,
    // ---- AXI ----
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    output logic [  OC_AXI_ID_W-1:0] m_axi_arid,
    output logic [OC_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic                     m_axi_arlock,
    input  logic                     m_axi_rvalid,
    input  logic                     m_axi_rready,
    input  logic [  OC_AXI_ID_W-1:0] m_axi_rid
);

  oc_l1_ar_e ar_pick;
  oc_l1_ar_e ar_hold_q;

  // ---- read address arbitration ----
  // The exclusive read goes first, then probes, then misses. A read offered
  // and not taken keeps the channel until it is.
  always_comb begin
    if (ar_hold_q != AR_NONE) ar_pick = ar_hold_q;
    else if (ex_ar_valid_a) ar_pick = AR_EXCL;
    else if (pr_ar_valid_a) ar_pick = AR_PROBE;
    else if (mshr_ar_valid_a) ar_pick = AR_MSHR;
    else ar_pick = AR_NONE;
  end

  assign m_axi_arvalid = ar_pick != AR_NONE;
  assign m_axi_arid = (ar_pick == AR_EXCL) ? OC_AXI_ID_EXCL
                    : (ar_pick == AR_PROBE) ? OC_AXI_ID_PROBE : mshr_ar_id_a;
  assign m_axi_araddr = (ar_pick == AR_EXCL) ? ex_ar_addr_a
                      : (ar_pick == AR_PROBE) ? pr_ar_addr_a : mshr_ar_addr_a;
  assign m_axi_arlock = (ar_pick == AR_EXCL) || ((ar_pick == AR_MSHR) && mshr_ar_lock_a);
  assign ar_mshr_ready_a = m_axi_arready && (ar_pick == AR_MSHR);
  assign ar_ex_ready_a = m_axi_arready && (ar_pick == AR_EXCL);
  assign ar_pr_ready_a = m_axi_arready && (ar_pick == AR_PROBE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_hold_q <= AR_NONE;
    else ar_hold_q <= (m_axi_arvalid && !m_axi_arready) ? ar_pick : AR_NONE;
  end

  // ---- read data by ID ----
  assign ar_ex_rbeat_a = m_axi_rvalid && m_axi_rready && (m_axi_rid == OC_AXI_ID_EXCL);
  assign ar_pr_rbeat_a = m_axi_rvalid && m_axi_rready && (m_axi_rid == OC_AXI_ID_PROBE);
  assign ar_mshr_rvalid_a = m_axi_rvalid && (m_axi_rid != OC_AXI_ID_EXCL)
                         && (m_axi_rid != OC_AXI_ID_PROBE);

endmodule
