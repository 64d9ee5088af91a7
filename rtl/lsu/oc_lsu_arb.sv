// ============================================================================
// oc_lsu_arb.sv : sub-core port arbiter and request skid buffer
// ============================================================================

module oc_lsu_arb
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [NUM_SUBCORES-1:0] sc_lsu_req_valid_c,
    input  oc_lsu_req_t [NUM_SUBCORES-1:0] sc_lsu_req_c,
    output logic        [NUM_SUBCORES-1:0] lsu_sc_req_ready_m0,
    output logic                           arb_agu_valid_m1,
    output oc_lsu_acc_t                    arb_agu_m1,
    input  logic                           agu_arb_ready_m1
);

  // ==========================================================================
  // m0: round-robin grant
  // ==========================================================================

  logic        [NUM_SUBCORES-1:0] grant_m0;
  logic                           accept_m0;
  oc_lsu_acc_t                    in_m0;
  logic                           skid_valid_q;

  if (NUM_SUBCORES > 1) begin : g_arb
    oc_rr_arb #(
        .N(NUM_SUBCORES)
    ) u_rr_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (sc_lsu_req_valid_c),
        .advance(accept_m0),
        .grant  (grant_m0)
    );
  end else begin : g_single
    assign grant_m0 = sc_lsu_req_valid_c;
  end

  // ---- out of reset ----
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // The port ready comes from flops, so the long stall path of the
  // coalescer ends at the skid register instead of reaching the sub-cores.
  assign lsu_sc_req_ready_m0 = grant_m0 & {NUM_SUBCORES{!skid_valid_q && live_q}};
  assign accept_m0           = (sc_lsu_req_valid_c & lsu_sc_req_ready_m0) != '0;

  always_comb begin
    oc_lsu_req_t picked;
    picked = '0;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      picked |= grant_m0[sc] ? sc_lsu_req_c[sc] : '0;
    end
    in_m0.sc = '0;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      in_m0.sc |= grant_m0[sc] ? oc_sc_t'(sc) : '0;
    end
    in_m0.op            = picked.op;
    in_m0.space         = picked.space;
    in_m0.atom          = picked.atom;
    in_m0.atom_unsigned = picked.atom_unsigned;
    in_m0.cta           = picked.cta;
    in_m0.wslot         = picked.wslot;
    in_m0.seq           = picked.seq;
    in_m0.pc            = picked.pc;
    in_m0.mask          = picked.mask;
    in_m0.offset        = picked.offset;
    in_m0.addr          = picked.addr;
    in_m0.data          = picked.data;
    in_m0.cmp           = picked.cmp;
    in_m0.tag           = picked.tag;
  end

  // ==========================================================================
  // m1: main and skid registers
  // ==========================================================================

  logic        main_valid_q;
  oc_lsu_acc_t main_q;
  oc_lsu_acc_t skid_q;
  logic        main_free;

  assign main_free = !main_valid_q || agu_arb_ready_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_free) begin
      main_valid_q <= skid_valid_q || accept_m0;
      skid_valid_q <= 1'b0;
    end else if (accept_m0) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Payload is read only while its valid flag is set.
  always_ff @(posedge clk) begin
    if (main_free) main_q <= skid_valid_q ? skid_q : in_m0;
  end

  always_ff @(posedge clk) begin
    if (!main_free && accept_m0) skid_q <= in_m0;
  end

  assign arb_agu_valid_m1 = main_valid_q;
  assign arb_agu_m1       = main_q;

endmodule
