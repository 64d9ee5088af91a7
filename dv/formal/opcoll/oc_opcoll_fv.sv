// ============================================================================
// oc_opcoll_fv.sv : formal harness for operand delivery
// ============================================================================

module oc_opcoll_fv #(
    parameter  int unsigned UNITS      = 3,
    parameter  int unsigned SLOTS      = 2,
    parameter  int unsigned BANKS      = 2,
    parameter  int unsigned BANK_W     = 1,
    parameter  int unsigned ROW_W      = 1,
    localparam int unsigned UNIT_W     = $clog2(UNITS),
    // every slot of a unit may name one bank
    localparam int unsigned LAND_BOUND = SLOTS * UNITS,
    localparam int unsigned AGE_W      = $clog2(LAND_BOUND + 2)
) (
    input logic                          clk,
    input logic                          alloc_valid_i,
    input logic [UNIT_W-1:0]             alloc_unit_i,
    input logic [ SLOTS-1:0]             alloc_need_i,
    input logic [ SLOTS-1:0][BANK_W-1:0] alloc_bank_i,
    input logic [ SLOTS-1:0][ ROW_W-1:0] alloc_row_i
);

  // ---- reset in the first cycle ----
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- design ----
  logic [BANKS-1:0]            co_rf_rd_en_c;
  logic [BANKS-1:0][ROW_W-1:0] co_rf_rd_row_c;
  logic [UNITS-1:0][SLOTS-1:0] land_c;
  logic [UNITS-1:0]            reads_busy_c;
  logic [UNITS-1:0]            reads_done_c;

  oc_bank_arb #(
      .UNITS       (UNITS),
      .SLOTS       (SLOTS),
      .NARROW_SLOTS(SLOTS),
      .WIDE_UNITS  ('0),
      .BANKS       (BANKS),
      .BANK_W      (BANK_W),
      .ROW_W       (ROW_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid_i (alloc_valid_i),
      .alloc_unit_i  (alloc_unit_i),
      .alloc_need_i  (alloc_need_i),
      .alloc_bank_i  (alloc_bank_i),
      .alloc_row_i   (alloc_row_i),
      .co_rf_rd_en_c (co_rf_rd_en_c),
      .co_rf_rd_row_c(co_rf_rd_row_c),
      .land_c        (land_c),
      .reads_busy_c  (reads_busy_c),
      .reads_done_c  (reads_done_c)
  );

  // ---- environment: a unit is allocated only while it has no reads ----
  always_comb begin
    if (rst_n && alloc_valid_i) assume ((32'(alloc_unit_i) < UNITS) && !reads_busy_c[alloc_unit_i]);
  end

  // ---- reference bookkeeping ----
  logic [BANKS-1:0]            rd_en_q;
  logic [BANKS-1:0][ROW_W-1:0] rd_row_q;

  always_ff @(posedge clk) begin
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

    assign alloc_hit = alloc_valid_i && (alloc_unit_i == UNIT_W'(unit));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        need_q <= '0;
        got_q  <= '0;
        bank_q <= '0;
        row_q  <= '0;
        age_q  <= '0;
      end else if (alloc_hit) begin
        need_q <= alloc_need_i;
        got_q  <= '0;
        bank_q <= alloc_bank_i;
        row_q  <= alloc_row_i;
        age_q  <= AGE_W'(1);
      end else begin
        got_q <= got_q | land_c[unit];
        if (age_q != '1) age_q <= age_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        // delivered only when requested, and once
        assert ((land_c[unit] & ~(need_q & ~got_q)) == '0);
        // every requested operand delivered when the unit reports no reads
        assert (reads_busy_c[unit] || (got_q == need_q));
        // within the bound
        assert (!reads_busy_c[unit] || (age_q <= AGE_W'(LAND_BOUND)));
        // the bound is reached
        cover (reads_busy_c[unit] && (age_q == AGE_W'(LAND_BOUND)));
        // one completion per instruction
        assert (!reads_done_c[unit] || alloc_hit || ((need_q & ~got_q & ~land_c[unit]) != '0));
      end
    end

    // data read from the slot's own bank and row
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      always_comb begin
        if (rst_n && land_c[unit][slot]) begin
          assert (rd_en_q[bank_q[slot]] && (rd_row_q[bank_q[slot]] == row_q[slot]));
        end
      end
    end
  end

endmodule
