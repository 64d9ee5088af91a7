// ============================================================================
// oc_l1_chk.sv : L1 handshake, AXI and table assertions
// ============================================================================

module oc_l1_chk
  import oc_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           lsu_l1_req_valid_m1,
    // Only the kind and byte enables of a request are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input oc_l1_req_t                     lsu_l1_req_m1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           l1_lsu_req_ready_m1,
    input logic                           l1_lsu_rsp_valid_m4,
    input oc_l1_rsp_t                     l1_lsu_rsp_m4,
    input logic                           lsu_l1_rsp_ready_m4,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic       [  OC_AXI_ID_W-1:0] m_axi_arid,
    input logic       [OC_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic       [OC_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic       [OC_AXI_DATA_W-1:0] m_axi_wdata,
    input logic                           m_axi_wlast,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_bready,
    input logic       [  OC_AXI_ID_W-1:0] m_axi_bid,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready,
    input logic       [  OC_AXI_ID_W-1:0] m_axi_rid,
    input logic                           m_axi_rlast,
    input logic                           sv_ready,
    input logic                           m4_valid_q,
    input logic                           rsp_in_ready,
    input logic       [              3:0] valid_m2,
    input logic       [              3:0] reserved_m2,
    input logic                           m2_valid_q,
    input logic                           m2_go,
    input logic                           m2_alloc,
    input logic                           m2_merge,
    input logic                           m2_store,
    input logic                           mshr_hit_m2,
    input logic                           mshr_full_m2,
    input logic                           wr_pending_m2,
    input logic                           m2_reserved
);

  localparam int unsigned IDS = 1 << OC_AXI_ID_W;

  logic [IDS-1:0] id_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) id_busy_q <= '0;
    else begin
      if (m_axi_arvalid && m_axi_arready) id_busy_q[m_axi_arid] <= 1'b1;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) id_busy_q[m_axi_rid] <= 1'b0;
    end
  end

  // ---- response port ----
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_lsu_rsp_valid_m4 && !lsu_l1_rsp_ready_m4 |=> l1_lsu_rsp_valid_m4 && $stable(
      l1_lsu_rsp_m4
  ));

  a_rsp_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) m4_valid_q |-> rsp_in_ready);

  // Stores come from word accesses, so every word is written whole or not at all.
  for (genvar word = 0; word < OC_LINE_WORDS; word++) begin : g_word
    a_word_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
        lsu_l1_req_valid_m1 && lsu_l1_req_m1.kind == OC_L1_STORE
        |-> lsu_l1_req_m1.byte_en[word*4+:4] inside {4'h0, 4'hF});
  end

  // ---- AXI master ----
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !id_busy_q[m_axi_arid]);

  // Checked in the clocked block, because the last beat clears the same
  // entry at this edge.
  always_ff @(posedge clk) begin
    if (rst_n && m_axi_rvalid && m_axi_rready) begin
      a_r_id_known :
      assert (id_busy_q[m_axi_rid])
      else
        $error("R beat with id %02x, no read outstanding on it (last %0d)", m_axi_rid, m_axi_rlast);
    end
  end

  // Ordinary writes use ID 0 and the exclusive write of an atomic the ID after the MSHRs.
  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> m_axi_bid inside {'0, OC_AXI_ID_W'(OC_MSHRS)});

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready);

  a_rready_serve :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready == sv_ready);

  // ---- tables ----
  a_valid_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) m2_valid_q |-> (valid_m2 & reserved_m2) == '0);

  a_alloc_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_go && m2_alloc |-> !mshr_hit_m2 && !wr_pending_m2 && !m2_reserved);

  a_merge_room :
  assert property (@(posedge clk) disable iff (!rst_n) m2_go && m2_merge |-> mshr_hit_m2 && !mshr_full_m2);

  a_store_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_go && m2_store |-> !mshr_hit_m2 && !m2_reserved);

  // ---- coverage of the waits ----
  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) m2_go && m2_merge);

  c_store_waits :
  cover property (@(posedge clk) disable iff (!rst_n) m2_valid_q && !m2_go && (mshr_hit_m2 || m2_reserved));

  c_rready_low :
  cover property (@(posedge clk) disable iff (!rst_n) !m_axi_rready);

  c_ready_port :
  cover property (@(posedge clk) disable iff (!rst_n) lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1);

endmodule
