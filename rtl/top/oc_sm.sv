// ============================================================================
// oc_sm.sv : Ocotea-SM streaming multiprocessor top level
// ============================================================================

module oc_sm
  import oc_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned WARP_SLOTS   = 16,
    parameter int unsigned ARRAY_KB     = 128,
    parameter oc_variant_e VARIANT      = OC_BUILD_VARIANT
) (
    input logic clk,
    input logic rst_n,

    // CTA descriptors
    input  logic                      s_axis_cta_tvalid,
    output logic                      s_axis_cta_tready,
    input  logic [OC_AXIS_DATA_W-1:0] s_axis_cta_tdata,
    input  logic                      s_axis_cta_tlast,

    // Completions
    output logic                      m_axis_done_tvalid,
    input  logic                      m_axis_done_tready,
    output logic [OC_AXIS_DATA_W-1:0] m_axis_done_tdata,

    // AXI4 master, write address
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [  OC_AXI_ID_W-1:0] m_axi_awid,
    output logic [OC_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [              7:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic                     m_axi_awlock,
    output logic [              3:0] m_axi_awcache,
    output logic [              2:0] m_axi_awprot,

    // AXI4 master, write data
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    output logic [OC_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [OC_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,

    // AXI4 master, write response
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    input  logic [OC_AXI_ID_W-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,

    // AXI4 master, read address
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    output logic [  OC_AXI_ID_W-1:0] m_axi_arid,
    output logic [OC_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic                     m_axi_arlock,
    output logic [              3:0] m_axi_arcache,
    output logic [              2:0] m_axi_arprot,

    // AXI4 master, read data
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,
    input  logic [  OC_AXI_ID_W-1:0] m_axi_rid,
    input  logic [OC_AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,

    // APB4 slave
    input  logic                     s_apb_psel,
    input  logic                     s_apb_penable,
    input  logic                     s_apb_pwrite,
    input  logic [OC_APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [OC_APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [              3:0] s_apb_pstrb,
    input  logic [              2:0] s_apb_pprot,
    output logic                     s_apb_pready,
    output logic [OC_APB_DATA_W-1:0] s_apb_prdata,
    output logic                     s_apb_pslverr,

    output logic irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_sync_n;

  oc_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // ==========================================================================
  // Unit interconnect
  // ==========================================================================

  // launch broadcast
  logic                                                   lc_all_cta_cfg_valid_l;
  oc_cta_t                                                lc_all_cta_cfg_slot_l;
  oc_cta_cfg_t                                            lc_all_cta_cfg_l;
  logic               [ OC_CTA_SLOTS-1:0]                 lc_all_kill_l;
  oc_rec_t            [ OC_CTA_SLOTS-1:0]                 lc_all_rec_l;
  logic               [             15:0]                 lc_all_starve_bound_l;
  logic               [              7:0]                 lc_l1_atom_retry_l;

  // launch and sub-cores
  logic               [ NUM_SUBCORES-1:0]                 lc_sc_warp_init_valid_l;
  oc_warp_init_t      [ NUM_SUBCORES-1:0]                 lc_sc_warp_init_l;
  logic               [ NUM_SUBCORES-1:0]                 lc_sc_warp_free_valid_l;
  oc_wslot_t          [ NUM_SUBCORES-1:0]                 lc_sc_warp_free_wslot_l;
  logic               [ NUM_SUBCORES-1:0]                 lc_sc_rf_zero_valid_l;
  oc_rf_zero_t        [ NUM_SUBCORES-1:0]                 lc_sc_rf_zero_l;
  logic               [ NUM_SUBCORES-1:0]                 sc_lc_rf_zero_ready_w;
  logic               [ NUM_SUBCORES-1:0]                 sc_lc_retire_valid_i;
  oc_wslot_t          [ NUM_SUBCORES-1:0]                 sc_lc_retire_wslot_i;
  logic               [ NUM_SUBCORES-1:0][WARP_SLOTS-1:0] sc_lc_warp_busy_i;
  logic               [ NUM_SUBCORES-1:0]                 sc_lc_bar_valid_i;
  oc_bar_arrive_t     [ NUM_SUBCORES-1:0]                 sc_lc_bar_i;
  logic               [ NUM_SUBCORES-1:0][WARP_SLOTS-1:0] lc_sc_bar_release_l;
  logic               [ NUM_SUBCORES-1:0]                 sc_lc_fault_valid_i;
  oc_fault_t          [ NUM_SUBCORES-1:0]                 sc_lc_fault_i;
  logic               [ NUM_SUBCORES-1:0]                 sc_lc_issued_i;
  logic               [ NUM_SUBCORES-1:0]                 sc_lc_fp32_busy_e1;

  // instruction cache and fetch
  logic               [ NUM_SUBCORES-1:0]                 fe_ic_req_valid_f0;
  oc_ic_req_t         [ NUM_SUBCORES-1:0]                 fe_ic_req_f0;
  logic               [ NUM_SUBCORES-1:0]                 ic_fe_req_ready_f0;
  logic               [ NUM_SUBCORES-1:0]                 ic_fe_rsp_valid_f1;
  oc_ic_rsp_t         [ NUM_SUBCORES-1:0]                 ic_fe_rsp_f1;
  logic                                                   ic_fe_fill_valid_f1;
  oc_ic_fill_t                                            ic_fe_fill_f1;
  logic                                                   lc_ic_inval_req_l;
  logic                                                   ic_lc_inval_done_f1;

  // instruction refill through the L1 master
  logic                                                   ic_l1_refill_valid_f1;
  oc_ic_refill_req_t                                      ic_l1_refill_f1;
  logic                                                   l1_ic_refill_ready_a;
  logic                                                   l1_ic_beat_valid_a;
  oc_ic_refill_beat_t                                     l1_ic_beat_a;

  // sub-cores and load-store unit
  logic               [ NUM_SUBCORES-1:0]                 sc_lsu_req_valid_c;
  oc_lsu_req_t        [ NUM_SUBCORES-1:0]                 sc_lsu_req_c;
  logic               [ NUM_SUBCORES-1:0]                 lsu_sc_req_ready_m0;
  logic               [ NUM_SUBCORES-1:0]                 lsu_sc_ld_rsp_valid_m7;
  oc_ld_rsp_t         [ NUM_SUBCORES-1:0]                 lsu_sc_ld_rsp_m7;
  logic               [ NUM_SUBCORES-1:0]                 sc_lsu_ld_rsp_ready_w;
  logic               [ NUM_SUBCORES-1:0]                 lsu_sc_event_valid_m;
  oc_mem_event_t      [ NUM_SUBCORES-1:0]                 lsu_sc_event_m;
  logic                                                   lsu_lc_fault_valid_m;
  oc_fault_t                                              lsu_lc_fault_m;
  logic                                                   lsu_lc_smem_pass_m;

  // load-store unit and L1
  logic                                                   lsu_l1_req_valid_m1;
  oc_l1_req_t                                             lsu_l1_req_m1;
  logic                                                   l1_lsu_req_ready_m1;
  logic                                                   l1_lsu_kept_ready_m1;
  logic                                                   l1_lsu_kept_store_ready_m1;
  logic                                                   l1_lsu_rsp_valid_m4;
  oc_l1_rsp_t                                             l1_lsu_rsp_m4;
  logic                                                   lsu_l1_rsp_ready_m4;
  logic                                                   l1_lsu_wr_rsp_valid_a;
  oc_l1_wr_rsp_t                                          l1_lsu_wr_rsp_a;
  logic                                                   l1_lsu_atom_rsp_valid_a;
  oc_l1_rsp_t                                             l1_lsu_atom_rsp_a;
  logic                                                   l1_lsu_atom_wr_rsp_valid_a;
  oc_l1_wr_rsp_t                                          l1_lsu_atom_wr_rsp_a;

  // launch and L1
  logic                                                   lc_l1_zero_valid_l;
  logic               [OC_SMEM_ROW_W-1:0]                 lc_l1_zero_row_l;
  logic                                                   l1_lc_zero_ready_m;
  logic               [              1:0]                 lc_l1_split_l;
  logic                                                   lc_l1_inval_req_l;
  logic                                                   l1_lc_inval_done_m;
  logic                                                   l1_lc_idle_m;
  logic                                                   l1_lc_hit_m;
  logic                                                   l1_lc_miss_m;

  // ==========================================================================
  // Launch and containment
  // ==========================================================================

  oc_launch #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .WARP_SLOTS  (WARP_SLOTS),
      .ARRAY_KB    (ARRAY_KB),
      .VARIANT     (VARIANT)
  ) u_launch (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .s_axis_cta_tvalid      (s_axis_cta_tvalid),
      .s_axis_cta_tready      (s_axis_cta_tready),
      .s_axis_cta_tdata       (s_axis_cta_tdata),
      .s_axis_cta_tlast       (s_axis_cta_tlast),
      .m_axis_done_tvalid     (m_axis_done_tvalid),
      .m_axis_done_tready     (m_axis_done_tready),
      .m_axis_done_tdata      (m_axis_done_tdata),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pprot            (s_apb_pprot),
      .s_apb_pready           (s_apb_pready),
      .s_apb_prdata           (s_apb_prdata),
      .s_apb_pslverr          (s_apb_pslverr),
      .irq                    (irq),
      .lc_all_cta_cfg_valid_l (lc_all_cta_cfg_valid_l),
      .lc_all_cta_cfg_slot_l  (lc_all_cta_cfg_slot_l),
      .lc_all_cta_cfg_l       (lc_all_cta_cfg_l),
      .lc_all_kill_l          (lc_all_kill_l),
      .lc_all_rec_l           (lc_all_rec_l),
      .lc_all_starve_bound_l  (lc_all_starve_bound_l),
      .lc_l1_atom_retry_l     (lc_l1_atom_retry_l),
      .lc_sc_warp_init_valid_l(lc_sc_warp_init_valid_l),
      .lc_sc_warp_init_l      (lc_sc_warp_init_l),
      .lc_sc_warp_free_valid_l(lc_sc_warp_free_valid_l),
      .lc_sc_warp_free_wslot_l(lc_sc_warp_free_wslot_l),
      .lc_sc_rf_zero_valid_l  (lc_sc_rf_zero_valid_l),
      .lc_sc_rf_zero_l        (lc_sc_rf_zero_l),
      .sc_lc_rf_zero_ready_w  (sc_lc_rf_zero_ready_w),
      .sc_lc_retire_valid_i   (sc_lc_retire_valid_i),
      .sc_lc_retire_wslot_i   (sc_lc_retire_wslot_i),
      .sc_lc_warp_busy_i      (sc_lc_warp_busy_i),
      .sc_lc_bar_valid_i      (sc_lc_bar_valid_i),
      .sc_lc_bar_i            (sc_lc_bar_i),
      .lc_sc_bar_release_l    (lc_sc_bar_release_l),
      .sc_lc_fault_valid_i    (sc_lc_fault_valid_i),
      .sc_lc_fault_i          (sc_lc_fault_i),
      .lsu_lc_fault_valid_m   (lsu_lc_fault_valid_m),
      .lsu_lc_fault_m         (lsu_lc_fault_m),
      .sc_lc_issued_i         (sc_lc_issued_i),
      .sc_lc_fp32_busy_e1     (sc_lc_fp32_busy_e1),
      .lsu_lc_smem_pass_m     (lsu_lc_smem_pass_m),
      .l1_lc_hit_m            (l1_lc_hit_m),
      .l1_lc_miss_m           (l1_lc_miss_m),
      .lc_ic_inval_req_l      (lc_ic_inval_req_l),
      .ic_lc_inval_done_f1    (ic_lc_inval_done_f1),
      .lc_l1_zero_valid_l     (lc_l1_zero_valid_l),
      .lc_l1_zero_row_l       (lc_l1_zero_row_l),
      .l1_lc_zero_ready_m     (l1_lc_zero_ready_m),
      .lc_l1_split_l          (lc_l1_split_l),
      .lc_l1_inval_req_l      (lc_l1_inval_req_l),
      .l1_lc_inval_done_m     (l1_lc_inval_done_m),
      .l1_lc_idle_m           (l1_lc_idle_m)
  );

  // ==========================================================================
  // Instruction cache
  // ==========================================================================

  oc_icache #(
      .NUM_PORTS(NUM_SUBCORES)
  ) u_icache (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .fe_ic_req_valid_f0   (fe_ic_req_valid_f0),
      .fe_ic_req_f0         (fe_ic_req_f0),
      .ic_fe_req_ready_f0   (ic_fe_req_ready_f0),
      .ic_fe_rsp_valid_f1   (ic_fe_rsp_valid_f1),
      .ic_fe_rsp_f1         (ic_fe_rsp_f1),
      .ic_fe_fill_valid_f1  (ic_fe_fill_valid_f1),
      .ic_fe_fill_f1        (ic_fe_fill_f1),
      .ic_l1_refill_valid_f1(ic_l1_refill_valid_f1),
      .ic_l1_refill_f1      (ic_l1_refill_f1),
      .l1_ic_refill_ready_a (l1_ic_refill_ready_a),
      .l1_ic_beat_valid_a   (l1_ic_beat_valid_a),
      .l1_ic_beat_a         (l1_ic_beat_a),
      .lc_ic_inval_req_l    (lc_ic_inval_req_l),
      .ic_lc_inval_done_f1  (ic_lc_inval_done_f1)
  );

  // ==========================================================================
  // Sub-cores
  // ==========================================================================

  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_subcore
    oc_subcore #(
        .SC_ID     (sc),
        .WARP_SLOTS(WARP_SLOTS),
        .VARIANT   (VARIANT)
    ) u_subcore (
        .clk                    (clk),
        .rst_n                  (rst_sync_n),
        .lc_all_cta_cfg_valid_l (lc_all_cta_cfg_valid_l),
        .lc_all_cta_cfg_slot_l  (lc_all_cta_cfg_slot_l),
        .lc_all_cta_cfg_l       (lc_all_cta_cfg_l),
        .lc_all_kill_l          (lc_all_kill_l),
        .lc_all_starve_bound_l  (lc_all_starve_bound_l),
        .lc_sc_warp_init_valid_l(lc_sc_warp_init_valid_l[sc]),
        .lc_sc_warp_init_l      (lc_sc_warp_init_l[sc]),
        .lc_sc_warp_free_valid_l(lc_sc_warp_free_valid_l[sc]),
        .lc_sc_warp_free_wslot_l(lc_sc_warp_free_wslot_l[sc]),
        .lc_sc_rf_zero_valid_l  (lc_sc_rf_zero_valid_l[sc]),
        .lc_sc_rf_zero_l        (lc_sc_rf_zero_l[sc]),
        .sc_lc_rf_zero_ready_w  (sc_lc_rf_zero_ready_w[sc]),
        .sc_lc_retire_valid_i   (sc_lc_retire_valid_i[sc]),
        .sc_lc_retire_wslot_i   (sc_lc_retire_wslot_i[sc]),
        .sc_lc_warp_busy_i      (sc_lc_warp_busy_i[sc]),
        .sc_lc_bar_valid_i      (sc_lc_bar_valid_i[sc]),
        .sc_lc_bar_i            (sc_lc_bar_i[sc]),
        .lc_sc_bar_release_l    (lc_sc_bar_release_l[sc]),
        .sc_lc_fault_valid_i    (sc_lc_fault_valid_i[sc]),
        .sc_lc_fault_i          (sc_lc_fault_i[sc]),
        .sc_lc_issued_i         (sc_lc_issued_i[sc]),
        .sc_lc_fp32_busy_e1     (sc_lc_fp32_busy_e1[sc]),
        .fe_ic_req_valid_f0     (fe_ic_req_valid_f0[sc]),
        .fe_ic_req_f0           (fe_ic_req_f0[sc]),
        .ic_fe_req_ready_f0     (ic_fe_req_ready_f0[sc]),
        .ic_fe_rsp_valid_f1     (ic_fe_rsp_valid_f1[sc]),
        .ic_fe_rsp_f1           (ic_fe_rsp_f1[sc]),
        .ic_fe_fill_valid_f1    (ic_fe_fill_valid_f1),
        .ic_fe_fill_f1          (ic_fe_fill_f1),
        .sc_lsu_req_valid_c     (sc_lsu_req_valid_c[sc]),
        .sc_lsu_req_c           (sc_lsu_req_c[sc]),
        .lsu_sc_req_ready_m0    (lsu_sc_req_ready_m0[sc]),
        .lsu_sc_ld_rsp_valid_m7 (lsu_sc_ld_rsp_valid_m7[sc]),
        .lsu_sc_ld_rsp_m7       (lsu_sc_ld_rsp_m7[sc]),
        .sc_lsu_ld_rsp_ready_w  (sc_lsu_ld_rsp_ready_w[sc]),
        .lsu_sc_event_valid_m   (lsu_sc_event_valid_m[sc]),
        .lsu_sc_event_m         (lsu_sc_event_m[sc])
    );
  end

  // ==========================================================================
  // Load-store unit
  // ==========================================================================

  oc_lsu #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .ARRAY_KB    (ARRAY_KB)
  ) u_lsu (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .lc_all_cta_cfg_valid_l    (lc_all_cta_cfg_valid_l),
      .lc_all_cta_cfg_slot_l     (lc_all_cta_cfg_slot_l),
      .lc_all_cta_cfg_l          (lc_all_cta_cfg_l),
      .lc_all_kill_l             (lc_all_kill_l),
      .lc_all_rec_l              (lc_all_rec_l),
      .sc_lsu_req_valid_c        (sc_lsu_req_valid_c),
      .sc_lsu_req_c              (sc_lsu_req_c),
      .lsu_sc_req_ready_m0       (lsu_sc_req_ready_m0),
      .lsu_sc_ld_rsp_valid_m7    (lsu_sc_ld_rsp_valid_m7),
      .lsu_sc_ld_rsp_m7          (lsu_sc_ld_rsp_m7),
      .sc_lsu_ld_rsp_ready_w     (sc_lsu_ld_rsp_ready_w),
      .lsu_sc_event_valid_m      (lsu_sc_event_valid_m),
      .lsu_sc_event_m            (lsu_sc_event_m),
      .lsu_lc_fault_valid_m      (lsu_lc_fault_valid_m),
      .lsu_lc_fault_m            (lsu_lc_fault_m),
      .lsu_lc_smem_pass_m        (lsu_lc_smem_pass_m),
      .lsu_l1_req_valid_m1       (lsu_l1_req_valid_m1),
      .lsu_l1_req_m1             (lsu_l1_req_m1),
      .l1_lsu_req_ready_m1       (l1_lsu_req_ready_m1),
      .l1_lsu_kept_ready_m1      (l1_lsu_kept_ready_m1),
      .l1_lsu_kept_store_ready_m1(l1_lsu_kept_store_ready_m1),
      .l1_lsu_rsp_valid_m4       (l1_lsu_rsp_valid_m4),
      .l1_lsu_rsp_m4             (l1_lsu_rsp_m4),
      .lsu_l1_rsp_ready_m4       (lsu_l1_rsp_ready_m4),
      .l1_lsu_wr_rsp_valid_a     (l1_lsu_wr_rsp_valid_a),
      .l1_lsu_wr_rsp_a           (l1_lsu_wr_rsp_a),
      .l1_lsu_atom_rsp_valid_a   (l1_lsu_atom_rsp_valid_a),
      .l1_lsu_atom_rsp_a         (l1_lsu_atom_rsp_a),
      .l1_lsu_atom_wr_rsp_valid_a(l1_lsu_atom_wr_rsp_valid_a),
      .l1_lsu_atom_wr_rsp_a      (l1_lsu_atom_wr_rsp_a),
      .lc_lsu_atom_retry_l       (lc_l1_atom_retry_l)
  );

  // ==========================================================================
  // Shared memory, L1 and AXI master
  // ==========================================================================

  oc_l1 #(
      .ARRAY_KB(ARRAY_KB)
  ) u_l1 (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .lsu_l1_req_valid_m1       (lsu_l1_req_valid_m1),
      .lsu_l1_req_m1             (lsu_l1_req_m1),
      .l1_lsu_req_ready_m1       (l1_lsu_req_ready_m1),
      .l1_lsu_kept_ready_m1      (l1_lsu_kept_ready_m1),
      .l1_lsu_kept_store_ready_m1(l1_lsu_kept_store_ready_m1),
      .l1_lsu_rsp_valid_m4       (l1_lsu_rsp_valid_m4),
      .l1_lsu_rsp_m4             (l1_lsu_rsp_m4),
      .lsu_l1_rsp_ready_m4       (lsu_l1_rsp_ready_m4),
      .l1_lsu_wr_rsp_valid_a     (l1_lsu_wr_rsp_valid_a),
      .l1_lsu_wr_rsp_a           (l1_lsu_wr_rsp_a),
      .l1_lsu_atom_rsp_valid_a   (l1_lsu_atom_rsp_valid_a),
      .l1_lsu_atom_rsp_a         (l1_lsu_atom_rsp_a),
      .l1_lsu_atom_wr_rsp_valid_a(l1_lsu_atom_wr_rsp_valid_a),
      .l1_lsu_atom_wr_rsp_a      (l1_lsu_atom_wr_rsp_a),
      .ic_l1_refill_valid_f1     (ic_l1_refill_valid_f1),
      .ic_l1_refill_f1           (ic_l1_refill_f1),
      .l1_ic_refill_ready_a      (l1_ic_refill_ready_a),
      .l1_ic_beat_valid_a        (l1_ic_beat_valid_a),
      .l1_ic_beat_a              (l1_ic_beat_a),
      .lc_l1_zero_valid_l        (lc_l1_zero_valid_l),
      .lc_l1_zero_row_l          (lc_l1_zero_row_l),
      .l1_lc_zero_ready_m        (l1_lc_zero_ready_m),
      .lc_l1_split_l             (lc_l1_split_l),
      .lc_l1_inval_req_l         (lc_l1_inval_req_l),
      .lc_l1_kill_l              (lc_all_kill_l),
      .lc_l1_rec_l               (lc_all_rec_l),
      .l1_lc_inval_done_m        (l1_lc_inval_done_m),
      .l1_lc_idle_m              (l1_lc_idle_m),
      .lc_l1_atom_retry_l        (lc_l1_atom_retry_l),
      .l1_lc_hit_m               (l1_lc_hit_m),
      .l1_lc_miss_m              (l1_lc_miss_m),
      .m_axi_awvalid             (m_axi_awvalid),
      .m_axi_awready             (m_axi_awready),
      .m_axi_awid                (m_axi_awid),
      .m_axi_awaddr              (m_axi_awaddr),
      .m_axi_awlen               (m_axi_awlen),
      .m_axi_awsize              (m_axi_awsize),
      .m_axi_awburst             (m_axi_awburst),
      .m_axi_awlock              (m_axi_awlock),
      .m_axi_awcache             (m_axi_awcache),
      .m_axi_awprot              (m_axi_awprot),
      .m_axi_wvalid              (m_axi_wvalid),
      .m_axi_wready              (m_axi_wready),
      .m_axi_wdata               (m_axi_wdata),
      .m_axi_wstrb               (m_axi_wstrb),
      .m_axi_wlast               (m_axi_wlast),
      .m_axi_bvalid              (m_axi_bvalid),
      .m_axi_bready              (m_axi_bready),
      .m_axi_bid                 (m_axi_bid),
      .m_axi_bresp               (m_axi_bresp),
      .m_axi_arvalid             (m_axi_arvalid),
      .m_axi_arready             (m_axi_arready),
      .m_axi_arid                (m_axi_arid),
      .m_axi_araddr              (m_axi_araddr),
      .m_axi_arlen               (m_axi_arlen),
      .m_axi_arsize              (m_axi_arsize),
      .m_axi_arburst             (m_axi_arburst),
      .m_axi_arlock              (m_axi_arlock),
      .m_axi_arcache             (m_axi_arcache),
      .m_axi_arprot              (m_axi_arprot),
      .m_axi_rvalid              (m_axi_rvalid),
      .m_axi_rready              (m_axi_rready),
      .m_axi_rid                 (m_axi_rid),
      .m_axi_rdata               (m_axi_rdata),
      .m_axi_rresp               (m_axi_rresp),
      .m_axi_rlast               (m_axi_rlast)
  );

endmodule
