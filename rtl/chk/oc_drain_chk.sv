// ============================================================================
// oc_drain_chk.sv : drain time of killed CTAs, AXI response to release
// ============================================================================

module oc_drain_chk
  import oc_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned WARP_SLOTS   = 16,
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

    // launch unit's warp slot table
    input logic    [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] slot_owned,
    input oc_cta_t [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] slot_cta,

    // sub-cores
    input logic           [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] sc_lc_warp_busy_i,
    input logic           [NUM_SUBCORES-1:0]                 lsu_sc_event_valid_m,
    input oc_mem_event_t  [NUM_SUBCORES-1:0]                 lsu_sc_event_m,
    input logic           [NUM_SUBCORES-1:0]                 lsu_sc_ld_rsp_valid_m7,
    input oc_ld_rsp_t     [NUM_SUBCORES-1:0]                 lsu_sc_ld_rsp_m7,
    input logic           [NUM_SUBCORES-1:0]                 sc_lsu_ld_rsp_ready_w,
    input logic           [NUM_SUBCORES-1:0]                 sc_lsu_req_valid_c,
    input oc_lsu_req_t    [NUM_SUBCORES-1:0]                 sc_lsu_req_c,
    input logic           [NUM_SUBCORES-1:0]                 lsu_sc_req_ready_m0,
    input logic           [NUM_SUBCORES-1:0]                 sc_lc_bar_valid_i,
    input oc_bar_arrive_t [NUM_SUBCORES-1:0]                 sc_lc_bar_i,
    input logic           [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] lc_sc_bar_release_l,

    // load-store unit to L1
    input logic                         lsu_l1_req_valid_m1,
    input logic                         l1_lsu_req_ready_m1,
    input logic                         l1_lsu_kept_ready_m1,
    input oc_l1_kind_e                  req_kind,
    input oc_cta_t                      req_cta,
    input oc_line_addr_t                req_line,
    input logic          [OC_LDT_W-1:0] req_ldt,
    input oc_lane_mask_t                req_lanes,
    input logic                         l1_lsu_rsp_valid_m4,
    input logic                         lsu_l1_rsp_ready_m4,
    input logic          [OC_LDT_W-1:0] rsp_ldt,
    input oc_lane_mask_t                rsp_lanes,
    input logic                         l1_lsu_atom_rsp_valid_a,
    input logic          [OC_LDT_W-1:0] atom_rsp_ldt,
    input oc_lane_mask_t                atom_rsp_lanes,
    input logic                         l1_lsu_atom_wr_rsp_valid_a,
    input logic                         l1_lsu_wr_rsp_valid_a,

    // AXI responses
    input logic                            m_axi_arvalid,
    input logic                            m_axi_arready,
    input logic          [OC_AXI_ID_W-1:0] m_axi_arid,
    input oc_line_addr_t                   ar_line,
    input logic                            m_axi_rvalid,
    input logic                            m_axi_rready,
    input logic          [OC_AXI_ID_W-1:0] m_axi_rid,
    input logic                            m_axi_rlast,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_bready,
    input logic          [OC_AXI_ID_W-1:0] m_axi_bid
);

  localparam int unsigned REFILL_ID_BIT = OC_AXI_ID_W - 1;
  localparam logic [OC_AXI_ID_W-1:0] EXCLUSIVE_ID = OC_AXI_ID_W'(OC_MSHRS);
  localparam logic [OC_AXI_ID_W-1:0] PROBE_ID = OC_AXI_ID_W'(OC_MSHRS + 1);

  typedef struct {
    oc_cta_t             cta;
    logic [OC_LDT_W-1:0] ldt;
    oc_lane_mask_t       lanes;
    oc_line_addr_t       line;
  } pending_load_t;

  // Events that start the count towards the drain bound
  typedef enum logic [2:0] {
    START_KILL,
    START_READ,
    START_WRITE,
    START_EXCLUSIVE_READ,
    START_EXCLUSIVE_WRITE
  } start_event_e;

  // Last activity of a CTA, printed when its drain is too long
  typedef struct {
    longint unsigned kill;
    longint unsigned request;
    oc_l1_kind_e     request_kind;
    longint unsigned answer;
    int unsigned     answers_after_start;
    longint unsigned event_cycle;
    oc_mem_event_t   event_kind;
    longint unsigned data;
    longint unsigned busy;
    longint unsigned first_free;
    longint unsigned instruction;
    oc_pc_t          instruction_pc;
    longint unsigned arrival;
    longint unsigned bar_release;
  } activity_t;

  longint unsigned                                    cycle_q;
  oc_cta_t         [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] warp_cta_q;
  logic            [NUM_SUBCORES-1:0][WARP_SLOTS-1:0] slot_owned_q;
  int unsigned                                        slots_taken       [  OC_CTA_SLOTS];
  int unsigned                                        warps_q           [  OC_CTA_SLOTS];
  logic            [OC_CTA_SLOTS-1:0]                 kill_q;
  longint unsigned                                    start_q           [  OC_CTA_SLOTS];
  start_event_e                                       start_event_q     [  OC_CTA_SLOTS];
  logic            [OC_CTA_SLOTS-1:0]                 release_q;
  longint unsigned                                    drain_q           [  OC_CTA_SLOTS];
  logic            [OC_CTA_SLOTS-1:0]                 outstanding_q;
  logic            [OC_CTA_SLOTS-1:0]                 freeing_q;
  activity_t                                          activity_q        [  OC_CTA_SLOTS];
  string                                              note_q            [  OC_CTA_SLOTS];
  longint unsigned                                    drain_max_q;
  int unsigned                                        drain_count_q;
  pending_load_t                                      loads_q           [             $];
  oc_cta_t                                            stores_q          [             $];
  pending_load_t                                      exclusive_reads_q [             $];
  oc_cta_t                                            exclusive_writes_q[             $];
  oc_line_addr_t                                      read_line_q       [2**OC_AXI_ID_W];
  oc_line_addr_t                                      probe_lines_q     [             $];
  logic                                               stray_read_q;
  logic                                               stray_write_q;

  // ==========================================================================
  // Responses of each CTA
  // ==========================================================================

  // A load request is pending from its acceptance by the L1 until the L1
  // answers it. Every fill of a line with a pending load of a CTA counts as
  // that CTA's response, because the load waits on it as a target or for the
  // line. Probe reads of kept loads share one ID and return in order.
  // Ordinary writes reach AXI in request order on one ID, so the L1 returns
  // their responses in request order. A store is answered, and counts as its
  // CTA's response, at that write response.
  // The exclusive read and write of a global atomic carry their own ID, are
  // answered on the atomic ports, and are tracked apart.
  function automatic logic has_outstanding(oc_cta_t cta);
    foreach (loads_q[i]) if (loads_q[i].cta == cta) return 1'b1;
    foreach (stores_q[i]) if (stores_q[i] == cta) return 1'b1;
    foreach (exclusive_reads_q[i]) if (exclusive_reads_q[i].cta == cta) return 1'b1;
    foreach (exclusive_writes_q[i]) if (exclusive_writes_q[i] == cta) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string outstanding_list(oc_cta_t cta);
    int unsigned loads;
    int unsigned stores;
    int unsigned exclusive;
    loads     = 0;
    stores    = 0;
    exclusive = 0;
    foreach (loads_q[i]) if (loads_q[i].cta == cta) loads++;
    foreach (stores_q[i]) if (stores_q[i] == cta) stores++;
    foreach (exclusive_reads_q[i]) if (exclusive_reads_q[i].cta == cta) exclusive++;
    foreach (exclusive_writes_q[i]) if (exclusive_writes_q[i] == cta) exclusive++;
    return $sformatf(
        "%0d loads, %0d store lines, %0d exclusive accesses", loads, stores, exclusive
    );
  endfunction

  // warp slots that each CTA takes in this cycle
  always_comb begin
    for (int c = 0; c < OC_CTA_SLOTS; c++) slots_taken[c] = 0;
    for (int s = 0; s < NUM_SUBCORES; s++) begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if (slot_owned[s][w] && !slot_owned_q[s][w]) slots_taken[slot_cta[s][w]]++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q       <= 0;
      warp_cta_q    <= '0;
      slot_owned_q  <= '0;
      kill_q        <= '0;
      release_q     <= '0;
      outstanding_q <= '0;
      freeing_q     <= '0;
      drain_max_q   <= 0;
      drain_count_q <= 0;
      stray_read_q  <= 1'b0;
      stray_write_q <= 1'b0;
      loads_q.delete();
      stores_q.delete();
      probe_lines_q.delete();
      exclusive_reads_q.delete();
      exclusive_writes_q.delete();
      for (int c = 0; c < OC_CTA_SLOTS; c++) begin
        warps_q[c]                        <= 0;
        start_q[c]                        <= 0;
        start_event_q[c]                  <= START_KILL;
        drain_q[c]                        <= 0;
        activity_q[c].kill                <= 0;
        activity_q[c].request             <= 0;
        activity_q[c].request_kind        <= OC_L1_LOAD;
        activity_q[c].answer              <= 0;
        activity_q[c].answers_after_start <= 0;
        activity_q[c].event_cycle         <= 0;
        activity_q[c].event_kind          <= '0;
        activity_q[c].data                <= 0;
        activity_q[c].busy                <= 0;
        activity_q[c].first_free          <= 0;
        activity_q[c].instruction         <= 0;
        activity_q[c].instruction_pc      <= '0;
        activity_q[c].arrival             <= 0;
        activity_q[c].bar_release         <= 0;
      end
    end else begin
      logic         [OC_CTA_SLOTS-1:0] restart;
      start_event_e                    restart_event[OC_CTA_SLOTS];
      restart = '0;
      for (int c = 0; c < OC_CTA_SLOTS; c++) restart_event[c] = START_KILL;

      cycle_q       <= cycle_q + 1;
      kill_q        <= lc_all_kill_l;
      release_q     <= '0;
      stray_read_q  <= 1'b0;
      stray_write_q <= 1'b0;

      // responses, read before this cycle's requests and answers
      if (m_axi_rvalid && m_axi_rready && !m_axi_rid[REFILL_ID_BIT]) begin
        oc_line_addr_t beat_line;
        beat_line = read_line_q[m_axi_rid];
        if (m_axi_rid == PROBE_ID) begin
          if (probe_lines_q.size() != 0) beat_line = probe_lines_q[0];
          else stray_read_q <= 1'b1;
          if (m_axi_rlast && (probe_lines_q.size() != 0)) void'(probe_lines_q.pop_front());
        end
        foreach (loads_q[i]) begin
          if (loads_q[i].line == beat_line) begin
            restart[loads_q[i].cta]       = 1'b1;
            restart_event[loads_q[i].cta] = START_READ;
          end
        end
        if (m_axi_rid == EXCLUSIVE_ID) begin
          if (exclusive_reads_q.size() != 0) begin
            restart[exclusive_reads_q[0].cta]       = 1'b1;
            restart_event[exclusive_reads_q[0].cta] = START_EXCLUSIVE_READ;
          end else begin
            stray_read_q <= 1'b1;
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bid == EXCLUSIVE_ID) begin
          if (exclusive_writes_q.size() != 0) begin
            restart[exclusive_writes_q[0]]       = 1'b1;
            restart_event[exclusive_writes_q[0]] = START_EXCLUSIVE_WRITE;
          end else begin
            stray_write_q <= 1'b1;
          end
        end
      end
      if (l1_lsu_wr_rsp_valid_a) begin
        if (stores_q.size() != 0) begin
          restart[stores_q[0]]       = 1'b1;
          restart_event[stores_q[0]] = START_WRITE;
          void'(stores_q.pop_front());
        end else begin
          stray_write_q <= 1'b1;
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        read_line_q[m_axi_arid] <= ar_line;
        if (m_axi_arid == PROBE_ID) probe_lines_q.push_back(ar_line);
      end

      // kill, where the drain starts if nothing is outstanding
      for (int c = 0; c < OC_CTA_SLOTS; c++) begin
        if (lc_all_kill_l[c] && !kill_q[c]) begin
          restart[c]       = 1'b1;
          restart_event[c] = START_KILL;
          activity_q[c].kill <= cycle_q;
        end
      end

      // requests and answers at the L1
      if (lsu_l1_req_valid_m1 && (l1_lsu_req_ready_m1 || l1_lsu_kept_ready_m1)) begin
        activity_q[req_cta].request      <= cycle_q;
        activity_q[req_cta].request_kind <= req_kind;
        if (req_kind == OC_L1_LOAD) begin
          loads_q.push_back('{cta: req_cta, ldt: req_ldt, lanes: req_lanes, line: req_line});
        end
        if (req_kind == OC_L1_ATOM_READ) begin
          exclusive_reads_q.push_back('{cta: req_cta, ldt: req_ldt, lanes: req_lanes,
                                      line: req_line});
        end
        if (req_kind == OC_L1_STORE) stores_q.push_back(req_cta);
        if (req_kind == OC_L1_ATOM_WRITE) exclusive_writes_q.push_back(req_cta);
      end
      if (l1_lsu_rsp_valid_m4 && lsu_l1_rsp_ready_m4) begin
        int hit;
        hit = -1;
        foreach (loads_q[i]) begin
          if ((hit < 0) && (loads_q[i].ldt == rsp_ldt) && ((loads_q[i].lanes & rsp_lanes) != '0))
            hit = i;
        end
        if (hit >= 0) begin
          activity_q[loads_q[hit].cta].answer <= cycle_q;
          activity_q[loads_q[hit].cta].answers_after_start <=
              activity_q[loads_q[hit].cta].answers_after_start + 1;
          loads_q.delete(hit);
        end
      end

      // The exclusive line of a global atomic is answered once, in order.
      if (l1_lsu_atom_rsp_valid_a) begin
        if ((exclusive_reads_q.size() != 0) && (exclusive_reads_q[0].ldt == atom_rsp_ldt)
            && (exclusive_reads_q[0].lanes == atom_rsp_lanes)) begin
          activity_q[exclusive_reads_q[0].cta].answer <= cycle_q;
          void'(exclusive_reads_q.pop_front());
        end else begin
          stray_read_q <= 1'b1;
        end
      end
      if (l1_lsu_atom_wr_rsp_valid_a) begin
        if (exclusive_writes_q.size() != 0) void'(exclusive_writes_q.pop_front());
        else stray_write_q <= 1'b1;
      end

      // sub-core activity of each warp
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        if (lsu_sc_event_valid_m[s]) begin
          activity_q[warp_cta_q[s][lsu_sc_event_m[s].wslot]].event_cycle <= cycle_q;
          activity_q[warp_cta_q[s][lsu_sc_event_m[s].wslot]].event_kind  <= lsu_sc_event_m[s];
        end
        if (lsu_sc_ld_rsp_valid_m7[s] && sc_lsu_ld_rsp_ready_w[s]) begin
          activity_q[warp_cta_q[s][lsu_sc_ld_rsp_m7[s].tag.wslot]].data <= cycle_q;
        end
        if (sc_lsu_req_valid_c[s] && lsu_sc_req_ready_m0[s]) begin
          activity_q[sc_lsu_req_c[s].cta].instruction    <= cycle_q;
          activity_q[sc_lsu_req_c[s].cta].instruction_pc <= sc_lsu_req_c[s].pc;
        end
        if (sc_lc_bar_valid_i[s]) activity_q[sc_lc_bar_i[s].cta].arrival <= cycle_q;
        for (int w = 0; w < WARP_SLOTS; w++) begin
          if (sc_lc_warp_busy_i[s][w]) activity_q[warp_cta_q[s][w]].busy <= cycle_q;
          if (lc_sc_bar_release_l[s][w]) activity_q[warp_cta_q[s][w]].bar_release <= cycle_q;
        end
      end

      // start of the count
      for (int c = 0; c < OC_CTA_SLOTS; c++) begin
        if (restart[c]) begin
          start_q[c]                        <= cycle_q;
          start_event_q[c]                  <= restart_event[c];
          activity_q[c].answers_after_start <= 0;
        end
      end

      // Warps of each CTA, and release of a killed one. A warp slot counts
      // from its allocation, because a CTA killed in admission frees slots
      // whose warps never started.
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        if (lc_sc_warp_init_valid_l[s]) begin
          warp_cta_q[s][lc_sc_warp_init_l[s].wslot] <= lc_sc_warp_init_l[s].cta;
        end
      end
      slot_owned_q <= slot_owned;
      for (int c = 0; c < OC_CTA_SLOTS; c++) begin
        int unsigned started;
        int unsigned freed;
        started = slots_taken[c];
        freed   = 0;
        for (int s = 0; s < NUM_SUBCORES; s++) begin
          if (lc_sc_warp_free_valid_l[s]
              && (slot_cta[s][lc_sc_warp_free_wslot_l[s]] == OC_CTA_W'(c))) begin
            freed++;
          end
        end
        warps_q[c] <= warps_q[c] + started - freed;
        if ((freed != 0) && !freeing_q[c]) activity_q[c].first_free <= cycle_q;
        if (freed != 0) freeing_q[c] <= 1'b1;
        if (lc_all_kill_l[c] && (freed != 0) && (warps_q[c] + started == freed)) begin
          freeing_q[c]     <= 1'b0;
          release_q[c]     <= 1'b1;
          drain_q[c]       <= cycle_q - start_q[c];
          outstanding_q[c] <= has_outstanding(OC_CTA_W'(c));
          drain_count_q    <= drain_count_q + 1;
          if (cycle_q - start_q[c] > drain_max_q) drain_max_q <= cycle_q - start_q[c];
          note_q[c] <= {
            $sformatf(
                "CTA slot %0d released at cycle %0d, %0d cycles after %s at %0d (kill at %0d)",
                c,
                cycle_q,
                cycle_q - start_q[c],
                start_event_q[c].name(),
                start_q[c],
                activity_q[c].kill
            ),
            $sformatf("; outstanding %s", outstanding_list(OC_CTA_W'(c))),
            $sformatf(
                "; last L1 request %s at %0d",
                activity_q[c].request_kind.name(),
                activity_q[c].request
            ),
            $sformatf(
                "; last L1 answer at %0d, %0d since the start",
                activity_q[c].answer,
                activity_q[c].answers_after_start
            ),
            $sformatf(
                "; last memory event (entered %0b, load done %0b, store done %0b) at %0d",
                activity_q[c].event_kind.entered,
                activity_q[c].event_kind.load_done,
                activity_q[c].event_kind.store_done,
                activity_q[c].event_cycle
            ),
            $sformatf(
                "; last load data at %0d; last memory instruction (pc 0x%0h) at %0d",
                activity_q[c].data,
                activity_q[c].instruction_pc,
                activity_q[c].instruction
            ),
            $sformatf(
                "; last barrier arrival at %0d, release at %0d",
                activity_q[c].arrival,
                activity_q[c].bar_release
            ),
            $sformatf(
                "; warps last busy at %0d; first warp freed at %0d",
                activity_q[c].busy,
                freeing_q[c] ? activity_q[c].first_free : cycle_q
            )
          };
        end else if ((freed != 0) && (warps_q[c] + started == freed)) begin
          freeing_q[c] <= 1'b0;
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
        release_q[c] |-> drain_q[c] <= longint'(DRAIN_LIMIT))
    else $error("drain over %0d cycles: %s", DRAIN_LIMIT, note_q[c]);

    a_release_after_responses :
    assert property (@(posedge clk) disable iff (!rst_n) release_q[c] |-> !outstanding_q[c])
    else $error("release with responses outstanding: %s", note_q[c]);
  end

  // An exclusive response with no exclusive access of a CTA pending is lost accounting.
  a_exclusive_read_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_read_q);

  a_exclusive_write_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_write_q);

  // The verification testbench reads this line at the end of each run.
  final begin
    if (drain_count_q != 0) begin
      $display("drain max %0d cycles over %0d killed CTAs", drain_max_q, drain_count_q);
    end else begin
      $display("drain max n/a, no CTA killed");
    end
  end

endmodule
