// ============================================================================
// oc_lsu_kill.sv : registered kill level and records
// ============================================================================

module oc_lsu_kill
  import oc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic    [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input  oc_rec_t [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    output logic    [OC_CTA_SLOTS-1:0] kill_q,
    output oc_rec_t [OC_CTA_SLOTS-1:0] rec_q
);

  // Registered here, so the stream's long stall chain never starts at the
  // kill inputs. Every step sees a kill one cycle late. The coalescer and
  // the request port load their kill flags from the inputs with the same
  // delay.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= '0;
      rec_q  <= '0;
    end else begin
      kill_q <= lc_all_kill_l;
      rec_q  <= lc_all_rec_l;
    end
  end

endmodule
