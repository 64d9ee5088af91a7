// ============================================================================
// oc_icache.sv : four-port non-blocking instruction cache
// ============================================================================

module oc_icache
  import oc_pkg::*;
  import oc_icache_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] fe_ic_req_valid_f0,
    input oc_ic_req_t [NUM_PORTS-1:0] fe_ic_req_f0,
    output logic [NUM_PORTS-1:0] ic_fe_req_ready_f0,
    output logic [NUM_PORTS-1:0] ic_fe_rsp_valid_f1,
    output oc_ic_rsp_t [NUM_PORTS-1:0] ic_fe_rsp_f1,
    output logic ic_fe_fill_valid_f1,
    output oc_ic_fill_t ic_fe_fill_f1,
    output logic ic_l1_refill_valid_f1,
    output oc_ic_refill_req_t ic_l1_refill_f1,
    input logic l1_ic_refill_ready_a,
    input logic l1_ic_beat_valid_a,
    input oc_ic_refill_beat_t l1_ic_beat_a,
    input logic lc_ic_inval_req_l,
    output logic ic_lc_inval_done_f1
);

  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned COUNT_W = OC_IC_MISS_W + 1;
  localparam int unsigned TAG_ROW_W = OC_IC_WAYS * OC_IC_TAG_W;

  // ==========================================================================
  // Shared state
  // ==========================================================================

  logic             [OC_IC_SETS-1:0][OC_IC_WAYS-1:0] line_valid_q;
  logic             [OC_IC_SETS-1:0][OC_IC_WAYS-1:0] line_pend_q;
  oc_ic_plru_t      [OC_IC_SETS-1:0]                 plru_q;
  logic                                              accept_en_q;

  // miss unit interface
  logic             [ NUM_PORTS-1:0]                 lk_miss_f1;
  oc_ic_set_state_t [ NUM_PORTS-1:0]                 lk_set_state_f1;
  oc_ic_alloc_t     [ NUM_PORTS-1:0]                 lk_alloc_f1;
  logic             [   COUNT_W-1:0]                 miss_free_f0;
  logic                                              beat_block_valid_f0;
  oc_ic_bank_t                                       beat_block_bank_f0;
  logic                                              data_wr_valid_a2;
  oc_ic_data_wr_t                                    data_wr_a2;
  logic                                              tag_wr_valid_a2;
  oc_ic_tag_wr_t                                     tag_wr_a2;
  logic                                              retire_valid_a3;
  oc_ic_retire_t                                     retire_a3;
  logic                                              inval_clear_l;

  // Ports open one cycle after reset so that no request is taken in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_en_q <= 1'b0;
    else if (!accept_en_q) accept_en_q <= 1'b1;
  end

  // ==========================================================================
  // f0: acceptance
  // ==========================================================================

  logic          [  NUM_PORTS-1:0]                req_valid_f0;
  oc_line_addr_t [  NUM_PORTS-1:0]                req_line_f0;
  oc_ic_bank_t   [  NUM_PORTS-1:0]                req_bank_f0;
  logic          [  NUM_PORTS-1:0][NUM_PORTS-1:0] same_line_f0;
  logic          [  NUM_PORTS-1:0]                room_ok_f0;
  logic          [OC_IC_BANKS-1:0]                bank_blocked_f0;
  logic          [OC_IC_BANKS-1:0][NUM_PORTS-1:0] bank_req_f0;
  logic          [OC_IC_BANKS-1:0][NUM_PORTS-1:0] bank_grant_f0;
  logic          [  NUM_PORTS-1:0]                accept_f0;
  logic          [  NUM_PORTS-1:0]                lk_valid_f1_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      req_valid_f0[p] = fe_ic_req_valid_f0[p] && accept_en_q;
      req_line_f0[p]  = fe_ic_req_f0[p].addr[OC_ADDR_W-1:OC_LINE_OFS_W];
      req_bank_f0[p]  = fe_ic_req_f0[p].addr[OC_IC_SECTOR_OFS+:OC_IC_BANK_W];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_PORTS; q++) same_line_f0[p][q] = (req_line_f0[p] == req_line_f0[q]);
    end
  end

  // ---- miss-entry room ----
  // Every lookup accepted now may need its own entry next cycle, and the
  // lookups now in f1 may take entries this cycle. When the free entries do
  // not cover all ports, the ports are admitted in a rotating order.
  logic [COUNT_W-1:0] room_f0;
  logic [COUNT_W-1:0] room_used_f0;
  logic [ PORT_W-1:0] room_ptr_q;
  logic               room_short_f0;

  always_comb begin
    room_used_f0 = '0;
    for (int p = 0; p < NUM_PORTS; p++) room_used_f0 += COUNT_W'(lk_valid_f1_q[p]);
    room_f0       = (miss_free_f0 > room_used_f0) ? miss_free_f0 - room_used_f0 : '0;
    room_short_f0 = (room_f0 < COUNT_W'(NUM_PORTS));
  end

  always_comb begin
    int unsigned pos_p;
    int unsigned pos_q;
    int unsigned rank;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pos_p = (p >= int'(room_ptr_q)) ? p - int'(room_ptr_q) : p + NUM_PORTS - int'(room_ptr_q);
      rank  = 0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        pos_q = (q >= int'(room_ptr_q)) ? q - int'(room_ptr_q) : q + NUM_PORTS - int'(room_ptr_q);
        if (req_valid_f0[q] && (pos_q < pos_p)) rank++;
      end
      room_ok_f0[p] = req_valid_f0[p] && (!room_short_f0 || (COUNT_W'(rank) < room_f0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_ptr_q <= '0;
    else if (room_short_f0)
      room_ptr_q <= (room_ptr_q == PORT_W'(NUM_PORTS - 1)) ? '0 : room_ptr_q + 1'b1;
  end

  // ---- sector bank arbitration ----
  // Ports on one line share the bank read of the granted port; a refill beat
  // written next cycle holds its bank.
  always_comb begin
    for (int b = 0; b < OC_IC_BANKS; b++) begin
      bank_blocked_f0[b] = beat_block_valid_f0 && (beat_block_bank_f0 == OC_IC_BANK_W'(b));
      for (int p = 0; p < NUM_PORTS; p++) begin
        bank_req_f0[b][p] = room_ok_f0[p] && (req_bank_f0[p] == OC_IC_BANK_W'(b));
      end
    end
  end

  for (genvar b = 0; b < OC_IC_BANKS; b++) begin : g_bank_arb
    if (NUM_PORTS > 1) begin : g_rr
      oc_rr_arb #(
          .N(NUM_PORTS)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (bank_req_f0[b]),
          .advance(!bank_blocked_f0[b]),
          .grant  (bank_grant_f0[b])
      );
    end else begin : g_single
      assign bank_grant_f0[b] = bank_req_f0[b];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ic_fe_req_ready_f0[p] = 1'b0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (bank_grant_f0[req_bank_f0[p]][q] && same_line_f0[p][q]) ic_fe_req_ready_f0[p] = 1'b1;
      end
      ic_fe_req_ready_f0[p] = ic_fe_req_ready_f0[p] && room_ok_f0[p] &&
          !bank_blocked_f0[req_bank_f0[p]];
      accept_f0[p] = req_valid_f0[p] && ic_fe_req_ready_f0[p];
    end
  end

  // ==========================================================================
  // f1: tag compare, data read, miss allocation
  // ==========================================================================

  oc_line_addr_t [NUM_PORTS-1:0]                 lk_line_f1_q;
  oc_ic_bank_t   [NUM_PORTS-1:0]                 lk_bank_f1_q;
  oc_wslot_t     [NUM_PORTS-1:0]                 lk_wslot_f1_q;
  logic          [NUM_PORTS-1:0][ NUM_PORTS-1:0] lk_same_f1_q;
  logic          [NUM_PORTS-1:0][ TAG_ROW_W-1:0] tag_row_f1;
  oc_ic_set_t    [NUM_PORTS-1:0]                 lk_set_f1;
  logic          [NUM_PORTS-1:0][OC_IC_WAYS-1:0] hit_ways_f1;
  logic          [NUM_PORTS-1:0]                 hit_f1;
  oc_ic_way_t    [NUM_PORTS-1:0]                 hit_way_f1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lk_valid_f1_q <= '0;
    else lk_valid_f1_q <= accept_f0;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lk_line_f1_q[p]  <= '0;
        lk_bank_f1_q[p]  <= '0;
        lk_wslot_f1_q[p] <= '0;
        lk_same_f1_q[p]  <= '0;
      end else if (accept_f0[p]) begin
        lk_line_f1_q[p]  <= req_line_f0[p];
        lk_bank_f1_q[p]  <= req_bank_f0[p];
        lk_wslot_f1_q[p] <= fe_ic_req_f0[p].wslot;
        lk_same_f1_q[p]  <= same_line_f0[p];
      end
    end

    // ---- tag copy of this port ----
    oc_ram_1r1w #(
        .DEPTH(OC_IC_SETS),
        .WIDTH(TAG_ROW_W)
    ) u_tag_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (accept_f0[p]),
        .rd_addr(oc_ic_line_set(req_line_f0[p])),
        .rd_data(tag_row_f1[p]),
        .wr_en  (tag_wr_valid_a2),
        .wr_addr(tag_wr_a2.set),
        .wr_data({OC_IC_WAYS{tag_wr_a2.tag}}),
        .wr_mask(TAG_ROW_W'({OC_IC_TAG_W{1'b1}}) << (tag_wr_a2.way * OC_IC_TAG_W))
    );
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      lk_set_f1[p]  = oc_ic_line_set(lk_line_f1_q[p]);
      hit_way_f1[p] = '0;
      for (int w = 0; w < OC_IC_WAYS; w++) begin
        hit_ways_f1[p][w] = line_valid_q[lk_set_f1[p]][w] &&
            (tag_row_f1[p][w*OC_IC_TAG_W+:OC_IC_TAG_W] == oc_ic_line_tag(lk_line_f1_q[p]));
        if (hit_ways_f1[p][w]) hit_way_f1[p] = OC_IC_WAY_W'(w);
      end
      hit_f1[p]                = lk_valid_f1_q[p] && (hit_ways_f1[p] != '0);
      lk_miss_f1[p]            = lk_valid_f1_q[p] && (hit_ways_f1[p] == '0);
      lk_set_state_f1[p].valid = line_valid_q[lk_set_f1[p]];
      lk_set_state_f1[p].pend  = line_pend_q[lk_set_f1[p]];
      lk_set_state_f1[p].plru  = plru_q[lk_set_f1[p]];
    end
  end

  oc_icache_miss #(
      .NUM_PORTS(NUM_PORTS)
  ) u_miss (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lk_miss_f1           (lk_miss_f1),
      .lk_line_f1           (lk_line_f1_q),
      .lk_same_f1           (lk_same_f1_q),
      .lk_set_state_f1      (lk_set_state_f1),
      .lk_alloc_f1          (lk_alloc_f1),
      .miss_free_f0         (miss_free_f0),
      .ic_l1_refill_valid_f1(ic_l1_refill_valid_f1),
      .ic_l1_refill_f1      (ic_l1_refill_f1),
      .l1_ic_refill_ready_a (l1_ic_refill_ready_a),
      .l1_ic_beat_valid_a   (l1_ic_beat_valid_a),
      .l1_ic_beat_a         (l1_ic_beat_a),
      .beat_block_valid_f0  (beat_block_valid_f0),
      .beat_block_bank_f0   (beat_block_bank_f0),
      .data_wr_valid_a2     (data_wr_valid_a2),
      .data_wr_a2           (data_wr_a2),
      .tag_wr_valid_a2      (tag_wr_valid_a2),
      .tag_wr_a2            (tag_wr_a2),
      .retire_valid_a3      (retire_valid_a3),
      .retire_a3            (retire_a3),
      .ic_fe_fill_valid_f1  (ic_fe_fill_valid_f1),
      .ic_fe_fill_f1        (ic_fe_fill_f1),
      .lc_ic_inval_req_l    (lc_ic_inval_req_l),
      .inval_clear_l        (inval_clear_l),
      .ic_lc_inval_done_f1  (ic_lc_inval_done_f1)
  );

  // ==========================================================================
  // Sector banks
  // ==========================================================================

  logic       [OC_IC_BANKS-1:0]                  bank_rd_f1;
  oc_ic_row_t [OC_IC_BANKS-1:0]                  bank_row_f1;
  logic       [OC_IC_BANKS-1:0]                  bank_wr_a2;
  logic       [OC_IC_BANKS-1:0][OC_SECTOR_W-1:0] bank_data_f2;

  always_comb begin
    for (int b = 0; b < OC_IC_BANKS; b++) begin
      bank_rd_f1[b]  = 1'b0;
      bank_row_f1[b] = '0;
      bank_wr_a2[b]  = data_wr_valid_a2 && (data_wr_a2.bank == OC_IC_BANK_W'(b));
      for (int p = NUM_PORTS - 1; p >= 0; p--) begin
        if (hit_f1[p] && (lk_bank_f1_q[p] == OC_IC_BANK_W'(b))) begin
          bank_rd_f1[b]  = 1'b1;
          bank_row_f1[b] = {lk_set_f1[p], hit_way_f1[p]};
        end
      end
      if (bank_wr_a2[b]) bank_row_f1[b] = data_wr_a2.row;
    end
  end

  for (genvar b = 0; b < OC_IC_BANKS; b++) begin : g_bank
    oc_ram_1rw #(
        .DEPTH(OC_IC_ROWS),
        .WIDTH(OC_SECTOR_W)
    ) u_data_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .req_en (bank_rd_f1[b] || bank_wr_a2[b]),
        .wr_en  (bank_wr_a2[b]),
        .addr   (bank_row_f1[b]),
        .wr_data(data_wr_a2.data),
        .rd_data(bank_data_f2[b])
    );
  end

  // ==========================================================================
  // f2: response
  // ==========================================================================

  logic        [NUM_PORTS-1:0] rsp_valid_f2_q;
  logic        [NUM_PORTS-1:0] rsp_hit_f2_q;
  oc_wslot_t   [NUM_PORTS-1:0] rsp_wslot_f2_q;
  oc_ic_bank_t [NUM_PORTS-1:0] rsp_bank_f2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_f2_q <= '0;
    else rsp_valid_f2_q <= lk_valid_f1_q;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rsp
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_hit_f2_q[p]   <= 1'b0;
        rsp_wslot_f2_q[p] <= '0;
        rsp_bank_f2_q[p]  <= '0;
      end else if (lk_valid_f1_q[p]) begin
        rsp_hit_f2_q[p]   <= hit_f1[p];
        rsp_wslot_f2_q[p] <= lk_wslot_f1_q[p];
        rsp_bank_f2_q[p]  <= lk_bank_f1_q[p];
      end
    end

    assign ic_fe_rsp_valid_f1[p]  = rsp_valid_f2_q[p];
    assign ic_fe_rsp_f1[p].hit    = rsp_hit_f2_q[p];
    assign ic_fe_rsp_f1[p].wslot  = rsp_wslot_f2_q[p];
    assign ic_fe_rsp_f1[p].sector = bank_data_f2[rsp_bank_f2_q[p]];
  end

  // ==========================================================================
  // Valid, pending and replacement state
  // ==========================================================================

  for (genvar s = 0; s < OC_IC_SETS; s++) begin : g_set
    logic        [OC_IC_WAYS-1:0] valid_set;
    logic        [OC_IC_WAYS-1:0] valid_clr;
    logic        [OC_IC_WAYS-1:0] pend_set;
    logic        [OC_IC_WAYS-1:0] pend_clr;
    logic                         plru_en;
    oc_ic_plru_t                  plru_d;

    always_comb begin
      valid_set = '0;
      valid_clr = '0;
      pend_set  = '0;
      pend_clr  = '0;
      plru_en   = 1'b0;
      plru_d    = plru_q[s];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (lk_alloc_f1[p].alloc && lk_alloc_f1[p].has_way &&
            (lk_set_f1[p] == OC_IC_SET_W'(s))) begin
          valid_clr[lk_alloc_f1[p].way] = 1'b1;
          pend_set[lk_alloc_f1[p].way]  = 1'b1;
        end
        if (hit_f1[p] && (lk_set_f1[p] == OC_IC_SET_W'(s))) begin
          plru_en = 1'b1;
          plru_d  = oc_ic_plru_touch(plru_d, hit_way_f1[p]);
        end
      end
      if (retire_valid_a3 && retire_a3.has_way && (retire_a3.set == OC_IC_SET_W'(s))) begin
        pend_clr[retire_a3.way] = 1'b1;
        if (retire_a3.install) begin
          valid_set[retire_a3.way] = 1'b1;
          plru_en = 1'b1;
          plru_d = oc_ic_plru_touch(plru_d, retire_a3.way);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) line_valid_q[s] <= '0;
      else if (inval_clear_l || (valid_set != '0) || (valid_clr != '0)) begin
        line_valid_q[s] <= inval_clear_l ? '0 : (line_valid_q[s] & ~valid_clr) | valid_set;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) line_pend_q[s] <= '0;
      else if ((pend_set != '0) || (pend_clr != '0))
        line_pend_q[s] <= (line_pend_q[s] & ~pend_clr) | pend_set;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) plru_q[s] <= '0;
      else if (plru_en) plru_q[s] <= plru_d;
    end
  end

endmodule
