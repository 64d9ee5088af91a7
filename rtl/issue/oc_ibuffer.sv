// ============================================================================
// oc_ibuffer.sv : two in-order decoded entries per warp
// ============================================================================

module oc_ibuffer
  import oc_pkg::*;
#(
    parameter  int unsigned WARP_SLOTS = 16,
    localparam int unsigned IB_SLOTS   = 2
) (
    input logic clk,
    input logic rst_n,

    // decode write
    input logic                     de_ib_wr_valid_d,
    input oc_wslot_t                de_ib_wr_wslot_d,
    input logic      [         1:0] de_ib_wr_count_d,
    input oc_instr_t [IB_SLOTS-1:0] de_ib_wr_instr_d,

    // scoreboard terms for the next contents
    output oc_instr_t [WARP_SLOTS-1:0][IB_SLOTS-1:0] ib_sb_next_d,
    input  logic      [WARP_SLOTS-1:0][IB_SLOTS-1:0] sb_ib_ready_d,
    input  logic      [WARP_SLOTS-1:0][IB_SLOTS-1:0] sb_ib_load_wait_d,

    // issue
    input  logic                       is_ib_pop_valid_i,
    input  oc_wslot_t                  is_ib_pop_wslot_i,
    input  logic      [WARP_SLOTS-1:0] is_ib_flush_i,
    output logic      [WARP_SLOTS-1:0] ib_is_head_valid_i,
    output oc_instr_t [WARP_SLOTS-1:0] ib_is_head_i,
    output logic      [WARP_SLOTS-1:0] ib_is_head_ready_i,
    output logic      [WARP_SLOTS-1:0] ib_is_head_load_wait_i,

    // fetch credit
    output logic [WARP_SLOTS-1:0][1:0] de_fe_ibuf_free_d
);

  oc_instr_t [WARP_SLOTS-1:0][IB_SLOTS-1:0] entry_q;
  logic      [WARP_SLOTS-1:0][IB_SLOTS-1:0] valid_q;
  logic      [WARP_SLOTS-1:0][IB_SLOTS-1:0] ready_q;
  logic      [WARP_SLOTS-1:0][IB_SLOTS-1:0] load_wait_q;
  logic      [WARP_SLOTS-1:0]               head_q;

  // ---- write slot selection ----
  // The first new instruction goes to the head when the warp is empty and
  // behind it otherwise; fetch never sends more than the free count.
  logic      [WARP_SLOTS-1:0][IB_SLOTS-1:0] wr_en;
  logic      [WARP_SLOTS-1:0][IB_SLOTS-1:0] wr_sel;
  logic      [WARP_SLOTS-1:0]               first;

  always_comb begin
    wr_en  = '0;
    wr_sel = '0;
    for (int w = 0; w < WARP_SLOTS; w++) begin
      first[w] = (valid_q[w] == '0) ? head_q[w] : !head_q[w];
      if (de_ib_wr_valid_d && (de_ib_wr_wslot_d == oc_wslot_t'(w)) && !is_ib_flush_i[w]) begin
        if (de_ib_wr_count_d != '0) begin
          wr_en[w][first[w]]  = 1'b1;
          wr_sel[w][first[w]] = 1'b0;
        end
        if ((de_ib_wr_count_d == 2'd2) && (valid_q[w] == '0)) begin
          wr_en[w][!first[w]]  = 1'b1;
          wr_sel[w][!first[w]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      for (int s = 0; s < IB_SLOTS; s++) begin
        ib_sb_next_d[w][s] = wr_en[w][s] ? de_ib_wr_instr_d[wr_sel[w][s]] : entry_q[w][s];
      end
    end
  end

  // ---- storage ----
  // Entry payloads need no reset: a slot is read only while its valid bit is set.
  always_ff @(posedge clk) begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      for (int s = 0; s < IB_SLOTS; s++) begin
        if (wr_en[w][s]) entry_q[w][s] <= de_ib_wr_instr_d[wr_sel[w][s]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= '0;
      load_wait_q <= '0;
    end else begin
      ready_q     <= sb_ib_ready_d;
      load_wait_q <= sb_ib_load_wait_d;
    end
  end

  // ---- valid bits and head ----
  logic [WARP_SLOTS-1:0] pop_here;

  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      pop_here[w] = is_ib_pop_valid_i && (is_ib_pop_wslot_i == oc_wslot_t'(w));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q  <= '0;
    end else begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if (is_ib_flush_i[w]) begin
          valid_q[w] <= '0;
          head_q[w]  <= 1'b0;
        end else begin
          for (int s = 0; s < IB_SLOTS; s++) begin
            if (wr_en[w][s]) valid_q[w][s] <= 1'b1;
            else if (pop_here[w] && (head_q[w] == s[0])) valid_q[w][s] <= 1'b0;
          end
          if (pop_here[w]) head_q[w] <= !head_q[w];
        end
      end
    end
  end

  // ---- outputs ----
  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      ib_is_head_valid_i[w]     = valid_q[w][head_q[w]];
      ib_is_head_i[w]           = entry_q[w][head_q[w]];
      ib_is_head_ready_i[w]     = ready_q[w][head_q[w]];
      ib_is_head_load_wait_i[w] = load_wait_q[w][head_q[w]];
      de_fe_ibuf_free_d[w]      = 2'(!valid_q[w][0]) + 2'(!valid_q[w][1]);
    end
  end

endmodule
