// ============================================================================
// oc_l1.sv : shared memory, L1 data cache and AXI master
// ============================================================================

module oc_l1
  import oc_pkg::*;
  import oc_l1_pkg::*;
#(
    parameter int unsigned ARRAY_KB = 128
) (
    input logic clk,
    input logic rst_n,
    input logic lsu_l1_req_valid_m1,
    input oc_l1_req_t lsu_l1_req_m1,
    output logic l1_lsu_req_ready_m1,
    output logic l1_lsu_kept_ready_m1,
    output logic l1_lsu_kept_store_ready_m1,
    output logic l1_lsu_rsp_valid_m4,
    output oc_l1_rsp_t l1_lsu_rsp_m4,
    input logic lsu_l1_rsp_ready_m4,
    output logic l1_lsu_wr_rsp_valid_a,
    output oc_l1_wr_rsp_t l1_lsu_wr_rsp_a,
    output logic l1_lsu_atom_rsp_valid_a,
    output oc_l1_rsp_t l1_lsu_atom_rsp_a,
    output logic l1_lsu_atom_wr_rsp_valid_a,
    output oc_l1_wr_rsp_t l1_lsu_atom_wr_rsp_a,
    input logic ic_l1_refill_valid_f1,
    input oc_ic_refill_req_t ic_l1_refill_f1,
    output logic l1_ic_refill_ready_a,
    output logic l1_ic_beat_valid_a,
    output oc_ic_refill_beat_t l1_ic_beat_a,
    input logic lc_l1_zero_valid_l,
    // Rows above the array's own are never named by the launch unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [OC_SMEM_ROW_W-1:0] lc_l1_zero_row_l,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic l1_lc_zero_ready_m,
    input logic [1:0] lc_l1_split_l,
    input logic lc_l1_inval_req_l,
    input logic [OC_CTA_SLOTS-1:0] lc_l1_kill_l,
    input oc_rec_t [OC_CTA_SLOTS-1:0] lc_l1_rec_l,
    output logic l1_lc_inval_done_m,
    output logic l1_lc_idle_m,
    // The load-store unit counts atomic retries against its own copy.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [7:0] lc_l1_atom_retry_l,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic l1_lc_hit_m,
    output logic l1_lc_miss_m,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [OC_AXI_ID_W-1:0] m_axi_awid,
    output logic [OC_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [OC_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [OC_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [OC_AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [OC_AXI_ID_W-1:0] m_axi_arid,
    output logic [OC_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [OC_AXI_ID_W-1:0] m_axi_rid,
    input logic [OC_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast
);

  // ---- array geometry ----
  // A line is one row across the 32 banks. A quarter of the array holds S
  // four-way sets, S = rows / 16, and the L1 has one slice per free quarter.
  // The children derive the row and tag widths from SET_W.
  localparam int unsigned ROWS = ARRAY_KB * 1024 / (OC_SMEM_BANKS * 4);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SETS_Q = ROWS / 16;
  localparam int unsigned SET_LO_W = $clog2(SETS_Q);
  localparam int unsigned SET_W = SET_LO_W + 2;
  localparam int unsigned TAG_W = OC_LINE_ADDR_W - SET_LO_W;
  localparam int unsigned TARGETS = 4;
  localparam int unsigned TGT_W = OC_LDT_W + OC_LANES;
  localparam int unsigned GROUPS = OC_AXI_BEATS;
  localparam int unsigned PARK_ENTRIES = 8;
  localparam int unsigned PARK_COUNT_W = $clog2(PARK_ENTRIES + 1);
  localparam int unsigned PROBE_DEPTH = 8;

  typedef logic [OC_SMEM_BANKS-1:0][ROW_W-1:0] bank_rows_t;
  typedef logic [OC_SMEM_BANKS-1:0][OC_WORD_W-1:0] bank_words_t;

  // ---- signals ----
  logic                                         m2_valid_q;
  // Row bits above the array's own are never set.
  /* verilator lint_off UNUSEDSIGNAL */
  oc_l1_req_t                                   m2_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [        SET_W-1:0]            m2_set_q;
  logic          [        TAG_W-1:0]            m2_tag_q;
  logic                                         m2_ok;
  logic                                         m2_go;
  logic                                         m2_hit;
  logic          [              1:0]            m2_hit_way;
  logic                                         m2_reserved;
  logic                                         m2_merge;
  logic                                         m2_alloc;
  logic                                         m2_store;
  oc_l1_access_e                                m2_access;
  logic          [        SET_W-1:0]            tag_rd_set;
  logic                                         m2_park;
  logic                                         m2_park_want;
  logic                                         m2_defer;
  logic                                         m2_probe_wait;
  logic                                         m2_defer_want;
  logic                                         m2_done;
  logic                                         port_own_store;
  logic                                         pk_own_store;
  logic                                         wr_own_pending_m2;
  oc_line_addr_t                                wr_rsp_line;
  oc_cta_t                                      wr_rsp_cta;
  oc_l1_wait_e                                  m2_wait;
  logic                                         m2_probe;
  logic                                         m2_drop_fill;
  logic                                         m2_kill;
  logic                                         m2_kept;
  logic                                         m2_atom_read;
  logic                                         m2_atom_write;
  logic                                         m2_load_park;
  logic                                         port_busy;

  logic          [ PARK_COUNT_W-1:0]            pk_count;
  logic                                         pk_leaving;
  logic                                         pk_mshr_wait;
  logic                                         pk_busy;
  logic                                         pk_pick_valid;
  oc_l1_req_t                                   pk_pick_req;
  logic          [        SET_W-1:0]            pk_pick_set;
  logic                                         pk_reentry;
  logic                                         pk_reentry_mshr;
  logic                                         pk_line_parked;
  logic                                         pk_store_parked;
  logic                                         pk_fill_last_a;
  logic                                         lk_order_m2;
  logic                                         lk_store_order_m2;
  logic                                         lk_alloc_turn_m2;

  logic                                         pr_ready;
  logic                                         pr_busy;
  logic                                         pr_push_m2;
  logic                                         pr_arvalid;
  logic                                         pr_arready;
  logic          [OC_AXI_ADDR_W-1:0]            pr_araddr;
  logic                                         pr_rbeat;
  logic                                         pr_rsp_valid;
  oc_l1_rsp_t                                   pr_rsp;
  logic                                         pr_rsp_ready;

  logic                                         wr_push_m2;
  logic                                         wr_hit_m2;
  logic                                         wr_rsp_event;
  logic          [        SET_W-1:0]            wr_rsp_set;
  logic                                         wr_room_event;
  logic                                         wr_excl_pending;
  logic                                         ex_seq_hit;
  logic                                         ex_seq_end;

  logic          [              3:0][TAG_W-1:0] tags_m2;
  logic          [              3:0]            valid_m2;
  logic          [              3:0]            reserved_m2;
  logic          [              1:0]            victim_m2;
  logic                                         victim_ok_m2;
  logic                                         tag_alloc_m2;
  logic                                         tag_touch_m2;
  logic          [              1:0]            tag_way_m2;
  logic                                         tag_install_m;
  logic                                         tag_inv_a;
  logic          [        SET_W-1:0]            tag_inv_set_a;
  logic          [              1:0]            tag_inv_way_a;

  logic                                         mshr_hit_m2;
  logic                                         mshr_full_m2;
  logic                                         mshr_free_m2;
  logic          [    OC_MSHR_W-1:0]            mshr_idx_m2;
  logic                                         mshr_busy;
  logic                                         mshr_alloc_m2;
  logic                                         mshr_merge_m2;
  logic                                         mshr_drop_m2;
  logic                                         wr_ready_m2;
  logic                                         wr_ready_live_m2;
  logic                                         wr_pending_m2;
  logic                                         wr_busy;
  logic                                         wr_inv;
  logic          [        SET_W-1:0]            wr_inv_set;
  logic          [              1:0]            wr_inv_way;

  logic                                         fill_valid;
  logic          [        SET_W-1:0]            fill_set;
  logic          [              1:0]            fill_way;
  logic          [              1:0]            fill_beat;
  logic          [OC_AXI_DATA_W-1:0]            fill_data;

  logic                                         sv_rd_req;
  logic          [       GROUPS-1:0]            sv_rd_groups;
  logic                                         sv_rd_urgent;
  logic          [        SET_W-1:0]            sv_set;
  logic          [              1:0]            sv_way;
  logic          [       GROUPS-1:0]            sv_rd_gnt;
  logic                                         sv_upd;
  logic                                         sv_install;
  logic                                         sv_rsp_valid;
  logic          [        TGT_W-1:0]            sv_rsp_tgt;
  logic          [    OC_LINE_W-1:0]            sv_rsp_data;
  logic                                         sv_rsp_err;
  logic                                         sv_rsp_decerr;
  logic                                         sv_busy;

  logic                                         m3_valid_q;
  bank_rows_t                                   m3_rows_q;
  logic          [OC_SMEM_BANKS-1:0]            m3_banks_q;
  logic          [    OC_LINE_W-1:0]            m3_data_q;
  oc_cta_t                                      m3_cta_q;
  logic                                         m3_array;
  logic                                         m3_rsp;
  logic                                         m3_write;
  logic                                         m3_gnt;
  logic                                         m3_go;
  logic                                         rsp_valid_m3;
  logic                                         rsp_credit;
  logic                                         rsp_busy;
  logic                                         sv_rsp_ready;
  logic                                         fill_yield;
  logic                                         access_busy;

  logic                                         m4_valid_q;
  oc_l1_rsp_t                                   m4_rsp;
  oc_cta_t                                      m4_cta_q;

  bank_words_t                                  sv_rdata;
  bank_words_t                                  m4_rdata;
  logic          [        ROW_W-1:0]            fill_row;
  logic          [        ROW_W-1:0]            sv_row;

  logic                                         wr_excl_ready_m2;
  logic                                         ex_ready_m2;
  logic                                         ex_busy;
  logic                                         ex_push_m2;
  logic                                         ex_arvalid;
  logic                                         ex_arready;
  logic          [OC_AXI_ADDR_W-1:0]            ex_araddr;
  logic                                         ex_rbeat;
  logic                                         mshr_arvalid;
  logic                                         mshr_arready;
  logic          [  OC_AXI_ID_W-1:0]            mshr_arid;
  logic          [OC_AXI_ADDR_W-1:0]            mshr_araddr;
  logic                                         mshr_arlock;
  logic                                         mshr_rvalid;

  // ==========================================================================
  // m1: request port, hold, pass and kept registers
  // ==========================================================================

  oc_l1_port #(
      .SET_W       (SET_W),
      .PARK_ENTRIES(PARK_ENTRIES)
  ) u_port (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lsu_l1_req_valid_m1       (lsu_l1_req_valid_m1),
      .lsu_l1_req_m1             (lsu_l1_req_m1),
      .l1_lsu_req_ready_m1       (l1_lsu_req_ready_m1),
      .l1_lsu_kept_ready_m1      (l1_lsu_kept_ready_m1),
      .l1_lsu_kept_store_ready_m1(l1_lsu_kept_store_ready_m1),
      .lc_l1_split_l             (lc_l1_split_l),
      .lc_l1_kill_l              (lc_l1_kill_l),
      .pk_port_pick_valid_m1     (pk_pick_valid),
      .pk_port_pick_req_m1       (pk_pick_req),
      .pk_port_pick_set_m1       (pk_pick_set),
      .port_pk_take_m1           (m2_load_park),
      .pk_port_count_m           (pk_count),
      .pk_port_leaving_m         (pk_leaving),
      .pk_port_reentry_m2        (pk_reentry),
      .pk_port_store_parked_m2   (pk_store_parked),
      .ctl_port_go_m2            (m2_go),
      .ctl_port_park_m2          (m2_park),
      .ctl_port_defer_m2         (m2_defer),
      .lk_port_probe_wait_m2     (m2_probe_wait),
      .port_lk_own_store_m2      (port_own_store),
      .wr_port_ready_m           (wr_ready_m2),
      .wr_port_rsp_a             (wr_rsp_event),
      .wr_port_rsp_line_a        (wr_rsp_line),
      .wr_port_rsp_cta_a         (wr_rsp_cta),
      .port_tag_rd_set_m1        (tag_rd_set),
      .port_l1_valid_m2          (m2_valid_q),
      .port_l1_req_m2            (m2_req_q),
      .port_l1_set_m2            (m2_set_q),
      .port_l1_tag_m2            (m2_tag_q),
      .port_l1_busy_m            (port_busy)
  );

  // ==========================================================================
  // m2: lookup and decision
  // ==========================================================================

  oc_l1_tags #(
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) u_tags (
      .clk                (clk),
      .rst_n              (rst_n),
      .l1_tag_rd_set_m1   (tag_rd_set),
      .tag_l1_tags_m2     (tags_m2),
      .l1_tag_set_m2      (m2_set_q),
      .tag_l1_valid_m2    (valid_m2),
      .tag_l1_reserved_m2 (reserved_m2),
      .tag_l1_victim_m2   (victim_m2),
      .tag_l1_victim_ok_m2(victim_ok_m2),
      .l1_tag_alloc_m2    (tag_alloc_m2),
      .l1_tag_touch_m2    (tag_touch_m2),
      .l1_tag_way_m2      (tag_way_m2),
      .l1_tag_tag_m2      (m2_tag_q),
      .sv_tag_upd_m       (sv_upd),
      .sv_tag_set_m       (sv_set),
      .sv_tag_way_m       (sv_way),
      .sv_tag_install_m   (tag_install_m),
      .wr_tag_inv_a       (tag_inv_a),
      .wr_tag_set_a       (tag_inv_set_a),
      .wr_tag_way_a       (tag_inv_way_a),
      .l1_tag_inval_m     (lc_l1_inval_req_l)
  );

  oc_l1_lookup #(
      .TAG_W(TAG_W)
  ) u_lookup (
      .l1_lk_kind_m2       (m2_req_q.kind),
      .l1_lk_tag_m2        (m2_tag_q),
      .tag_lk_tags_m2      (tags_m2),
      .tag_lk_valid_m2     (valid_m2),
      .tag_lk_reserved_m2  (reserved_m2),
      .tag_lk_victim_ok_m2 (victim_ok_m2),
      .mshr_lk_hit_m2      (mshr_hit_m2),
      .mshr_lk_full_m2     (mshr_full_m2),
      .mshr_lk_free_m2     (mshr_free_m2),
      .wr_lk_ready_m2      (wr_ready_m2),
      .wr_lk_ready_live_m2 (wr_ready_live_m2),
      .wr_lk_excl_ready_m2 (wr_excl_ready_m2),
      .wr_lk_pending_m2    (wr_pending_m2),
      .wr_lk_own_pending_m2(wr_own_pending_m2),
      .wr_lk_inv_a         (wr_inv),
      .ex_lk_ready_m2      (ex_ready_m2),
      .ex_lk_seq_hit_m2    (ex_seq_hit),
      .pk_lk_order_m2      (lk_order_m2),
      .pk_lk_store_order_m2(lk_store_order_m2),
      .pk_lk_alloc_turn_m2 (lk_alloc_turn_m2),
      .pk_lk_own_store_m2  (pk_own_store),
      .port_lk_own_store_m2(port_own_store),
      .lc_lk_kill_m2       (m2_kill),
      .lc_lk_kept_m2       (m2_kept),
      .pr_lk_ready_m2      (pr_ready),
      .lk_l1_hit_m2        (m2_hit),
      .lk_l1_hit_way_m2    (m2_hit_way),
      .lk_l1_reserved_m2   (m2_reserved),
      .lk_l1_ok_m2         (m2_ok),
      .lk_l1_merge_m2      (m2_merge),
      .lk_l1_alloc_m2      (m2_alloc),
      .lk_l1_store_m2      (m2_store),
      .lk_l1_atom_read_m2  (m2_atom_read),
      .lk_l1_atom_write_m2 (m2_atom_write),
      .lk_l1_access_m2     (m2_access),
      .lk_l1_park_m2       (m2_park_want),
      .lk_l1_defer_m2      (m2_defer_want),
      .lk_l1_wait_m2       (m2_wait),
      .lk_l1_probe_m2      (m2_probe),
      .lk_l1_probe_wait_m2 (m2_probe_wait),
      .lk_l1_drop_fill_m2  (m2_drop_fill)
  );

  oc_l1_ctl #(
      .SET_W(SET_W)
  ) u_ctl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_ctl_valid_m2     (m2_valid_q),
      .port_ctl_kind_m2      (m2_req_q.kind),
      .port_ctl_cta_m2       (m2_req_q.cta),
      .port_ctl_sc_m2        (m2_req_q.sc),
      .port_ctl_wslot_m2     (m2_req_q.wslot),
      .port_ctl_seq_m2       (m2_req_q.seq),
      .port_ctl_set_m2       (m2_set_q),
      .lc_ctl_kill_l         (lc_l1_kill_l),
      .lc_ctl_rec_l          (lc_l1_rec_l),
      .lk_ctl_ok_m2          (m2_ok),
      .lk_ctl_park_m2        (m2_park_want),
      .lk_ctl_defer_m2       (m2_defer_want),
      .lk_ctl_hit_m2         (m2_hit),
      .lk_ctl_hit_way_m2     (m2_hit_way),
      .lk_ctl_alloc_m2       (m2_alloc),
      .lk_ctl_merge_m2       (m2_merge),
      .lk_ctl_store_m2       (m2_store),
      .lk_ctl_atom_read_m2   (m2_atom_read),
      .lk_ctl_atom_write_m2  (m2_atom_write),
      .lk_ctl_probe_m2       (m2_probe),
      .lk_ctl_drop_fill_m2   (m2_drop_fill),
      .lk_ctl_access_m2      (m2_access),
      .tag_ctl_victim_m2     (victim_m2),
      .ctl_l1_kill_m2        (m2_kill),
      .ctl_l1_kept_m2        (m2_kept),
      .ctl_l1_go_m2          (m2_go),
      .ctl_l1_park_m2        (m2_park),
      .ctl_l1_defer_m2       (m2_defer),
      .acc_ctl_m3_valid_m3   (m3_valid_q),
      .acc_ctl_m3_go_m3      (m3_go),
      .pk_ctl_line_parked_m2 (pk_line_parked),
      .pk_ctl_store_parked_m2(pk_store_parked),
      .pk_ctl_reentry_m2     (pk_reentry),
      .pk_ctl_reentry_mshr_m2(pk_reentry_mshr),
      .pk_ctl_mshr_wait_m    (pk_mshr_wait),
      .ctl_lk_order_m2       (lk_order_m2),
      .ctl_lk_store_order_m2 (lk_store_order_m2),
      .ctl_lk_alloc_turn_m2  (lk_alloc_turn_m2),
      .sv_ctl_install_m      (sv_install),
      .sv_ctl_set_m          (sv_set),
      .wr_ctl_inv_a          (wr_inv),
      .wr_ctl_inv_set_a      (wr_inv_set),
      .wr_ctl_inv_way_a      (wr_inv_way),
      .ctl_tag_alloc_m2      (tag_alloc_m2),
      .ctl_tag_touch_m2      (tag_touch_m2),
      .ctl_tag_way_m2        (tag_way_m2),
      .ctl_tag_install_m     (tag_install_m),
      .ctl_tag_inv_a         (tag_inv_a),
      .ctl_tag_inv_set_a     (tag_inv_set_a),
      .ctl_tag_inv_way_a     (tag_inv_way_a),
      .ctl_mshr_alloc_m2     (mshr_alloc_m2),
      .ctl_mshr_merge_m2     (mshr_merge_m2),
      .ctl_mshr_drop_m2      (mshr_drop_m2),
      .ctl_wr_push_m2        (wr_push_m2),
      .ctl_wr_hit_m2         (wr_hit_m2),
      .ctl_pr_push_m2        (pr_push_m2),
      .ctl_ex_push_m2        (ex_push_m2),
      .mshr_ctl_fill_valid_a (fill_valid),
      .m_axi_rlast           (m_axi_rlast),
      .ctl_pk_fill_last_a    (pk_fill_last_a),
      .lc_l1_inval_req_l     (lc_l1_inval_req_l),
      .port_ctl_busy_m       (port_busy),
      .acc_ctl_busy_m        (access_busy),
      .rsp_ctl_busy_m        (rsp_busy),
      .mshr_ctl_busy_m       (mshr_busy),
      .sv_ctl_busy_m         (sv_busy),
      .wr_ctl_busy_m         (wr_busy),
      .ex_ctl_busy_m         (ex_busy),
      .pk_ctl_busy_m         (pk_busy),
      .pr_ctl_busy_m         (pr_busy),
      .l1_lc_inval_done_m    (l1_lc_inval_done_m),
      .l1_lc_idle_m          (l1_lc_idle_m),
      .l1_lc_hit_m           (l1_lc_hit_m),
      .l1_lc_miss_m          (l1_lc_miss_m)
  );

  // A deferred exclusive read leaves m2 as a completed request does.
  assign m2_done = m2_go || m2_defer;

  // ==========================================================================
  // Park queue
  // ==========================================================================

  oc_l1_park #(
      .SET_W  (SET_W),
      .ENTRIES(PARK_ENTRIES)
  ) u_park (
      .clk                  (clk),
      .rst_n                (rst_n),
      .l1_pk_line_m2        (m2_req_q.line),
      .pk_l1_line_parked_m2 (pk_line_parked),
      .pk_l1_store_parked_m2(pk_store_parked),
      .pk_l1_own_store_m2   (pk_own_store),
      .pk_l1_reentry_m2     (pk_reentry),
      .pk_l1_reentry_mshr_m2(pk_reentry_mshr),
      .l1_pk_park_m2        (m2_park),
      .l1_pk_wait_m2        (m2_wait),
      .l1_pk_req_m2         (m2_req_q),
      .l1_pk_set_m2         (m2_set_q),
      .l1_pk_done_m2        (m2_done),
      .pk_l1_pick_valid_m1  (pk_pick_valid),
      .pk_l1_pick_req_m1    (pk_pick_req),
      .pk_l1_pick_set_m1    (pk_pick_set),
      .l1_pk_take_m1        (m2_load_park),
      .pk_l1_count_m        (pk_count),
      .pk_l1_leaving_m      (pk_leaving),
      .pk_l1_mshr_wait_m    (pk_mshr_wait),
      .pk_l1_busy_m         (pk_busy),
      .mshr_pk_free_m       (mshr_free_m2),
      .ev_pk_fill_last_a    (pk_fill_last_a),
      .ev_pk_fill_set_a     (fill_set),
      .ev_pk_serve_upd_m    (sv_upd),
      .ev_pk_serve_set_m    (sv_set),
      .ev_pk_wr_rsp_a       (wr_rsp_event),
      .ev_pk_wr_set_a       (wr_rsp_set),
      .ev_pk_wr_room_a      (wr_room_event),
      .ev_pk_excl_end_a     (ex_seq_end),
      .wr_pk_ready_m        (wr_ready_m2),
      .lc_pk_kill_l         (lc_l1_kill_l)
  );

  // ==========================================================================
  // Probe reads of kept loads
  // ==========================================================================

  oc_l1_probe #(
      .DEPTH(PROBE_DEPTH)
  ) u_probe (
      .clk              (clk),
      .rst_n            (rst_n),
      .l1_pr_push_m2    (pr_push_m2),
      .l1_pr_line_m2    (m2_req_q.line),
      .l1_pr_ldt_m2     (m2_req_q.ldt_idx),
      .l1_pr_lanes_m2   (m2_req_q.lanes),
      .pr_l1_ready_m2   (pr_ready),
      .pr_l1_busy_m     (pr_busy),
      .pr_l1_arvalid_a  (pr_arvalid),
      .l1_pr_arready_a  (pr_arready),
      .pr_l1_araddr_a   (pr_araddr),
      .l1_pr_rbeat_a    (pr_rbeat),
      .l1_pr_rresp_a    (m_axi_rresp),
      .l1_pr_rlast_a    (m_axi_rlast),
      .pr_l1_rsp_valid_m(pr_rsp_valid),
      .pr_l1_rsp_m      (pr_rsp),
      .l1_pr_rsp_ready_m(pr_rsp_ready)
  );

  // ==========================================================================
  // Misses, fills and writes
  // ==========================================================================

  oc_l1_fill #(
      .SET_W  (SET_W),
      .TARGETS(TARGETS)
  ) u_fill (
      .clk                  (clk),
      .rst_n                (rst_n),
      .l1_mshr_line_m2      (m2_req_q.line),
      .mshr_l1_hit_m2       (mshr_hit_m2),
      .mshr_l1_full_m2      (mshr_full_m2),
      .mshr_l1_free_m2      (mshr_free_m2),
      .mshr_l1_idx_m2       (mshr_idx_m2),
      .l1_mshr_alloc_m2     (mshr_alloc_m2),
      .l1_mshr_merge_m2     (mshr_merge_m2),
      .l1_mshr_set_m2       (m2_set_q),
      .l1_mshr_way_m2       (victim_m2),
      .l1_mshr_target_m2    ({m2_req_q.ldt_idx, m2_req_q.lanes}),
      .l1_mshr_cta_m2       (m2_req_q.cta),
      .l1_mshr_drop_m2      (mshr_drop_m2),
      .l1_fill_inval_m      (lc_l1_inval_req_l),
      .l1_mshr_kill_l       (lc_l1_kill_l),
      .mshr_l1_busy_m       (mshr_busy),
      .sv_l1_busy_m         (sv_busy),
      .ic_l1_refill_valid_f1(ic_l1_refill_valid_f1),
      .ic_l1_refill_f1      (ic_l1_refill_f1),
      .l1_ic_refill_ready_a (l1_ic_refill_ready_a),
      .l1_ic_beat_valid_a   (l1_ic_beat_valid_a),
      .l1_ic_beat_a         (l1_ic_beat_a),
      .mshr_l1_fill_valid_a (fill_valid),
      .mshr_l1_fill_set_a   (fill_set),
      .mshr_l1_fill_way_a   (fill_way),
      .mshr_l1_fill_beat_a  (fill_beat),
      .mshr_l1_fill_data_a  (fill_data),
      .l1_mshr_r_hold_a     (fill_yield),
      .sv_l1_rd_req_m       (sv_rd_req),
      .sv_l1_rd_groups_m    (sv_rd_groups),
      .sv_l1_rd_urgent_m    (sv_rd_urgent),
      .sv_l1_set_m          (sv_set),
      .sv_l1_way_m          (sv_way),
      .l1_sv_rd_gnt_m       (sv_rd_gnt),
      .l1_sv_rdata_m        (sv_rdata),
      .sv_l1_upd_m          (sv_upd),
      .sv_l1_install_m      (sv_install),
      .sv_rsp_valid_m       (sv_rsp_valid),
      .sv_rsp_tgt_m         (sv_rsp_tgt),
      .sv_rsp_data_m        (sv_rsp_data),
      .sv_rsp_err_m         (sv_rsp_err),
      .sv_rsp_decerr_m      (sv_rsp_decerr),
      .sv_rsp_ready_m       (sv_rsp_ready),
      .m_axi_arvalid        (mshr_arvalid),
      .m_axi_arready        (mshr_arready),
      .m_axi_arid           (mshr_arid),
      .m_axi_araddr         (mshr_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arlock         (mshr_arlock),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_rvalid         (mshr_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast)
  );

  oc_l1_wr #(
      .SET_W(SET_W)
  ) u_wr (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .l1_wr_push_m2             (wr_push_m2),
      .l1_wr_excl_m2             (m2_atom_write),
      .l1_wr_line_m2             (m2_req_q.line),
      .l1_wr_cta_m2              (m2_req_q.cta),
      .l1_wr_strb_m2             (m2_req_q.byte_en),
      .l1_wr_data_m2             (m2_req_q.data),
      .l1_wr_hit_m2              (wr_hit_m2),
      .l1_wr_set_m2              (m2_set_q),
      .l1_wr_way_m2              (m2_hit_way),
      .wr_l1_ready_m2            (wr_ready_m2),
      .wr_l1_ready_live_m2       (wr_ready_live_m2),
      .wr_l1_excl_ready_m2       (wr_excl_ready_m2),
      .wr_l1_pending_m2          (wr_pending_m2),
      .wr_l1_own_pending_m2      (wr_own_pending_m2),
      .wr_l1_busy_m              (wr_busy),
      .wr_l1_rsp_a               (wr_rsp_event),
      .wr_l1_rsp_set_a           (wr_rsp_set),
      .wr_l1_rsp_line_a          (wr_rsp_line),
      .wr_l1_rsp_cta_a           (wr_rsp_cta),
      .wr_l1_room_a              (wr_room_event),
      .wr_l1_excl_pending_a      (wr_excl_pending),
      .wr_l1_inv_a               (wr_inv),
      .wr_l1_inv_set_a           (wr_inv_set),
      .wr_l1_inv_way_a           (wr_inv_way),
      .l1_lsu_wr_rsp_valid_a     (l1_lsu_wr_rsp_valid_a),
      .l1_lsu_wr_rsp_a           (l1_lsu_wr_rsp_a),
      .l1_lsu_atom_wr_rsp_valid_a(l1_lsu_atom_wr_rsp_valid_a),
      .l1_lsu_atom_wr_rsp_a      (l1_lsu_atom_wr_rsp_a),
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
      .m_axi_bresp               (m_axi_bresp)
  );

  // ==========================================================================
  // Exclusive reads of global atomics
  // ==========================================================================

  oc_l1_excl u_excl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .l1_ex_push_m2          (ex_push_m2),
      .l1_ex_line_m2          (m2_req_q.line),
      .l1_ex_ldt_m2           (m2_req_q.ldt_idx),
      .l1_ex_lanes_m2         (m2_req_q.lanes),
      .l1_ex_cta_m2           (m2_req_q.cta),
      .l1_ex_seq_line_m2      (m2_req_q.line),
      .ex_l1_seq_hit_m2       (ex_seq_hit),
      .ex_l1_seq_end_a        (ex_seq_end),
      .wr_ex_rsp_valid_a      (l1_lsu_atom_wr_rsp_valid_a),
      .wr_ex_rsp_a            (l1_lsu_atom_wr_rsp_a),
      .wr_ex_pending_a        (wr_excl_pending),
      .lc_ex_retry_l          (lc_l1_atom_retry_l),
      .lc_ex_kill_l           (lc_l1_kill_l),
      .ex_l1_ready_m2         (ex_ready_m2),
      .ex_l1_busy_m           (ex_busy),
      .ex_l1_arvalid_a        (ex_arvalid),
      .l1_ex_arready_a        (ex_arready),
      .ex_l1_araddr_a         (ex_araddr),
      .l1_ex_rbeat_a          (ex_rbeat),
      .l1_ex_rdata_a          (m_axi_rdata),
      .l1_ex_rresp_a          (m_axi_rresp),
      .l1_ex_rlast_a          (m_axi_rlast),
      .l1_lsu_atom_rsp_valid_a(l1_lsu_atom_rsp_valid_a),
      .l1_lsu_atom_rsp_a      (l1_lsu_atom_rsp_a)
  );

  // ---- read address arbitration ----
  oc_l1_ar u_ar (
      .clk             (clk),
      .rst_n           (rst_n),
      .ex_ar_valid_a   (ex_arvalid),
      .ex_ar_addr_a    (ex_araddr),
      .ar_ex_ready_a   (ex_arready),
      .pr_ar_valid_a   (pr_arvalid),
      .pr_ar_addr_a    (pr_araddr),
      .ar_pr_ready_a   (pr_arready),
      .mshr_ar_valid_a (mshr_arvalid),
      .mshr_ar_id_a    (mshr_arid),
      .mshr_ar_addr_a  (mshr_araddr),
      .mshr_ar_lock_a  (mshr_arlock),
      .ar_mshr_ready_a (mshr_arready),
      .ar_ex_rbeat_a   (ex_rbeat),
      .ar_pr_rbeat_a   (pr_rbeat),
      .ar_mshr_rvalid_a(mshr_rvalid),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid)
  );

  // ==========================================================================
  // m3: array access, m4: responses
  // ==========================================================================

  oc_l1_access #(
      .SET_W(SET_W)
  ) u_access (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lc_l1_split_l       (lc_l1_split_l),
      .ctl_acc_go_m2       (m2_go),
      .lk_acc_access_m2    (m2_access),
      .port_acc_set_m2     (m2_set_q),
      .lk_acc_hit_way_m2   (m2_hit_way),
      .port_acc_ldt_m2     (m2_req_q.ldt_idx),
      .port_acc_cta_m2     (m2_req_q.cta),
      .port_acc_lanes_m2   (m2_req_q.lanes),
      .port_acc_byte_en_m2 (m2_req_q.byte_en),
      .port_acc_bank_en_m2 (m2_req_q.bank_en),
      .port_acc_bank_row_m2(m2_req_q.bank_row),
      .port_acc_data_m2    (m2_req_q.data),
      .acc_l1_valid_m3     (m3_valid_q),
      .acc_l1_go_m3        (m3_go),
      .acc_bank_array_m3   (m3_array),
      .acc_bank_rsp_m3     (m3_rsp),
      .acc_bank_write_m3   (m3_write),
      .acc_bank_banks_m3   (m3_banks_q),
      .acc_bank_rows_m3    (m3_rows_q),
      .acc_bank_data_m3    (m3_data_q),
      .bank_acc_gnt_m3     (m3_gnt),
      .rsp_acc_credit_m3   (rsp_credit),
      .acc_rsp_valid_m3    (rsp_valid_m3),
      .acc_rsp_cta_m3      (m3_cta_q),
      .bank_acc_rdata_m4   (m4_rdata),
      .acc_rsp_valid_m4    (m4_valid_q),
      .acc_rsp_cta_m4      (m4_cta_q),
      .acc_rsp_m4          (m4_rsp),
      .mshr_acc_fill_set_a (fill_set),
      .mshr_acc_fill_way_a (fill_way),
      .sv_acc_set_m        (sv_set),
      .sv_acc_way_m        (sv_way),
      .acc_bank_fill_row_a (fill_row),
      .acc_bank_sv_row_m   (sv_row),
      .acc_l1_busy_m       (access_busy)
  );

  // ---- bank arbitration and array ----
  oc_l1_bank #(
      .ROWS(ROWS)
  ) u_bank (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mshr_bank_fill_valid_a(fill_valid),
      .l1_bank_fill_row_a    (fill_row),
      .mshr_bank_fill_beat_a (fill_beat),
      .mshr_bank_fill_data_a (fill_data),
      .bank_mshr_r_hold_a    (fill_yield),
      .sv_bank_rd_req_m      (sv_rd_req),
      .sv_bank_rd_groups_m   (sv_rd_groups),
      .sv_bank_rd_urgent_m   (sv_rd_urgent),
      .l1_bank_sv_row_m      (sv_row),
      .bank_sv_rd_gnt_m      (sv_rd_gnt),
      .bank_sv_rdata_m       (sv_rdata),
      .l1_bank_valid_m3      (m3_valid_q),
      .l1_bank_array_m3      (m3_array),
      .l1_bank_rsp_m3        (m3_rsp),
      .l1_bank_write_m3      (m3_write),
      .l1_bank_banks_m3      (m3_banks_q),
      .l1_bank_rows_m3       (m3_rows_q),
      .l1_bank_data_m3       (m3_data_q),
      .rsp_bank_credit_m3    (rsp_credit),
      .bank_l1_gnt_m3        (m3_gnt),
      .bank_l1_rdata_m4      (m4_rdata),
      .lc_bank_zero_valid_l  (lc_l1_zero_valid_l),
      .lc_bank_zero_row_l    (lc_l1_zero_row_l[ROW_W-1:0]),
      .bank_lc_zero_ready_m  (l1_lc_zero_ready_m)
  );

  // ---- response port ----
  oc_l1_rsp u_rsp (
      .clk                (clk),
      .rst_n              (rst_n),
      .l1_rsp_valid_m3    (rsp_valid_m3),
      .l1_rsp_cta_m3      (m3_cta_q),
      .l1_rsp_valid_m4    (m4_valid_q),
      .l1_rsp_cta_m4      (m4_cta_q),
      .l1_rsp_m4          (m4_rsp),
      .rsp_l1_credit_m3   (rsp_credit),
      .rsp_l1_busy_m      (rsp_busy),
      .sv_rsp_valid_m     (sv_rsp_valid),
      .sv_rsp_tgt_m       (sv_rsp_tgt),
      .sv_rsp_data_m      (sv_rsp_data),
      .sv_rsp_err_m       (sv_rsp_err),
      .sv_rsp_decerr_m    (sv_rsp_decerr),
      .rsp_sv_ready_m     (sv_rsp_ready),
      .pr_rsp_valid_m     (pr_rsp_valid),
      .pr_rsp_m           (pr_rsp),
      .rsp_pr_ready_m     (pr_rsp_ready),
      .lc_rsp_kill_l      (lc_l1_kill_l),
      .l1_lsu_rsp_valid_m4(l1_lsu_rsp_valid_m4),
      .l1_lsu_rsp_m4      (l1_lsu_rsp_m4),
      .lsu_l1_rsp_ready_m4(lsu_l1_rsp_ready_m4)
  );

endmodule
