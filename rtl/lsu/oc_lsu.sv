// ============================================================================
// oc_lsu.sv : load-store unit top
// ============================================================================

module oc_lsu
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned ARRAY_KB = 128
) (
    input logic clk,
    input logic rst_n,
    input logic lc_all_cta_cfg_valid_l,
    input oc_cta_t lc_all_cta_cfg_slot_l,
    input oc_cta_cfg_t lc_all_cta_cfg_l,
    input logic [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input oc_rec_t [OC_CTA_SLOTS-1:0] lc_all_rec_l,
    input logic [NUM_SUBCORES-1:0] sc_lsu_req_valid_c,
    input oc_lsu_req_t [NUM_SUBCORES-1:0] sc_lsu_req_c,
    output logic [NUM_SUBCORES-1:0] lsu_sc_req_ready_m0,
    output logic [NUM_SUBCORES-1:0] lsu_sc_ld_rsp_valid_m7,
    output oc_ld_rsp_t [NUM_SUBCORES-1:0] lsu_sc_ld_rsp_m7,
    input logic [NUM_SUBCORES-1:0] sc_lsu_ld_rsp_ready_w,
    output logic [NUM_SUBCORES-1:0] lsu_sc_event_valid_m,
    output oc_mem_event_t [NUM_SUBCORES-1:0] lsu_sc_event_m,
    output logic lsu_lc_fault_valid_m,
    output oc_fault_t lsu_lc_fault_m,
    output logic lsu_lc_smem_pass_m,
    output logic lsu_l1_req_valid_m1,
    output oc_l1_req_t lsu_l1_req_m1,
    input logic l1_lsu_req_ready_m1,
    input logic l1_lsu_kept_ready_m1,
    input logic l1_lsu_kept_store_ready_m1,
    input logic l1_lsu_rsp_valid_m4,
    input oc_l1_rsp_t l1_lsu_rsp_m4,
    output logic lsu_l1_rsp_ready_m4,
    input logic l1_lsu_wr_rsp_valid_a,
    input oc_l1_wr_rsp_t l1_lsu_wr_rsp_a,
    input logic l1_lsu_atom_rsp_valid_a,
    input oc_l1_rsp_t l1_lsu_atom_rsp_a,
    input logic l1_lsu_atom_wr_rsp_valid_a,
    input oc_l1_wr_rsp_t l1_lsu_atom_wr_rsp_a,
    input logic [7:0] lc_lsu_atom_retry_l
);

  // ==========================================================================
  // Internal wiring
  // ==========================================================================

  logic                                 arb_agu_valid_m1;
  oc_lsu_acc_t                          arb_agu_m1;
  logic                                 agu_arb_ready_m1;
  oc_cta_t                              agu_cfg_cta_m1;
  oc_space_e                            agu_cfg_space_m1;
  oc_lsu_win_t                          cfg_agu_win_m1;
  logic                                 agu_co_valid_m2;
  oc_lsu_chk_t                          agu_co_m2;
  logic                                 co_agu_ready_m2;
  logic                                 ldt_co_free_m2;
  logic              [    OC_LDT_W-1:0] ldt_co_free_idx_m2;
  logic                                 co_ldt_alloc_m2;
  logic                                 wt_co_credit_ok_m2;
  logic                                 co_wt_credit_take_m2;
  logic                                 co_l1q_valid_m3;
  logic                                 co_l1q_kept_m3;
  oc_lsu_beat_t                         co_l1q_m3;
  logic                                 l1q_co_ready_m3;
  logic                                 wt_l1q_ready_m4;
  logic                                 l1q_wt_push_m4;
  oc_lsu_wr_t                           l1q_wt_m4;
  logic                                 fault_ok_m5;
  logic                                 ret_ok_m5;
  logic                                 l1q_fault_fire_m5;
  oc_fault_t                            l1q_fault_m5;
  logic                                 l1q_ret_fire_m5;
  oc_sc_t                               l1q_ret_sc_m5;
  oc_ld_rsp_t                           l1q_ret_m5;
  logic                                 l1q_ev_valid_m5;
  oc_sc_t                               l1q_ev_sc_m5;
  oc_mem_event_t                        l1q_ev_m5;
  logic                                 ret_ldt_valid_m4;
  logic              [    OC_LDT_W-1:0] ret_ldt_idx_m4;
  oc_lane_mask_t                        ret_ldt_lanes_m4;
  logic                                 ret_ldt_err_m4;
  oc_lsu_ldt_info_t                     ldt_ret_info_m4;
  logic                                 ldt_ret_last_m4;
  logic                                 ret_ldt_decerr_m4;
  oc_lane_mask_t                        ldt_ret_err_lanes_m4;
  logic                                 ldt_ret_decerr_m4;
  oc_lsu_wofs_t                         ldt_ret_wofs_m5;
  // Read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic              [ LSU_LDT_ALL-1:0] ldt_busy_q;
  logic                                 wt_head_valid_a;
  logic              [NUM_SUBCORES-1:0] wt_done_lost_a;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 ret_fault_fire_m5;
  oc_fault_t                            ret_fault_m5;
  logic                                 wt_fault_fire_a;
  oc_fault_t                            wt_fault_a;
  logic              [NUM_SUBCORES-1:0] wt_ev_valid_a;
  oc_wslot_t         [NUM_SUBCORES-1:0] wt_ev_wslot_a;
  logic              [NUM_SUBCORES-1:0] ev_wt_pop_a;
  logic              [NUM_SUBCORES-1:0] ret_ev_valid_m7;
  oc_wslot_t         [NUM_SUBCORES-1:0] ret_ev_wslot_m7;
  logic              [NUM_SUBCORES-1:0] ev_ret_pop_m7;

  logic              [ LSU_LDT_ALL-1:0] ret_ldt_free_m6;
  oc_lsu_ldt_info_t  [ LSU_LDT_ALL-1:0] ldt_ret_info_q;
  logic                                 ret_co_valid_m5;
  logic              [    OC_LDT_W-1:0] ret_co_idx_m5;
  oc_warp_data_t                        ret_co_old_m5;
  logic                                 co_ret_abort_valid_m3;
  logic              [    OC_LDT_W-1:0] co_ret_abort_idx_m3;
  oc_lane_mask_t                        co_ret_abort_lanes_m3;
  logic                                 ret_co_abort_ready_m3;

  logic                                 co_at_valid_m3;
  oc_lsu_gatom_t                        co_at_m3;
  logic                                 at_co_ready_m3;
  logic                                 l1q_at_enter_m5;
  oc_line_addr_t                        l1q_at_line_m5;
  logic                                 at_l1q_hazard_m5;
  logic                                 at_l1q_req_valid;
  oc_l1_req_t                           at_l1q_req;
  logic                                 l1q_at_req_ready;
  logic                                 at_ret_valid_m4;
  oc_lsu_gatom_ret_t                    at_ret_m4;
  logic                                 ret_at_ready_m4;
  logic                                 at_fault_valid;
  oc_fault_t                            at_fault;
  logic                                 at_fault_ok;
  logic              [NUM_SUBCORES-1:0] arb_req_valid_c;
  logic              [NUM_SUBCORES-1:0] arb_ret_credit_take_m0;
  logic              [NUM_SUBCORES-1:0] ret_arb_credit_ok_m0;
  logic              [NUM_SUBCORES-1:0] ret_arb_kill_ok_m0;
  // Read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic                                 at_busy;
  logic                                 agu_side_m2;
  // verilator lint_on UNUSEDSIGNAL

  // ---- kill drop and kept instructions ----
  logic                                 l1q_ret_own_m5;
  logic              [             2:0] arb_dr_valid_m1;
  oc_lsu_drop_t      [             2:0] arb_dr_m1;
  logic              [             2:0] arb_dr_stall_m1;
  logic              [             2:0] dr_arb_fire_m1;
  logic                                 agu_dr_valid_m2;
  oc_lsu_drop_t                         agu_dr_m2;
  logic                                 agu_dr_stall_m2;
  logic                                 dr_agu_fire_m2;
  logic                                 co_dr_valid_m3;
  oc_lsu_drop_t                         co_dr_m3;
  logic                                 co_dr_stall_m3;
  logic                                 co_dr_fault_m3;
  oc_fault_t                            co_dr_flt_m3;
  logic                                 co_fault_fire_m3;
  logic                                 dr_co_fire_m3;
  logic                                 l1q_ret_abort_m5;
  logic              [    OC_LDT_W-1:0] l1q_ret_idx_m5;
  oc_lane_mask_t                        l1q_ret_lanes_m5;
  logic                                 ret_l1q_ready_m5;
  logic                                 abort_valid_m3;
  logic              [    OC_LDT_W-1:0] abort_idx_m3;
  oc_lane_mask_t                        abort_lanes_m3;
  logic                                 abort_ready_m3;
  logic                                 empty_ret_fire_m5;
  oc_sc_t                               empty_ret_sc_m5;
  oc_ld_rsp_t                           empty_ret_m5;
  logic                                 ev_valid_m5;
  oc_sc_t                               ev_sc_m5;
  oc_mem_event_t                        ev_m5;
  logic                                 arb_kp_valid_m1;
  oc_lsu_acc_t                          arb_kp_m1;
  logic                                 agu_kp_ready_m1;
  logic                                 kp_agu_free;
  logic                                 agu_kp_load;
  oc_lsu_acc_t                          agu_kp_acc;
  oc_lsu_win_t                          agu_kp_win;
  logic                                 kp_dr_valid;
  oc_lsu_drop_t                         kp_dr;
  logic                                 kp_dr_wait;
  logic                                 kp_fault_ok;
  logic                                 kp_fault_fire;
  oc_fault_t                            kp_fault;
  logic                                 kp_ldt_want;
  logic                                 kp_ldt_alloc;
  oc_lsu_ldt_info_t                     kp_ldt_info;
  oc_lane_mask_t                        kp_ldt_mask;
  oc_lsu_wofs_t                         kp_ldt_wofs;
  logic                                 ldt_alloc_m2;
  logic                                 ldt_kept_m2;
  oc_lsu_ldt_info_t                     ldt_info_m2;
  oc_lane_mask_t                        ldt_mask_m2;
  oc_lsu_wofs_t                         ldt_wofs_m2;
  logic                                 ldt_co_free_gate_m2;
  logic                                 dr_kp_fire;
  logic                                 kp_l1q_req_valid;
  oc_l1_req_t                           kp_l1q_req;
  logic                                 l1q_kp_req_ready;
  logic                                 kp_busy;
  // Read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic                                 kp_step;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Kill level and records
  // ==========================================================================

  logic              [OC_CTA_SLOTS-1:0] kill_q;
  oc_rec_t           [OC_CTA_SLOTS-1:0] rec_q;

  oc_lsu_kill u_kill (
      .clk          (clk),
      .rst_n        (rst_n),
      .lc_all_kill_l(lc_all_kill_l),
      .lc_all_rec_l (lc_all_rec_l),
      .kill_q       (kill_q),
      .rec_q        (rec_q)
  );

  // ==========================================================================
  // m0-m1: return credits and arbitration
  // ==========================================================================

  oc_lsu_gate #(
      .NUM_SUBCORES(NUM_SUBCORES)
  ) u_gate (
      .kill_q                (kill_q),
      .sc_lsu_req_valid_c    (sc_lsu_req_valid_c),
      .sc_lsu_req_c          (sc_lsu_req_c),
      .lsu_sc_req_ready_m0   (lsu_sc_req_ready_m0),
      .ret_arb_credit_ok_m0  (ret_arb_credit_ok_m0),
      .ret_arb_kill_ok_m0    (ret_arb_kill_ok_m0),
      .arb_req_valid_c       (arb_req_valid_c),
      .arb_ret_credit_take_m0(arb_ret_credit_take_m0)
  );

  oc_lsu_arb #(
      .NUM_SUBCORES(NUM_SUBCORES)
  ) u_arb (
      .clk                (clk),
      .rst_n              (rst_n),
      .lc_all_kill_l      (kill_q),
      .lc_all_rec_l       (rec_q),
      .sc_lsu_req_valid_c (arb_req_valid_c),
      .sc_lsu_req_c       (sc_lsu_req_c),
      .lsu_sc_req_ready_m0(lsu_sc_req_ready_m0),
      .arb_agu_valid_m1   (arb_agu_valid_m1),
      .arb_agu_m1         (arb_agu_m1),
      .agu_arb_ready_m1   (agu_arb_ready_m1),
      .arb_dr_valid_m1    (arb_dr_valid_m1),
      .arb_dr_m1          (arb_dr_m1),
      .arb_dr_stall_m1    (arb_dr_stall_m1),
      .dr_arb_fire_m1     (dr_arb_fire_m1),
      .arb_kp_valid_m1    (arb_kp_valid_m1),
      .arb_kp_m1          (arb_kp_m1),
      .agu_kp_ready_m1    (agu_kp_ready_m1)
  );

  // ==========================================================================
  // m1-m2: CTA windows, addresses and checks
  // ==========================================================================

  oc_lsu_cfg u_cfg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lc_all_cta_cfg_valid_l(lc_all_cta_cfg_valid_l),
      .lc_all_cta_cfg_slot_l (lc_all_cta_cfg_slot_l),
      .lc_all_cta_cfg_l      (lc_all_cta_cfg_l),
      .agu_cfg_cta_m1        (agu_cfg_cta_m1),
      .agu_cfg_space_m1      (agu_cfg_space_m1),
      .cfg_agu_win_m1        (cfg_agu_win_m1)
  );

  oc_lsu_agu #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .ARRAY_KB    (ARRAY_KB)
  ) u_agu (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lc_all_kill_l         (kill_q),
      .lc_all_rec_l          (rec_q),
      .lc_all_cta_cfg_valid_l(lc_all_cta_cfg_valid_l),
      .lc_all_cta_cfg_slot_l (lc_all_cta_cfg_slot_l),
      .arb_agu_valid_m1      (arb_agu_valid_m1),
      .arb_agu_m1            (arb_agu_m1),
      .agu_arb_ready_m1      (agu_arb_ready_m1),
      .agu_cfg_cta_m1        (agu_cfg_cta_m1),
      .agu_cfg_space_m1      (agu_cfg_space_m1),
      .cfg_agu_win_m1        (cfg_agu_win_m1),
      .agu_co_valid_m2       (agu_co_valid_m2),
      .agu_co_m2             (agu_co_m2),
      .co_agu_ready_m2       (co_agu_ready_m2),
      .agu_dr_valid_m2       (agu_dr_valid_m2),
      .agu_dr_m2             (agu_dr_m2),
      .agu_dr_stall_m2       (agu_dr_stall_m2),
      .dr_agu_fire_m2        (dr_agu_fire_m2),
      .arb_kp_valid_m1       (arb_kp_valid_m1),
      .arb_kp_m1             (arb_kp_m1),
      .agu_kp_ready_m1       (agu_kp_ready_m1),
      .agu_side_m2           (agu_side_m2),
      .kp_agu_free           (kp_agu_free),
      .agu_kp_load           (agu_kp_load),
      .agu_kp_acc            (agu_kp_acc),
      .agu_kp_win            (agu_kp_win),
      .kp_agu_busy           (kp_busy),
      .kp_agu_fault          (kp_fault)
  );

  // ==========================================================================
  // Kept instructions of killed CTAs
  // ==========================================================================

  oc_lsu_kept #(
      .ARRAY_KB(ARRAY_KB)
  ) u_kept (
      .clk             (clk),
      .rst_n           (rst_n),
      .agu_kp_load     (agu_kp_load),
      .agu_kp_acc      (agu_kp_acc),
      .agu_kp_win      (agu_kp_win),
      .kp_agu_free     (kp_agu_free),
      .kp_dr_valid     (kp_dr_valid),
      .kp_dr           (kp_dr),
      .kp_dr_wait      (kp_dr_wait),
      .dr_kp_fire      (dr_kp_fire),
      .kp_fault_ok     (kp_fault_ok),
      .kp_fault_fire   (kp_fault_fire),
      .kp_fault        (kp_fault),
      .ldt_kp_free     (ldt_co_free_m2),
      .ldt_kp_free_idx (ldt_co_free_idx_m2),
      .kp_ldt_want     (kp_ldt_want),
      .kp_ldt_alloc    (kp_ldt_alloc),
      .kp_ldt_info     (kp_ldt_info),
      .kp_ldt_mask     (kp_ldt_mask),
      .kp_ldt_wofs     (kp_ldt_wofs),
      .kp_l1q_req_valid(kp_l1q_req_valid),
      .kp_l1q_req      (kp_l1q_req),
      .l1q_kp_req_ready(l1q_kp_req_ready),
      .kp_busy         (kp_busy),
      .kp_step         (kp_step)
  );

  // ==========================================================================
  // Killed instructions that wait before the coalescer
  // ==========================================================================

  oc_lsu_retire u_retire (
      .kp_dr_valid      (kp_dr_valid),
      .kp_dr            (kp_dr),
      .kp_dr_wait       (kp_dr_wait),
      .dr_kp_fire       (dr_kp_fire),
      .co_dr_valid_m3   (co_dr_valid_m3),
      .co_dr_m3         (co_dr_m3),
      .co_dr_stall_m3   (co_dr_stall_m3),
      .co_dr_fault_m3   (co_dr_fault_m3),
      .kp_fault_ok      (kp_fault_ok),
      .dr_co_fire_m3    (dr_co_fire_m3),
      .co_fault_fire_m3 (co_fault_fire_m3),
      .agu_dr_valid_m2  (agu_dr_valid_m2),
      .agu_dr_m2        (agu_dr_m2),
      .agu_dr_stall_m2  (agu_dr_stall_m2),
      .dr_agu_fire_m2   (dr_agu_fire_m2),
      .arb_dr_valid_m1  (arb_dr_valid_m1),
      .arb_dr_m1        (arb_dr_m1),
      .arb_dr_stall_m1  (arb_dr_stall_m1),
      .dr_arb_fire_m1   (dr_arb_fire_m1),
      .l1q_ev_valid_m5  (l1q_ev_valid_m5),
      .l1q_ev_sc_m5     (l1q_ev_sc_m5),
      .l1q_ev_m5        (l1q_ev_m5),
      .l1q_ret_own_m5   (l1q_ret_own_m5),
      .ret_ok_m5        (ret_ok_m5),
      .l1q_ret_fire_m5  (l1q_ret_fire_m5),
      .l1q_ret_sc_m5    (l1q_ret_sc_m5),
      .l1q_ret_m5       (l1q_ret_m5),
      .ev_valid_m5      (ev_valid_m5),
      .ev_sc_m5         (ev_sc_m5),
      .ev_m5            (ev_m5),
      .empty_ret_fire_m5(empty_ret_fire_m5),
      .empty_ret_sc_m5  (empty_ret_sc_m5),
      .empty_ret_m5     (empty_ret_m5)
  );

  // ==========================================================================
  // m3: coalescing and shared passes
  // ==========================================================================

  oc_lsu_coalesce u_coalesce (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lc_all_kill_l        (lc_all_kill_l),
      .lc_all_rec_l         (lc_all_rec_l),
      .agu_co_valid_m2      (agu_co_valid_m2),
      .agu_co_m2            (agu_co_m2),
      .co_agu_ready_m2      (co_agu_ready_m2),
      .ldt_co_free_m2       (ldt_co_free_gate_m2),
      .ldt_co_free_idx_m2   (ldt_co_free_idx_m2),
      .co_ldt_alloc_m2      (co_ldt_alloc_m2),
      .wt_co_credit_ok_m2   (wt_co_credit_ok_m2),
      .co_wt_credit_take_m2 (co_wt_credit_take_m2),
      .co_l1q_valid_m3      (co_l1q_valid_m3),
      .co_l1q_kept_m3       (co_l1q_kept_m3),
      .co_l1q_m3            (co_l1q_m3),
      .l1q_co_ready_m3      (l1q_co_ready_m3),
      .co_dr_valid_m3       (co_dr_valid_m3),
      .co_dr_m3             (co_dr_m3),
      .co_dr_stall_m3       (co_dr_stall_m3),
      .co_dr_fault_m3       (co_dr_fault_m3),
      .co_dr_flt_m3         (co_dr_flt_m3),
      .dr_co_fire_m3        (dr_co_fire_m3),
      .co_at_valid_m3       (co_at_valid_m3),
      .co_at_m3             (co_at_m3),
      .at_co_ready_m3       (at_co_ready_m3),
      .ret_co_valid_m5      (ret_co_valid_m5),
      .ret_co_idx_m5        (ret_co_idx_m5),
      .ret_co_old_m5        (ret_co_old_m5),
      .co_ret_abort_valid_m3(co_ret_abort_valid_m3),
      .co_ret_abort_idx_m3  (co_ret_abort_idx_m3),
      .co_ret_abort_lanes_m3(co_ret_abort_lanes_m3),
      .ret_co_abort_ready_m3(ret_co_abort_ready_m3)
  );

  // ==========================================================================
  // m4-m5: line assembly and the L1 request port
  // ==========================================================================

  oc_lsu_l1req u_l1req (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .co_l1q_valid_m3           (co_l1q_valid_m3),
      .co_l1q_kept_m3            (co_l1q_kept_m3),
      .co_l1q_m3                 (co_l1q_m3),
      .l1q_co_ready_m3           (l1q_co_ready_m3),
      .wt_l1q_ready_m4           (wt_l1q_ready_m4),
      .l1q_wt_push_m4            (l1q_wt_push_m4),
      .l1q_wt_m4                 (l1q_wt_m4),
      .lsu_l1_req_valid_m1       (lsu_l1_req_valid_m1),
      .lsu_l1_req_m1             (lsu_l1_req_m1),
      .l1_lsu_req_ready_m1       (l1_lsu_req_ready_m1),
      .l1_lsu_kept_ready_m1      (l1_lsu_kept_ready_m1),
      .l1_lsu_kept_store_ready_m1(l1_lsu_kept_store_ready_m1),
      .lsu_lc_smem_pass_m        (lsu_lc_smem_pass_m),
      .l1q_at_enter_m5           (l1q_at_enter_m5),
      .l1q_at_line_m5            (l1q_at_line_m5),
      .at_l1q_hazard_m5          (at_l1q_hazard_m5),
      .at_l1q_req_valid          (at_l1q_req_valid),
      .at_l1q_req                (at_l1q_req),
      .l1q_at_req_ready          (l1q_at_req_ready),
      .kp_l1q_req_valid          (kp_l1q_req_valid),
      .kp_l1q_req                (kp_l1q_req),
      .l1q_kp_req_ready          (l1q_kp_req_ready),
      .fault_ok_m5               (fault_ok_m5),
      .ret_ok_m5                 (ret_ok_m5),
      .l1q_fault_fire_m5         (l1q_fault_fire_m5),
      .l1q_fault_m5              (l1q_fault_m5),
      .l1q_ret_own_m5            (l1q_ret_own_m5),
      .l1q_ret_fire_m5           (l1q_ret_fire_m5),
      .l1q_ret_sc_m5             (l1q_ret_sc_m5),
      .l1q_ret_m5                (l1q_ret_m5),
      .l1q_ev_valid_m5           (l1q_ev_valid_m5),
      .l1q_ev_sc_m5              (l1q_ev_sc_m5),
      .l1q_ev_m5                 (l1q_ev_m5),
      .lc_all_kill_l             (lc_all_kill_l),
      .lc_all_rec_l              (lc_all_rec_l),
      .l1q_ret_abort_m5          (l1q_ret_abort_m5),
      .l1q_ret_idx_m5            (l1q_ret_idx_m5),
      .l1q_ret_lanes_m5          (l1q_ret_lanes_m5),
      .ret_l1q_ready_m5          (ret_l1q_ready_m5)
  );

  // ==========================================================================
  // Global atomics
  // ==========================================================================

  oc_lsu_atom u_atom (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lc_all_kill_l             (kill_q),
      .lc_all_rec_l              (rec_q),
      .lc_lsu_atom_retry_l       (lc_lsu_atom_retry_l),
      .co_at_valid_m3            (co_at_valid_m3),
      .co_at_m3                  (co_at_m3),
      .at_co_ready_m3            (at_co_ready_m3),
      .l1q_at_enter_m5           (l1q_at_enter_m5),
      .l1q_at_line_m5            (l1q_at_line_m5),
      .at_l1q_hazard_m5          (at_l1q_hazard_m5),
      .at_l1q_req_valid          (at_l1q_req_valid),
      .at_l1q_req                (at_l1q_req),
      .l1q_at_req_ready          (l1q_at_req_ready),
      .l1_lsu_atom_rsp_valid_a   (l1_lsu_atom_rsp_valid_a),
      .l1_lsu_atom_rsp_a         (l1_lsu_atom_rsp_a),
      .l1_lsu_atom_wr_rsp_valid_a(l1_lsu_atom_wr_rsp_valid_a),
      .l1_lsu_atom_wr_rsp_a      (l1_lsu_atom_wr_rsp_a),
      .at_ret_valid_m4           (at_ret_valid_m4),
      .at_ret_m4                 (at_ret_m4),
      .ret_at_ready_m4           (ret_at_ready_m4),
      .at_fault_valid            (at_fault_valid),
      .at_fault                  (at_fault),
      .at_fault_ok               (at_fault_ok),
      .at_busy                   (at_busy)
  );

  // ==========================================================================
  // Load table and returns
  // ==========================================================================

  oc_lsu_ldtport u_ldtport (
      .lc_all_kill_l        (kill_q),
      .ldt_co_free_m2       (ldt_co_free_m2),
      .ldt_co_free_gate_m2  (ldt_co_free_gate_m2),
      .co_ldt_alloc_m2      (co_ldt_alloc_m2),
      .agu_co_m2            (agu_co_m2),
      .kp_ldt_want          (kp_ldt_want),
      .kp_ldt_alloc         (kp_ldt_alloc),
      .kp_ldt_info          (kp_ldt_info),
      .kp_ldt_mask          (kp_ldt_mask),
      .kp_ldt_wofs          (kp_ldt_wofs),
      .ldt_alloc_m2         (ldt_alloc_m2),
      .ldt_kept_m2          (ldt_kept_m2),
      .ldt_info_m2          (ldt_info_m2),
      .ldt_mask_m2          (ldt_mask_m2),
      .ldt_wofs_m2          (ldt_wofs_m2),
      .l1q_ret_abort_m5     (l1q_ret_abort_m5),
      .l1q_ret_idx_m5       (l1q_ret_idx_m5),
      .l1q_ret_lanes_m5     (l1q_ret_lanes_m5),
      .ret_l1q_ready_m5     (ret_l1q_ready_m5),
      .co_ret_abort_valid_m3(co_ret_abort_valid_m3),
      .co_ret_abort_idx_m3  (co_ret_abort_idx_m3),
      .co_ret_abort_lanes_m3(co_ret_abort_lanes_m3),
      .ret_co_abort_ready_m3(ret_co_abort_ready_m3),
      .abort_valid_m3       (abort_valid_m3),
      .abort_idx_m3         (abort_idx_m3),
      .abort_lanes_m3       (abort_lanes_m3),
      .abort_ready_m3       (abort_ready_m3)
  );

  oc_lsu_ldtable #(
      .NUM_SUBCORES(NUM_SUBCORES)
  ) u_ldtable (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ldt_co_free_m2      (ldt_co_free_m2),
      .ldt_co_free_idx_m2  (ldt_co_free_idx_m2),
      .co_ldt_alloc_m2     (ldt_alloc_m2),
      .co_ldt_kept_m2      (ldt_kept_m2),
      .co_ldt_info_m2      (ldt_info_m2),
      .co_ldt_mask_m2      (ldt_mask_m2),
      .co_ldt_wofs_m2      (ldt_wofs_m2),
      .ret_ldt_valid_m4    (ret_ldt_valid_m4),
      .ret_ldt_idx_m4      (ret_ldt_idx_m4),
      .ret_ldt_lanes_m4    (ret_ldt_lanes_m4),
      .ret_ldt_err_m4      (ret_ldt_err_m4),
      .ret_ldt_decerr_m4   (ret_ldt_decerr_m4),
      .ldt_ret_info_m4     (ldt_ret_info_m4),
      .ldt_ret_last_m4     (ldt_ret_last_m4),
      .ldt_ret_err_lanes_m4(ldt_ret_err_lanes_m4),
      .ldt_ret_decerr_m4   (ldt_ret_decerr_m4),
      .ldt_ret_wofs_m5     (ldt_ret_wofs_m5),
      .ret_ldt_free_m6     (ret_ldt_free_m6),
      .ldt_ret_info_q      (ldt_ret_info_q),
      .ldt_busy_q          (ldt_busy_q)
  );

  oc_lsu_return #(
      .NUM_SUBCORES(NUM_SUBCORES)
  ) u_return (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .l1_lsu_rsp_valid_m4   (l1_lsu_rsp_valid_m4),
      .l1_lsu_rsp_m4         (l1_lsu_rsp_m4),
      .lsu_l1_rsp_ready_m4   (lsu_l1_rsp_ready_m4),
      .ret_ldt_valid_m4      (ret_ldt_valid_m4),
      .ret_ldt_idx_m4        (ret_ldt_idx_m4),
      .ret_ldt_lanes_m4      (ret_ldt_lanes_m4),
      .ret_ldt_err_m4        (ret_ldt_err_m4),
      .ret_ldt_decerr_m4     (ret_ldt_decerr_m4),
      .ldt_ret_info_m4       (ldt_ret_info_m4),
      .ldt_ret_last_m4       (ldt_ret_last_m4),
      .ldt_ret_err_lanes_m4  (ldt_ret_err_lanes_m4),
      .ldt_ret_decerr_m4     (ldt_ret_decerr_m4),
      .ldt_ret_wofs_m5       (ldt_ret_wofs_m5),
      .ret_ldt_free_m6       (ret_ldt_free_m6),
      .ldt_ret_info_q        (ldt_ret_info_q),
      .lc_all_kill_l         (kill_q),
      .ret_co_valid_m5       (ret_co_valid_m5),
      .ret_co_idx_m5         (ret_co_idx_m5),
      .ret_co_old_m5         (ret_co_old_m5),
      .co_ret_abort_valid_m3 (abort_valid_m3),
      .co_ret_abort_idx_m3   (abort_idx_m3),
      .co_ret_abort_lanes_m3 (abort_lanes_m3),
      .ret_co_abort_ready_m3 (abort_ready_m3),
      .at_ret_valid_m4       (at_ret_valid_m4),
      .at_ret_m4             (at_ret_m4),
      .ret_at_ready_m4       (ret_at_ready_m4),
      .ret_ok_m5             (ret_ok_m5),
      .l1q_ret_fire_m5       (empty_ret_fire_m5),
      .l1q_ret_sc_m5         (empty_ret_sc_m5),
      .l1q_ret_m5            (empty_ret_m5),
      .fault_busy_m5         (wt_fault_fire_a),
      .ret_fault_fire_m5     (ret_fault_fire_m5),
      .ret_fault_m5          (ret_fault_m5),
      .arb_ret_credit_take_m0(arb_ret_credit_take_m0),
      .ret_arb_credit_ok_m0  (ret_arb_credit_ok_m0),
      .ret_arb_kill_ok_m0    (ret_arb_kill_ok_m0),
      .lsu_sc_ld_rsp_valid_m7(lsu_sc_ld_rsp_valid_m7),
      .lsu_sc_ld_rsp_m7      (lsu_sc_ld_rsp_m7),
      .sc_lsu_ld_rsp_ready_w (sc_lsu_ld_rsp_ready_w),
      .ret_ev_valid_m7       (ret_ev_valid_m7),
      .ret_ev_wslot_m7       (ret_ev_wslot_m7),
      .ev_ret_pop_m7         (ev_ret_pop_m7)
  );

  // ==========================================================================
  // Write tracker
  // ==========================================================================

  oc_lsu_wrtrack #(
      .NUM_SUBCORES(NUM_SUBCORES)
  ) u_wrtrack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lc_all_kill_l        (kill_q),
      .lc_all_rec_l         (rec_q),
      .co_wt_id_m2          (agu_co_m2.id),
      .wt_co_credit_ok_m2   (wt_co_credit_ok_m2),
      .co_wt_credit_take_m2 (co_wt_credit_take_m2),
      .wt_l1q_ready_m4      (wt_l1q_ready_m4),
      .l1q_wt_push_m4       (l1q_wt_push_m4),
      .l1q_wt_m4            (l1q_wt_m4),
      .l1_lsu_wr_rsp_valid_a(l1_lsu_wr_rsp_valid_a),
      .l1_lsu_wr_rsp_a      (l1_lsu_wr_rsp_a),
      .wt_fault_fire_a      (wt_fault_fire_a),
      .wt_fault_a           (wt_fault_a),
      .wt_ev_valid_a        (wt_ev_valid_a),
      .wt_ev_wslot_a        (wt_ev_wslot_a),
      .ev_wt_pop_a          (ev_wt_pop_a),
      .wt_head_valid_a      (wt_head_valid_a),
      .wt_done_lost_a       (wt_done_lost_a)
  );

  // ==========================================================================
  // Events
  // ==========================================================================

  oc_lsu_event #(
      .NUM_SUBCORES(NUM_SUBCORES)
  ) u_event (
      .clk                 (clk),
      .rst_n               (rst_n),
      .l1q_ev_valid_m5     (ev_valid_m5),
      .l1q_ev_sc_m5        (ev_sc_m5),
      .l1q_ev_m5           (ev_m5),
      .wt_ev_valid_a       (wt_ev_valid_a),
      .wt_ev_wslot_a       (wt_ev_wslot_a),
      .ev_wt_pop_a         (ev_wt_pop_a),
      .ret_ev_valid_m7     (ret_ev_valid_m7),
      .ret_ev_wslot_m7     (ret_ev_wslot_m7),
      .ev_ret_pop_m7       (ev_ret_pop_m7),
      .lsu_sc_event_valid_m(lsu_sc_event_valid_m),
      .lsu_sc_event_m      (lsu_sc_event_m)
  );

  // ==========================================================================
  // Fault port
  // ==========================================================================

  oc_lsu_fault u_fault (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wt_fault_fire_a     (wt_fault_fire_a),
      .wt_fault_a          (wt_fault_a),
      .ret_fault_fire_m5   (ret_fault_fire_m5),
      .ret_fault_m5        (ret_fault_m5),
      .at_fault_valid      (at_fault_valid),
      .at_fault            (at_fault),
      .at_fault_ok         (at_fault_ok),
      .l1q_fault_fire_m5   (l1q_fault_fire_m5),
      .l1q_fault_m5        (l1q_fault_m5),
      .fault_ok_m5         (fault_ok_m5),
      .kp_fault_fire       (kp_fault_fire),
      .kp_fault            (kp_fault),
      .kp_fault_ok         (kp_fault_ok),
      .co_fault_fire_m3    (co_fault_fire_m3),
      .co_dr_flt_m3        (co_dr_flt_m3),
      .lsu_lc_fault_valid_m(lsu_lc_fault_valid_m),
      .lsu_lc_fault_m      (lsu_lc_fault_m)
  );

endmodule
