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
  localparam int unsigned ROWS = ARRAY_KB * 1024 / (OC_SMEM_BANKS * 4);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SETS_Q = ROWS / 16;
  localparam int unsigned SET_LO_W = $clog2(SETS_Q);
  localparam int unsigned SET_W = SET_LO_W + 2;
  localparam int unsigned TAG_W = OC_LINE_ADDR_W - SET_LO_W;
  localparam int unsigned DIGITS = (TAG_W + 1) / 2;
  localparam int unsigned TARGETS = 4;
  localparam int unsigned TGT_W = OC_LDT_W + OC_LANES;
  localparam int unsigned GROUPS = OC_AXI_BEATS;
  localparam int unsigned PARK_ENTRIES = 8;
  localparam int unsigned PARK_COUNT_W = $clog2(PARK_ENTRIES + 1);
  localparam int unsigned PROBE_DEPTH = 8;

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
  logic          [        SET_W-1:0]            set_m1;
  logic          [        SET_W-1:0]            tag_rd_set;
  logic                                         m2_take;
  logic                                         m2_swap;
  logic                                         m2_withdraw;
  logic                                         req_take_m1;
  logic                                         hold_valid_q;
  oc_l1_req_t                                   hold_req_q;
  logic          [        SET_W-1:0]            hold_set_q;
  logic                                         hold_withdraw;
  logic                                         m2_leave;
  logic                                         m2_park;
  logic                                         m2_park_want;
  oc_l1_wait_e                                  m2_wait;
  logic                                         m2_probe;
  logic                                         m2_drop_fill;
  logic                                         m2_kill;
  logic                                         m2_kept;
  logic                                         m2_load_park;
  logic                                         m2_load_hold;
  logic                                         m2_load_port;
  logic                                         m2_fresh_global;
  logic                                         hold_admit;
  logic                                         hold_stuck_q;
  logic                                         hold_refill;
  logic                                         pass_valid_q;
  oc_l1_req_t                                   pass_req_q;
  logic          [        SET_W-1:0]            pass_set_q;
  logic                                         pass_admit;
  logic                                         pass_fill;
  logic                                         m2_load_pass;
  logic                                         kept_valid_q;
  oc_l1_req_t                                   kept_req_q;
  logic          [        SET_W-1:0]            kept_set_q;
  logic                                         kept_take_m1;
  logic                                         kept_flow;
  logic                                         kept_block_q;
  logic                                         kept_admit;
  logic                                         m2_load_kept;

  logic                                         pk_room;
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
  logic                                         store_clear;
  logic                                         hold_store_clear;

  logic                                         pr_ready;
  logic                                         pr_busy;
  logic                                         pr_arvalid;
  logic                                         pr_arready;
  logic          [OC_AXI_ADDR_W-1:0]            pr_araddr;
  logic                                         pr_rbeat;
  logic                                         pr_rsp_valid;
  oc_l1_rsp_t                                   pr_rsp;
  logic                                         pr_rsp_ready;

  logic                                         wr_rsp_event;
  logic          [        SET_W-1:0]            wr_rsp_set;
  logic                                         wr_room_event;
  logic                                         wr_excl_pending;
  logic                                         ex_seq_hit;
  logic                                         ex_seq_end;
  logic                                         sv_install_m2;

  logic          [              3:0][TAG_W-1:0] tags_m2;
  logic          [              3:0]            valid_m2;
  logic          [              3:0]            reserved_m2;
  logic          [              1:0]            victim_m2;
  logic                                         victim_ok_m2;

  logic                                         mshr_hit_m2;
  logic                                         mshr_full_m2;
  logic                                         mshr_free_m2;
  logic          [    OC_MSHR_W-1:0]            mshr_idx_m2;
  logic                                         mshr_busy;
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
  oc_l1_access_e                                m3_access_q;
  bank_rows_t                                   m3_rows_q;
  logic          [OC_SMEM_BANKS-1:0]            m3_banks_q;
  logic          [    OC_LINE_W-1:0]            m3_data_q;
  logic          [     OC_LDT_W-1:0]            m3_ldt_q;
  oc_cta_t                                      m3_cta_q;
  oc_lane_mask_t                                m3_lanes_q;
  logic                                         m3_array;
  logic                                         m3_rsp;
  logic                                         m3_write;
  logic                                         m3_gnt;
  logic                                         m3_go;
  logic                                         rsp_credit;
  logic                                         rsp_busy;
  logic                                         sv_rsp_ready;
  logic                                         fill_yield;

  logic                                         m4_valid_q;
  logic                                         m4_array_q;
  oc_l1_rsp_t                                   m4_rsp;
  logic          [     OC_LDT_W-1:0]            m4_ldt_q;
  oc_cta_t                                      m4_cta_q;
  oc_lane_mask_t                                m4_lanes_q;
  logic                                         m4_smem_q;
  logic                                         m4_err_q;

  bank_words_t                                  sv_rdata;
  bank_words_t                                  m4_rdata;
  logic          [        ROW_W-1:0]            fill_row;
  logic          [        ROW_W-1:0]            sv_row;
  logic                                         inval_done_q;
  logic                                         hit_q;
  logic                                         miss_q;

  logic                                         m2_atom_read;
  logic                                         m2_atom_write;
  logic                                         wr_excl_ready_m2;
  logic                                         ex_ready_m2;
  logic                                         ex_busy;
  logic                                         ex_arvalid;
  logic                                         ex_arready;
  logic          [OC_AXI_ADDR_W-1:0]            ex_araddr;
  logic                                         ex_rbeat;
  logic                                         atom_inv;
  oc_l1_ar_e                                    ar_pick;
  oc_l1_ar_e                                    ar_hold_q;
  logic                                         mshr_arvalid;
  logic                                         mshr_arready;
  logic          [  OC_AXI_ID_W-1:0]            mshr_arid;
  logic          [OC_AXI_ADDR_W-1:0]            mshr_araddr;
  logic                                         mshr_arlock;
  logic                                         mshr_rvalid;

  // ==========================================================================
  // m1: request port and tag read
  // ==========================================================================

  assign set_m1 = set_of(lsu_l1_req_m1.line, lc_l1_split_l);

  // ---- request hold register ----
  // The ready comes from a flop, so that the load-store unit's request stream
  // does not wait on the m2 decision and the bank arbitration in one cycle.
  // A request taken while m2 cannot take it is held here until it can.
  // While a new request in the hold register waits for a park slot, one more
  // request is taken into a pass register behind it. A request there that
  // never parks (a shared pass, or a killed CTA's load or store) enters m2
  // ahead of the held one, so a full park queue never holds a drain; any
  // other request waits there in order.
  assign l1_lsu_req_ready_m1 = (!hold_valid_q || (hold_stuck_q && !pass_valid_q)) && !kept_block_q;
  assign req_take_m1 = lsu_l1_req_valid_m1 && l1_lsu_req_ready_m1;

  // ---- kept register ----
  // The load-store unit offers a request while only the kept ready is set
  // only if its CTA is killed, and it goes into this register. A load or
  // shared pass there enters m2 behind parked re-entries and ahead of the
  // hold and pass registers, so live work that fills them never holds it.
  // A store or exclusive access keeps its place among the writes: it waits
  // until the hold and pass registers are empty, and the live ready stays
  // low meanwhile, so nothing younger passes it.
  assign l1_lsu_kept_ready_m1 = l1_lsu_req_ready_m1 || !kept_valid_q;
  assign kept_take_m1 = lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1 && !kept_valid_q;
  assign kept_flow = kept_req_q.kind inside {OC_L1_LOAD, OC_L1_SMEM_READ, OC_L1_SMEM_WRITE};

  assign m2_leave = m2_valid_q && (m2_go || m2_park);
  assign m2_take = !m2_valid_q || m2_leave;

  // A killed CTA's load line or shared pass in the hold register changes
  // place with a waiting request in m2, so it never waits for a request of
  // another CTA. Only such kinds pass, and the two are of different CTAs or
  // the one in m2 is not of these kinds, so the order of stores, atomics and
  // a live CTA's requests is kept. A re-entered request is not swapped,
  // because it keeps its park slot.
  function automatic logic withdrawable(oc_l1_kind_e kind, oc_cta_t cta,
                                        logic [OC_CTA_SLOTS-1:0] kill);
    return kill[cta] && (kind inside {OC_L1_LOAD, OC_L1_SMEM_READ, OC_L1_SMEM_WRITE});
  endfunction

  assign hold_withdraw = withdrawable(hold_req_q.kind, hold_req_q.cta, lc_l1_kill_l);
  assign m2_withdraw = withdrawable(m2_req_q.kind, m2_req_q.cta, lc_l1_kill_l);
  assign m2_swap = m2_valid_q && !m2_leave && !pk_reentry && hold_valid_q && hold_withdraw
                && !m2_withdraw;

  // ---- admission into m2 ----
  // Parked requests re-enter ahead of new ones. A new global request that
  // might park enters only while a park slot is sure to be free for it, so a
  // full queue holds new requests here and in the port, never in m2. Requests
  // that never park (shared passes, a killed CTA's loads) still enter. A
  // killed CTA's store parks behind an older store, so it enters without a
  // slot only while no store is parked or in m2 and none waits ahead of it.
  // The exclusive write of an atomic never parks and enters regardless,
  // because parked stores of any line may wait for the end of its sequence.
  // From the pass register it waits behind a held request of its own line.
  // While a killed CTA's entries leave the queue nothing new enters, so a
  // kept store never passes an older parked store of its line.
  function automatic logic admit(oc_l1_kind_e kind, oc_cta_t cta, logic room, logic leaving,
                                 logic clear, logic [OC_CTA_SLOTS-1:0] kill);
    if (leaving) return 1'b0;
    if (kind inside {OC_L1_SMEM_READ, OC_L1_SMEM_WRITE, OC_L1_ATOM_WRITE}) return 1'b1;
    if (kill[cta] && (kind == OC_L1_LOAD)) return 1'b1;
    if (kill[cta] && (kind == OC_L1_STORE)) return clear || room;
    return room;
  endfunction

  assign store_clear = !pk_store_parked && !(m2_valid_q && (m2_req_q.kind == OC_L1_STORE));
  assign hold_store_clear = store_clear && !(hold_req_q.kind == OC_L1_STORE);

  assign m2_fresh_global = m2_valid_q && !pk_reentry
                        && !(m2_req_q.kind inside {OC_L1_SMEM_READ, OC_L1_SMEM_WRITE});
  assign pk_room = 32'(pk_count) + 32'(m2_fresh_global) < PARK_ENTRIES;
  assign m2_load_park = m2_take && pk_pick_valid;
  assign hold_admit = admit(
      hold_req_q.kind, hold_req_q.cta, pk_room, pk_leaving, store_clear, lc_l1_kill_l
  );
  assign kept_admit = kept_flow ? !pk_leaving : (!hold_valid_q && !pass_valid_q && admit(
      kept_req_q.kind, kept_req_q.cta, pk_room, pk_leaving, store_clear, lc_l1_kill_l
  ));
  assign m2_load_kept = m2_take && !pk_pick_valid && kept_valid_q && kept_admit;
  assign m2_load_hold = m2_take && !pk_pick_valid && !m2_load_kept && hold_valid_q && hold_admit;
  assign pass_admit = admit(
      pass_req_q.kind, pass_req_q.cta, 1'b0, pk_leaving, hold_store_clear, lc_l1_kill_l
  ) && !((pass_req_q.kind == OC_L1_ATOM_WRITE) && (pass_req_q.line == hold_req_q.line));
  assign m2_load_pass = m2_take && !pk_pick_valid && !m2_load_kept && !m2_load_hold && pass_valid_q
                     && pass_admit;
  assign m2_load_port = m2_take && !pk_pick_valid && !m2_load_kept && !hold_valid_q
                     && req_take_m1 && admit(
      lsu_l1_req_m1.kind, lsu_l1_req_m1.cta, pk_room, pk_leaving, store_clear, lc_l1_kill_l
  );

  // ---- hold and pass registers ----
  assign hold_refill = hold_valid_q ? (m2_load_hold && (pass_valid_q || req_take_m1))
                                    : (req_take_m1 && !m2_load_port);
  assign pass_fill = hold_valid_q && req_take_m1 && !m2_load_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_stuck_q <= 1'b0;
      pass_valid_q <= 1'b0;
    end else begin
      if (hold_valid_q) hold_valid_q <= !m2_load_hold || hold_refill;
      else hold_valid_q <= hold_refill;
      hold_stuck_q <= hold_valid_q && !m2_load_hold && !hold_admit && !m2_swap;
      if (pass_fill) pass_valid_q <= 1'b1;
      else if (m2_load_pass || (m2_load_hold && pass_valid_q)) pass_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid_q <= 1'b0;
      kept_block_q <= 1'b0;
    end else begin
      if (kept_take_m1) begin
        kept_valid_q <= 1'b1;
        kept_block_q <= !(lsu_l1_req_m1.kind inside {OC_L1_LOAD, OC_L1_SMEM_READ, OC_L1_SMEM_WRITE});
      end else if (m2_load_kept) begin
        kept_valid_q <= 1'b0;
        kept_block_q <= 1'b0;
      end
    end
  end

  // Kept fields are read only while kept_valid_q is set.
  always_ff @(posedge clk) begin
    if (kept_take_m1) begin
      kept_req_q <= lsu_l1_req_m1;
      kept_set_q <= set_m1;
    end
  end

  // Held fields are read only while their valid bit is set.
  always_ff @(posedge clk) begin
    if (m2_swap) begin
      hold_req_q <= m2_req_q;
      hold_set_q <= m2_set_q;
    end else if (hold_refill && hold_valid_q && pass_valid_q) begin
      hold_req_q <= pass_req_q;
      hold_set_q <= pass_set_q;
    end else if (hold_refill) begin
      hold_req_q <= lsu_l1_req_m1;
      hold_set_q <= set_m1;
    end
    if (pass_fill) begin
      pass_req_q <= lsu_l1_req_m1;
      pass_set_q <= set_m1;
    end
  end

  // A waiting request reads its tags again every cycle, so it never decides on
  // a tag that m2 rewrote in the cycle it was read.
  always_comb begin
    if (m2_load_park) tag_rd_set = pk_pick_set;
    else if (m2_load_kept) tag_rd_set = kept_set_q;
    else if (m2_swap || m2_load_hold) tag_rd_set = hold_set_q;
    else if (m2_load_pass) tag_rd_set = pass_set_q;
    else if (m2_load_port) tag_rd_set = set_m1;
    else tag_rd_set = m2_set_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m2_valid_q <= 1'b0;
    else if (m2_take)
      m2_valid_q <= m2_load_park || m2_load_kept || m2_load_hold || m2_load_pass || m2_load_port;
  end

  // Request fields are read only while m2_valid_q is set.
  always_ff @(posedge clk) begin
    if (m2_load_park) begin
      m2_req_q <= pk_pick_req;
      m2_set_q <= pk_pick_set;
      m2_tag_q <= pk_pick_req.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end else if (m2_load_kept) begin
      m2_req_q <= kept_req_q;
      m2_set_q <= kept_set_q;
      m2_tag_q <= kept_req_q.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end else if (m2_swap || m2_load_hold) begin
      m2_req_q <= hold_req_q;
      m2_set_q <= hold_set_q;
      m2_tag_q <= hold_req_q.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end else if (m2_load_pass) begin
      m2_req_q <= pass_req_q;
      m2_set_q <= pass_set_q;
      m2_tag_q <= pass_req_q.line[OC_LINE_ADDR_W-1:SET_LO_W];
    end else if (m2_load_port) begin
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
      .sv_tag_install_m   (sv_install_m2),
      .wr_tag_inv_a       (wr_inv || atom_inv),
      .wr_tag_set_a       (wr_inv ? wr_inv_set : m2_set_q),
      .wr_tag_way_a       (wr_inv ? wr_inv_way : m2_hit_way),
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
      .wr_lk_inv_a         (wr_inv),
      .ex_lk_ready_m2      (ex_ready_m2),
      .ex_lk_seq_hit_m2    (ex_seq_hit),
      .pk_lk_order_m2      (pk_line_parked && !pk_reentry),
      .pk_lk_store_order_m2(pk_store_parked && !pk_reentry),
      .pk_lk_alloc_turn_m2 (pk_reentry_mshr || !pk_mshr_wait),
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
      .lk_l1_wait_m2       (m2_wait),
      .lk_l1_probe_m2      (m2_probe),
      .lk_l1_drop_fill_m2  (m2_drop_fill)
  );

  assign m2_kill = lc_l1_kill_l[m2_req_q.cta];
  assign m2_kept = m2_kill && oc_rec_kept(
      lc_l1_rec_l[m2_req_q.cta], m2_req_q.sc, m2_req_q.wslot, m2_req_q.seq
  );
  assign m2_go = m2_valid_q && m2_ok && (!m3_valid_q || m3_go);
  assign m2_park = m2_valid_q && m2_park_want;

  // A store written past a fill in the cycle that the serve installs its line
  // stops the install, as the MSHR's mark comes a cycle late.
  assign sv_install_m2 = sv_install && !(m2_go && m2_drop_fill && (m2_set_q == sv_set));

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
      .pk_l1_reentry_m2     (pk_reentry),
      .pk_l1_reentry_mshr_m2(pk_reentry_mshr),
      .l1_pk_park_m2        (m2_park),
      .l1_pk_wait_m2        (m2_wait),
      .l1_pk_req_m2         (m2_req_q),
      .l1_pk_set_m2         (m2_set_q),
      .l1_pk_done_m2        (m2_go),
      .pk_l1_pick_valid_m1  (pk_pick_valid),
      .pk_l1_pick_req_m1    (pk_pick_req),
      .pk_l1_pick_set_m1    (pk_pick_set),
      .l1_pk_take_m1        (m2_load_park),
      .pk_l1_count_m        (pk_count),
      .pk_l1_leaving_m      (pk_leaving),
      .pk_l1_mshr_wait_m    (pk_mshr_wait),
      .pk_l1_busy_m         (pk_busy),
      .mshr_pk_free_m       (mshr_free_m2),
      .ev_pk_fill_last_a    (fill_valid && m_axi_rlast),
      .ev_pk_fill_set_a     (fill_set),
      .ev_pk_serve_upd_m    (sv_upd),
      .ev_pk_serve_set_m    (sv_set),
      .ev_pk_wr_rsp_a       (wr_rsp_event),
      .ev_pk_wr_set_a       (wr_rsp_set),
      .ev_pk_wr_room_a      (wr_room_event),
      .ev_pk_excl_end_a     (ex_seq_end),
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
      .l1_pr_push_m2    (m2_go && m2_probe),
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
      .l1_mshr_alloc_m2     (m2_go && m2_alloc),
      .l1_mshr_merge_m2     (m2_go && m2_merge),
      .l1_mshr_set_m2       (m2_set_q),
      .l1_mshr_way_m2       (victim_m2),
      .l1_mshr_target_m2    ({m2_req_q.ldt_idx, m2_req_q.lanes}),
      .l1_mshr_cta_m2       (m2_req_q.cta),
      .l1_mshr_drop_m2      (m2_go && m2_drop_fill),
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
      .l1_wr_push_m2             (m2_go && m2_store),
      .l1_wr_excl_m2             (m2_atom_write),
      .l1_wr_line_m2             (m2_req_q.line),
      .l1_wr_strb_m2             (m2_req_q.byte_en),
      .l1_wr_data_m2             (m2_req_q.data),
      .l1_wr_hit_m2              (m2_hit && !m2_atom_write),
      .l1_wr_set_m2              (m2_set_q),
      .l1_wr_way_m2              (m2_hit_way),
      .wr_l1_ready_m2            (wr_ready_m2),
      .wr_l1_ready_live_m2       (wr_ready_live_m2),
      .wr_l1_excl_ready_m2       (wr_excl_ready_m2),
      .wr_l1_pending_m2          (wr_pending_m2),
      .wr_l1_busy_m              (wr_busy),
      .wr_l1_rsp_a               (wr_rsp_event),
      .wr_l1_rsp_set_a           (wr_rsp_set),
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

  assign atom_inv = m2_go && m2_atom_read && m2_hit;

  oc_l1_excl u_excl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .l1_ex_push_m2          (m2_go && m2_atom_read),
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
  // The exclusive read goes first, then probes, then misses. A read offered
  // and not taken keeps the channel until it is.
  always_comb begin
    if (ar_hold_q != AR_NONE) ar_pick = ar_hold_q;
    else if (ex_arvalid) ar_pick = AR_EXCL;
    else if (pr_arvalid) ar_pick = AR_PROBE;
    else if (mshr_arvalid) ar_pick = AR_MSHR;
    else ar_pick = AR_NONE;
  end

  assign m_axi_arvalid = ar_pick != AR_NONE;
  assign m_axi_arid = (ar_pick == AR_EXCL) ? OC_AXI_ID_EXCL
                    : (ar_pick == AR_PROBE) ? OC_AXI_ID_PROBE : mshr_arid;
  assign m_axi_araddr = (ar_pick == AR_EXCL) ? ex_araddr
                      : (ar_pick == AR_PROBE) ? pr_araddr : mshr_araddr;
  assign m_axi_arlock = (ar_pick == AR_EXCL) || ((ar_pick == AR_MSHR) && mshr_arlock);
  assign mshr_arready = m_axi_arready && (ar_pick == AR_MSHR);
  assign ex_arready = m_axi_arready && (ar_pick == AR_EXCL);
  assign pr_arready = m_axi_arready && (ar_pick == AR_PROBE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_hold_q <= AR_NONE;
    else ar_hold_q <= (m_axi_arvalid && !m_axi_arready) ? ar_pick : AR_NONE;
  end

  // ---- read data by ID ----
  assign ex_rbeat = m_axi_rvalid && m_axi_rready && (m_axi_rid == OC_AXI_ID_EXCL);
  assign pr_rbeat = m_axi_rvalid && m_axi_rready && (m_axi_rid == OC_AXI_ID_PROBE);
  assign mshr_rvalid = m_axi_rvalid && (m_axi_rid != OC_AXI_ID_EXCL)
                    && (m_axi_rid != OC_AXI_ID_PROBE);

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

  assign m3_array = !(m3_access_q inside {ACC_ERROR, ACC_DROP});
  assign m3_rsp = m3_access_q inside {ACC_L1_READ, ACC_SMEM_READ, ACC_ERROR, ACC_DROP};
  assign m3_write = (m3_access_q == ACC_L1_WRITE) || (m3_access_q == ACC_SMEM_WRITE);
  assign m3_go = m3_valid_q && (m3_array ? m3_gnt : rsp_credit);

  // ---- bank arbitration and array ----
  assign fill_row = row_of(fill_set, fill_way, lc_l1_split_l);
  assign sv_row = row_of(sv_set, sv_way, lc_l1_split_l);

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

  oc_l1_rsp u_rsp (
      .clk                (clk),
      .rst_n              (rst_n),
      .l1_rsp_valid_m3    (m3_valid_q && m3_rsp),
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
  assign l1_lc_idle_m = !hold_valid_q && !pass_valid_q && !kept_valid_q && !m2_valid_q && !m3_valid_q && !m4_valid_q && !rsp_busy && !mshr_busy
                      && !sv_busy && !wr_busy && !ex_busy && !pk_busy && !pr_busy;

endmodule
