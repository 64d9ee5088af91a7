// ============================================================================
// oc_opcoll_arb_chk.sv : operand delivery once and within the bound
// ============================================================================

module oc_opcoll_arb_chk #(
    parameter int unsigned             UNITS          = 8,
    parameter int unsigned             SLOTS          = 6,
    parameter int unsigned             NARROW_SLOTS   = 3,
    parameter logic        [UNITS-1:0] WIDE_UNITS     = '0,
    parameter int unsigned             BANKS          = 4,
    parameter int unsigned             BANK_W         = 2,
    parameter int unsigned             ROW_W          = 7,
    parameter int unsigned             READS_PER_BANK = 3,
    parameter int unsigned             UNIT_W         = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          alloc_valid_i,
    input logic [UNIT_W-1:0]             alloc_unit_i,
    input logic [ SLOTS-1:0]             alloc_need_i,
    input logic [ SLOTS-1:0][BANK_W-1:0] alloc_bank_i,
    input logic [ SLOTS-1:0][ ROW_W-1:0] alloc_row_i,
    input logic [ BANKS-1:0]             co_rf_rd_en_c,
    input logic [ BANKS-1:0][ ROW_W-1:0] co_rf_rd_row_c,
    input logic [ UNITS-1:0][ SLOTS-1:0] land_c,
    input logic [ UNITS-1:0]             reads_busy_c,
    input logic [ UNITS-1:0]             reads_done_c
);

  // Each bank arbiter passes a waiting unit over at most UNITS - 1 times per
  // read, so the last read of a unit lands at most READS_PER_BANK * UNITS
  // cycles after its allocation cycle.
  localparam int unsigned LAND_BOUND = READS_PER_BANK * UNITS;
  localparam int unsigned AGE_W = $clog2(LAND_BOUND + 2);

  logic [BANKS-1:0]            rd_en_q;
  logic [BANKS-1:0][ROW_W-1:0] rd_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q  <= '0;
      rd_row_q <= '0;
    end else begin
      rd_en_q  <= co_rf_rd_en_c;
      rd_row_q <= co_rf_rd_row_c;
    end
  end

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    logic                         alloc_hit;
    logic [SLOTS-1:0]             need_q;
    logic [SLOTS-1:0]             got_q;
    logic [SLOTS-1:0][BANK_W-1:0] bank_q;
    logic [SLOTS-1:0][ ROW_W-1:0] row_q;
    logic [AGE_W-1:0]             age_q;
    logic [SLOTS-1:0]             slot_mask;

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_mask
      assign slot_mask[slot] = WIDE_UNITS[unit] || (slot < NARROW_SLOTS);
    end

    assign alloc_hit = alloc_valid_i && (alloc_unit_i == UNIT_W'(unit));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        need_q <= '0;
        got_q  <= '0;
        bank_q <= '0;
        row_q  <= '0;
        age_q  <= '0;
      end else if (alloc_hit) begin
        need_q <= alloc_need_i & slot_mask;
        got_q  <= '0;
        bank_q <= alloc_bank_i;
        row_q  <= alloc_row_i;
        age_q  <= AGE_W'(1);
      end else begin
        got_q <= got_q | land_c[unit];
        if (age_q != '1) age_q <= age_q + 1'b1;
      end
    end

    // ---- allocation only to an idle unit ----
    a_alloc_idle :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_hit |-> !reads_busy_c[unit]);

    // ---- exactly once ----
    a_land_requested :
    assert property (@(posedge clk) disable iff (!rst_n) (land_c[unit] & ~(need_q & ~got_q)) == '0);
    a_all_landed :
    assert property (@(posedge clk) disable iff (!rst_n) !reads_busy_c[unit] |-> (got_q == need_q));
    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        reads_done_c[unit] && !alloc_hit |-> ((need_q & ~got_q & ~land_c[unit]) != '0));

    // ---- bound ----
    a_land_bound :
    assert property (@(posedge clk) disable iff (!rst_n) reads_busy_c[unit] |-> (age_q <= AGE_W'(LAND_BOUND)));

    // ---- data comes from the slot's own row ----
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_land_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          land_c[unit][slot] |-> rd_en_q[bank_q[slot]] && (rd_row_q[bank_q[slot]] == row_q[slot]));
    end
  end

endmodule
