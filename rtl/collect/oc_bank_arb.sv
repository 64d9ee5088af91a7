// ============================================================================
// oc_bank_arb.sv : pending operand reads and per-bank read arbitration
// ============================================================================

module oc_bank_arb #(
    parameter  int unsigned             UNITS        = 8,
    parameter  int unsigned             SLOTS        = 6,
    parameter  int unsigned             NARROW_SLOTS = 3,
    parameter  logic        [UNITS-1:0] WIDE_UNITS   = UNITS'(1) << (UNITS - 1),
    parameter  int unsigned             BANKS        = 4,
    parameter  int unsigned             BANK_W       = 2,
    parameter  int unsigned             ROW_W        = 7,
    localparam int unsigned             UNIT_W       = (UNITS > 1) ? $clog2(UNITS) : 1
) (
    input logic clk,
    input logic rst_n,

    // allocation of one collector unit
    input logic                          alloc_valid_i,
    input logic [UNIT_W-1:0]             alloc_unit_i,
    input logic [ SLOTS-1:0]             alloc_need_i,
    input logic [ SLOTS-1:0][BANK_W-1:0] alloc_bank_i,
    input logic [ SLOTS-1:0][ ROW_W-1:0] alloc_row_i,

    // bank read ports
    output logic [BANKS-1:0]            co_rf_rd_en_c,
    output logic [BANKS-1:0][ROW_W-1:0] co_rf_rd_row_c,

    // operand landing and status per unit
    output logic [UNITS-1:0][SLOTS-1:0] land_c,
    output logic [UNITS-1:0]            reads_busy_c,
    output logic [UNITS-1:0]            reads_busy_d,
    output logic [UNITS-1:0]            reads_done_c
);

  // ==========================================================================
  // State
  // ==========================================================================

  logic [UNITS-1:0][SLOTS-1:0]             pend_q;
  logic [UNITS-1:0][SLOTS-1:0]             pend_d;
  logic [UNITS-1:0][SLOTS-1:0]             land_q;
  logic [UNITS-1:0][SLOTS-1:0][BANK_W-1:0] bank_q;
  logic [UNITS-1:0][SLOTS-1:0][ ROW_W-1:0] row_q;
  logic [UNITS-1:0]                        alloc_hit;
  logic [UNITS-1:0][SLOTS-1:0]             slot_mask;

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit_mask
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign slot_mask[unit][slot] = WIDE_UNITS[unit] || (slot < NARROW_SLOTS);
    end
    assign alloc_hit[unit] = alloc_valid_i && (alloc_unit_i == UNIT_W'(unit));
  end

  // ==========================================================================
  // Per-unit candidate for every bank
  // ==========================================================================

  // Each unit offers its lowest pending slot of a bank. Every other pending
  // slot of that unit naming the same row shares the read.
  logic [BANKS-1:0][UNITS-1:0]            bank_req;
  logic [BANKS-1:0][UNITS-1:0]            bank_grant;
  logic [UNITS-1:0][BANKS-1:0][SLOTS-1:0] in_bank;
  logic [UNITS-1:0][BANKS-1:0][ROW_W-1:0] pick_row;
  logic [UNITS-1:0][BANKS-1:0][SLOTS-1:0] share;
  logic [UNITS-1:0][SLOTS-1:0]            taken;

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          in_bank[unit][bank][slot] = pend_q[unit][slot] && (bank_q[unit][slot] == BANK_W'(bank));
        end
        pick_row[unit][bank] = '0;
        for (int slot = SLOTS - 1; slot >= 0; slot--) begin
          if (in_bank[unit][bank][slot]) pick_row[unit][bank] = row_q[unit][slot];
        end
        for (int slot = 0; slot < SLOTS; slot++) begin
          share[unit][bank][slot] = in_bank[unit][bank][slot] &&
                                    (row_q[unit][slot] == pick_row[unit][bank]);
        end
        bank_req[bank][unit] = |in_bank[unit][bank];
      end
    end
  end

  // ==========================================================================
  // Bank arbiters
  // ==========================================================================

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    oc_rr_arb #(
        .N(UNITS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (bank_req[bank]),
        .advance(1'b1),
        .grant  (bank_grant[bank])
    );

    always_comb begin
      co_rf_rd_row_c[bank] = '0;
      for (int unit = 0; unit < UNITS; unit++) begin
        if (bank_grant[bank][unit]) co_rf_rd_row_c[bank] = pick_row[unit][bank];
      end
    end

    assign co_rf_rd_en_c[bank] = |bank_req[bank];
  end

  // ==========================================================================
  // Pending and landing slots
  // ==========================================================================

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      taken[unit] = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_grant[bank][unit]) taken[unit] = taken[unit] | share[unit][bank];
      end
      pend_d[unit] = alloc_hit[unit] ? (alloc_need_i & slot_mask[unit]) : (pend_q[unit] & ~taken[unit]);
      reads_done_c[unit] = alloc_hit[unit] ? ((alloc_need_i & slot_mask[unit]) == '0)
                                           : ((pend_q[unit] != '0) && (pend_d[unit] == '0));
      reads_busy_c[unit] = (pend_q[unit] != '0) || (land_q[unit] != '0);
      reads_busy_d[unit] = (pend_d[unit] != '0) || (taken[unit] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
      land_q <= '0;
    end else begin
      pend_q <= pend_d;
      land_q <= taken;
    end
  end

  // ---- slot locations ----
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_loc
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[unit] <= '0;
        row_q[unit]  <= '0;
      end else if (alloc_hit[unit]) begin
        bank_q[unit] <= alloc_bank_i;
        row_q[unit]  <= alloc_row_i;
      end
    end
  end

  assign land_c = land_q;

endmodule
