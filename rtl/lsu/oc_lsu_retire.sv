// ============================================================================
// oc_lsu_retire.sv : killed instructions into the drop unit
// ============================================================================

module oc_lsu_retire
  import oc_pkg::*;
  import oc_lsu_pkg::*;
(
    // kept engine
    input  logic                kp_dr_valid,
    input  oc_lsu_drop_t        kp_dr,
    input  logic                kp_dr_wait,
    output logic                dr_kp_fire,
    // coalescer
    input  logic                co_dr_valid_m3,
    input  oc_lsu_drop_t        co_dr_m3,
    input  logic                co_dr_stall_m3,
    input  logic                co_dr_fault_m3,
    input  logic                kp_fault_ok,
    output logic                dr_co_fire_m3,
    output logic                co_fault_fire_m3,
    // AGU
    input  logic                agu_dr_valid_m2,
    input  oc_lsu_drop_t        agu_dr_m2,
    input  logic                agu_dr_stall_m2,
    output logic                dr_agu_fire_m2,
    // arbiter: main, skid and port drop register
    input  logic          [2:0] arb_dr_valid_m1,
    input  oc_lsu_drop_t  [2:0] arb_dr_m1,
    input  logic          [2:0] arb_dr_stall_m1,
    output logic          [2:0] dr_arb_fire_m1,
    // stream's own events and empty returns
    input  logic                l1q_ev_valid_m5,
    input  oc_sc_t              l1q_ev_sc_m5,
    input  oc_mem_event_t       l1q_ev_m5,
    input  logic                l1q_ret_own_m5,
    input  logic                ret_ok_m5,
    input  logic                l1q_ret_fire_m5,
    input  oc_sc_t              l1q_ret_sc_m5,
    input  oc_ld_rsp_t          l1q_ret_m5,
    // merged event and empty-return ports
    output logic                ev_valid_m5,
    output oc_sc_t              ev_sc_m5,
    output oc_mem_event_t       ev_m5,
    output logic                empty_ret_fire_m5,
    output oc_sc_t              empty_ret_sc_m5,
    output oc_ld_rsp_t          empty_ret_m5
);

  localparam int unsigned SOURCES = LSU_DROP_SOURCES;
  localparam int unsigned SRC_KEPT = 0;
  localparam int unsigned SRC_CO = 1;
  localparam int unsigned SRC_AGU = 2;
  localparam int unsigned SRC_ARB = 3;

  logic          [SOURCES-1:0] src_dr_valid;
  oc_lsu_drop_t  [SOURCES-1:0] src_dr;
  logic          [SOURCES-1:0] src_dr_stall;
  logic          [SOURCES-1:0] src_dr_wait;
  logic          [SOURCES-1:0] dr_src_fire;
  logic                        dr_ev_valid;
  oc_sc_t                      dr_ev_sc;
  oc_mem_event_t               dr_ev;
  oc_sc_t                      dr_ret_sc;
  logic                        dr_ret_fire;
  oc_ld_rsp_t                  dr_ret;

  // ---- sources, oldest first ----
  // Kept engine, then killed instructions oldest first (coalescer, AGU,
  // arbiter main, skid, port drop register). The kept engine never moves
  // otherwise, so it is always held.
  always_comb begin
    src_dr_valid           = '0;
    src_dr_wait            = '0;
    src_dr_valid[SRC_KEPT] = kp_dr_valid;
    src_dr[SRC_KEPT]       = kp_dr;
    src_dr_stall[SRC_KEPT] = 1'b1;
    src_dr_wait[SRC_KEPT]  = kp_dr_wait;
    src_dr_valid[SRC_CO]   = co_dr_valid_m3;
    src_dr[SRC_CO]         = co_dr_m3;
    src_dr_stall[SRC_CO]   = co_dr_stall_m3;
    src_dr_wait[SRC_CO]    = co_dr_fault_m3 && !kp_fault_ok;
    src_dr_valid[SRC_AGU]  = agu_dr_valid_m2;
    src_dr[SRC_AGU]        = agu_dr_m2;
    src_dr_stall[SRC_AGU]  = agu_dr_stall_m2;
    for (int src = SRC_ARB; src < SOURCES; src++) begin
      src_dr_valid[src] = arb_dr_valid_m1[SOURCES-1-src];
      src_dr[src]       = arb_dr_m1[SOURCES-1-src];
      src_dr_stall[src] = arb_dr_stall_m1[SOURCES-1-src];
    end
  end

  assign dr_kp_fire       = dr_src_fire[SRC_KEPT];
  assign dr_co_fire_m3    = dr_src_fire[SRC_CO];
  assign co_fault_fire_m3 = dr_co_fire_m3 && co_dr_fault_m3;
  assign dr_agu_fire_m2   = dr_src_fire[SRC_AGU];

  for (genvar src = SRC_ARB; src < SOURCES; src++) begin : g_drop_fire
    assign dr_arb_fire_m1[SOURCES-1-src] = dr_src_fire[src];
  end

  oc_lsu_drop #(
      .SOURCES(SOURCES)
  ) u_drop (
      .src_dr_valid   (src_dr_valid),
      .src_dr         (src_dr),
      .src_dr_stall   (src_dr_stall),
      .src_dr_wait    (src_dr_wait),
      .dr_src_fire    (dr_src_fire),
      .l1q_ev_valid_m5(l1q_ev_valid_m5),
      .dr_ev_valid    (dr_ev_valid),
      .dr_ev_sc       (dr_ev_sc),
      .dr_ev          (dr_ev),
      .l1q_ret_own_m5 (l1q_ret_own_m5),
      .ret_ok_m5      (ret_ok_m5),
      .dr_ret_sc      (dr_ret_sc),
      .dr_ret_fire    (dr_ret_fire),
      .dr_ret         (dr_ret)
  );

  // ---- merged ports ----
  // The stream owns the empty-return and event inputs whenever it uses them.
  assign empty_ret_fire_m5 = l1q_ret_fire_m5 || dr_ret_fire;
  assign empty_ret_sc_m5   = l1q_ret_own_m5 ? l1q_ret_sc_m5 : dr_ret_sc;
  assign empty_ret_m5      = l1q_ret_own_m5 ? l1q_ret_m5 : dr_ret;
  assign ev_valid_m5       = l1q_ev_valid_m5 || dr_ev_valid;
  assign ev_sc_m5          = l1q_ev_valid_m5 ? l1q_ev_sc_m5 : dr_ev_sc;
  assign ev_m5             = l1q_ev_valid_m5 ? l1q_ev_m5 : dr_ev;

endmodule
