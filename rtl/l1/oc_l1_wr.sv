// ============================================================================
// oc_l1_wr.sv : store buffer, write tracker and AXI write channels
// ============================================================================

module oc_l1_wr
  import oc_pkg::*;
#(
    parameter int unsigned SET_W   = 8,
    parameter int unsigned PENDING = 16,
    parameter int unsigned BUFFERS = 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // ---- stores from m2 ----
    input  logic                              l1_wr_push_m2,
    input  logic                              l1_wr_excl_m2,
    input  oc_line_addr_t                     l1_wr_line_m2,
    input  oc_cta_t                           l1_wr_cta_m2,
    input  logic          [OC_LINE_BYTES-1:0] l1_wr_strb_m2,
    input  logic          [    OC_LINE_W-1:0] l1_wr_data_m2,
    input  logic                              l1_wr_hit_m2,
    input  logic          [        SET_W-1:0] l1_wr_set_m2,
    input  logic          [              1:0] l1_wr_way_m2,
    output logic                              wr_l1_ready_m2,
    output logic                              wr_l1_ready_live_m2,
    output logic                              wr_l1_excl_ready_m2,
    output logic                              wr_l1_pending_m2,
    output logic                              wr_l1_own_pending_m2,
    output logic                              wr_l1_busy_m,
    // ---- park queue wake events ----
    output logic                              wr_l1_rsp_a,
    output logic          [        SET_W-1:0] wr_l1_rsp_set_a,
    output oc_line_addr_t                     wr_l1_rsp_line_a,
    output oc_cta_t                           wr_l1_rsp_cta_a,
    output logic                              wr_l1_room_a,
    output logic                              wr_l1_excl_pending_a,
    // ---- line invalidate on an error response ----
    output logic                              wr_l1_inv_a,
    output logic          [        SET_W-1:0] wr_l1_inv_set_a,
    output logic          [              1:0] wr_l1_inv_way_a,
    // ---- write responses to the load-store unit ----
    output logic                              l1_lsu_wr_rsp_valid_a,
    output oc_l1_wr_rsp_t                     l1_lsu_wr_rsp_a,
    output logic                              l1_lsu_atom_wr_rsp_valid_a,
    output oc_l1_wr_rsp_t                     l1_lsu_atom_wr_rsp_a,
    // ---- AXI write channels ----
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic          [  OC_AXI_ID_W-1:0] m_axi_awid,
    output logic          [OC_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic          [              7:0] m_axi_awlen,
    output logic          [              2:0] m_axi_awsize,
    output logic          [              1:0] m_axi_awburst,
    output logic                              m_axi_awlock,
    output logic          [              3:0] m_axi_awcache,
    output logic          [              2:0] m_axi_awprot,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    output logic          [OC_AXI_DATA_W-1:0] m_axi_wdata,
    output logic          [OC_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
    input  logic          [  OC_AXI_ID_W-1:0] m_axi_bid,
    input  logic          [              1:0] m_axi_bresp
);

  localparam int unsigned PTR_W = $clog2(PENDING);
  localparam logic [7:0] BURST_LEN = 8'(OC_AXI_BEATS - 1);
  localparam logic [2:0] BURST_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] LAST_BEAT = 2'(OC_AXI_BEATS - 1);

  typedef struct packed {
    oc_line_addr_t            line;
    logic [OC_LINE_BYTES-1:0] strb;
    logic [OC_LINE_W-1:0]     data;
    logic                     excl;
  } wr_buf_t;

  wr_buf_t                                          buf_in;
  wr_buf_t                                          buf_head;
  logic                                             buf_ready;
  logic                                             buf_valid;
  logic                                             buf_pop;
  // Fullness comes from in_ready; the count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(BUFFERS+1)-1:0]            buf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             aw_done_q;
  logic          [                  1:0]            w_beat_q;
  logic                                             w_done_q;
  logic                                             aw_fire;
  logic                                             w_fire;
  logic                                             b_fire;
  logic                                             b_bad;
  logic                                             b_excl;
  logic                                             pend_push;
  logic                                             excl_pend_q;
  oc_line_addr_t                                    excl_line_q;
  logic                                             excl_rsp_valid_q;
  oc_l1_wr_rsp_t                                    excl_rsp_q;

  logic          [          PENDING-1:0]            pend_valid_q;
  oc_line_addr_t [          PENDING-1:0]            pend_line_q;
  oc_cta_t       [          PENDING-1:0]            pend_cta_q;
  logic          [          PENDING-1:0]            pend_hit_q;
  logic          [          PENDING-1:0][SET_W-1:0] pend_set_q;
  logic          [          PENDING-1:0][      1:0] pend_way_q;
  logic          [            PTR_W-1:0]            pend_head_q;
  logic          [            PTR_W-1:0]            pend_tail_q;
  logic                                             wr_rsp_valid_q;
  oc_l1_wr_rsp_t                                    wr_rsp_q;

  // ---- store buffer ----
  assign buf_in.line = l1_wr_line_m2;
  assign buf_in.strb = l1_wr_strb_m2;
  assign buf_in.data = l1_wr_data_m2;
  assign buf_in.excl = l1_wr_excl_m2;

  oc_fifo #(
      .T    (wr_buf_t),
      .DEPTH(BUFFERS)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (l1_wr_push_m2),
      .in_ready (buf_ready),
      .in_data  (buf_in),
      .out_valid(buf_valid),
      .out_ready(buf_pop),
      .out_data (buf_head),
      .count    (buf_count)
  );

  // The exclusive write of an atomic is tracked on its own, because its
  // response carries another ID and may pass the ordinary ones.
  // The last free tracker entry is kept for a killed CTA's store, so that it
  // never waits for a live store's write response.
  assign wr_l1_ready_m2 = buf_ready && !pend_valid_q[pend_tail_q];
  assign wr_l1_ready_live_m2 = wr_l1_ready_m2 && !pend_valid_q[pend_tail_q+PTR_W'(1)];
  assign wr_l1_excl_ready_m2 = buf_ready && !excl_pend_q;
  assign pend_push = l1_wr_push_m2 && !l1_wr_excl_m2;

  // ---- address and data channels ----
  // Every line write sends all four beats; beats with no byte to write carry zero strobes.
  assign m_axi_awvalid = buf_valid && !aw_done_q;
  assign m_axi_awid = buf_head.excl ? OC_AXI_ID_EXCL : OC_AXI_ID_WRITE;
  assign m_axi_awaddr = {buf_head.line, OC_LINE_OFS_W'(0)};
  assign m_axi_awlen = BURST_LEN;
  assign m_axi_awsize = BURST_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = buf_head.excl;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;

  assign m_axi_wvalid = buf_valid && !w_done_q;
  assign m_axi_wdata = buf_head.data[w_beat_q*OC_AXI_DATA_W+:OC_AXI_DATA_W];
  assign m_axi_wstrb = buf_head.strb[w_beat_q*OC_AXI_STRB_W+:OC_AXI_STRB_W];
  assign m_axi_wlast = (w_beat_q == LAST_BEAT);

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign buf_pop = buf_valid && (aw_done_q || aw_fire) && (w_done_q || (w_fire && m_axi_wlast));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (buf_pop) aw_done_q <= 1'b0;
      else if (aw_fire) aw_done_q <= 1'b1;
      if (buf_pop) w_done_q <= 1'b0;
      else if (w_fire && m_axi_wlast) w_done_q <= 1'b1;
      if (w_fire) w_beat_q <= w_beat_q + 2'd1;
    end
  end

  // ---- write tracker ----
  // B opens one cycle after reset, so no response is taken while the tracker is in reset
  logic b_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_open_q <= 1'b0;
    else b_open_q <= 1'b1;
  end

  assign m_axi_bready = b_open_q;
  assign b_excl = m_axi_bid == OC_AXI_ID_EXCL;
  assign b_fire = m_axi_bvalid && m_axi_bready && !b_excl;
  assign b_bad = (m_axi_bresp == OC_AXI_SLVERR) || (m_axi_bresp == OC_AXI_DECERR);

  // A killed CTA's exclusive read waits only for the writes of its own CTA.
  always_comb begin
    wr_l1_pending_m2     = 1'b0;
    wr_l1_own_pending_m2 = 1'b0;
    for (int unsigned i = 0; i < PENDING; i++) begin
      if (pend_valid_q[i] && pend_line_q[i] == l1_wr_line_m2) begin
        wr_l1_pending_m2 = 1'b1;
        if (pend_cta_q[i] == l1_wr_cta_m2) wr_l1_own_pending_m2 = 1'b1;
      end
    end
    if (excl_pend_q && excl_line_q == l1_wr_line_m2) wr_l1_pending_m2 = 1'b1;
  end

  assign wr_l1_rsp_a = b_fire;
  assign wr_l1_rsp_set_a = pend_set_q[pend_head_q];
  assign wr_l1_rsp_line_a = pend_line_q[pend_head_q];
  assign wr_l1_rsp_cta_a = pend_cta_q[pend_head_q];
  assign wr_l1_room_a = buf_pop;
  assign wr_l1_excl_pending_a = excl_pend_q;

  assign wr_l1_busy_m = |pend_valid_q || buf_valid || excl_pend_q || excl_rsp_valid_q;

  // A write error drops the line from the way it hit. The way may since hold
  // another line; invalidating that one too costs only a later miss.
  assign wr_l1_inv_a = b_fire && b_bad && pend_hit_q[pend_head_q];
  assign wr_l1_inv_set_a = pend_set_q[pend_head_q];
  assign wr_l1_inv_way_a = pend_way_q[pend_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_head_q  <= '0;
      pend_tail_q  <= '0;
      pend_valid_q <= '0;
    end else begin
      if (pend_push) begin
        pend_tail_q <= pend_tail_q + PTR_W'(1);
        pend_valid_q[pend_tail_q] <= 1'b1;
      end
      if (b_fire) begin
        pend_head_q <= pend_head_q + PTR_W'(1);
        pend_valid_q[pend_head_q] <= 1'b0;
      end
    end
  end

  // Tracker fields are read only while their valid bit is set.
  always_ff @(posedge clk) begin
    if (pend_push) begin
      pend_line_q[pend_tail_q] <= l1_wr_line_m2;
      pend_cta_q[pend_tail_q]  <= l1_wr_cta_m2;
      pend_hit_q[pend_tail_q]  <= l1_wr_hit_m2;
      pend_set_q[pend_tail_q]  <= l1_wr_set_m2;
      pend_way_q[pend_tail_q]  <= l1_wr_way_m2;
    end
  end

  // ---- response to the load-store unit ----
  // Stores reach AXI in port order on one ID, so B returns in that order too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rsp_valid_q <= 1'b0;
      wr_rsp_q       <= '0;
    end else begin
      wr_rsp_valid_q <= b_fire;
      if (b_fire) begin
        wr_rsp_q.err    <= b_bad;
        wr_rsp_q.decerr <= (m_axi_bresp == OC_AXI_DECERR);
        wr_rsp_q.exokay <= 1'b0;
      end
    end
  end

  assign l1_lsu_wr_rsp_valid_a = wr_rsp_valid_q;
  assign l1_lsu_wr_rsp_a       = wr_rsp_q;

  // ---- exclusive write of an atomic ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excl_pend_q      <= 1'b0;
      excl_line_q      <= '0;
      excl_rsp_valid_q <= 1'b0;
      excl_rsp_q       <= '0;
    end else begin
      excl_rsp_valid_q <= m_axi_bvalid && b_excl;
      if (l1_wr_push_m2 && l1_wr_excl_m2) begin
        excl_pend_q <= 1'b1;
        excl_line_q <= l1_wr_line_m2;
      end else if (m_axi_bvalid && b_excl) begin
        excl_pend_q <= 1'b0;
      end
      if (m_axi_bvalid && b_excl) begin
        excl_rsp_q.err    <= b_bad;
        excl_rsp_q.decerr <= (m_axi_bresp == OC_AXI_DECERR);
        excl_rsp_q.exokay <= (m_axi_bresp == OC_AXI_EXOKAY);
      end
    end
  end

  assign l1_lsu_atom_wr_rsp_valid_a = excl_rsp_valid_q;
  assign l1_lsu_atom_wr_rsp_a       = excl_rsp_q;

endmodule
