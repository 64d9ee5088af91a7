// ============================================================================
// oc_lsu_drop.sv : retirement of killed instructions before the L1
// ============================================================================

module oc_lsu_drop
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned SOURCES = 4
) (
    // waiting killed instructions, oldest source first
    input  logic          [SOURCES-1:0] src_dr_valid,
    input  oc_lsu_drop_t  [SOURCES-1:0] src_dr,
    input  logic          [SOURCES-1:0] src_dr_stall,
    input  logic          [SOURCES-1:0] src_dr_wait,
    output logic          [SOURCES-1:0] dr_src_fire,
    // event port, free when the stream sends none
    input  logic                        l1q_ev_valid_m5,
    output logic                        dr_ev_valid,
    output oc_sc_t                      dr_ev_sc,
    output oc_mem_event_t               dr_ev,
    // empty return, free when the stream holds no load without access
    input  logic                        l1q_ret_own_m5,
    input  logic                        ret_ok_m5,
    output oc_sc_t                      dr_ret_sc,
    output logic                        dr_ret_fire,
    output oc_ld_rsp_t                  dr_ret
);

  // ---- pick ----
  // The pick looks only at registered state, so the return room that it
  // selects never depends on the stream moving. A picked instruction that
  // moves on instead is not dropped.
  logic         [SOURCES-1:0] pick;
  oc_lsu_drop_t               picked;
  logic                       go;

  always_comb begin
    pick = '0;
    for (int src = SOURCES - 1; src >= 0; src--) begin
      if (src_dr_valid[src]) pick = SOURCES'(1) << src;
    end
    picked = '0;
    for (int src = 0; src < SOURCES; src++) begin
      picked |= pick[src] ? src_dr[src] : '0;
    end
  end

  assign go = ((pick & src_dr_stall) != '0) && ((pick & src_dr_wait) == '0) && !l1q_ev_valid_m5 &&
              (!picked.load || (!l1q_ret_own_m5 && ret_ok_m5));
  assign dr_src_fire = pick & {SOURCES{go}};

  // ---- entered, and done for a store ----
  assign dr_ev_valid = go;
  assign dr_ev_sc = picked.sc;

  always_comb begin
    dr_ev            = '0;
    dr_ev.entered    = picked.entered;
    dr_ev.store_done = picked.store;
    dr_ev.wslot      = picked.wslot;
  end

  // ---- empty last return of a load ----
  assign dr_ret_sc   = picked.sc;
  assign dr_ret_fire = go && picked.load;

  always_comb begin
    dr_ret          = '0;
    dr_ret.last     = 1'b1;
    dr_ret.to_stack = picked.to_stack;
    dr_ret.tag      = picked.tag;
  end

endmodule
