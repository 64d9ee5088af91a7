// ============================================================================
// oc_icache.sv : interface stub, body not written yet
// ============================================================================

module oc_icache
  import oc_pkg::*;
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

  assign ic_fe_req_ready_f0 = '0;
  assign ic_fe_rsp_valid_f1 = '0;
  assign ic_fe_rsp_f1 = '0;
  assign ic_fe_fill_valid_f1 = '0;
  assign ic_fe_fill_f1 = '0;
  assign ic_l1_refill_valid_f1 = '0;
  assign ic_l1_refill_f1 = '0;
  assign ic_lc_inval_done_f1 = '0;

endmodule
