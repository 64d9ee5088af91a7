// ============================================================================
// oc_drain_chk.sv : drain time of killed CTAs, AXI response to release
// ============================================================================

module oc_drain_chk
  import oc_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned DRAIN_LIMIT  = 64
) (
    input logic clk,
    input logic rst_n,

    // launch
    input logic          [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input logic          [NUM_SUBCORES-1:0] lc_sc_warp_init_valid_l,
    input oc_warp_init_t [NUM_SUBCORES-1:0] lc_sc_warp_init_l,
    input logic          [NUM_SUBCORES-1:0] lc_sc_warp_free_valid_l,
    input oc_wslot_t     [NUM_SUBCORES-1:0] lc_sc_warp_free_wslot_l,

    // load-store unit to L1
    input logic                         lsu_l1_req_valid_m1,
    input logic                         l1_lsu_req_ready_m1,
    input oc_l1_kind_e                  req_kind,
    input oc_cta_t                      req_cta,
    input oc_line_addr_t                req_line,
    input logic          [OC_LDT_W-1:0] req_ldt,
    input oc_lane_mask_t                req_lanes,
    input logic                         l1_lsu_rsp_valid_m4,
    input logic                         lsu_l1_rsp_ready_m4,
    input logic          [OC_LDT_W-1:0] rsp_ldt,
    input oc_lane_mask_t                rsp_lanes,

    // AXI responses
    input logic                            m_axi_arvalid,
    input logic                            m_axi_arready,
    input logic          [OC_AXI_ID_W-1:0] m_axi_arid,
    input oc_line_addr_t                   ar_line,
    input logic                            m_axi_rvalid,
    input logic                            m_axi_rready,
    input logic          [OC_AXI_ID_W-1:0] m_axi_rid,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_bready
);

  localparam int unsigned REFILL_ID_BIT = OC_AXI_ID_W - 1;

  typedef struct {
    oc_cta_t             cta;
    logic [OC_LDT_W-1:0] ldt;
    oc_lane_mask_t       lanes;
    oc_line_addr_t       line;
  } pending_load_t;

  longint unsigned                                       cycle_q;
  oc_cta_t         [NUM_SUBCORES-1:0][2**OC_WSLOT_W-1:0] warp_cta_q;
  int unsigned                                           warps_q       [  OC_CTA_SLOTS];
  logic            [OC_CTA_SLOTS-1:0]                    kill_q;
  longint unsigned                                       start_q       [  OC_CTA_SLOTS];
  logic            [OC_CTA_SLOTS-1:0]                    release_q;
  longint unsigned                                       drain_q       [  OC_CTA_SLOTS];
  logic            [OC_CTA_SLOTS-1:0]                    outstanding_q;
  longint unsigned                                       drain_max_q;
  int unsigned                                           drain_count_q;
  pending_load_t                                         loads_q       [             $];
  oc_cta_t                                               stores_q      [             $];
  oc_line_addr_t                                         read_line_q   [2**OC_AXI_ID_W];

  // ==========================================================================
  // Responses of each CTA
  // ==========================================================================

  // A load request is pending from its acceptance by the L1 until the L1
  // answers it. Every fill of a line with a pending load of a CTA counts as
  // that CTA's response, because the load waits on it as a target or for the
  // line. Writes answer in order, one B per store line.
  function automatic logic has_outstanding(oc_cta_t cta);
    foreach (loads_q[i]) if (loads_q[i].cta == cta) return 1'b1;
    foreach (stores_q[i]) if (stores_q[i] == cta) return 1'b1;
    return 1'b0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q       <= 0;
      warp_cta_q    <= '0;
      kill_q        <= '0;
      release_q     <= '0;
      outstanding_q <= '0;
      drain_max_q   <= 0;
      drain_count_q <= 0;
      loads_q.delete();
      stores_q.delete();
      for (int c = 0; c < OC_CTA_SLOTS; c++) begin
        warps_q[c] <= 0;
        start_q[c] <= 0;
        drain_q[c] <= 0;
      end
    end else begin
      cycle_q   <= cycle_q + 1;
      kill_q    <= lc_all_kill_l;
      release_q <= '0;

      // responses, read before this cycle's requests and answers
      if (m_axi_rvalid && m_axi_rready && !m_axi_rid[REFILL_ID_BIT]) begin
        foreach (loads_q[i]) begin
          if (loads_q[i].line == read_line_q[m_axi_rid]) start_q[loads_q[i].cta] <= cycle_q;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (stores_q.size() != 0) begin
          start_q[stores_q[0]] <= cycle_q;
          void'(stores_q.pop_front());
        end
      end
      if (m_axi_arvalid && m_axi_arready) read_line_q[m_axi_arid] <= ar_line;

      // kill, where the drain starts if nothing is outstanding
      for (int c = 0; c < OC_CTA_SLOTS; c++) begin
        if (lc_all_kill_l[c] && !kill_q[c]) start_q[c] <= cycle_q;
      end

      // requests and answers at the L1
      if (lsu_l1_req_valid_m1 && l1_lsu_req_ready_m1) begin
        if ((req_kind == OC_L1_LOAD) || (req_kind == OC_L1_ATOM_READ)) begin
          loads_q.push_back('{cta: req_cta, ldt: req_ldt, lanes: req_lanes, line: req_line});
        end
        if ((req_kind == OC_L1_STORE) || (req_kind == OC_L1_ATOM_WRITE))
          stores_q.push_back(req_cta);
      end
      if (l1_lsu_rsp_valid_m4 && lsu_l1_rsp_ready_m4) begin
        int hit;
        hit = -1;
        foreach (loads_q[i]) begin
          if ((hit < 0) && (loads_q[i].ldt == rsp_ldt) && ((loads_q[i].lanes & rsp_lanes) != '0))
            hit = i;
        end
        if (hit >= 0) loads_q.delete(hit);
      end

      // warps of each CTA, and release of a killed one
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        if (lc_sc_warp_init_valid_l[s]) begin
          warp_cta_q[s][lc_sc_warp_init_l[s].wslot] <= lc_sc_warp_init_l[s].cta;
        end
      end
      for (int c = 0; c < OC_CTA_SLOTS; c++) begin
        int unsigned started;
        int unsigned freed;
        started = 0;
        freed   = 0;
        for (int s = 0; s < NUM_SUBCORES; s++) begin
          if (lc_sc_warp_init_valid_l[s] && (lc_sc_warp_init_l[s].cta == OC_CTA_W'(c))) started++;
          if (lc_sc_warp_free_valid_l[s]
              && (warp_cta_q[s][lc_sc_warp_free_wslot_l[s]] == OC_CTA_W'(c))) begin
            freed++;
          end
        end
        warps_q[c] <= warps_q[c] + started - freed;
        if (lc_all_kill_l[c] && (freed != 0) && (warps_q[c] + started == freed)) begin
          release_q[c]     <= 1'b1;
          drain_q[c]       <= cycle_q - start_q[c];
          outstanding_q[c] <= has_outstanding(OC_CTA_W'(c));
          drain_count_q    <= drain_count_q + 1;
          if (cycle_q - start_q[c] > drain_max_q) drain_max_q <= cycle_q - start_q[c];
        end
      end
    end
  end

  // ==========================================================================
  // Drain bound and release after the last response
  // ==========================================================================

  for (genvar c = 0; c < OC_CTA_SLOTS; c++) begin : g_cta
    a_drain_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_q[c] |-> drain_q[c] <= longint'(DRAIN_LIMIT));

    a_release_after_responses :
    assert property (@(posedge clk) disable iff (!rst_n) release_q[c] |-> !outstanding_q[c]);
  end

  // The verification testbench reads this line at the end of each run.
  final begin
    if (drain_count_q != 0) begin
      $display("drain max %0d cycles over %0d killed CTAs", drain_max_q, drain_count_q);
    end else begin
      $display("drain max n/a, no CTA killed");
    end
  end

endmodule
