// ============================================================================
// oc_icache_miss.sv : instruction-cache miss entries, refill and invalidate
// ============================================================================

module oc_icache_miss
  import oc_pkg::*;
  import oc_icache_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic clk,
    input logic rst_n,

    // lookups that missed
    input  logic             [ NUM_PORTS-1:0]                lk_miss_f1,
    input  oc_line_addr_t    [ NUM_PORTS-1:0]                lk_line_f1,
    input  logic             [ NUM_PORTS-1:0][NUM_PORTS-1:0] lk_same_f1,
    input  oc_ic_set_state_t [ NUM_PORTS-1:0]                lk_set_state_f1,
    output oc_ic_alloc_t     [ NUM_PORTS-1:0]                lk_alloc_f1,
    output logic             [OC_IC_MISS_W:0]                miss_free_f0,

    // refill request and beats
    output logic               ic_l1_refill_valid_f1,
    output oc_ic_refill_req_t  ic_l1_refill_f1,
    input  logic               l1_ic_refill_ready_a,
    input  logic               l1_ic_beat_valid_a,
    input  oc_ic_refill_beat_t l1_ic_beat_a,

    // array updates
    output logic           beat_block_valid_f0,
    output oc_ic_bank_t    beat_block_bank_f0,
    output logic           data_wr_valid_a2,
    output oc_ic_data_wr_t data_wr_a2,
    output logic           tag_wr_valid_a2,
    output oc_ic_tag_wr_t  tag_wr_a2,
    output logic           retire_valid_a3,
    output oc_ic_retire_t  retire_a3,

    // fill notification
    output logic        ic_fe_fill_valid_f1,
    output oc_ic_fill_t ic_fe_fill_f1,

    // invalidate
    input  logic lc_ic_inval_req_l,
    output logic inval_clear_l,
    output logic ic_lc_inval_done_f1
);

  localparam int unsigned ENTRIES = OC_IC_ENTRIES;
  localparam int unsigned COUNT_W = OC_IC_MISS_W + 1;

  typedef enum logic [1:0] {
    INVAL_IDLE  = 2'd0,
    INVAL_DRAIN = 2'd1,
    INVAL_HOLD  = 2'd2
  } inval_state_e;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  logic          [  ENTRIES-1:0]                   ent_valid_q;
  oc_line_addr_t [  ENTRIES-1:0]                   ent_line_q;
  oc_ic_way_t    [  ENTRIES-1:0]                   ent_way_q;
  logic          [  ENTRIES-1:0]                   ent_has_way_q;
  logic          [  ENTRIES-1:0]                   ent_sent_q;
  logic          [  ENTRIES-1:0]                   ent_stale_q;
  logic          [  ENTRIES-1:0]                   ent_err_q;
  logic          [  ENTRIES-1:0]                   ent_decerr_q;
  logic          [  ENTRIES-1:0][OC_IC_BANK_W-1:0] ent_beat_q;

  inval_state_e                                    inval_state_q;
  inval_state_e                                    inval_state_d;
  logic                                            inval_done_q;
  logic                                            inval_done_d;

  // ==========================================================================
  // Allocation of missing lookups
  // ==========================================================================

  logic          [NUM_PORTS-1:0]                   merge_old;
  logic          [NUM_PORTS-1:0]                   need_entry;
  oc_ic_set_t    [NUM_PORTS-1:0]                   lk_set;
  logic          [NUM_PORTS-1:0][     ENTRIES-1:0] alloc_onehot;
  logic          [  ENTRIES-1:0]                   alloc_any;
  logic          [NUM_PORTS-1:0][     ENTRIES-1:0] free_before;
  logic          [NUM_PORTS-1:0][  OC_IC_WAYS-1:0] busy_ways;
  logic          [NUM_PORTS-1:0][  OC_IC_WAYS-1:0] open_ways;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      lk_set[p]    = oc_ic_line_set(lk_line_f1[p]);
      merge_old[p] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (ent_valid_q[e] && (ent_line_q[e] == lk_line_f1[p])) merge_old[p] = 1'b1;
      end
    end

    // the first port missing a line allocates, later ones merge
    for (int p = 0; p < NUM_PORTS; p++) begin
      need_entry[p] = lk_miss_f1[p] && !merge_old[p];
      for (int q = 0; q < p; q++) begin
        if (lk_miss_f1[q] && lk_same_f1[p][q]) need_entry[p] = 1'b0;
      end
    end

    // free entries and victim ways in port order
    alloc_onehot = '0;
    lk_alloc_f1  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      free_before[p] = ~ent_valid_q;
      busy_ways[p]   = lk_set_state_f1[p].pend;
      for (int q = 0; q < p; q++) begin
        free_before[p] &= ~alloc_onehot[q];
        if (lk_alloc_f1[q].alloc && lk_alloc_f1[q].has_way && (lk_set[q] == lk_set[p])) begin
          busy_ways[p][lk_alloc_f1[q].way] = 1'b1;
        end
      end
      open_ways[p] = ~busy_ways[p] & ~lk_set_state_f1[p].valid;
      if (need_entry[p]) alloc_onehot[p] = free_before[p] & ~(free_before[p] - ENTRIES'(1));
      lk_alloc_f1[p].alloc   = need_entry[p];
      lk_alloc_f1[p].has_way = (busy_ways[p] != '1);
      if (open_ways[p] != '0) begin
        for (int w = OC_IC_WAYS - 1; w >= 0; w--) begin
          if (open_ways[p][w]) lk_alloc_f1[p].way = OC_IC_WAY_W'(w);
        end
      end else begin
        lk_alloc_f1[p].way = oc_ic_plru_victim(lk_set_state_f1[p].plru, busy_ways[p]);
      end
    end

    alloc_any = '0;
    for (int p = 0; p < NUM_PORTS; p++) alloc_any |= alloc_onehot[p];
  end

  // ==========================================================================
  // Refill request
  // ==========================================================================

  logic              [ENTRIES-1:0] unsent;
  logic              [ENTRIES-1:0] send_grant;
  logic                            send_load;
  logic                            req_valid_q;
  oc_ic_refill_req_t               req_q;
  oc_ic_refill_req_t               req_d;

  assign unsent    = ent_valid_q & ~ent_sent_q;
  assign send_load = (!req_valid_q || l1_ic_refill_ready_a) && (unsent != '0);

  oc_rr_arb #(
      .N(ENTRIES)
  ) u_send_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (unsent),
      .advance(send_load),
      .grant  (send_grant)
  );

  always_comb begin
    req_d = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (send_grant[e]) begin
        req_d.entry = OC_IC_MISS_W'(e);
        req_d.line  = ent_line_q[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_valid_q <= 1'b0;
    else if (send_load || l1_ic_refill_ready_a) req_valid_q <= send_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_q <= '0;
    else if (send_load) req_q <= req_d;
  end

  assign ic_l1_refill_valid_f1 = req_valid_q;
  assign ic_l1_refill_f1       = req_q;

  // ==========================================================================
  // Refill beats
  // ==========================================================================

  // ---- stage a1: sector index and error ----
  logic               beat_valid_a1_q;
  oc_ic_refill_beat_t beat_a1_q;
  oc_ic_entry_t       beat_entry_a1;
  oc_ic_bank_t        beat_bank_a1;
  logic               beat_err_a1;
  logic               beat_decerr_a1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid_a1_q <= 1'b0;
    else beat_valid_a1_q <= l1_ic_beat_valid_a;
  end

  // Beat payload is read only under beat_valid_a1_q.
  always_ff @(posedge clk) begin
    if (l1_ic_beat_valid_a) beat_a1_q <= l1_ic_beat_a;
  end

  assign beat_entry_a1  = beat_a1_q.entry;
  assign beat_bank_a1   = ent_beat_q[beat_entry_a1];
  assign beat_err_a1    = ent_err_q[beat_entry_a1] || beat_a1_q.resp[1];
  assign beat_decerr_a1 = ent_decerr_q[beat_entry_a1] || (beat_a1_q.resp == OC_AXI_DECERR);

  assign beat_block_valid_f0 = beat_valid_a1_q;
  assign beat_block_bank_f0  = beat_bank_a1;

  // ---- stage a2: data write, tag write on the last beat ----
  logic                           beat_valid_a2_q;
  logic                           beat_last_a2_q;
  oc_ic_entry_t                   beat_entry_a2_q;
  oc_ic_bank_t                    beat_bank_a2_q;
  logic                           beat_err_a2_q;
  logic                           beat_decerr_a2_q;
  logic         [OC_SECTOR_W-1:0] beat_data_a2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_a2_q  <= 1'b0;
      beat_last_a2_q   <= 1'b0;
      beat_entry_a2_q  <= '0;
      beat_bank_a2_q   <= '0;
      beat_err_a2_q    <= 1'b0;
      beat_decerr_a2_q <= 1'b0;
    end else begin
      beat_valid_a2_q <= beat_valid_a1_q;
      if (beat_valid_a1_q) begin
        beat_last_a2_q   <= beat_a1_q.last;
        beat_entry_a2_q  <= beat_entry_a1;
        beat_bank_a2_q   <= beat_bank_a1;
        beat_err_a2_q    <= beat_err_a1;
        beat_decerr_a2_q <= beat_decerr_a1;
      end
    end
  end

  // Beat data is read only under beat_valid_a2_q.
  always_ff @(posedge clk) begin
    if (beat_valid_a1_q) beat_data_a2_q <= beat_a1_q.data;
  end

  assign data_wr_valid_a2 = beat_valid_a2_q && ent_has_way_q[beat_entry_a2_q];
  assign data_wr_a2.bank = beat_bank_a2_q;
  assign data_wr_a2.row = {oc_ic_line_set(ent_line_q[beat_entry_a2_q]), ent_way_q[beat_entry_a2_q]};
  assign data_wr_a2.data = beat_data_a2_q;

  assign tag_wr_valid_a2 = beat_valid_a2_q && beat_last_a2_q && ent_has_way_q[beat_entry_a2_q];
  assign tag_wr_a2.set = oc_ic_line_set(ent_line_q[beat_entry_a2_q]);
  assign tag_wr_a2.way = ent_way_q[beat_entry_a2_q];
  assign tag_wr_a2.tag = oc_ic_line_tag(ent_line_q[beat_entry_a2_q]);

  // ---- stage a3: retire the entry, set the valid bit ----
  logic         done_valid_a3_q;
  oc_ic_entry_t done_entry_a3_q;
  logic         done_err_a3_q;
  logic         done_decerr_a3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_a3_q  <= 1'b0;
      done_entry_a3_q  <= '0;
      done_err_a3_q    <= 1'b0;
      done_decerr_a3_q <= 1'b0;
    end else begin
      done_valid_a3_q <= beat_valid_a2_q && beat_last_a2_q;
      if (beat_valid_a2_q && beat_last_a2_q) begin
        done_entry_a3_q  <= beat_entry_a2_q;
        done_err_a3_q    <= beat_err_a2_q;
        done_decerr_a3_q <= beat_decerr_a2_q;
      end
    end
  end

  assign retire_valid_a3 = done_valid_a3_q;
  assign retire_a3.set = oc_ic_line_set(ent_line_q[done_entry_a3_q]);
  assign retire_a3.way = ent_way_q[done_entry_a3_q];
  assign retire_a3.has_way = ent_has_way_q[done_entry_a3_q];
  assign retire_a3.install = ent_has_way_q[done_entry_a3_q] && !done_err_a3_q &&
      !ent_stale_q[done_entry_a3_q] && !inval_clear_l;

  // ---- notification, two cycles after the entry stops merging ----
  // A lookup can still merge in the retire cycle and answers miss one cycle
  // later; the notification is delayed past that answer so that every miss
  // answer is followed by the fill of its line.
  logic        note_valid_a4_q;
  oc_ic_fill_t note_a4_q;
  logic        fill_valid_q;
  oc_ic_fill_t fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid_a4_q <= 1'b0;
      note_a4_q       <= '0;
      fill_valid_q    <= 1'b0;
      fill_q          <= '0;
    end else begin
      note_valid_a4_q <= done_valid_a3_q;
      if (done_valid_a3_q) begin
        note_a4_q.line   <= ent_line_q[done_entry_a3_q];
        note_a4_q.err    <= done_err_a3_q;
        note_a4_q.decerr <= done_decerr_a3_q;
      end
      fill_valid_q <= note_valid_a4_q;
      if (note_valid_a4_q) fill_q <= note_a4_q;
    end
  end

  assign ic_fe_fill_valid_f1 = fill_valid_q;
  assign ic_fe_fill_f1       = fill_q;

  // ==========================================================================
  // Entry updates
  // ==========================================================================

  oc_ic_alloc_t [ENTRIES-1:0] ent_alloc;
  oc_line_addr_t [ENTRIES-1:0] ent_alloc_line;
  logic [ENTRIES-1:0] ent_retire;
  logic [ENTRIES-1:0] ent_sent_set;
  logic [ENTRIES-1:0] ent_beat_set;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ent_alloc[e]      = '0;
      ent_alloc_line[e] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (alloc_onehot[p][e]) begin
          ent_alloc[e]      = lk_alloc_f1[p];
          ent_alloc_line[e] = lk_line_f1[p];
        end
      end
      ent_retire[e]   = done_valid_a3_q && (done_entry_a3_q == OC_IC_MISS_W'(e));
      ent_sent_set[e] = send_load && send_grant[e];
      ent_beat_set[e] = beat_valid_a1_q && (beat_entry_a1 == OC_IC_MISS_W'(e));
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ent_valid_q[e] <= 1'b0;
      else if (alloc_any[e] || ent_retire[e]) ent_valid_q[e] <= alloc_any[e];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_line_q[e]    <= '0;
        ent_way_q[e]     <= '0;
        ent_has_way_q[e] <= 1'b0;
      end else if (alloc_any[e]) begin
        ent_line_q[e]    <= ent_alloc_line[e];
        ent_way_q[e]     <= ent_alloc[e].way;
        ent_has_way_q[e] <= ent_alloc[e].has_way;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ent_sent_q[e] <= 1'b0;
      else if (alloc_any[e] || ent_sent_set[e]) ent_sent_q[e] <= !alloc_any[e];
    end

    // An entry allocated in the clear cycle is stale as well.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ent_stale_q[e] <= 1'b0;
      else if (alloc_any[e] || inval_clear_l) ent_stale_q[e] <= inval_clear_l;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_err_q[e]    <= 1'b0;
        ent_decerr_q[e] <= 1'b0;
        ent_beat_q[e]   <= '0;
      end else if (alloc_any[e] || ent_beat_set[e]) begin
        ent_err_q[e]    <= !alloc_any[e] && beat_err_a1;
        ent_decerr_q[e] <= !alloc_any[e] && beat_decerr_a1;
        ent_beat_q[e]   <= alloc_any[e] ? '0 : ent_beat_q[e] + 1'b1;
      end
    end
  end

  // ---- free entries for the next cycle's acceptance ----
  always_comb begin
    miss_free_f0 = COUNT_W'(done_valid_a3_q);
    for (int e = 0; e < ENTRIES; e++) miss_free_f0 += COUNT_W'(!ent_valid_q[e]);
  end

  // ==========================================================================
  // Invalidate
  // ==========================================================================

  logic stale_pending;

  assign stale_pending = (ent_valid_q & ent_stale_q) != '0;
  assign inval_clear_l = (inval_state_q == INVAL_IDLE) && lc_ic_inval_req_l;

  always_comb begin
    inval_state_d = inval_state_q;
    inval_done_d  = 1'b0;
    case (inval_state_q)
      INVAL_IDLE: if (lc_ic_inval_req_l) inval_state_d = INVAL_DRAIN;
      INVAL_DRAIN: begin
        if (!stale_pending) begin
          inval_state_d = INVAL_HOLD;
          inval_done_d  = 1'b1;
        end
      end
      INVAL_HOLD: if (!lc_ic_inval_req_l) inval_state_d = INVAL_IDLE;
      default:    inval_state_d = INVAL_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_state_q <= INVAL_IDLE;
      inval_done_q  <= 1'b0;
    end else begin
      inval_state_q <= inval_state_d;
      inval_done_q  <= inval_done_d;
    end
  end

  assign ic_lc_inval_done_f1 = inval_done_q;

endmodule
