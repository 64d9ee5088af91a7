// ============================================================================
// oc_l1.sv : shared memory, L1 data cache and AXI master
// ============================================================================

module oc_l1
  import oc_pkg::*;
#(
    parameter int unsigned ARRAY_KB = 128
) (
    input logic clk,
    input logic rst_n,
    input logic lsu_l1_req_valid_m1,
    input oc_l1_req_t lsu_l1_req_m1,
    output logic l1_lsu_req_ready_m1,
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
  localparam int unsigned ROWS = ARRAY_KB * 1024 / (OC_SMEM_BANKS * 4);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SETS_Q = ROWS / 16;
  localparam int unsigned SET_LO_W = $clog2(SETS_Q);
  localparam int unsigned SET_W = SET_LO_W + 2;
  localparam int unsigned TAG_W = OC_LINE_ADDR_W - SET_LO_W;
  localparam int unsigned DIGITS = (TAG_W + 1) / 2;
  localparam int unsigned TARGETS = 4;
  localparam int unsigned TGT_W = OC_LDT_W + OC_LANES;
  localparam int unsigned RSP_DEPTH = 2;
  localparam int unsigned GROUPS = OC_AXI_BEATS;
  localparam int unsigned BEAT_WORDS = OC_AXI_DATA_W / OC_WORD_W;
  localparam int unsigned MACRO_ROWS = 256;
  localparam int unsigned MACRO_ROW_W = $clog2(MACRO_ROWS);
  localparam int unsigned MACROS = ROWS / MACRO_ROWS;
  localparam int unsigned MACRO_W = $clog2(MACROS);
  localparam logic [OC_AXI_ID_W-1:0] EXCL_ID = OC_AXI_ID_W'(OC_MSHRS);

  typedef enum logic [2:0] {
    ACC_NONE       = 3'd0,
    ACC_L1_READ    = 3'd1,
    ACC_L1_WRITE   = 3'd2,
    ACC_SMEM_READ  = 3'd3,
    ACC_SMEM_WRITE = 3'd4,
    ACC_ERROR      = 3'd5
  } access_e;

  typedef logic [OC_SMEM_BANKS-1:0][ROW_W-1:0] bank_rows_t;
  typedef logic [OC_SMEM_BANKS-1:0][OC_WORD_W-1:0] bank_words_t;

  // ---- set and row mapping ----
  // Three slices select by the line address above the set bits modulo 3,
  // computed as a sum of base-4 digits because 4 is 1 modulo 3.
  function automatic logic [1:0] mod3(logic [TAG_W-1:0] value);
    logic [2*DIGITS-1:0] padded;
    logic [7:0] sum;
    logic [3:0] folded;
    padded = '0;
    padded[TAG_W-1:0] = value;
    sum = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      sum = sum + 8'(padded[2*digit+:2]);
    end
    folded = 4'(sum[1:0]) + 4'(sum[3:2]) + 4'(sum[5:4]) + 4'(sum[7:6]);
    case (folded)
      4'd0, 4'd3, 4'd6, 4'd9, 4'd12: mod3 = 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10, 4'd13: mod3 = 2'd1;
      default: mod3 = 2'd2;
    endcase
  endfunction

  function automatic logic [SET_W-1:0] set_of(oc_line_addr_t line, logic [1:0] split);
    logic [TAG_W-1:0] upper;
    logic [1:0] slice;
    upper = line[OC_LINE_ADDR_W-1:SET_LO_W];
    case (split)
      2'd3: slice = 2'd0;
      2'd2: slice = {1'b0, upper[0]};
      default: slice = mod3(upper);
    endcase
    return {slice, line[SET_LO_W-1:0]};
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [SET_W-1:0] set, logic [1:0] way,
                                              logic [1:0] split);
    return {split + set[SET_W-1-:2], set[SET_LO_W-1:0], way};
  endfunction

  // Pipeline responses keep their CTA, so a killed CTA's hits can go first.
  typedef struct packed {
    oc_cta_t    cta;
    oc_l1_rsp_t rsp;
  } rsp_entry_t;

  // ---- signals ----
  logic                                                                  m2_valid_q;
  // Row bits above the array's own are never set.
  /* verilator lint_off UNUSEDSIGNAL */
  oc_l1_req_t                                                            m2_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [              SET_W-1:0]                               m2_set_q;
  logic          [              TAG_W-1:0]                               m2_tag_q;
  logic                                                                  m2_ok;
  logic                                                                  m2_go;
  logic                                                                  m2_hit;
  logic          [                    1:0]                               m2_hit_way;
  logic                                                                  m2_reserved;
  logic          [                    3:0]                               m2_tag_eq;
  logic                                                                  m2_merge;
  logic                                                                  m2_alloc;
  logic                                                                  m2_store;
  access_e                                                               m2_access;
  logic          [              SET_W-1:0]                               set_m1;
  logic          [              SET_W-1:0]                               tag_rd_set;

  logic          [                    3:0][  TAG_W-1:0]                  tags_m2;
  logic          [                    3:0]                               valid_m2;
  logic          [                    3:0]                               reserved_m2;
  logic          [                    1:0]                               victim_m2;
  logic                                                                  victim_ok_m2;

  logic                                                                  mshr_hit_m2;
  logic                                                                  mshr_full_m2;
  logic                                                                  mshr_free_m2;
  logic          [          OC_MSHR_W-1:0]                               mshr_idx_m2;
  logic                                                                  mshr_busy;
  logic                                                                  wr_ready_m2;
  logic                                                                  wr_pending_m2;
  logic                                                                  wr_busy;
  logic                                                                  wr_inv;
  logic          [              SET_W-1:0]                               wr_inv_set;
  logic          [                    1:0]                               wr_inv_way;

  logic                                                                  fill_valid;
  logic          [              SET_W-1:0]                               fill_set;
  logic          [                    1:0]                               fill_way;
  logic          [                    1:0]                               fill_beat;
  logic          [      OC_AXI_DATA_W-1:0]                               fill_data;

  logic                                                                  sv_push;
  logic          [          OC_MSHR_W-1:0]                               sv_idx;
  logic          [          OC_MSHR_W-1:0]                               sv_load_idx;
  logic          [              SET_W-1:0]                               sv_load_set;
  logic          [                    1:0]                               sv_load_way;
  logic                                                                  sv_load_err;
  logic                                                                  sv_load_drop;
  logic          [          OC_MSHR_W-1:0]                               sv_head_idx;
  logic          [  $clog2(TARGETS+1)-1:0]                               sv_count;
  logic          [            TARGETS-1:0]                               sv_done;
  logic                                                                  sv_err;
  logic                                                                  sv_decerr;
  logic                                                                  sv_dead_valid;
  logic          [          OC_MSHR_W-1:0]                               sv_dead_idx;
  logic          [    $clog2(TARGETS)-1:0]                               sv_dead_slot;
  logic                                                                  sv_rd_req;
  logic          [             GROUPS-1:0]                               sv_rd_groups;
  logic                                                                  sv_rd_urgent;
  logic          [              SET_W-1:0]                               sv_set;
  logic          [                    1:0]                               sv_way;
  logic          [             GROUPS-1:0]                               sv_rd_gnt;
  logic                                                                  sv_upd;
  logic                                                                  sv_install;
  logic          [          OC_MSHR_W-1:0]                               sv_upd_idx;
  logic                                                                  sv_tgt_rd;
  logic                                                                  sv_tgt_dead;
  logic          [          OC_MSHR_W-1:0]                               sv_tgt_idx;
  logic          [    $clog2(TARGETS)-1:0]                               sv_tgt_slot;
  logic          [              TGT_W-1:0]                               sv_tgt;
  logic                                                                  sv_release;
  logic          [          OC_MSHR_W-1:0]                               sv_release_idx;
  logic                                                                  sv_rsp_valid;
  logic          [              TGT_W-1:0]                               sv_rsp_tgt;
  logic          [          OC_LINE_W-1:0]                               sv_rsp_data;
  logic                                                                  sv_rsp_err;
  logic                                                                  sv_rsp_decerr;
  logic                                                                  sv_rsp_dead;
  oc_l1_rsp_t                                                            sv_rsp;
  logic                                                                  sv_hold_q;
  logic                                                                  sv_busy;

  logic                                                                  m3_valid_q;
  access_e                                                               m3_access_q;
  bank_rows_t                                                            m3_rows_q;
  logic          [      OC_SMEM_BANKS-1:0]                               m3_banks_q;
  logic          [          OC_LINE_W-1:0]                               m3_data_q;
  logic          [           OC_LDT_W-1:0]                               m3_ldt_q;
  oc_cta_t                                                               m3_cta_q;
  oc_lane_mask_t                                                         m3_lanes_q;
  logic                                                                  m3_array;
  logic                                                                  m3_rsp;
  logic                                                                  m3_gnt;
  logic                                                                  m3_go;
  logic                                                                  rsp_credit;

  logic                                                                  m4_valid_q;
  logic                                                                  m4_array_q;
  oc_l1_rsp_t                                                            m4_rsp;
  logic          [           OC_LDT_W-1:0]                               m4_ldt_q;
  oc_cta_t                                                               m4_cta_q;
  oc_cta_t                                                               rsp_tail_cta_q;
  logic                                                                  rsp_kill;
  rsp_entry_t                                                            rsp_in;
  rsp_entry_t                                                            rsp_out;
  oc_lane_mask_t                                                         m4_lanes_q;
  logic                                                                  m4_smem_q;
  logic                                                                  m4_err_q;
  logic                                                                  rsp_valid;
  // Credit counting keeps the response FIFO from overflowing; the checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                  rsp_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                  rsp_pop;
  logic                                                                  rsp_pick_fifo;
  logic                                                                  rsp_hold_fifo_q;
  oc_l1_rsp_t                                                            rsp_head;
  logic          [$clog2(RSP_DEPTH+1)-1:0]                               rsp_count;

  logic          [      OC_SMEM_BANKS-1:0][ MACROS-1:0]                  bank_en;
  logic          [      OC_SMEM_BANKS-1:0][ MACROS-1:0]                  bank_wr;
  logic          [      OC_SMEM_BANKS-1:0][ MACROS-1:0][MACRO_ROW_W-1:0] bank_row;
  logic          [      OC_SMEM_BANKS-1:0][ MACROS-1:0][  OC_WORD_W-1:0] bank_wdata;
  logic          [      OC_SMEM_BANKS-1:0][ MACROS-1:0][  OC_WORD_W-1:0] macro_rdata;
  bank_words_t                                                           sv_rdata;
  bank_words_t                                                           m4_rdata;
  logic          [      OC_SMEM_BANKS-1:0]                               fill_bank;
  logic          [              ROW_W-1:0]                               fill_row;
  logic          [              ROW_W-1:0]                               sv_row;
  logic          [              ROW_W-1:0]                               zero_row;
  logic          [            MACRO_W-1:0]                               fill_macro;
  logic          [            MACRO_W-1:0]                               sv_macro;
  logic          [            MACRO_W-1:0]                               sv_macro_q;
  logic          [      OC_SMEM_BANKS-1:0][MACRO_W-1:0]                  m3_macro;
  logic          [      OC_SMEM_BANKS-1:0][MACRO_W-1:0]                  m4_macro_q;
  logic                                                                  m3_conflict;
  logic                                                                  m3_fill_conflict;
  logic                                                                  fill_starve;
  logic                                                                  fill_starve_q;
  logic                                                                  fill_yield_q;
  logic                                                                  zero_gnt;
  logic                                                                  inval_done_q;
  logic                                                                  hit_q;
  logic                                                                  miss_q;

  logic                                                                  m2_atom_read;
  logic                                                                  m2_atom_write;
  logic                                                                  wr_excl_ready_m2;
  logic                                                                  ex_ready_m2;
  logic                                                                  ex_busy;
  logic                                                                  ex_arvalid;
  logic                                                                  ex_arready;
  logic          [      OC_AXI_ADDR_W-1:0]                               ex_araddr;
  logic                                                                  ex_rbeat;
  logic                                                                  atom_inv;
  logic                                                                  ar_pick_excl;
  logic                                                                  ar_hold_excl_q;
  logic                                                                  ar_hold_mshr_q;
  logic                                                                  mshr_arvalid;
  logic                                                                  mshr_arready;
  logic          [        OC_AXI_ID_W-1:0]                               mshr_arid;
  logic          [      OC_AXI_ADDR_W-1:0]                               mshr_araddr;
  logic                                                                  mshr_arlock;
  logic                                                                  mshr_rvalid;

  // ==========================================================================
  // m1: request port and tag read
  // ==========================================================================

  assign set_m1 = set_of(lsu_l1_req_m1.line, lc_l1_split_l);
  assign l1_lsu_req_ready_m1 = !m2_valid_q || m2_go;

  // A waiting request reads its tags again every cycle, so it never decides on
  // a tag that m2 rewrote in the cycle it was read.
  assign tag_rd_set = (m2_valid_q && !m2_go) ? m2_set_q : set_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m2_valid_q <= 1'b0;
    else if (l1_lsu_req_ready_m1) m2_valid_q <= lsu_l1_req_valid_m1;
  end

  // Request fields are read only while m2_valid_q is set.
  always_ff @(posedge clk) begin
    if (l1_lsu_req_ready_m1 && lsu_l1_req_valid_m1) begin
      m2_req_q <= lsu_l1_req_m1;
      m2_set_q <= set_m1;
      m2_tag_q <= lsu_l1_req_m1.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end
  end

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
      .l1_tag_alloc_m2    (m2_go && m2_alloc),
      .l1_tag_touch_m2    (m2_go && m2_hit && (m2_access != ACC_NONE)),
      .l1_tag_way_m2      (m2_alloc ? victim_m2 : m2_hit_way),
      .l1_tag_tag_m2      (m2_tag_q),
      .sv_tag_upd_m       (sv_upd),
      .sv_tag_set_m       (sv_set),
      .sv_tag_way_m       (sv_way),
      .sv_tag_install_m   (sv_install),
      .wr_tag_inv_a       (wr_inv || atom_inv),
      .wr_tag_set_a       (wr_inv ? wr_inv_set : m2_set_q),
      .wr_tag_way_a       (wr_inv ? wr_inv_way : m2_hit_way),
      .l1_tag_inval_m     (lc_l1_inval_req_l)
  );

  always_comb begin
    m2_hit_way = '0;
    for (int way = 0; way < 4; way++) begin
      m2_tag_eq[way] = (tags_m2[way] == m2_tag_q);
      if (m2_tag_eq[way] && valid_m2[way]) m2_hit_way = 2'(way);
    end
  end

  assign m2_hit = |(m2_tag_eq & valid_m2);
  assign m2_reserved = |(m2_tag_eq & reserved_m2);

  always_comb begin
    m2_ok         = 1'b0;
    m2_merge      = 1'b0;
    m2_alloc      = 1'b0;
    m2_store      = 1'b0;
    m2_access     = ACC_NONE;
    m2_atom_read  = 1'b0;
    m2_atom_write = 1'b0;
    case (m2_req_q.kind)
      OC_L1_LOAD: begin
        if (m2_hit) begin
          m2_ok     = 1'b1;
          m2_access = ACC_L1_READ;
        end else if (mshr_hit_m2) begin
          m2_ok    = !mshr_full_m2;
          m2_merge = !mshr_full_m2;
        end else if (!m2_reserved && !wr_pending_m2 && mshr_free_m2 && victim_ok_m2) begin
          m2_ok    = 1'b1;
          m2_alloc = 1'b1;
        end
      end
      // A store waits for a fill or serve of its line, then looks the tag up again.
      OC_L1_STORE: begin
        if (!mshr_hit_m2 && !m2_reserved && wr_ready_m2) begin
          m2_ok     = 1'b1;
          m2_store  = 1'b1;
          m2_access = m2_hit ? ACC_L1_WRITE : ACC_NONE;
        end
      end
      OC_L1_SMEM_READ: begin
        m2_ok     = 1'b1;
        m2_access = ACC_SMEM_READ;
      end
      OC_L1_SMEM_WRITE: begin
        m2_ok     = 1'b1;
        m2_access = ACC_SMEM_WRITE;
      end
      // The exclusive read of an atomic waits, like a store, for a fill or
      // write of its line, and drops the line from the L1 as it leaves. A
      // cycle with a write-error invalidate leaves the tag port to it.
      OC_L1_ATOM_READ: begin
        if (!mshr_hit_m2 && !m2_reserved && !wr_pending_m2 && ex_ready_m2 && !wr_inv) begin
          m2_ok        = 1'b1;
          m2_atom_read = 1'b1;
        end
      end
      OC_L1_ATOM_WRITE: begin
        if (wr_excl_ready_m2) begin
          m2_ok         = 1'b1;
          m2_store      = 1'b1;
          m2_atom_write = 1'b1;
        end
      end
      default: begin
        m2_ok     = 1'b1;
        m2_access = ACC_ERROR;
      end
    endcase
  end

  assign m2_go = m2_valid_q && m2_ok && (!m3_valid_q || m3_go);

  oc_l1_mshr #(
      .SET_W  (SET_W),
      .TARGETS(TARGETS)
  ) u_mshr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .l1_mshr_line_m2      (m2_req_q.line),
      .mshr_l1_hit_m2       (mshr_hit_m2),
      .mshr_l1_full_m2      (mshr_full_m2),
      .mshr_l1_free_m2      (mshr_free_m2),
      .mshr_l1_idx_m2       (mshr_idx_m2),
      .l1_mshr_alloc_m2     (m2_go && m2_alloc),
      .l1_mshr_merge_m2     (m2_go && m2_merge),
      .l1_mshr_set_m2       (m2_set_q),
      .l1_mshr_way_m2       (victim_m2),
      .l1_mshr_target_m2    ({m2_req_q.ldt_idx, m2_req_q.lanes}),
      .l1_mshr_cta_m2       (m2_req_q.cta),
      .l1_mshr_inval_m      (lc_l1_inval_req_l),
      .l1_mshr_kill_l       (lc_l1_kill_l),
      .mshr_l1_busy_m       (mshr_busy),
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
      .l1_mshr_r_hold_a     (fill_yield_q),
      .mshr_sv_push_a       (sv_push),
      .mshr_sv_idx_a        (sv_idx),
      .sv_mshr_load_idx_m   (sv_load_idx),
      .mshr_sv_load_set_m   (sv_load_set),
      .mshr_sv_load_way_m   (sv_load_way),
      .mshr_sv_load_err_m   (sv_load_err),
      .mshr_sv_load_drop_m  (sv_load_drop),
      .sv_mshr_head_idx_m   (sv_head_idx),
      .mshr_sv_count_m      (sv_count),
      .mshr_sv_done_m       (sv_done),
      .mshr_sv_err_m        (sv_err),
      .mshr_sv_decerr_m     (sv_decerr),
      .mshr_sv_dead_valid_m (sv_dead_valid),
      .mshr_sv_dead_idx_m   (sv_dead_idx),
      .mshr_sv_dead_slot_m  (sv_dead_slot),
      .sv_mshr_tgt_rd_m     (sv_tgt_rd),
      .sv_mshr_tgt_idx_m    (sv_tgt_idx),
      .sv_mshr_tgt_slot_m   (sv_tgt_slot),
      .mshr_sv_tgt_m        (sv_tgt),
      .sv_mshr_release_m    (sv_release),
      .sv_mshr_release_idx_m(sv_release_idx),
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
      .SET_W  (SET_W),
      .EXCL_ID(EXCL_ID)
  ) u_wr (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .l1_wr_push_m2             (m2_go && m2_store),
      .l1_wr_excl_m2             (m2_atom_write),
      .l1_wr_line_m2             (m2_req_q.line),
      .l1_wr_strb_m2             (m2_req_q.byte_en),
      .l1_wr_data_m2             (m2_req_q.data),
      .l1_wr_hit_m2              (m2_hit && !m2_atom_write),
      .l1_wr_set_m2              (m2_set_q),
      .l1_wr_way_m2              (m2_hit_way),
      .wr_l1_ready_m2            (wr_ready_m2),
      .wr_l1_excl_ready_m2       (wr_excl_ready_m2),
      .wr_l1_pending_m2          (wr_pending_m2),
      .wr_l1_busy_m              (wr_busy),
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

  oc_l1_serve #(
      .SET_W  (SET_W),
      .TARGETS(TARGETS)
  ) u_serve (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mshr_sv_push_a       (sv_push),
      .mshr_sv_idx_a        (sv_idx),
      .sv_mshr_load_idx_m   (sv_load_idx),
      .mshr_sv_load_set_m   (sv_load_set),
      .mshr_sv_load_way_m   (sv_load_way),
      .mshr_sv_load_err_m   (sv_load_err),
      .mshr_sv_load_drop_m  (sv_load_drop),
      .sv_mshr_head_idx_m   (sv_head_idx),
      .mshr_sv_count_m      (sv_count),
      .mshr_sv_done_m       (sv_done),
      .mshr_sv_err_m        (sv_err),
      .mshr_sv_decerr_m     (sv_decerr),
      .mshr_sv_dead_valid_m (sv_dead_valid),
      .mshr_sv_dead_idx_m   (sv_dead_idx),
      .mshr_sv_dead_slot_m  (sv_dead_slot),
      .l1_sv_inval_m        (lc_l1_inval_req_l),
      .sv_l1_rd_req_m       (sv_rd_req),
      .sv_l1_rd_groups_m    (sv_rd_groups),
      .sv_l1_rd_urgent_m    (sv_rd_urgent),
      .sv_l1_set_m          (sv_set),
      .sv_l1_way_m          (sv_way),
      .l1_sv_rd_gnt_m       (sv_rd_gnt),
      .l1_sv_rdata_m        (sv_rdata),
      .sv_l1_upd_m          (sv_upd),
      .sv_l1_install_m      (sv_install),
      .sv_l1_upd_idx_m      (sv_upd_idx),
      .sv_mshr_tgt_rd_m     (sv_tgt_rd),
      .sv_mshr_tgt_dead_m   (sv_tgt_dead),
      .sv_mshr_tgt_idx_m    (sv_tgt_idx),
      .sv_mshr_tgt_slot_m   (sv_tgt_slot),
      .mshr_sv_tgt_m        (sv_tgt),
      .sv_mshr_release_m    (sv_release),
      .sv_mshr_release_idx_m(sv_release_idx),
      .sv_rsp_valid_m       (sv_rsp_valid),
      .sv_rsp_tgt_m         (sv_rsp_tgt),
      .sv_rsp_data_m        (sv_rsp_data),
      .sv_rsp_err_m         (sv_rsp_err),
      .sv_rsp_decerr_m      (sv_rsp_decerr),
      .sv_rsp_dead_m        (sv_rsp_dead),
      .sv_rsp_ready_m       (lsu_l1_rsp_ready_m4 && !rsp_pick_fifo),
      .sv_busy_m            (sv_busy)
  );

  assign sv_rsp.ldt_idx = sv_rsp_tgt[OC_LANES+:OC_LDT_W];
  assign sv_rsp.lanes   = sv_rsp_tgt[OC_LANES-1:0];
  assign sv_rsp.smem    = 1'b0;
  assign sv_rsp.err     = sv_rsp_err;
  assign sv_rsp.decerr  = sv_rsp_decerr;
  assign sv_rsp.exokay  = 1'b0;
  assign sv_rsp.data    = sv_rsp_data;

  // ==========================================================================
  // Exclusive reads of global atomics
  // ==========================================================================

  assign atom_inv       = m2_go && m2_atom_read && m2_hit;

  oc_l1_excl u_excl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .l1_ex_push_m2          (m2_go && m2_atom_read),
      .l1_ex_line_m2          (m2_req_q.line),
      .l1_ex_ldt_m2           (m2_req_q.ldt_idx),
      .l1_ex_lanes_m2         (m2_req_q.lanes),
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
  // The exclusive read goes first unless a miss read is already waiting on
  // the channel, which must then hold until accepted.
  assign ar_pick_excl = ar_hold_excl_q || (ex_arvalid && !ar_hold_mshr_q);
  assign m_axi_arvalid = ar_pick_excl || mshr_arvalid;
  assign m_axi_arid = ar_pick_excl ? EXCL_ID : mshr_arid;
  assign m_axi_araddr = ar_pick_excl ? ex_araddr : mshr_araddr;
  assign m_axi_arlock = ar_pick_excl || mshr_arlock;
  assign mshr_arready = m_axi_arready && !ar_pick_excl;
  assign ex_arready = m_axi_arready && ar_pick_excl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_hold_excl_q <= 1'b0;
      ar_hold_mshr_q <= 1'b0;
    end else begin
      ar_hold_excl_q <= m_axi_arvalid && !m_axi_arready && ar_pick_excl;
      ar_hold_mshr_q <= m_axi_arvalid && !m_axi_arready && !ar_pick_excl;
    end
  end

  // ---- read data by ID ----
  assign ex_rbeat = m_axi_rvalid && m_axi_rready && (m_axi_rid == EXCL_ID);
  assign mshr_rvalid = m_axi_rvalid && (m_axi_rid != EXCL_ID);

  // ==========================================================================
  // m3: array access
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m3_valid_q  <= 1'b0;
      m3_access_q <= ACC_NONE;
    end else if (!m3_valid_q || m3_go) begin
      m3_valid_q  <= m2_go && (m2_access != ACC_NONE);
      m3_access_q <= m2_access;
    end
  end

  // Access fields are read only while m3_valid_q is set.
  always_ff @(posedge clk) begin
    if ((!m3_valid_q || m3_go) && m2_go) begin
      m3_data_q  <= m2_req_q.data;
      m3_ldt_q   <= m2_req_q.ldt_idx;
      m3_cta_q   <= m2_req_q.cta;
      m3_lanes_q <= m2_req_q.lanes;
      if (m2_access == ACC_SMEM_READ || m2_access == ACC_SMEM_WRITE) begin
        m3_banks_q <= m2_req_q.bank_en;
        for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
          m3_rows_q[bank] <= m2_req_q.bank_row[bank][ROW_W-1:0];
        end
      end else begin
        for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
          m3_banks_q[bank] <= (m2_access == ACC_L1_READ) || (|m2_req_q.byte_en[bank*4+:4]);
          m3_rows_q[bank]  <= row_of(m2_set_q, m2_hit_way, lc_l1_split_l);
        end
      end
    end
  end

  assign m3_array = m3_access_q != ACC_ERROR;
  assign m3_rsp = (m3_access_q == ACC_L1_READ) || (m3_access_q == ACC_SMEM_READ)
               || (m3_access_q == ACC_ERROR);
  assign rsp_credit = (32'(rsp_count) + 32'(m4_valid_q)) < RSP_DEPTH;

  // ---- bank arbitration ----
  // Fill beats first, then the serve read, then m3, then zeroing rows. Two
  // accesses conflict only where they need one macro of one bank. The serve
  // read takes every word group of its line that the fill beat leaves free,
  // so a line streaming in at one beat a cycle never locks it out.
  assign fill_row = row_of(fill_set, fill_way, lc_l1_split_l);
  assign sv_row = row_of(sv_set, sv_way, lc_l1_split_l);
  assign fill_macro = fill_row[ROW_W-1-:MACRO_W];
  assign sv_macro = sv_row[ROW_W-1-:MACRO_W];
  assign zero_row = lc_l1_zero_row_l[ROW_W-1:0];

  always_comb begin
    m3_conflict      = 1'b0;
    m3_fill_conflict = 1'b0;
    for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
      fill_bank[bank] = fill_valid && ((bank / BEAT_WORDS) == 32'(fill_beat));
      m3_macro[bank]  = m3_rows_q[bank][ROW_W-1-:MACRO_W];
      if (m3_banks_q[bank] && fill_bank[bank] && fill_macro == m3_macro[bank]) begin
        m3_conflict      = 1'b1;
        m3_fill_conflict = 1'b1;
      end
      if (m3_banks_q[bank] && sv_rd_gnt[bank/BEAT_WORDS] && sv_macro == m3_macro[bank])
        m3_conflict = 1'b1;
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      sv_rd_gnt[group] = sv_rd_groups[group]
          && !(fill_valid && fill_macro == sv_macro && 32'(fill_beat) == group);
    end
  end
  assign m3_gnt = m3_valid_q && m3_array && !m3_conflict && (!m3_rsp || rsp_credit);
  assign m3_go = m3_valid_q && (m3_array ? m3_gnt : rsp_credit);
  // ---- fill yield ----
  // A stream of fill beats into one macro can hold off a full-row reader for
  // as long as it lasts. After two cycles in a row in which m3 or a serve read
  // that the targets wait for lost banks to a fill, rready is held low for one
  // cycle, so the reader gets every bank.
  assign fill_starve = (sv_rd_urgent && (sv_rd_gnt != sv_rd_groups))
                     || (m3_valid_q && m3_array && m3_fill_conflict && (!m3_rsp || rsp_credit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_starve_q <= 1'b0;
      fill_yield_q  <= 1'b0;
    end else begin
      fill_starve_q <= fill_starve && !fill_yield_q;
      fill_yield_q  <= fill_starve && fill_starve_q;
    end
  end

  assign zero_gnt = lc_l1_zero_valid_l && !fill_valid && !sv_rd_req && !(m3_valid_q && m3_array);
  assign l1_lc_zero_ready_m = zero_gnt;

  always_comb begin
    for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
      for (int macro = 0; macro < MACROS; macro++) begin
        bank_en[bank][macro]    = 1'b0;
        bank_wr[bank][macro]    = 1'b0;
        bank_row[bank][macro]   = zero_row[MACRO_ROW_W-1:0];
        bank_wdata[bank][macro] = '0;
        if (fill_bank[bank] && fill_macro == MACRO_W'(macro)) begin
          bank_en[bank][macro]    = 1'b1;
          bank_wr[bank][macro]    = 1'b1;
          bank_row[bank][macro]   = fill_row[MACRO_ROW_W-1:0];
          bank_wdata[bank][macro] = fill_data[(bank%BEAT_WORDS)*OC_WORD_W+:OC_WORD_W];
        end else if (sv_rd_gnt[bank/BEAT_WORDS] && sv_macro == MACRO_W'(macro)) begin
          bank_en[bank][macro]  = 1'b1;
          bank_row[bank][macro] = sv_row[MACRO_ROW_W-1:0];
        end else if (m3_gnt && m3_banks_q[bank] && m3_macro[bank] == MACRO_W'(macro)) begin
          bank_en[bank][macro] = 1'b1;
          bank_wr[bank][macro] = (m3_access_q == ACC_L1_WRITE) || (m3_access_q == ACC_SMEM_WRITE);
          bank_row[bank][macro] = m3_rows_q[bank][MACRO_ROW_W-1:0];
          bank_wdata[bank][macro] = m3_data_q[bank*OC_WORD_W+:OC_WORD_W];
        end else if (zero_gnt && zero_row[ROW_W-1-:MACRO_W] == MACRO_W'(macro)) begin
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
      if (sv_rd_gnt != '0) sv_macro_q <= sv_macro;
      if (m3_gnt) m4_macro_q <= m3_macro;
    end
  end

  always_comb begin
    for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
      sv_rdata[bank] = macro_rdata[bank][sv_macro_q];
      m4_rdata[bank] = macro_rdata[bank][m4_macro_q[bank]];
    end
  end

  // ==========================================================================
  // m4: responses
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m4_valid_q <= 1'b0;
      m4_array_q <= 1'b0;
      m4_smem_q  <= 1'b0;
      m4_err_q   <= 1'b0;
      m4_ldt_q   <= '0;
      m4_cta_q   <= '0;
      m4_lanes_q <= '0;
    end else begin
      m4_valid_q <= m3_go && m3_rsp;
      if (m3_go && m3_rsp) begin
        m4_array_q <= m3_array;
        m4_smem_q  <= (m3_access_q == ACC_SMEM_READ);
        m4_err_q   <= (m3_access_q == ACC_ERROR);
        m4_ldt_q   <= m3_ldt_q;
        m4_cta_q   <= m3_cta_q;
        m4_lanes_q <= m3_lanes_q;
      end
    end
  end

  assign m4_rsp.ldt_idx = m4_ldt_q;
  assign m4_rsp.lanes   = m4_lanes_q;
  assign m4_rsp.smem    = m4_smem_q;
  assign m4_rsp.err     = m4_err_q;
  assign m4_rsp.decerr  = 1'b0;
  assign m4_rsp.exokay  = 1'b0;
  assign m4_rsp.data    = m4_array_q ? OC_LINE_W'(m4_rdata) : '0;

  assign rsp_in.cta     = m4_cta_q;
  assign rsp_in.rsp     = m4_rsp;
  assign rsp_head       = rsp_out.rsp;

  oc_fifo #(
      .T    (rsp_entry_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m4_valid_q),
      .in_ready (rsp_in_ready),
      .in_data  (rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_pop),
      .out_data (rsp_out),
      .count    (rsp_count)
  );

  // With two entries the one behind the head is the last pushed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_tail_cta_q <= '0;
    else if (m4_valid_q) rsp_tail_cta_q <= m4_cta_q;
  end

  // Served fills go first, so the serve queue drains and rready stays high.
  // Hits of a killed CTA anywhere from m3 to the response queue take the
  // port ahead of the serve, with the hits queued before them, so that the
  // serve stream cannot hold a drain. A response that was offered keeps the
  // port until it is taken.
  assign rsp_kill = lc_l1_kill_l[rsp_out.cta]
                 || ((32'(rsp_count) > 1) && lc_l1_kill_l[rsp_tail_cta_q])
                 || (m4_valid_q && lc_l1_kill_l[m4_cta_q])
                 || (m3_valid_q && m3_rsp && lc_l1_kill_l[m3_cta_q]);
  assign rsp_pick_fifo = rsp_valid && (rsp_hold_fifo_q || !sv_rsp_valid
                                       || (rsp_kill && !sv_hold_q));
  assign l1_lsu_rsp_valid_m4 = sv_rsp_valid || rsp_valid;
  assign l1_lsu_rsp_m4 = rsp_pick_fifo ? rsp_head : sv_rsp;
  assign rsp_pop = rsp_pick_fifo && lsu_l1_rsp_ready_m4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_hold_fifo_q <= 1'b0;
      sv_hold_q       <= 1'b0;
    end else begin
      rsp_hold_fifo_q <= rsp_pick_fifo && !lsu_l1_rsp_ready_m4;
      sv_hold_q       <= sv_rsp_valid && !rsp_pick_fifo && !lsu_l1_rsp_ready_m4;
    end
  end

  // ==========================================================================
  // Maintenance and status
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_done_q <= 1'b0;
      hit_q        <= 1'b0;
      miss_q       <= 1'b0;
    end else begin
      inval_done_q <= lc_l1_inval_req_l;
      hit_q        <= m2_go && m2_req_q.kind == OC_L1_LOAD && m2_hit;
      miss_q       <= m2_go && m2_req_q.kind == OC_L1_LOAD && !m2_hit;
    end
  end

  assign l1_lc_inval_done_m = inval_done_q;
  assign l1_lc_hit_m = hit_q;
  assign l1_lc_miss_m = miss_q;
  assign l1_lc_idle_m = !m2_valid_q && !m3_valid_q && !m4_valid_q && !rsp_valid && !mshr_busy
                      && !sv_busy && !wr_busy && !ex_busy;

endmodule
