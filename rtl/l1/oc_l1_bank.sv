// ============================================================================
// oc_l1_bank.sv : bank arbitration, fill yield and data array
// ============================================================================

module oc_l1_bank
  import oc_pkg::*;
#(
    parameter  int unsigned ROWS        = 1024,
    localparam int unsigned ROW_W       = $clog2(ROWS),
    localparam int unsigned GROUPS      = OC_AXI_BEATS,
    localparam int unsigned BEAT_WORDS  = OC_AXI_DATA_W / OC_WORD_W,
    localparam int unsigned MACRO_ROWS  = 256,
    localparam int unsigned MACRO_ROW_W = $clog2(MACRO_ROWS),
    localparam int unsigned MACROS      = ROWS / MACRO_ROWS,
    localparam int unsigned MACRO_W     = $clog2(MACROS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // ---- fill beats ----
    input  logic                                    mshr_bank_fill_valid_a,
    input  logic [        ROW_W-1:0]                l1_bank_fill_row_a,
    input  logic [              1:0]                mshr_bank_fill_beat_a,
    input  logic [OC_AXI_DATA_W-1:0]                mshr_bank_fill_data_a,
    output logic                                    bank_mshr_r_hold_a,
    // ---- serve reads ----
    input  logic                                    sv_bank_rd_req_m,
    input  logic [       GROUPS-1:0]                sv_bank_rd_groups_m,
    input  logic                                    sv_bank_rd_urgent_m,
    input  logic [        ROW_W-1:0]                l1_bank_sv_row_m,
    output logic [       GROUPS-1:0]                bank_sv_rd_gnt_m,
    output logic [OC_SMEM_BANKS-1:0][OC_WORD_W-1:0] bank_sv_rdata_m,
    // ---- m3 access ----
    input  logic                                    l1_bank_valid_m3,
    input  logic                                    l1_bank_array_m3,
    input  logic                                    l1_bank_rsp_m3,
    input  logic                                    l1_bank_write_m3,
    input  logic [OC_SMEM_BANKS-1:0]                l1_bank_banks_m3,
    input  logic [OC_SMEM_BANKS-1:0][    ROW_W-1:0] l1_bank_rows_m3,
    input  logic [    OC_LINE_W-1:0]                l1_bank_data_m3,
    input  logic                                    rsp_bank_credit_m3,
    output logic                                    bank_l1_gnt_m3,
    output logic [OC_SMEM_BANKS-1:0][OC_WORD_W-1:0] bank_l1_rdata_m4,
    // ---- row zeroing ----
    input  logic                                    lc_bank_zero_valid_l,
    input  logic [        ROW_W-1:0]                lc_bank_zero_row_l,
    output logic                                    bank_lc_zero_ready_m
);

  logic [OC_SMEM_BANKS-1:0][ MACROS-1:0]                  bank_en;
  logic [OC_SMEM_BANKS-1:0][ MACROS-1:0]                  bank_wr;
  logic [OC_SMEM_BANKS-1:0][ MACROS-1:0][MACRO_ROW_W-1:0] bank_row;
  logic [OC_SMEM_BANKS-1:0][ MACROS-1:0][  OC_WORD_W-1:0] bank_wdata;
  logic [OC_SMEM_BANKS-1:0][ MACROS-1:0][  OC_WORD_W-1:0] macro_rdata;
  logic [OC_SMEM_BANKS-1:0]                               fill_bank;
  logic [      MACRO_W-1:0]                               fill_macro;
  logic [      MACRO_W-1:0]                               sv_macro;
  logic [      MACRO_W-1:0]                               sv_macro_q;
  logic [OC_SMEM_BANKS-1:0][MACRO_W-1:0]                  m3_macro;
  logic [OC_SMEM_BANKS-1:0][MACRO_W-1:0]                  m4_macro_q;
  logic                                                   m3_conflict;
  logic                                                   m3_fill_conflict;
  logic                                                   fill_starve;
  logic                                                   fill_starve_q;
  logic                                                   fill_yield_q;
  logic                                                   zero_gnt;

  // ---- bank arbitration ----
  // Fill beats first, then the serve read, then m3, then zeroing rows. Two
  // accesses conflict only where they need one macro of one bank. The serve
  // read takes every word group of its line that the fill beat leaves free,
  // so a line streaming in at one beat a cycle never locks it out.
  assign fill_macro = l1_bank_fill_row_a[ROW_W-1-:MACRO_W];
  assign sv_macro   = l1_bank_sv_row_m[ROW_W-1-:MACRO_W];

  always_comb begin
    m3_conflict      = 1'b0;
    m3_fill_conflict = 1'b0;
    for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
      fill_bank[bank] = mshr_bank_fill_valid_a && ((bank / BEAT_WORDS) == 32'(mshr_bank_fill_beat_a));
      m3_macro[bank] = l1_bank_rows_m3[bank][ROW_W-1-:MACRO_W];
      if (l1_bank_banks_m3[bank] && fill_bank[bank] && fill_macro == m3_macro[bank]) begin
        m3_conflict      = 1'b1;
        m3_fill_conflict = 1'b1;
      end
      if (l1_bank_banks_m3[bank] && bank_sv_rd_gnt_m[bank/BEAT_WORDS] && sv_macro == m3_macro[bank])
        m3_conflict = 1'b1;
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      bank_sv_rd_gnt_m[group] = sv_bank_rd_groups_m[group]
          && !(mshr_bank_fill_valid_a && fill_macro == sv_macro
               && 32'(mshr_bank_fill_beat_a) == group);
    end
  end

  assign bank_l1_gnt_m3 = l1_bank_valid_m3 && l1_bank_array_m3 && !m3_conflict
                       && (!l1_bank_rsp_m3 || rsp_bank_credit_m3);

  // ---- fill yield ----
  // A stream of fill beats into one macro can hold off a full-row reader for
  // as long as it lasts. After two cycles in a row in which m3 or a serve read
  // that the targets wait for lost banks to a fill, rready is held low for one
  // cycle, so the reader gets every bank.
  assign fill_starve = (sv_bank_rd_urgent_m && (bank_sv_rd_gnt_m != sv_bank_rd_groups_m))
                     || (l1_bank_valid_m3 && l1_bank_array_m3 && m3_fill_conflict
                         && (!l1_bank_rsp_m3 || rsp_bank_credit_m3));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_starve_q <= 1'b0;
      fill_yield_q  <= 1'b0;
    end else begin
      fill_starve_q <= fill_starve && !fill_yield_q;
      fill_yield_q  <= fill_starve && fill_starve_q;
    end
  end

  assign bank_mshr_r_hold_a = fill_yield_q;

  // ---- row zeroing ----
  assign zero_gnt = lc_bank_zero_valid_l && !mshr_bank_fill_valid_a && !sv_bank_rd_req_m
                 && !(l1_bank_valid_m3 && l1_bank_array_m3);
  assign bank_lc_zero_ready_m = zero_gnt;

  // ---- macro ports ----
  always_comb begin
    for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
      for (int macro = 0; macro < MACROS; macro++) begin
        bank_en[bank][macro]    = 1'b0;
        bank_wr[bank][macro]    = 1'b0;
        bank_row[bank][macro]   = lc_bank_zero_row_l[MACRO_ROW_W-1:0];
        bank_wdata[bank][macro] = '0;
        if (fill_bank[bank] && fill_macro == MACRO_W'(macro)) begin
          bank_en[bank][macro]    = 1'b1;
          bank_wr[bank][macro]    = 1'b1;
          bank_row[bank][macro]   = l1_bank_fill_row_a[MACRO_ROW_W-1:0];
          bank_wdata[bank][macro] = mshr_bank_fill_data_a[(bank%BEAT_WORDS)*OC_WORD_W+:OC_WORD_W];
        end else if (bank_sv_rd_gnt_m[bank/BEAT_WORDS] && sv_macro == MACRO_W'(macro)) begin
          bank_en[bank][macro]  = 1'b1;
          bank_row[bank][macro] = l1_bank_sv_row_m[MACRO_ROW_W-1:0];
        end else if (bank_l1_gnt_m3 && l1_bank_banks_m3[bank] && m3_macro[bank] == MACRO_W'(macro))
        begin
          bank_en[bank][macro]    = 1'b1;
          bank_wr[bank][macro]    = l1_bank_write_m3;
          bank_row[bank][macro]   = l1_bank_rows_m3[bank][MACRO_ROW_W-1:0];
          bank_wdata[bank][macro] = l1_bank_data_m3[bank*OC_WORD_W+:OC_WORD_W];
        end else if (zero_gnt && lc_bank_zero_row_l[ROW_W-1-:MACRO_W] == MACRO_W'(macro)) begin
          bank_en[bank][macro] = 1'b1;
          bank_wr[bank][macro] = 1'b1;
        end
      end
    end
  end

  oc_smem_array #(
      .ROWS(ROWS)
  ) u_array (
      .clk             (clk),
      .rst_n           (rst_n),
      .l1_bank_en_m3   (bank_en),
      .l1_bank_wr_m3   (bank_wr),
      .l1_bank_row_m3  (bank_row),
      .l1_bank_wdata_m3(bank_wdata),
      .l1_bank_rdata_m4(macro_rdata)
  );

  // ---- read data, from the macro each reader used ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_macro_q <= '0;
      m4_macro_q <= '0;
    end else begin
      if (bank_sv_rd_gnt_m != '0) sv_macro_q <= sv_macro;
      if (bank_l1_gnt_m3) m4_macro_q <= m3_macro;
    end
  end

  always_comb begin
    for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
      bank_sv_rdata_m[bank]  = macro_rdata[bank][sv_macro_q];
      bank_l1_rdata_m4[bank] = macro_rdata[bank][m4_macro_q[bank]];
    end
  end

endmodule
