// ============================================================================
// oc_l1_order_chk.sv : L1 write-order and idle assertions
// ============================================================================

module oc_l1_order_chk
  import oc_pkg::*;
#(
    parameter int unsigned WRITES = 32,
    parameter int unsigned STORES = 64
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            lsu_l1_req_valid_m1,
    input logic                            l1_lsu_req_ready_m1,
    input logic                            l1_lsu_kept_ready_m1,
    input oc_l1_kind_e                     lsu_l1_req_kind_m1,
    input oc_line_addr_t                   lsu_l1_req_line_m1,
    input oc_cta_t                         lsu_l1_req_cta_m1,
    input oc_cta_t                         m2_cta,
    input logic                            m2_valid_q,
    input logic                            m2_go,
    input logic                            m2_alloc,
    input logic                            m2_store,
    input logic                            m2_atom_write,
    input oc_line_addr_t                   m2_line,
    input logic                            m_axi_arvalid,
    input logic                            m_axi_arready,
    input logic          [OC_AXI_ID_W-1:0] m_axi_arid,
    input logic                            m_axi_awvalid,
    input logic                            m_axi_wvalid,
    input logic                            m_axi_rvalid,
    input logic                            m_axi_rready,
    input logic                            m_axi_rlast,
    input logic          [OC_AXI_ID_W-1:0] m_axi_rid,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_bready,
    input logic          [OC_AXI_ID_W-1:0] m_axi_bid,
    input logic          [            1:0] m_axi_bresp,
    input logic                            l1_lsu_wr_rsp_valid_a,
    // An ordinary write response never carries EXOKAY.
    /* verilator lint_off UNUSEDSIGNAL */
    input oc_l1_wr_rsp_t                   l1_lsu_wr_rsp_a,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            l1_lsu_rsp_valid_m4,
    input logic                            l1_lc_idle_m
);

  localparam int unsigned PTR_W = $clog2(WRITES);
  localparam int unsigned READS_W = 16;

  oc_line_addr_t [ WRITES-1:0] write_line_q;
  logic          [ WRITES-1:0] write_valid_q;
  logic          [  PTR_W-1:0] write_head_q;
  logic          [  PTR_W-1:0] write_tail_q;
  logic          [READS_W-1:0] reads_q;
  logic                        excl_valid_q;
  oc_line_addr_t               excl_line_q;

  logic                        write_push;
  logic                        write_pop;
  logic                        excl_push;
  logic                        excl_pop;
  logic                        line_ar;
  logic                        read_start;
  logic                        read_end;
  logic                        line_written;

  // ---- writes from acceptance to B ----
  // Ordinary writes share one AXI ID, so their responses return in acceptance
  // order. The exclusive write of an atomic has its own ID, and its response
  // may pass theirs, so it is tracked on its own.
  assign write_push = m2_go && m2_store && !m2_atom_write;
  assign write_pop  = m_axi_bvalid && m_axi_bready && (m_axi_bid != OC_AXI_ID_EXCL) &&
                      write_valid_q[write_head_q];
  assign excl_push = m2_go && m2_store && m2_atom_write;
  assign excl_pop = m_axi_bvalid && m_axi_bready && (m_axi_bid == OC_AXI_ID_EXCL) && excl_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excl_valid_q <= 1'b0;
      excl_line_q  <= '0;
    end else if (excl_push) begin
      excl_valid_q <= 1'b1;
      excl_line_q  <= m2_line;
    end else if (excl_pop) begin
      excl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_line_q  <= '0;
      write_valid_q <= '0;
      write_head_q  <= '0;
      write_tail_q  <= '0;
    end else begin
      if (write_push) begin
        write_line_q[write_tail_q]  <= m2_line;
        write_valid_q[write_tail_q] <= 1'b1;
        write_tail_q                <= write_tail_q + PTR_W'(1);
      end
      if (write_pop) begin
        write_valid_q[write_head_q] <= 1'b0;
        write_head_q                <= write_head_q + PTR_W'(1);
      end
    end
  end

  always_comb begin
    line_written = excl_valid_q && (excl_line_q == m2_line);
    for (int i = 0; i < WRITES; i++) begin
      line_written |= write_valid_q[i] && (write_line_q[i] == m2_line);
    end
  end

  // ---- stores in port order ----
  // Every store taken by the port is written, answered by B and answered to
  // the load-store unit in the order the port took it.
  localparam int unsigned STORE_W = $clog2(STORES);

  oc_line_addr_t [ STORES-1:0] store_line_q;
  oc_cta_t       [ STORES-1:0] store_cta_q;
  logic          [ STORES-1:0] store_err_q;
  logic          [ STORES-1:0] store_decerr_q;
  logic          [  STORE_W:0] store_tail_q;
  logic          [  STORE_W:0] store_sent_q;
  logic          [  STORE_W:0] store_done_q;
  logic          [  STORE_W:0] store_head_q;
  logic                        store_take;
  logic                        store_answer;
  logic          [STORE_W-1:0] sent_slot;
  logic          [STORE_W-1:0] done_slot;
  logic          [STORE_W-1:0] head_slot;

  assign store_take = lsu_l1_req_valid_m1 && (l1_lsu_req_ready_m1 || l1_lsu_kept_ready_m1)
                   && (lsu_l1_req_kind_m1 == OC_L1_STORE);
  assign store_answer = l1_lsu_wr_rsp_valid_a;
  assign sent_slot = store_sent_q[STORE_W-1:0];
  assign done_slot = store_done_q[STORE_W-1:0];
  assign head_slot = store_head_q[STORE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_tail_q <= '0;
      store_sent_q <= '0;
      store_done_q <= '0;
      store_head_q <= '0;
    end else begin
      if (store_take) begin
        store_line_q[store_tail_q[STORE_W-1:0]] <= lsu_l1_req_line_m1;
        store_cta_q[store_tail_q[STORE_W-1:0]]  <= lsu_l1_req_cta_m1;
        store_tail_q                            <= store_tail_q + 1'b1;
      end
      if (write_push) store_sent_q <= store_sent_q + 1'b1;
      if (write_pop) begin
        store_err_q[done_slot]    <= m_axi_bresp inside {OC_AXI_SLVERR, OC_AXI_DECERR};
        store_decerr_q[done_slot] <= (m_axi_bresp == OC_AXI_DECERR);
        store_done_q              <= store_done_q + 1'b1;
      end
      if (store_answer) store_head_q <= store_head_q + 1'b1;
    end
  end

  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_take |-> (store_tail_q - store_head_q) != (STORE_W + 1)'(STORES));

  a_write_port_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_push |-> (store_sent_q != store_tail_q) && (m2_line == store_line_q[sent_slot])
      && (m2_cta == store_cta_q[sent_slot]));

  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) write_pop |-> store_done_q != store_sent_q);

  a_wr_rsp_port_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_answer |-> (store_head_q != store_done_q)
      && (l1_lsu_wr_rsp_a.err == store_err_q[head_slot])
      && (l1_lsu_wr_rsp_a.decerr == store_decerr_q[head_slot]));

  // ---- line reads from AR to the last R beat ----
  // Instruction-cache refills share the read channel with the top ID bit set
  // and are not the L1's own traffic. A beat with nothing counted comes from
  // before a reset and is ignored.
  assign line_ar = m_axi_arvalid && !m_axi_arid[OC_AXI_ID_W-1];
  assign read_start = line_ar && m_axi_arready;
  assign read_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast && !m_axi_rid[OC_AXI_ID_W-1]
      && (reads_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads_q <= '0;
    else if (read_start != read_end) reads_q <= read_start ? reads_q + 1'b1 : reads_q - 1'b1;
  end

  // ---- a miss waits for the write of its line ----
  a_miss_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) m2_go && m2_alloc |-> !line_written);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> !write_valid_q[write_tail_q]);

  a_one_exclusive_write :
  assert property (@(posedge clk) disable iff (!rst_n) excl_push |-> !excl_valid_q);

  // ---- idle means nothing in flight ----
  a_idle_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) l1_lc_idle_m |-> (reads_q == '0) && !line_ar);

  a_idle_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_lc_idle_m |-> (write_valid_q == '0) && !excl_valid_q && !m_axi_awvalid && !m_axi_wvalid);

  a_idle_no_response :
  assert property (@(posedge clk) disable iff (!rst_n) l1_lc_idle_m |-> !l1_lsu_rsp_valid_m4);

  c_wait_for_write :
  cover property (@(posedge clk) disable iff (!rst_n) m2_valid_q && !m2_store && line_written);

  c_idle :
  cover property (@(posedge clk) disable iff (!rst_n) l1_lc_idle_m);

endmodule
