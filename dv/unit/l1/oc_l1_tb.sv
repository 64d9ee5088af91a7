// ============================================================================
// oc_l1_tb.sv : L1 testbench with AXI memory and reference memory
// ============================================================================

module oc_l1_tb;

  import oc_pkg::*;

  parameter int unsigned ARRAY_KB = 128;

  localparam int unsigned ROWS = ARRAY_KB * 1024 / OC_LINE_BYTES;
  localparam int unsigned QUARTER_ROWS = ROWS / 4;
  localparam int unsigned SETS_Q = ROWS / 16;
  localparam int unsigned WORDS = OC_LINE_WORDS;
  localparam int unsigned IC_ENTRIES = 1 << OC_IC_MISS_W;
  localparam int unsigned TIMEOUT = 200000;
  // Read bandwidth at 256 cycles of latency, from the architecture's memory section
  localparam int unsigned R_ACCEPT_PERCENT = 98;
  // The L1's share of the drain bound, from the microarchitecture's L1 section
  localparam int unsigned KILL_ANSWER_CYCLES = 4;
  localparam int unsigned KILL_HIT_CYCLES = 8;

  // The R acceptance target is checked only by the rate run (+rate_check),
  // which leaves the kills out so that its random stream does not depend on
  // them.
  bit   rate_check = $test$plusargs("rate_check");

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                                   lsu_l1_req_valid_m1;
  logic                                   req_offer_q;
  oc_l1_req_t                             lsu_l1_req_m1;
  logic                                   l1_lsu_req_ready_m1;
  logic                                   l1_lsu_kept_ready_m1;
  logic                                   l1_lsu_kept_store_ready_m1;
  logic                                   l1_lsu_rsp_valid_m4;
  oc_l1_rsp_t                             l1_lsu_rsp_m4;
  logic                                   lsu_l1_rsp_ready_m4;
  logic                                   l1_lsu_wr_rsp_valid_a;
  oc_l1_wr_rsp_t                          l1_lsu_wr_rsp_a;
  logic                                   l1_lsu_atom_rsp_valid_a;
  oc_l1_rsp_t                             l1_lsu_atom_rsp_a;
  logic                                   l1_lsu_atom_wr_rsp_valid_a;
  oc_l1_wr_rsp_t                          l1_lsu_atom_wr_rsp_a;
  logic                                   ic_l1_refill_valid_f1;
  oc_ic_refill_req_t                      ic_l1_refill_f1;
  logic                                   l1_ic_refill_ready_a;
  logic                                   l1_ic_beat_valid_a;
  oc_ic_refill_beat_t                     l1_ic_beat_a;
  logic                                   lc_l1_zero_valid_l;
  logic               [OC_SMEM_ROW_W-1:0] lc_l1_zero_row_l;
  logic                                   l1_lc_zero_ready_m;
  logic               [              1:0] lc_l1_split_l;
  logic                                   lc_l1_inval_req_l;
  logic               [ OC_CTA_SLOTS-1:0] lc_l1_kill_l;
  oc_rec_t            [ OC_CTA_SLOTS-1:0] lc_l1_rec_l;
  logic                                   l1_lc_inval_done_m;
  logic                                   l1_lc_idle_m;
  logic                                   l1_lc_hit_m;
  logic                                   l1_lc_miss_m;
  logic                                   m_axi_awvalid;
  logic                                   m_axi_awready;
  logic               [  OC_AXI_ID_W-1:0] m_axi_awid;
  logic               [OC_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic               [              7:0] m_axi_awlen;
  logic               [              2:0] m_axi_awsize;
  logic               [              1:0] m_axi_awburst;
  logic                                   m_axi_awlock;
  logic               [              3:0] m_axi_awcache;
  logic               [              2:0] m_axi_awprot;
  logic                                   m_axi_wvalid;
  logic                                   m_axi_wready;
  logic               [OC_AXI_DATA_W-1:0] m_axi_wdata;
  logic               [OC_AXI_STRB_W-1:0] m_axi_wstrb;
  logic                                   m_axi_wlast;
  logic                                   m_axi_bvalid;
  logic                                   m_axi_bready;
  logic               [  OC_AXI_ID_W-1:0] m_axi_bid;
  logic               [              1:0] m_axi_bresp;
  logic                                   m_axi_arvalid;
  logic                                   m_axi_arready;
  logic               [  OC_AXI_ID_W-1:0] m_axi_arid;
  logic               [OC_AXI_ADDR_W-1:0] m_axi_araddr;
  logic               [              7:0] m_axi_arlen;
  logic               [              2:0] m_axi_arsize;
  logic               [              1:0] m_axi_arburst;
  logic                                   m_axi_arlock;
  logic               [              3:0] m_axi_arcache;
  logic               [              2:0] m_axi_arprot;
  logic                                   m_axi_rvalid;
  logic                                   m_axi_rready;
  logic               [  OC_AXI_ID_W-1:0] m_axi_rid;
  logic               [OC_AXI_DATA_W-1:0] m_axi_rdata;
  logic               [              1:0] m_axi_rresp;
  logic                                   m_axi_rlast;

  oc_l1 #(
      .ARRAY_KB(ARRAY_KB)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lsu_l1_req_valid_m1    (lsu_l1_req_valid_m1),
      .lsu_l1_req_m1          (lsu_l1_req_m1),
      .l1_lsu_req_ready_m1    (l1_lsu_req_ready_m1),
      .l1_lsu_kept_ready_m1   (l1_lsu_kept_ready_m1),
      .l1_lsu_kept_store_ready_m1(l1_lsu_kept_store_ready_m1),
      .l1_lsu_rsp_valid_m4    (l1_lsu_rsp_valid_m4),
      .l1_lsu_rsp_m4          (l1_lsu_rsp_m4),
      .lsu_l1_rsp_ready_m4    (lsu_l1_rsp_ready_m4),
      .l1_lsu_wr_rsp_valid_a  (l1_lsu_wr_rsp_valid_a),
      .l1_lsu_wr_rsp_a        (l1_lsu_wr_rsp_a),
      .l1_lsu_atom_rsp_valid_a(l1_lsu_atom_rsp_valid_a),
      .l1_lsu_atom_rsp_a      (l1_lsu_atom_rsp_a),
      .l1_lsu_atom_wr_rsp_valid_a(l1_lsu_atom_wr_rsp_valid_a),
      .l1_lsu_atom_wr_rsp_a   (l1_lsu_atom_wr_rsp_a),
      .ic_l1_refill_valid_f1  (ic_l1_refill_valid_f1),
      .ic_l1_refill_f1        (ic_l1_refill_f1),
      .l1_ic_refill_ready_a   (l1_ic_refill_ready_a),
      .l1_ic_beat_valid_a     (l1_ic_beat_valid_a),
      .l1_ic_beat_a           (l1_ic_beat_a),
      .lc_l1_zero_valid_l     (lc_l1_zero_valid_l),
      .lc_l1_zero_row_l       (lc_l1_zero_row_l),
      .l1_lc_zero_ready_m     (l1_lc_zero_ready_m),
      .lc_l1_split_l          (lc_l1_split_l),
      .lc_l1_inval_req_l      (lc_l1_inval_req_l),
      .lc_l1_kill_l           (lc_l1_kill_l),
      .lc_l1_rec_l            (lc_l1_rec_l),
      .l1_lc_inval_done_m     (l1_lc_inval_done_m),
      .l1_lc_idle_m           (l1_lc_idle_m),
      .lc_l1_atom_retry_l     (8'd16),
      .l1_lc_hit_m            (l1_lc_hit_m),
      .l1_lc_miss_m           (l1_lc_miss_m),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awlock           (m_axi_awlock),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arlock           (m_axi_arlock),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  int     errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // ---- knobs, in percent or cycles ----
  int p_arready = 80;
  int p_rvalid = 80;
  int p_awready = 80;
  int p_wready = 80;
  int p_bvalid = 80;
  int p_rsp_ready = 90;
  int p_rerr = 0;
  int p_berr = 0;
  int lat_min = 2;
  int lat_max = 40;
  // An exclusive monitor answers exclusive reads and writes EXOKAY. A
  // snapshot read takes its data when its address is accepted, so it can
  // return a line from before a write that completes while it is out.
  bit excl_monitor = 1'b0;
  bit read_snapshot = 1'b0;

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // ---- kills ----
  // The sequences set kills and records here, and the DUT sees them at the
  // next edge, so that no assertion samples a value changed in mid-step.
  logic [OC_CTA_SLOTS-1:0] kill_set = '0;
  oc_rec_t [OC_CTA_SLOTS-1:0] rec_set = '0;

  always @(posedge clk) begin
    lc_l1_kill_l <= kill_set;
    lc_l1_rec_l  <= rec_set;
  end

  // ---- request offer ----
  // As the load-store unit does, a request is offered only in a cycle in
  // which the L1 takes it, on the kept ready alone only for a killed CTA.
  // A killed CTA's store goes on the kept path only on its own ready.
  assign lsu_l1_req_valid_m1 = req_offer_q && (l1_lsu_req_ready_m1 ||
      (lc_l1_kill_l[lsu_l1_req_m1.cta] && ((lsu_l1_req_m1.kind == OC_L1_STORE) ?
      l1_lsu_kept_store_ready_m1 : l1_lsu_kept_ready_m1)));

  // ---- memory image ----
  // Words never written hold a hash of their address.
  bit [31:0] mem[longint unsigned];

  function automatic bit [31:0] seed_word(longint unsigned word_addr);
    return 32'(word_addr * 64'h9E37_79B9) ^ 32'h5A5A_0F0F;
  endfunction

  function automatic bit [31:0] mem_read(longint unsigned word_addr);
    if (mem.exists(word_addr)) return mem[word_addr];
    return seed_word(word_addr);
  endfunction

  // Reference memory in L1 pipeline order, and the store that last wrote each word.
  bit [31:0] ref_mem[longint unsigned];
  longint    ref_writer[longint unsigned];

  function automatic bit [31:0] ref_read(longint unsigned word_addr);
    if (ref_mem.exists(word_addr)) return ref_mem[word_addr];
    return seed_word(word_addr);
  endfunction

  bit [31:0] smem_ref  [ROWS] [OC_SMEM_BANKS];
  bit        smem_known[ROWS];

  // ==========================================================================
  // AXI memory model
  // ==========================================================================

  typedef struct {
    bit [7:0]        id;
    longint unsigned line;
    int              beat;
    longint          due;
    bit [1:0]        resp;
    bit              snap;
    bit [31:0]       words[WORDS];
  } read_t;

  typedef struct {
    longint unsigned line;
    bit [31:0]       words[WORDS];
    bit [3:0]        strb[WORDS];
  } write_t;

  typedef struct {
    longint due;
    bit [1:0] resp;
    longint unsigned line;
    longint store;
    bit excl;
  } bresp_t;

  read_t           reads            [  $];
  bit              id_busy          [256];
  int              ar_out = 0;
  int              ar_max = 0;
  int              r_stall = 0;
  int              r_beats = 0;
  longint unsigned aw_lines         [  $];
  bit              aw_excl          [  $];
  longint          aw_at            [longint unsigned];
  write_t          w_bursts         [  $];
  write_t          w_cur;
  int              w_beat = 0;
  bresp_t          bresps           [  $];
  // Stores in port order, and by line in the order they reach AXI, which
  // keeps port order within a line. Write responses return in port order.
  longint          store_order      [  $];
  longint          store_by_line    [longint unsigned] [$];
  bresp_t          store_result     [longint];
  longint unsigned error_lines      [longint unsigned];
  longint unsigned write_error_lines[longint unsigned];
  int              pick;
  bit              r_drive;

  // ---- outstanding requests ----
  typedef struct {
    longint unsigned        line;
    bit                     smem;
    bit [31:0]              words[WORDS];
    bit [OC_SMEM_BANKS-1:0] banks;
    bit                     may_err;
    bit                     relaxed;
    oc_cta_t                cta;
  } expect_t;

  expect_t           expects           [int unsigned];
  int unsigned       next_id = 1;
  longint            next_store = 1;
  oc_l1_req_t        send_q            [         $];
  int                offer_pick = 0;
  int                n_loads = 0;
  int                n_load_rsp = 0;
  int                n_errors_seen = 0;
  int                n_stores = 0;
  int                n_hits = 0;
  int                n_misses = 0;
  int                n_yields = 0;
  int                n_killed_rsp = 0;
  int                n_kept_alone = 0;
  // Loads whose answers are timed, and the cycles of the last R beat,
  // their acceptance and their answers
  int unsigned       timed_id = 0;
  int unsigned       hit_id = 0;
  longint            timed_at = 0;
  longint            hit_in_at = 0;
  longint            hit_at = 0;
  longint            last_rsp_at = 0;
  longint            r_last_at = 0;
  longint            probe_last_at = 0;
  longint            r_first_at = 0;
  longint            kill_at = 0;
  // Acceptance and answer cycles of every request, by ID
  longint            accepted_at       [int unsigned];
  longint            answered_at       [int unsigned];
  // Exclusive reads by ID, with the cycles of their acceptance and answer
  longint            atom_reads        [int unsigned];
  longint            atom_answered_at  [int unsigned];
  // Exclusive writes accepted and their responses, oldest first
  int                n_atom_writes = 0;
  // Exclusive read answers' lines, the last exclusive AR and the last
  // ordinary B of every line
  bit [OC_LINE_W-1:0] atom_answer_data [int unsigned];
  longint            excl_ar_at = 0;
  longint            b_line_at         [longint unsigned];
  oc_l1_wr_rsp_t     atom_wr_rsps      [         $];

  // ---- instruction-cache refills ----
  bit                ic_busy           [IC_ENTRIES];
  longint unsigned   ic_line           [IC_ENTRIES];
  int                ic_beat           [IC_ENTRIES];
  oc_ic_refill_req_t ic_send_q         [         $];
  int                ic_requests = 0;
  int                ic_done = 0;

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic oc_l1_req_t load_req(longint unsigned line, oc_cta_t cta = '0);
    oc_l1_req_t req;
    req         = '0;
    req.kind    = OC_L1_LOAD;
    req.cta     = cta;
    req.line    = OC_LINE_ADDR_W'(line);
    req.ldt_idx = OC_LDT_W'($urandom);
    req.lanes   = next_id;
    next_id++;
    return req;
  endfunction

  function automatic oc_l1_req_t store_req(longint unsigned line, oc_cta_t cta = '0);
    oc_l1_req_t req;
    req      = '0;
    req.kind = OC_L1_STORE;
    req.cta  = cta;
    req.line = OC_LINE_ADDR_W'(line);
    for (int word = 0; word < WORDS; word++) begin
      if (chance(50)) req.byte_en[word*4+:4] = 4'hF;
      req.data[word*32+:32] = $urandom;
    end
    if (req.byte_en == '0) req.byte_en[3:0] = 4'hF;
    return req;
  endfunction

  // Exclusive line read of a global atomic
  function automatic oc_l1_req_t atom_read_req(longint unsigned line, oc_cta_t cta);
    oc_l1_req_t req;
    req         = '0;
    req.kind    = OC_L1_ATOM_READ;
    req.cta     = cta;
    req.line    = OC_LINE_ADDR_W'(line);
    req.ldt_idx = OC_LDT_W'($urandom);
    req.lanes   = next_id;
    next_id++;
    return req;
  endfunction

  // Exclusive write of a global atomic, on the words its lanes address
  function automatic oc_l1_req_t atom_write_req(longint unsigned line, oc_cta_t cta);
    oc_l1_req_t req;
    req      = '0;
    req.kind = OC_L1_ATOM_WRITE;
    req.cta  = cta;
    req.line = OC_LINE_ADDR_W'(line);
    for (int word = 0; word < WORDS; word += 3) begin
      req.byte_en[word*4+:4] = 4'hF;
      req.data[word*32+:32]  = $urandom;
    end
    return req;
  endfunction

  function automatic oc_l1_req_t smem_req(bit write, int unsigned split);
    oc_l1_req_t req;
    req       = '0;
    req.kind  = write ? OC_L1_SMEM_WRITE : OC_L1_SMEM_READ;
    req.lanes = next_id;
    next_id++;
    for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
      req.bank_en[bank] = chance(60);
      req.bank_row[bank] = OC_ARRAY_ROW_W'($urandom_range(0, split * QUARTER_ROWS - 1));
      req.data[bank*32+:32] = $urandom;
    end
    return req;
  endfunction

  // Lines that share one set in every split: same low bits, and upper bits
  // apart by multiples of 6 keep both the parity and the value modulo 3.
  function automatic longint unsigned set_line(int unsigned set_low, int unsigned k,
                                               int unsigned base);
    return longint'(set_low) + longint'(SETS_Q) * (longint'(base) + 6 * longint'(k));
  endfunction

  // ---- acceptance into the L1: the reference advances in pipeline order ----
  function automatic void accept(oc_l1_req_t req);
    expect_t e;
    longint unsigned line = longint'(req.line);
    accepted_at[req.lanes] = cycle;
    case (req.kind)
      OC_L1_LOAD: begin
        e.line = line;
        e.smem = 1'b0;
        e.banks = '0;
        e.may_err = 1'b0;
        e.relaxed = kill_set[req.cta];
        e.cta = req.cta;
        if (req.lanes == hit_id) hit_in_at = cycle;
        for (int word = 0; word < WORDS; word++) e.words[word] = ref_read((line << 5) + word);
        expects[req.lanes] = e;
        n_loads++;
      end
      OC_L1_STORE: begin
        for (int word = 0; word < WORDS; word++) begin
          bit [3:0] be = req.byte_en[word*4+:4];
          if (be == 4'hF) begin
            ref_mem[(line<<5)+word]    = req.data[word*32+:32];
            ref_writer[(line<<5)+word] = next_store;
          end
        end
        store_order.push_back(next_store);
        store_by_line[line].push_back(next_store);
        next_store++;
        n_stores++;
      end
      OC_L1_SMEM_WRITE: begin
        for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
          if (req.bank_en[bank]) smem_ref[req.bank_row[bank]][bank] = req.data[bank*32+:32];
        end
      end
      OC_L1_SMEM_READ: begin
        e.line = 0;
        e.smem = 1'b1;
        e.banks = req.bank_en;
        e.may_err = 1'b0;
        e.relaxed = 1'b0;
        e.cta = req.cta;
        for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
          e.words[bank] = smem_ref[req.bank_row[bank]][bank];
        end
        expects[req.lanes] = e;
      end
      OC_L1_ATOM_READ: atom_reads[req.lanes] = cycle;
      // The reference takes the write at once, as the cases that send one
      // expect it to be answered EXOKAY.
      OC_L1_ATOM_WRITE: begin
        for (int word = 0; word < WORDS; word++) begin
          if (req.byte_en[word*4+:4] == 4'hF) begin
            ref_mem[(line<<5)+word] = req.data[word*32+:32];
            ref_writer.delete((line << 5) + word);
          end
        end
        n_atom_writes++;
      end
      default: fail("unexpected request kind sent");
    endcase
  endfunction

  // ---- checks on responses ----
  function automatic void check_rsp(oc_l1_rsp_t rsp);
    int unsigned id = rsp.lanes;
    expect_t e;
    if (!expects.exists(id)) begin
      fail($sformatf("response for unknown request %0d", id));
      return;
    end
    e = expects[id];
    expects.delete(id);
    if (id == timed_id) timed_at = cycle;
    if (id == hit_id) hit_at = cycle;
    answered_at[id] = cycle;
    last_rsp_at = cycle;
    if (!e.smem && lc_l1_kill_l[e.cta]) n_killed_rsp++;
    if (rsp.smem != e.smem) fail($sformatf("request %0d: smem flag %0d", id, rsp.smem));
    if (rsp.err) begin
      n_errors_seen++;
      if (!e.may_err)
        fail($sformatf("request %0d line %h: error without a failed fill", id, e.line));
      return;
    end
    if (e.smem) begin
      for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
        if (e.banks[bank] && rsp.data[bank*32+:32] != e.words[bank])
          fail($sformatf(
               "shared read %0d bank %0d: %h, expected %h",
               id,
               bank,
               rsp.data[bank*32+:32],
               e.words[bank]
               ));
      end
      return;
    end
    n_load_rsp++;
    if (e.relaxed) return;
    for (int word = 0; word < WORDS; word++) begin
      if (rsp.data[word*32+:32] != e.words[word]) begin
        fail($sformatf(
             "load %0d line %h word %0d: %h, expected %h",
             id,
             e.line,
             word,
             rsp.data[word*32+:32],
             e.words[word]
             ));
        break;
      end
    end
  endfunction

  // A failed fill may answer every load of its line that is still waiting.
  function automatic void mark_line(longint unsigned line, bit err, bit relax);
    foreach (expects[id]) begin
      if (!expects[id].smem && expects[id].line == line) begin
        if (err) expects[id].may_err = 1'b1;
        if (relax) expects[id].relaxed = 1'b1;
      end
    end
  endfunction

  // A killed CTA's loads may be answered without data.
  function automatic void kill_cta(oc_cta_t cta);
    kill_set[cta] = 1'b1;
    foreach (expects[id]) begin
      if (!expects[id].smem && expects[id].cta == cta) expects[id].relaxed = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Cycle process
  // ==========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      req_offer_q           <= 1'b0;
      lsu_l1_rsp_ready_m4   <= 1'b0;
      ic_l1_refill_valid_f1 <= 1'b0;
      m_axi_arready         <= 1'b0;
      m_axi_rvalid          <= 1'b0;
      m_axi_awready         <= 1'b0;
      m_axi_wready          <= 1'b0;
      m_axi_bvalid          <= 1'b0;
    end else begin
      // ---- request port ----
      // A killed CTA's kept load passes a killed store that waits for its
      // ready, as the load-store unit's kept lines do.
      if (lsu_l1_req_valid_m1) begin
        if (!l1_lsu_req_ready_m1) n_kept_alone++;
        accept(lsu_l1_req_m1);
        send_q.delete(offer_pick);
      end
      offer_pick = 0;
      if (send_q.size() > 1 && send_q[0].kind == OC_L1_STORE && kill_set[send_q[0].cta]
          && !l1_lsu_req_ready_m1 && !l1_lsu_kept_store_ready_m1
          && send_q[1].kind == OC_L1_LOAD && kill_set[send_q[1].cta])
        offer_pick = 1;
      if (send_q.size() > 0) begin
        req_offer_q   <= 1'b1;
        lsu_l1_req_m1 <= send_q[offer_pick];
      end else begin
        req_offer_q <= 1'b0;
      end

      // ---- responses ----
      if (l1_lsu_rsp_valid_m4 && lsu_l1_rsp_ready_m4) check_rsp(l1_lsu_rsp_m4);
      if (l1_lsu_atom_rsp_valid_a) begin
        if (!atom_reads.exists(l1_lsu_atom_rsp_a.lanes))
          fail($sformatf("exclusive read answer for unknown request %0d", l1_lsu_atom_rsp_a.lanes));
        atom_answered_at[l1_lsu_atom_rsp_a.lanes] = cycle;
        atom_answer_data[l1_lsu_atom_rsp_a.lanes] = l1_lsu_atom_rsp_a.data;
      end
      if (l1_lsu_atom_wr_rsp_valid_a) atom_wr_rsps.push_back(l1_lsu_atom_wr_rsp_a);
      lsu_l1_rsp_ready_m4 <= chance(p_rsp_ready);
      if (l1_lc_hit_m) n_hits++;
      if (l1_lc_miss_m) n_misses++;
      if (u_dut.fill_yield) n_yields++;

      if (l1_lsu_wr_rsp_valid_a) begin
        if (store_order.size() == 0) begin
          fail("write response with no write outstanding");
        end else if (!store_result.exists(store_order[0])) begin
          fail($sformatf("write response for store %0d before its B", store_order[0]));
          void'(store_order.pop_front());
        end else begin
          automatic bresp_t b = store_result[store_order[0]];
          automatic bit bad = (b.resp == OC_AXI_SLVERR) || (b.resp == OC_AXI_DECERR);
          store_result.delete(store_order.pop_front());
          if (l1_lsu_wr_rsp_a.err != bad || l1_lsu_wr_rsp_a.decerr != (b.resp == OC_AXI_DECERR))
            fail($sformatf(
                 "write response %0d/%0d, bus said %0d",
                 l1_lsu_wr_rsp_a.err,
                 l1_lsu_wr_rsp_a.decerr,
                 b.resp
                 ));
        end
      end

      // ---- AR ----
      if (m_axi_arvalid && m_axi_arready) begin
        automatic read_t rd;
        rd.id   = m_axi_arid;
        rd.line = longint'(m_axi_araddr) >> 7;
        rd.beat = 0;
        rd.due  = cycle + $urandom_range(lat_min, lat_max);
        rd.resp = OC_AXI_OKAY;
        rd.snap = read_snapshot;
        for (int word = 0; word < WORDS; word++) rd.words[word] = mem_read((rd.line << 5) + word);
        if (excl_monitor && m_axi_arid == OC_AXI_ID_EXCL) rd.resp = OC_AXI_EXOKAY;
        if (m_axi_arid == OC_AXI_ID_EXCL) excl_ar_at = cycle;
        if (m_axi_araddr[6:0] != 0) fail("AR address not line aligned");
        if (m_axi_arlen != 8'd3 || m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01)
          fail("AR burst is not four INCR beats of 32 bytes");
        if (id_busy[m_axi_arid] && m_axi_arid != OC_AXI_ID_PROBE)
          fail($sformatf("AR ID %0d reused while in flight", m_axi_arid));
        id_busy[m_axi_arid] = 1'b1;
        if (!m_axi_arid[7]) begin
          if (error_lines.exists(rd.line) || chance(p_rerr))
            rd.resp = chance(50) ? OC_AXI_SLVERR : OC_AXI_DECERR;
          ar_out++;
          if (ar_out > ar_max) ar_max = ar_out;
        end
        reads.push_back(rd);
      end
      m_axi_arready <= chance(p_arready);

      // ---- R: any due burst, so IDs reorder and interleave ----
      if (m_axi_rvalid && m_axi_rready) begin
        automatic read_t rd = reads[pick];
        r_beats++;
        if (!rd.id[7] && m_axi_rlast) r_last_at = cycle;
        if (r_first_at == 0) r_first_at = cycle;
        if (rd.id == OC_AXI_ID_PROBE && m_axi_rlast) probe_last_at = cycle;
        if (rd.id[7] && !l1_ic_beat_valid_a)
          fail("refill beat not passed to the instruction cache");
        rd.beat++;
        if (rd.beat == OC_AXI_BEATS) begin
          id_busy[rd.id] = 1'b0;
          foreach (reads[i]) if (i != pick && reads[i].id == rd.id) id_busy[rd.id] = 1'b1;
          if (!rd.id[7]) begin
            ar_out--;
            if (rd.resp != OC_AXI_OKAY) mark_line(rd.line, 1'b1, 1'b0);
          end
          reads.delete(pick);
        end else begin
          reads[pick] = rd;
        end
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        automatic int due[$];
        // Reads of one ID return in order.
        foreach (reads[i]) begin
          automatic bit oldest = 1'b1;
          for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) oldest = 1'b0;
          if (oldest && reads[i].due <= cycle) due.push_back(i);
        end
        r_drive = (due.size() > 0) && chance(p_rvalid);
        m_axi_rvalid <= r_drive;
        if (r_drive) begin
          automatic read_t rd;
          pick = due[$urandom_range(0, due.size()-1)];
          rd   = reads[pick];
          m_axi_rid   <= rd.id;
          m_axi_rlast <= (rd.beat == OC_AXI_BEATS - 1);
          // Error beats carry junk, so a fill that installs them shows up in the data.
          if (rd.resp == OC_AXI_EXOKAY) m_axi_rresp <= OC_AXI_EXOKAY;
          else m_axi_rresp <= (rd.beat == 1) ? rd.resp : OC_AXI_OKAY;
          for (int word = 0; word < 8; word++) begin
            if (rd.resp != OC_AXI_OKAY && rd.resp != OC_AXI_EXOKAY)
              m_axi_rdata[word*32+:32] <= $urandom;
            else if (rd.snap) m_axi_rdata[word*32+:32] <= rd.words[rd.beat*8+word];
            else m_axi_rdata[word*32+:32] <= mem_read((rd.line << 5) + rd.beat * 8 + word);
          end
        end
      end else begin
        r_stall++;
      end

      // ---- AW and W ----
      if (m_axi_awvalid && m_axi_awready) begin
        if (m_axi_awid != 0 && !(m_axi_awid == OC_AXI_ID_EXCL && m_axi_awlock))
          fail("write with an ID other than 0 that is not exclusive");
        aw_excl.push_back(m_axi_awid == OC_AXI_ID_EXCL);
        if (m_axi_awlen != 8'd3 || m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01)
          fail("AW burst is not four INCR beats of 32 bytes");
        aw_lines.push_back(longint'(m_axi_awaddr) >> 7);
        aw_at[longint'(m_axi_awaddr)>>7] = cycle;
      end
      m_axi_awready <= chance(p_awready);
      if (m_axi_wvalid && m_axi_wready) begin
        for (int word = 0; word < 8; word++) begin
          w_cur.words[w_beat*8+word] = m_axi_wdata[word*32+:32];
          w_cur.strb[w_beat*8+word]  = m_axi_wstrb[word*4+:4];
        end
        if (m_axi_wlast != (w_beat == 3)) fail("WLAST on the wrong beat");
        w_beat = (w_beat + 1) % 4;
        if (w_beat == 0) w_bursts.push_back(w_cur);
      end
      m_axi_wready <= chance(p_wready);
      while (aw_lines.size() > 0 && w_bursts.size() > 0) begin
        automatic write_t w = w_bursts.pop_front();
        automatic bresp_t b;
        b.line = aw_lines.pop_front();
        b.excl = aw_excl.pop_front();
        b.due = cycle + $urandom_range(lat_min, lat_max);
        b.resp = (write_error_lines.exists(b.line) || chance(p_berr)) ?
            (chance(50) ? OC_AXI_SLVERR : OC_AXI_DECERR) : OC_AXI_OKAY;
        if (bresps.size() > 0 && b.due < bresps[$].due) b.due = bresps[$].due;
        if (b.excl) begin
          b.store = 0;
          b.resp  = excl_monitor ? OC_AXI_EXOKAY : OC_AXI_OKAY;
        end else if (store_by_line.exists(b.line) && store_by_line[b.line].size() > 0) begin
          b.store = store_by_line[b.line].pop_front();
        end else begin
          fail($sformatf("write to line %h with no store outstanding", b.line));
        end
        if (b.resp == OC_AXI_OKAY || b.resp == OC_AXI_EXOKAY) begin
          for (int word = 0; word < WORDS; word++) begin
            if (w.strb[word] == 4'hF) mem[(b.line<<5)+word] = w.words[word];
            else if (w.strb[word] != 4'h0) fail("partial word strobe");
          end
        end
        bresps.push_back(b);
      end

      // ---- B ----
      // A rejected write leaves memory as it was, so words whose last store it
      // was fall back to memory, and loads already waiting on the line may see
      // either value.
      if (m_axi_bvalid && m_axi_bready) begin
        automatic bresp_t b = bresps.pop_front();
        if (b.resp != OC_AXI_OKAY && !b.excl) begin
          for (int word = 0; word < WORDS; word++) begin
            automatic longint unsigned a = (b.line << 5) + word;
            if (ref_writer.exists(a) && ref_writer[a] == b.store) ref_mem[a] = mem_read(a);
          end
          mark_line(b.line, 1'b0, 1'b1);
        end
        if (!b.excl) begin
          store_result[b.store] = b;
          b_line_at[b.line] = cycle;
        end
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        automatic bit drive_b = bresps.size() > 0 && bresps[0].due <= cycle && chance(p_bvalid);
        m_axi_bvalid <= drive_b;
        if (drive_b) begin
          m_axi_bid   <= bresps[0].excl ? OC_AXI_ID_EXCL : '0;
          m_axi_bresp <= bresps[0].resp;
        end
      end

      // ---- instruction-cache refills ----
      if (ic_l1_refill_valid_f1 && l1_ic_refill_ready_a) begin
        ic_line[ic_l1_refill_f1.entry] = longint'(ic_l1_refill_f1.line);
        ic_beat[ic_l1_refill_f1.entry] = 0;
        void'(ic_send_q.pop_front());
        ic_requests++;
      end
      ic_l1_refill_valid_f1 <= (ic_send_q.size() > 0);
      if (ic_send_q.size() > 0) ic_l1_refill_f1 <= ic_send_q[0];
      if (l1_ic_beat_valid_a) begin
        automatic int unsigned entry = l1_ic_beat_a.entry;
        if (!ic_busy[entry]) begin
          fail($sformatf("refill beat for idle entry %0d", entry));
        end else begin
          if (l1_ic_beat_a.data != m_axi_rdata || l1_ic_beat_a.resp != m_axi_rresp
              || m_axi_rid != {1'b1, 7'(entry)})
            fail($sformatf("refill entry %0d beat %0d not passed through", entry, ic_beat[entry]));
          ic_beat[entry]++;
          if (l1_ic_beat_a.last) begin
            ic_busy[entry] = 1'b0;
            ic_done++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string what);
    int waited = 0;
    while ((send_q.size() > 0 || expects.num() > 0 || !l1_lc_idle_m || reads.size() > 0
            || bresps.size() > 0 || store_order.size() > 0 || ic_send_q.size() > 0)
           && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    if (waited >= TIMEOUT) begin
      fail($sformatf(
           "%s: no drain after %0d cycles (%0d requests, %0d answers outstanding)",
           what,
           TIMEOUT,
           send_q.size(),
           expects.num()
           ));
      // Every later phase would wait out its own time-out behind the stuck
      // traffic, so the run ends at the first one
      $display("FAIL oc_l1_tb ARRAY_KB=%0d: %0d errors, stopped at a drain time-out", ARRAY_KB,
               errors);
      $finish;
    end
  endtask

  task automatic invalidate();
    lc_l1_inval_req_l <= 1'b1;
    do @(posedge clk); while (!l1_lc_inval_done_m);
    lc_l1_inval_req_l <= 1'b0;
    @(posedge clk);
  endtask

  task automatic set_split(int unsigned split);
    drain("before split change");
    lc_l1_split_l <= 2'(split);
    invalidate();
  endtask

  function automatic void ic_refill(longint unsigned line);
    oc_ic_refill_req_t req;
    for (int e = 0; e < IC_ENTRIES; e++) begin
      if (!ic_busy[e]) begin
        ic_busy[e] = 1'b1;
        req.entry  = OC_IC_MISS_W'(e);
        req.line   = OC_LINE_ADDR_W'(line);
        ic_send_q.push_back(req);
        return;
      end
    end
  endfunction

  task automatic zero_rows(int unsigned first, int unsigned count);
    for (int unsigned row = first; row < first + count; row++) begin
      lc_l1_zero_row_l   <= OC_SMEM_ROW_W'(row);
      lc_l1_zero_valid_l <= 1'b1;
      do @(posedge clk); while (!l1_lc_zero_ready_m);
      for (int bank = 0; bank < OC_SMEM_BANKS; bank++) smem_ref[row][bank] = '0;
      smem_known[row] = 1'b1;
    end
    lc_l1_zero_valid_l <= 1'b0;
    @(posedge clk);
  endtask

  // ---- directed: store behind a pending fill, and the same after a failed fill ----
  task automatic directed(int unsigned split);
    longint unsigned a = set_line(5, 1, 7);
    longint unsigned b = set_line(6, 2, 9);
    longint unsigned c = set_line(7, 3, 11);
    lat_min = 60;
    lat_max = 80;
    // load miss, store to the line while its fill is pending, load again
    send_q.push_back(load_req(a));
    send_q.push_back(store_req(a));
    send_q.push_back(load_req(a));
    drain("store behind a pending fill");
    send_q.push_back(load_req(a));
    drain("load after the store");
    // failed fill with a store and a load waiting behind it
    error_lines[b] = 1;
    send_q.push_back(load_req(b));
    send_q.push_back(load_req(b));
    send_q.push_back(store_req(b));
    send_q.push_back(load_req(b));
    drain("store behind a failed fill");
    error_lines.delete(b);
    send_q.push_back(load_req(b));
    drain("load after the failed fill");
    // store hit, write error, then a load must miss and see memory
    send_q.push_back(load_req(c));
    drain("fill before a rejected write");
    write_error_lines[c] = 1;
    send_q.push_back(store_req(c));
    drain("rejected write");
    write_error_lines.delete(c);
    send_q.push_back(load_req(c));
    drain("load after a rejected write");
    lat_min = 2;
    lat_max = 40;
  endtask

  // ---- 64 lines in flight, four targets each ----
  task automatic flight(int unsigned split);
    int unsigned base = 1000 + split * 100;
    int saved_rvalid = p_rvalid;
    int saved_ready = p_rsp_ready;
    int accepted;
    ar_max = 0;
    r_stall = 0;
    r_beats = 0;
    lat_min = 256;
    lat_max = 256;
    p_arready = 100;
    p_rvalid = 100;
    p_rsp_ready = 100;
    for (int k = 0; k < 4; k++) begin
      for (int line = 0; line < OC_MSHRS; line++) begin
        send_q.push_back(load_req(longint'(base) * 64 + line));
      end
    end
    drain("64 misses in flight");
    if (ar_max < OC_MSHRS) fail($sformatf("only %0d misses in flight", ar_max));
    accepted = 1000 * r_beats / (r_beats + r_stall);
    $display("split %0d: %0d line misses in flight, %0d R beats, rready low in %0d beat cycles",
             split, ar_max, r_beats, r_stall);
    $display("split %0d: R acceptance %0d.%0d%% (target %0d%%)", split, accepted / 10,
             accepted % 10, R_ACCEPT_PERCENT);
    if (rate_check && (accepted < 10 * R_ACCEPT_PERCENT))
      fail($sformatf(
           "R acceptance %0d.%0d%% below %0d%%", accepted / 10, accepted % 10, R_ACCEPT_PERCENT));
    lat_min = 2;
    lat_max = 40;
    p_arready = 80;
    p_rvalid = saved_rvalid;
    p_rsp_ready = saved_ready;
  endtask

  // ---- kill of a CTA whose target is at the back of a full serve queue ----
  // 64 lines of four targets each reach the serve queue while the response
  // port is held. The last line to arrive holds the target of CTA 2 in its
  // last slot, and CTA 2 is killed while the lines are in flight. When the
  // last beat arrives the port opens, and a hit of killed CTA 3 enters
  // behind the queue. Both must be answered within the L1's share of the
  // drain bound, ahead of the 255 targets queued before them.
  task automatic kill_queue(int unsigned split);
    int unsigned base = 5000 + split * 100;
    longint unsigned resident = longint'(base) * 64 + 64;
    int saved_rvalid = p_rvalid;
    int saved_ready = p_rsp_ready;
    int served;
    int hit_wait;
    send_q.push_back(load_req(resident));
    drain("line for the killed hit");
    lat_min = 256;
    lat_max = 256;
    p_arready = 100;
    p_rvalid = 100;
    p_rsp_ready = 0;
    @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      for (int line = 0; line < OC_MSHRS; line++) begin
        bit dead = (k == 3) && (line == OC_MSHRS - 1);
        send_q.push_back(load_req(longint'(base) * 64 + line, dead ? oc_cta_t'(2) : oc_cta_t'(1)));
        if (dead) timed_id = send_q[$].lanes;
      end
    end
    while (send_q.size() > 0) @(posedge clk);
    wait_cycles(50);
    kill_cta(2);
    kill_cta(3);
    while (reads.size() > 0) @(posedge clk);
    p_rsp_ready = 100;
    send_q.push_back(load_req(resident, 3));
    hit_id = send_q[$].lanes;
    drain("killed target behind a full serve queue");
    served   = int'(timed_at - r_last_at);
    hit_wait = int'(hit_at - hit_in_at);
    $display(
        "split %0d: killed target answered %0d cycles after the last R beat (last live target %0d)",
        split, served, int'(last_rsp_at - r_last_at));
    $display("split %0d: killed hit answered %0d cycles after it entered the L1", split, hit_wait);
    if (timed_at == 0 || served > KILL_ANSWER_CYCLES)
      fail($sformatf(
           "killed target answered %0d cycles after the last beat, bound %0d",
           served,
           KILL_ANSWER_CYCLES
           ));
    if (hit_at == 0 || hit_wait > KILL_HIT_CYCLES)
      fail($sformatf("killed hit answered after %0d cycles, bound %0d", hit_wait, KILL_HIT_CYCLES));
    kill_set = '0;
    timed_id = 0;
    hit_id = 0;
    timed_at = 0;
    hit_at = 0;
    lat_min = 2;
    lat_max = 40;
    p_arready = 80;
    p_rvalid = saved_rvalid;
    p_rsp_ready = saved_ready;
  endtask

  // ---- full-row readers during a fill stream into their macro ----
  // Hits to a line of the slice being filled and full shared passes queue
  // behind 32 misses whose beats arrive back to back. The checker bounds the
  // time a reader loses to fills; here the fills must have yielded.
  task automatic fill_stream(int unsigned split);
    int unsigned base = 3000 + split * 100;
    longint unsigned resident = longint'(base) * SETS_Q + 40;
    int yields_before = n_yields;
    int saved_rvalid = p_rvalid;
    lat_min   = 20;
    lat_max   = 20;
    p_arready = 100;
    p_rvalid  = 100;
    send_q.push_back(load_req(resident));
    drain("line for the hits");
    for (int line = 0; line < 32; line++) begin
      send_q.push_back(load_req(longint'(base) * SETS_Q + line));
    end
    for (int n = 0; n < 24; n++) begin
      if (n % 3 == 0) send_q.push_back(load_req(resident));
      else send_q.push_back(smem_req(n % 3 == 1, split));
    end
    for (int n = 0; n < send_q.size(); n++) begin
      if (send_q[n].kind != OC_L1_LOAD) send_q[n].bank_en = '1;
    end
    drain("readers during a fill stream");
    $display("split %0d: fills yielded %0d times to waiting readers", split,
             n_yields - yields_before);
    if (n_yields == yields_before) fail("no fill yielded to a waiting reader");
    lat_min   = 2;
    lat_max   = 40;
    p_arready = 80;
    p_rvalid  = saved_rvalid;
  endtask

  // ---- random traffic on colliding lines, shared passes and refills ----
  task automatic random_traffic(int unsigned split, int count);
    longint unsigned pool[$];
    for (int k = 0; k < 8; k++) pool.push_back(set_line(3, k, 21));
    for (int k = 0; k < 6; k++) pool.push_back(set_line(4, k, 40));
    for (int k = 0; k < 6; k++) pool.push_back(longint'($urandom_range(0, 1 << 20)));
    for (int n = 0; n < count; n++) begin
      int kind = $urandom_range(0, 99);
      if (kind < 50)
        send_q.push_back(load_req(pool[$urandom_range(0, pool.size()-1)], oc_cta_t'(next_id % 4)));
      else if (kind < 75) send_q.push_back(store_req(pool[$urandom_range(0, pool.size()-1)]));
      else if (kind < 83) send_q.push_back(smem_req(1'b1, split));
      else if (kind < 91) send_q.push_back(smem_req(1'b0, split));
      else if (kind < 93) ic_refill(pool[$urandom_range(0, pool.size()-1)]);
      else if (kind == 93) invalidate();
      else if (kind == 94 && n > count / 2 && !rate_check) kill_cta(3);
      if (send_q.size() > 8) wait_cycles($urandom_range(0, 4));
    end
    drain("random traffic");
    kill_set = '0;
  endtask

  // ---- reset in mid-traffic, then a request in the first cycle after it ----
  task automatic reset_in_traffic(int unsigned split);
    for (int n = 0; n < 200; n++) begin
      longint unsigned line = set_line(2, $urandom_range(0, 7), 33);
      if (chance(60)) send_q.push_back(load_req(line));
      else send_q.push_back(store_req(line));
    end
    wait_cycles($urandom_range(100, 300));
    rst_n <= 1'b0;
    wait_cycles(3);
    // Transfers cut by the reset are forgotten on both sides; memory keeps
    // what it took, and the reference restarts from it.
    send_q.delete();
    expects.delete();
    reads.delete();
    foreach (id_busy[i]) id_busy[i] = 1'b0;
    ar_out = 0;
    aw_lines.delete();
    aw_excl.delete();
    w_bursts.delete();
    w_beat = 0;
    bresps.delete();
    store_order.delete();
    store_by_line.delete();
    store_result.delete();
    ic_send_q.delete();
    foreach (ic_busy[i]) ic_busy[i] = 1'b0;
    ic_requests = 0;
    ic_done = 0;
    ref_mem = mem;
    ref_writer.delete();
    send_q.push_back(load_req(set_line(2, 0, 33)));
    send_q.push_back(store_req(set_line(2, 1, 33)));
    send_q.push_back(load_req(set_line(2, 1, 33)));
    rst_n <= 1'b1;
    drain("first requests after reset");
    zero_rows(0, split * QUARTER_ROWS);
    random_traffic(split, 300);
  endtask

  // ==========================================================================
  // Costs of the review findings that are not built
  // ==========================================================================

  // ---- served targets and hits on one load return ----
  // 64 lines of four targets each at 256 cycles of latency, and once the
  // beats stream in, one hit to a resident line every four cycles, so each
  // filled line meets one hit at the response port.
  task automatic shared_return(int unsigned split);
    int unsigned base = 7000 + split * 100;
    longint unsigned resident = longint'(base) * 64 + 64;
    int saved_rvalid = p_rvalid;
    int saved_ready = p_rsp_ready;
    int hits_before;
    int accepted;
    send_q.push_back(load_req(resident));
    drain("line for the hits");
    r_stall = 0;
    r_beats = 0;
    lat_min = 256;
    lat_max = 256;
    p_arready = 100;
    p_rvalid = 100;
    p_rsp_ready = 100;
    hits_before = n_hits;
    for (int k = 0; k < 4; k++) begin
      for (int line = 0; line < OC_MSHRS; line++) begin
        send_q.push_back(load_req(longint'(base) * 64 + line));
      end
    end
    while (r_beats == 0) @(posedge clk);
    for (int n = 0; n < OC_MSHRS; n++) begin
      send_q.push_back(load_req(resident));
      wait_cycles(4);
    end
    drain("hits beside four targets per line");
    accepted = 1000 * r_beats / (r_beats + r_stall);
    $display(
        "split %0d: SR11 R acceptance %0d.%0d%% with one hit per line (%0d hits, rready low in %0d beat cycles)",
        split, accepted / 10, accepted % 10, n_hits - hits_before, r_stall);
    lat_min = 2;
    lat_max = 40;
    p_arready = 80;
    p_rvalid = saved_rvalid;
    p_rsp_ready = saved_ready;
  endtask

  // ---- fifth load to a missing line ----
  // Four loads fill the MSHR's targets, the fifth waits in m2, and a
  // conflict-free shared read behind it waits in m1 until the fifth leaves.
  task automatic fifth_target(int unsigned split);
    longint unsigned line = longint'(8000 + split * 100) * 64;
    int saved_rvalid = p_rvalid;
    int saved_ready = p_rsp_ready;
    int unsigned fifth_id;
    int unsigned behind_id;
    lat_min = 256;
    lat_max = 256;
    p_arready = 100;
    p_rvalid = 100;
    p_rsp_ready = 100;
    for (int k = 0; k < 5; k++) send_q.push_back(load_req(line));
    fifth_id = send_q[$].lanes;
    send_q.push_back(smem_req(1'b0, split));
    send_q[$].bank_en = '1;
    behind_id = send_q[$].lanes;
    drain("request behind a fifth target");
    $display(
        "split %0d: SR12 request behind a fifth target held %0d cycles, answered %0d cycles after acceptance",
        split, int'(accepted_at[behind_id] - accepted_at[fifth_id]) - 1,
        int'(answered_at[behind_id] - accepted_at[behind_id]));
    lat_min = 2;
    lat_max = 40;
    p_arready = 80;
    p_rvalid = saved_rvalid;
    p_rsp_ready = saved_ready;
  endtask

  // ---- shared reads during a fill stream into their macro ----
  // In split 1 slice 0 takes the quarter after the shared rows, which on the
  // 64 KB array is the second half of macro 0. Lines whose upper bits are a
  // multiple of 3 stream in back to back while full shared reads arrive
  // every eight cycles. Their answer times are compared with an idle read.
  task automatic slice_stream(int unsigned split);
    int unsigned upper = 9003;
    int saved_rvalid = p_rvalid;
    int saved_ready = p_rsp_ready;
    int unsigned ids[$];
    int unsigned idle_id;
    int idle_wait;
    int worst = 0;
    int total = 0;
    int beats_before;
    p_arready = 100;
    p_rvalid = 100;
    p_rsp_ready = 100;
    send_q.push_back(smem_req(1'b0, split));
    send_q[$].bank_en = '1;
    idle_id = send_q[$].lanes;
    drain("idle shared read");
    idle_wait = int'(answered_at[idle_id] - accepted_at[idle_id]);
    lat_min = 20;
    lat_max = 20;
    beats_before = r_beats;
    for (int line = 0; line < 32; line++) begin
      send_q.push_back(load_req(longint'(upper) * SETS_Q + line));
    end
    while (r_beats == beats_before) @(posedge clk);
    for (int n = 0; n < 12; n++) begin
      send_q.push_back(smem_req(1'b0, split));
      send_q[$].bank_en = '1;
      ids.push_back(send_q[$].lanes);
      wait_cycles(8);
    end
    drain("shared reads during a slice fill stream");
    foreach (ids[i]) begin
      int answer = int'(answered_at[ids[i]] - accepted_at[ids[i]]);
      total += answer;
      if (answer > worst) worst = answer;
    end
    $display(
        "split %0d: SR14 shared read answered in %0d cycles idle, %0d.%0d on average and %0d at most during a slice fill stream",
        split, idle_wait, 10 * total / ids.size() / 10, 10 * total / ids.size() % 10, worst);
    lat_min = 2;
    lat_max = 40;
    p_arready = 80;
    p_rvalid = saved_rvalid;
    p_rsp_ready = saved_ready;
  endtask


  // ==========================================================================
  // Park queue and kept requests
  // ==========================================================================

  // Cycles in which the park queue was full, counted by the cycle process
  int park_full_cycles = 0;

  // Re-entries of parked requests into m2
  int n_reentries = 0;

  always @(posedge clk) begin
    if (rst_n && (&u_dut.u_park.valid_q)) park_full_cycles++;
    if (rst_n && u_dut.m2_load_park) n_reentries++;
  end

  task automatic slow_memory(int latency);
    lat_min = latency;
    lat_max = latency;
    p_arready = 100;
    p_rvalid = 100;
    p_rsp_ready = 100;
    p_awready = 100;
    p_wready = 100;
    p_bvalid = 100;
  endtask

  task automatic normal_memory();
    lat_min = 2;
    lat_max = 40;
    p_arready = 80;
    p_rvalid = 80;
    p_rsp_ready = 90;
    p_awready = 80;
    p_wready = 80;
    p_bvalid = 80;
  endtask

  // Every MSHR held by misses of one CTA, whose reads are all on AXI
  task automatic hold_every_mshr(int unsigned base, oc_cta_t cta);
    for (int line = 0; line < OC_MSHRS; line++) begin
      send_q.push_back(load_req(longint'(base) * 64 + line, cta));
    end
    while (ar_out < OC_MSHRS) @(posedge clk);
  endtask

  // ---- PR3: a same-line request behind a full park queue ----
  // ST1 [X], LD [X] and loads to seven other lines fill the queue while
  // every MSHR is held, and ST2 [X] must wait in front of m2. The load of X
  // must see ST1 and not ST2.
  task automatic park_full_order(int unsigned split);
    int unsigned base = 11000 + split * 100;
    longint unsigned line_x = longint'(base) * 64 + 100;
    int full_before = park_full_cycles;
    longint start;
    slow_memory(600);
    hold_every_mshr(base, 1);
    start = cycle;
    send_q.push_back(store_req(line_x, 1));
    send_q.push_back(load_req(line_x, 1));
    for (int line = 0; line < 7; line++) begin
      send_q.push_back(load_req(longint'(base) * 64 + 200 + line, 1));
    end
    send_q.push_back(store_req(line_x, 1));
    send_q.push_back(load_req(line_x, 1));
    drain("PR3 same-line request behind a full park queue");
    $display("split %0d: PR3 queue full for %0d cycles, drained %0d cycles after ST1", split,
             park_full_cycles - full_before, int'(cycle - start));
    if (park_full_cycles == full_before) fail("PR3: the park queue never filled");
    normal_memory();
  endtask

  // ---- PR5: five lines of one set, nothing else in flight ----
  task automatic park_set_full(int unsigned split);
    longint start = cycle;
    slow_memory(60);
    for (int k = 0; k < 5; k++) send_q.push_back(load_req(set_line(9, k, 50 + split)));
    drain("PR5 five lines of one set");
    $display("split %0d: PR5 five lines of one set drained in %0d cycles", split,
             int'(cycle - start));
    normal_memory();
  endtask

  // ---- PR6: more line misses than MSHRs ----
  task automatic flight_over(int unsigned split);
    int unsigned base = 12000 + split * 100;
    int accepted;
    int busy;
    ar_max  = 0;
    r_stall = 0;
    r_beats = 0;
    slow_memory(256);
    for (int line = 0; line < OC_MSHRS + OC_MSHRS / 2; line++) begin
      for (int k = 0; k < 4; k++) send_q.push_back(load_req(longint'(base) * 64 + line));
    end
    r_first_at = 0;
    drain("more misses than MSHRs");
    accepted = 1000 * r_beats / (r_beats + r_stall);
    busy = 1000 * r_beats / int'(r_last_at - r_first_at + 1);
    $display(
        "split %0d: PR6 %0d lines of four targets, %0d in flight, R acceptance %0d.%0d%%, R busy %0d.%0d%% from first to last beat",
        split, OC_MSHRS + OC_MSHRS / 2, ar_max, accepted / 10, accepted % 10, busy / 10, busy % 10);
    normal_memory();
  endtask

  // ---- SR12: hits under misses ----
  // CTA 1 holds every MSHR at 600 cycles of latency and a fifth target to
  // one of its lines waits. CTA 2 hits a resident line every four cycles.
  task automatic hits_under_misses(int unsigned split);
    int unsigned base = 13000 + split * 100;
    longint unsigned resident = longint'(base) * 64 + 100;
    int unsigned ids[$];
    int total = 0;
    int worst = 0;
    send_q.push_back(load_req(resident, 2));
    drain("line for the hits");
    slow_memory(600);
    hold_every_mshr(base, 1);
    for (int k = 0; k < 4; k++) send_q.push_back(load_req(longint'(base) * 64, 1));
    wait_cycles(20);
    for (int n = 0; n < 32; n++) begin
      send_q.push_back(load_req(resident, 2));
      ids.push_back(send_q[$].lanes);
      wait_cycles(4);
    end
    drain("hits under misses");
    foreach (ids[i]) begin
      int answer = int'(answered_at[ids[i]] - accepted_at[ids[i]]);
      total += answer;
      if (answer > worst) worst = answer;
    end
    $display(
        "split %0d: SR12 hits answered in %0d.%0d cycles on average and %0d at most beside a waiting fifth target",
        split, 10 * total / ids.size() / 10, 10 * total / ids.size() % 10, worst);
    if (worst > 20) fail($sformatf("SR12: a hit waited %0d cycles", worst));
    normal_memory();
  endtask

  // Record of CTA 2: warp 0 of its sub-core 0, fault at sequence 10
  function automatic oc_rec_t record_at(int unsigned seq);
    oc_rec_t rec;
    rec        = '0;
    rec.seq    = oc_seq_t'(seq);
    rec.by_seq = 1'b1;
    return rec;
  endfunction

  function automatic oc_l1_req_t with_seq(oc_l1_req_t req, int unsigned seq);
    req.seq = oc_seq_t'(seq);
    return req;
  endfunction

  // ---- kill while the park queue is full of live requests ----
  // Every MSHR and all eight park slots hold CTA 1's misses, and a ninth
  // waits in the hold register. CTA 2's loads, one kept and one not, wait
  // behind it when CTA 2 is killed.
  task automatic kill_park_full(int unsigned split);
    int unsigned base = 14000 + split * 100;
    int unsigned kept_id;
    int unsigned dropped_id;
    int kept_wait;
    int dropped_wait;
    slow_memory(600);
    hold_every_mshr(base, 1);
    for (int line = 0; line < 8; line++) begin
      send_q.push_back(load_req(longint'(base) * 64 + 100 + line, 1));
    end
    while (!(&u_dut.u_park.valid_q)) @(posedge clk);
    // A ninth live miss waits in the hold register, the killed CTA's loads behind it.
    send_q.push_back(load_req(longint'(base) * 64 + 108, 1));
    send_q.push_back(with_seq(load_req(longint'(base) * 64 + 200, 2), 12));
    dropped_id = send_q[$].lanes;
    send_q.push_back(with_seq(load_req(longint'(base) * 64 + 201, 2), 5));
    kept_id = send_q[$].lanes;
    while (send_q.size() > 0) @(posedge clk);
    wait_cycles(10);
    lat_min = 20;
    lat_max = 20;
    rec_set[2] = record_at(10);
    kill_at = cycle;
    kill_cta(2);
    while (!answered_at.exists(kept_id) || !answered_at.exists(dropped_id)) @(posedge clk);
    dropped_wait = int'(answered_at[dropped_id] - kill_at);
    kept_wait = int'(answered_at[kept_id] - probe_last_at);
    $display(
        "split %0d: kill with a full park queue: dropped load answered %0d cycles after the kill, kept load %0d cycles after its probe's last beat",
        split, dropped_wait, kept_wait);
    if (dropped_wait > 16 || kept_wait > 8)
      fail("a killed CTA's load waited behind the full park queue");
    drain("kill with a full park queue");
    kill_set = '0;
    rec_set  = '0;
    normal_memory();
  endtask

  // ---- PR2: kept load and kept store to a line that a live CTA fills ----
  // CTA 1 holds every MSHR at 600 cycles of latency, one on line X, and has
  // a second load of X parked. CTA 2, killed with an older load and store of
  // its recorded warp to X, must finish neither waiting for the fill.
  task automatic kept_past_fill(int unsigned split);
    int unsigned base = 15000 + split * 100;
    longint unsigned line_x = longint'(base) * 64;
    int unsigned kept_id;
    int kept_wait;
    int store_wait;
    longint store_rsp_at = 0;
    int writes_before;
    slow_memory(600);
    hold_every_mshr(base, 1);
    for (int k = 0; k < 4; k++) send_q.push_back(load_req(line_x, 1));
    while (send_q.size() > 0) @(posedge clk);
    wait_cycles(10);
    lat_min = 20;
    lat_max = 20;
    rec_set[2] = record_at(10);
    kill_cta(2);
    kill_at = cycle;
    writes_before = store_order.size() + bresps.size();
    send_q.push_back(with_seq(load_req(line_x, 2), 5));
    kept_id = send_q[$].lanes;
    send_q.push_back(with_seq(store_req(line_x, 2), 6));
    // The kept store passes CTA 1's older loads of X, so they may see it.
    while (send_q.size() > 0) @(posedge clk);
    mark_line(line_x, 1'b0, 1'b1);
    while (!answered_at.exists(kept_id)) @(posedge clk);
    kept_wait = int'(answered_at[kept_id] - probe_last_at);
    while (!l1_lsu_wr_rsp_valid_a) @(posedge clk);
    store_rsp_at = cycle;
    store_wait   = int'(store_rsp_at - kill_at);
    $display(
        "split %0d: PR2 kept load answered %0d cycles after its probe's last beat and %0d after the kill, kept store's response %0d cycles after the kill, live fill outstanding: %0d",
        split, kept_wait, int'(answered_at[kept_id] - kill_at), store_wait, ar_out > 0);
    if (kept_wait > 8) fail("PR2: kept load answer late");
    if (store_wait > 200) fail("PR2: kept store waited for the fill");
    if (ar_out == 0) fail("PR2: the live fill returned before the kept requests finished");
    if (writes_before != 0) fail("PR2: writes outstanding before the kept store");
    drain("kept load and store past a fill");
    kill_set = '0;
    rec_set  = '0;
    // The fill of X installed nothing, so a new load reads the store.
    send_q.push_back(load_req(line_x, 1));
    drain("load after the kept store");
    normal_memory();
  endtask

  // ---- killed store beside a full write tracker ----
  // CTA 1's stores wait 1,000 cycles for their write responses. Fifteen fill
  // the tracker's live share, and a kept store of killed CTA 2 must still be
  // written at once. A sixteenth parks for tracker room, and stores leave in
  // port order, so the kept store behind it must be written at once after it.
  task automatic kept_store_tracker(int unsigned split, int unsigned live_stores);
    int unsigned base = 16000 + split * 100 + live_stores;
    longint unsigned line_k = longint'(base) * 64 + 50;
    longint unsigned line_last = longint'(base) * 64 + live_stores - 1;
    int waited;
    int behind;
    slow_memory(1000);
    for (int line = 0; line < int'(live_stores); line++)
      send_q.push_back(store_req(longint'(base) * 64 + line, 1));
    while (send_q.size() > 0) @(posedge clk);
    wait_cycles(40);
    lat_min = 20;
    lat_max = 20;
    rec_set[2] = record_at(10);
    kill_cta(2);
    kill_at = cycle;
    send_q.push_back(with_seq(store_req(line_k, 2), 5));
    while (!aw_at.exists(line_k) && cycle < kill_at + 3000) @(posedge clk);
    waited = aw_at.exists(line_k) ? int'(aw_at[line_k] - kill_at) : 3000;
    behind = (aw_at.exists(line_k) && aw_at.exists(line_last)) ?
        int'(aw_at[line_k] - aw_at[line_last]) : 3000;
    $display(
        "split %0d: kept store beside %0d live stores written %0d cycles after the kill, %0d after the last live store",
        split, live_stores, waited, behind);
    if (live_stores < 16 && waited > 20) fail("a kept store waited for a live write response");
    if (behind < 1 || behind > 20)
      fail("a kept store was not written at once after the older parked store");
    drain("kept store beside a full write tracker");
    kill_set = '0;
    rec_set  = '0;
    normal_memory();
  endtask

  // ---- live port held closed ----
  // CTA 1 holds every MSHR at 600 cycles of latency, fills the park queue,
  // and two more of its requests (loads, or stores when asked) wait in the
  // hold and pass registers, so the live ready stays low.
  task automatic close_live_port(int unsigned base, bit stores, string name);
    longint unsigned held = longint'(base) * 64 + (stores ? 200 : 108);
    slow_memory(600);
    hold_every_mshr(base, 1);
    for (int line = 0; line < 8; line++) begin
      send_q.push_back(load_req(longint'(base) * 64 + 100 + line, 1));
    end
    while (!(&u_dut.u_park.valid_q)) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      send_q.push_back(stores ? store_req(held + k, 1) : load_req(held + k, 1));
    end
    while (send_q.size() > 0) @(posedge clk);
    wait_cycles(4);
    if (l1_lsu_req_ready_m1) fail($sformatf("%s: the live ready is still set", name));
  endtask

  // ---- killed CTA's requests while the live ready is low ----
  // CTA 1 holds every MSHR at 600 cycles of latency, fills the park queue
  // and waits in the hold and pass registers. Killed CTA 2 then sends a kept
  // hit, a kept miss, a load that is not kept and a kept store. All four
  // must be taken on the kept ready and finish while every live fill is still
  // out, the store passing the live loads held ahead of it.
  task automatic kept_ready_alone(int unsigned split);
    int unsigned base = 17000 + split * 100;
    longint unsigned resident = longint'(base) * 64 + 300;
    longint unsigned line_s = longint'(base) * 64 + 301;
    int unsigned ids[3];
    int alone_before;
    int worst = 0;
    int waited;
    send_q.push_back(load_req(resident, 2));
    drain("line for the kept hit");
    close_live_port(base, 1'b0, "kept ready alone");
    lat_min = 20;
    lat_max = 20;
    rec_set[2] = record_at(10);
    kill_cta(2);
    kill_at = cycle;
    alone_before = n_kept_alone;
    send_q.push_back(with_seq(load_req(resident, 2), 5));
    ids[0] = send_q[$].lanes;
    send_q.push_back(with_seq(load_req(longint'(base) * 64 + 302, 2), 6));
    ids[1] = send_q[$].lanes;
    send_q.push_back(with_seq(load_req(longint'(base) * 64 + 303, 2), 12));
    ids[2] = send_q[$].lanes;
    send_q.push_back(with_seq(store_req(line_s, 2), 7));
    while (!answered_at.exists(
        ids[0]
    ) || !answered_at.exists(
        ids[1]
    ) || !answered_at.exists(
        ids[2]
    )) begin
      @(posedge clk);
    end
    foreach (ids[i]) begin
      waited = int'(answered_at[ids[i]] - kill_at);
      if (waited > worst) worst = waited;
    end
    $display(
        "split %0d: kept ready alone: %0d requests taken on it, loads answered at most %0d cycles after the kill, live fills outstanding: %0d",
        split, n_kept_alone - alone_before, worst, ar_out > 0);
    if (n_kept_alone - alone_before < 3)
      fail("kept ready alone: loads not taken on the kept ready");
    if (worst > 60) fail("kept ready alone: a killed CTA's load waited for live work");
    if (ar_out == 0) fail("kept ready alone: the live fills returned before the loads");
    while (!aw_at.exists(line_s) && cycle < kill_at + 3000) @(posedge clk);
    waited = aw_at.exists(line_s) ? int'(aw_at[line_s] - kill_at) : 3000;
    $display("split %0d: kept ready alone: kept store written %0d cycles after the kill", split,
             waited);
    if (!aw_at.exists(line_s)) fail("kept ready alone: the kept store was not written");
    else if (waited > 100) fail("kept ready alone: the kept store waited for live loads");
    drain("kept ready alone");
    kill_set = '0;
    rec_set  = '0;
    normal_memory();
  endtask

  // ---- kept exclusive read of a line that a live CTA fills ----
  // CTA 1 holds every MSHR at 600 cycles of latency, one on line X with four
  // targets, and a fifth load of X parks. Killed CTA 2's kept exclusive read
  // of X must be sent at once, past the parked load and the fill.
  task automatic kept_atom_past_fill(int unsigned split);
    int unsigned base = 18000 + split * 100;
    longint unsigned line_x = longint'(base) * 64;
    int unsigned atom_id;
    int waited;
    slow_memory(600);
    hold_every_mshr(base, 1);
    for (int k = 0; k < 4; k++) send_q.push_back(load_req(line_x, 1));
    while (send_q.size() > 0) @(posedge clk);
    wait_cycles(10);
    lat_min = 20;
    lat_max = 20;
    rec_set[2] = record_at(10);
    kill_cta(2);
    kill_at = cycle;
    send_q.push_back(with_seq(atom_read_req(line_x, 2), 5));
    atom_id = send_q[$].lanes;
    while (!atom_answered_at.exists(atom_id) && cycle < kill_at + 3000) @(posedge clk);
    waited = atom_answered_at.exists(atom_id) ? int'(atom_answered_at[atom_id] - kill_at) : 3000;
    $display(
        "split %0d: kept exclusive read past a live fill answered %0d cycles after the kill, live fill outstanding: %0d",
        split, waited, ar_out > 0);
    if (waited > 100) fail("a kept exclusive read waited for a live fill of its line");
    if (ar_out == 0) fail("kept exclusive read: the live fill returned before it");
    drain("kept exclusive read past a fill");
    kill_set = '0;
    rec_set  = '0;
    send_q.push_back(load_req(line_x, 1));
    drain("load after the kept exclusive read");
    normal_memory();
  endtask

  // ---- killed CTA's loads while parked entries re-enter ----
  // CTA 1 misses on four lines of one set at 2,000 cycles of latency, which
  // reserves every way, and seven more loads of the set park until a way
  // frees. CTA 1 then writes further lines of the set, and each write
  // response wakes the parked loads, which re-enter back to back and park
  // again. Loads of killed CTA 2 offered between the stores must not wait
  // behind those re-entries.
  task automatic killed_behind_reentry(int unsigned split);
    int unsigned ids[$];
    int worst = 0;
    int waited;
    int reentries;
    slow_memory(2000);
    for (int k = 0; k < 4; k++) send_q.push_back(load_req(set_line(11, k, 60), 1));
    while (ar_out < 4) @(posedge clk);
    for (int k = 4; k < 11; k++) send_q.push_back(load_req(set_line(11, k, 60), 1));
    while (u_dut.pk_count != 7) @(posedge clk);
    lat_min = 20;
    lat_max = 20;
    kill_cta(2);
    reentries = n_reentries;
    for (int n = 0; n < 100; n++) begin
      send_q.push_back(store_req(set_line(11, 12 + n, 60), 1));
      send_q.push_back(load_req(longint'(20000 + n), 2));
      ids.push_back(send_q[$].lanes);
    end
    foreach (ids[i]) while (!answered_at.exists(ids[i])) @(posedge clk);
    foreach (ids[i]) begin
      waited = int'(answered_at[ids[i]] - accepted_at[ids[i]]);
      if (waited > worst) worst = waited;
    end
    $display(
        "split %0d: killed loads beside %0d re-entries answered at most %0d cycles after acceptance",
        split, n_reentries - reentries, worst);
    if (worst > KILL_HIT_CYCLES)
      fail($sformatf(
           "a killed CTA's load waited %0d cycles behind live re-entries, bound %0d",
           worst,
           KILL_HIT_CYCLES
           ));
    drain("killed loads beside re-entries");
    kill_set = '0;
    normal_memory();
  endtask

  // ---- exclusive write after a live load of its line ----
  // An atomic's exclusive read of X is answered, a live load of CTA 1 to X
  // follows, and then the exclusive write, answered EXOKAY. A later live
  // load of X must return the written words. A live atomic of CTA 1 holds
  // the load until the EXOKAY. A kept atomic of killed CTA 2 holds nothing
  // after its read's answer, so the load misses and reads the line from
  // before the write, and its fill is either installed before the write or,
  // with pending set, still out when the write passes it.
  task automatic atom_write_gap(int unsigned split, bit kept, bit pending);
    int unsigned base = 19000 + split * 100;
    longint unsigned line_x = longint'(base) * 64 + 4 * longint'(kept) + 2 * longint'(pending);
    oc_cta_t atom_cta = kept ? oc_cta_t'(2) : oc_cta_t'(1);
    int unsigned atom_id;
    int unsigned gap_id;
    int writes;
    bit fill_out;
    slow_memory(20);
    excl_monitor = 1'b1;
    send_q.push_back(load_req(line_x, 1));
    drain("line for the exclusive sequence");
    if (kept) begin
      rec_set[2] = record_at(10);
      kill_cta(2);
    end
    send_q.push_back(with_seq(atom_read_req(line_x, atom_cta), 5));
    atom_id = send_q[$].lanes;
    while (!atom_answered_at.exists(atom_id)) @(posedge clk);
    wait_cycles(4);

    // live load in the gap
    if (pending) begin
      read_snapshot = 1'b1;
      lat_min = 300;
      lat_max = 300;
    end
    send_q.push_back(load_req(line_x, 1));
    gap_id = send_q[$].lanes;
    while (send_q.size() > 0) @(posedge clk);
    if (pending) begin
      do begin
        @(posedge clk);
        fill_out = 1'b0;
        foreach (reads[i]) if (reads[i].line == line_x && !reads[i].id[7]) fill_out = 1'b1;
      end while (!fill_out && !answered_at.exists(gap_id));
      lat_min = 20;
      lat_max = 20;
    end else if (kept) begin
      while (!answered_at.exists(gap_id)) @(posedge clk);
    end else begin
      wait_cycles(40);
      if (answered_at.exists(gap_id)) fail("live load answered inside its line's exclusive sequence");
    end

    // exclusive write
    writes = atom_wr_rsps.size();
    send_q.push_back(with_seq(atom_write_req(line_x, atom_cta), 5));
    while (send_q.size() > 0) @(posedge clk);
    if (expects.exists(gap_id) && !kept) begin
      for (int word = 0; word < WORDS; word++)
        expects[gap_id].words[word] = ref_read((line_x << 5) + word);
    end
    while (atom_wr_rsps.size() == writes) @(posedge clk);
    if (!atom_wr_rsps[$].exokay) fail("exclusive write not answered EXOKAY");
    if (pending && ar_out == 0) fail("the live fill returned before the exclusive write's answer");
    drain("exclusive write after a live load");
    read_snapshot = 1'b0;
    send_q.push_back(load_req(line_x, 1));
    drain("live load after the exclusive write");
    $display(
        "split %0d: %s atomic, live load between its exclusive read and write %s, then a live load of the line: %0d errors so far",
        split, kept ? "kept" : "live", kept ? (pending ? "with its fill out" : "installed") : "held",
        errors);
    kill_set = '0;
    rec_set = '0;
    excl_monitor = 1'b0;
    normal_memory();
  endtask

  // ---- kept exclusive read behind its own CTA's store ----
  // Killed CTA 2's kept store to X is older than its kept exclusive read of
  // X. Writes are answered after 400 cycles. With held set, CTA 1 first
  // holds every MSHR, one on line Y, parks a store to Y behind that fill and
  // fills the park queue, so CTA 2's store waits in the pass register for a
  // park slot while the exclusive read comes in on the kept ready. Either
  // way the exclusive read must be sent after the store's write response
  // and return the stored words.
  task automatic kept_atom_after_store(int unsigned split, bit held);
    int unsigned base = 21000 + split * 100 + 10 * int'(held);
    longint unsigned line_x = longint'(base) * 64 + 90;
    longint unsigned line_y = longint'(base) * 64;
    int unsigned atom_id;
    longint store_b_at;
    bit [OC_LINE_W-1:0] stored;
    slow_memory(held ? 600 : 400);
    excl_monitor = 1'b1;
    if (held) begin
      hold_every_mshr(base, 1);
      send_q.push_back(store_req(line_y, 1));
      for (int line = 0; line < 7; line++) begin
        send_q.push_back(load_req(longint'(base) * 64 + 100 + line, 1));
      end
      while (!(&u_dut.u_park.valid_q)) @(posedge clk);
      send_q.push_back(load_req(longint'(base) * 64 + 107, 1));
    end
    send_q.push_back(with_seq(store_req(line_x, 2), 5));
    while (send_q.size() > 0) @(posedge clk);
    for (int word = 0; word < WORDS; word++) stored[word*32+:32] = ref_read((line_x << 5) + word);
    rec_set[2] = record_at(10);
    kill_cta(2);
    kill_at = cycle;
    wait_cycles(2);
    send_q.push_back(with_seq(atom_read_req(line_x, 2), 6));
    atom_id = send_q[$].lanes;
    while (!atom_answered_at.exists(atom_id) && cycle < kill_at + 4000) @(posedge clk);
    store_b_at = b_line_at.exists(line_x) ? b_line_at[line_x] : 0;
    $display(
        "split %0d: kept exclusive read behind its own store%s: store answered at %0d, exclusive read sent at %0d, answered %0d cycles after the kill",
        split, held ? " held in front of m2" : "", store_b_at, excl_ar_at,
        atom_answered_at.exists(atom_id) ? int'(atom_answered_at[atom_id] - kill_at) : -1);
    if (!atom_answered_at.exists(atom_id)) begin
      fail("kept exclusive read behind its own store not answered");
    end else begin
      if (store_b_at == 0 || excl_ar_at <= store_b_at)
        fail("a kept exclusive read was sent before its own CTA's older store was answered");
      if (atom_answer_data[atom_id] != stored)
        fail("a kept exclusive read did not return its own CTA's older store");
    end
    drain("kept exclusive read behind its own store");
    kill_set = '0;
    rec_set = '0;
    excl_monitor = 1'b0;
    normal_memory();
  endtask

  // ---- killed store in m2 beside a full write tracker ----
  // CTA 1's fifteen stores and killed CTA 2's store fill all sixteen tracker
  // entries at 1,000 cycles of write latency. Killed CTA 3's store then
  // finds no entry, a live store waits in the hold register behind it, and
  // killed CTA 4's kept load of a resident line comes in on the kept ready. The load makes no AXI access and must be answered at
  // once, so the store must not keep m2 while it waits for tracker room.
  task automatic killed_store_tracker_full(int unsigned split);
    int unsigned base = 22000 + split * 100;
    longint unsigned resident = longint'(base) * 64 + 60;
    int unsigned hit_req;
    int waited;
    send_q.push_back(load_req(resident, 1));
    drain("line for the kept hit");
    slow_memory(1000);
    for (int line = 0; line < 15; line++) send_q.push_back(store_req(longint'(base) * 64 + line, 1));
    while (send_q.size() > 0) @(posedge clk);
    wait_cycles(40);
    rec_set[2] = record_at(10);
    rec_set[3] = record_at(10);
    rec_set[4] = record_at(10);
    kill_cta(2);
    kill_cta(3);
    kill_cta(4);
    kill_at = cycle;
    send_q.push_back(with_seq(store_req(longint'(base) * 64 + 20, 2), 5));
    send_q.push_back(with_seq(store_req(longint'(base) * 64 + 21, 3), 5));
    send_q.push_back(store_req(longint'(base) * 64 + 22, 1));
    send_q.push_back(with_seq(load_req(resident, 4), 5));
    hit_req = send_q[$].lanes;
    while (!answered_at.exists(hit_req)) @(posedge clk);
    waited = int'(answered_at[hit_req] - accepted_at[hit_req]);
    $display(
        "split %0d: kept hit behind a killed store that waits for tracker room answered %0d cycles after acceptance, writes outstanding: %0d",
        split, waited, bresps.size());
    if (waited > 20) fail("a killed CTA's kept hit waited behind a killed store in m2");
    drain("killed store beside a full write tracker");
    kill_set = '0;
    rec_set  = '0;
    normal_memory();
  endtask

  // ---- kept hit beside a killed store that waits for live stores ----
  // CTA 1 holds every MSHR at 600 cycles of latency, fills the park queue,
  // and two of its stores wait in the hold and pass registers for a park
  // slot. Killed CTA 2's store must be written after them, so it waits
  // before the port. Killed CTA 3's kept load of a resident line then comes
  // in on the kept ready and must be answered at once.
  task automatic kept_hit_beside_store(int unsigned split);
    int unsigned base = 23000 + split * 100;
    longint unsigned resident = longint'(base) * 64 + 300;
    longint unsigned line_s = longint'(base) * 64 + 301;
    int unsigned hit_req;
    longint pushed_at;
    int waited;
    send_q.push_back(load_req(resident, 3));
    drain("line for the kept hit");
    close_live_port(base, 1'b1, "kept hit beside a store");
    rec_set[2] = record_at(10);
    rec_set[3] = record_at(10);
    kill_cta(2);
    kill_cta(3);
    kill_at = cycle;
    send_q.push_back(with_seq(store_req(line_s, 2), 5));
    wait_cycles(4);
    send_q.push_back(with_seq(load_req(resident, 3), 5));
    hit_req = send_q[$].lanes;
    pushed_at = cycle;
    while (!answered_at.exists(hit_req)) @(posedge clk);
    waited = int'(answered_at[hit_req] - pushed_at);
    $display(
        "split %0d: kept hit beside a killed store held behind live stores answered %0d cycles after it was offered, killed store written: %0d",
        split, waited, aw_at.exists(line_s));
    if (waited > 20) fail("a killed CTA's kept hit waited for the kept register behind a store");
    drain("kept hit beside a killed store");
    kill_set = '0;
    rec_set  = '0;
    normal_memory();
  endtask

  // ---- kept lines back to back ----
  // With the live ready held low by live misses in the hold and pass
  // registers, a killed CTA's sixteen kept hits are offered back to back on
  // the kept ready. They must be taken one a cycle.
  task automatic kept_lines_back_to_back(int unsigned split);
    int unsigned base = 24000 + split * 100;
    int unsigned ids[$];
    longint first_at;
    longint last_at;
    for (int line = 0; line < 8; line++) send_q.push_back(load_req(longint'(base) * 64 + 300 + line, 3));
    drain("lines for the kept hits");
    close_live_port(base, 1'b0, "kept lines back to back");
    rec_set[3] = record_at(10);
    kill_cta(3);
    wait_cycles(2);
    for (int k = 0; k < 16; k++) begin
      send_q.push_back(with_seq(load_req(longint'(base) * 64 + 300 + k % 8, 3), 5));
      ids.push_back(send_q[$].lanes);
    end
    foreach (ids[i]) while (!answered_at.exists(ids[i])) @(posedge clk);
    first_at = accepted_at[ids[0]];
    last_at  = accepted_at[ids[15]];
    $display("split %0d: 16 kept hits on the kept ready taken in %0d cycles, last answered %0d cycles after the first was taken",
             split, int'(last_at - first_at) + 1, int'(answered_at[ids[15]] - first_at));
    if (last_at - first_at > 18) fail("kept lines were not taken one a cycle on the kept ready");
    drain("kept lines back to back");
    kill_set = '0;
    rec_set  = '0;
    normal_memory();
  endtask

  // ---- kept hit beside a kept miss that waits for a probe slot ----
  // With the live ready held low, killed CTA 2's nine kept misses fill the
  // eight-entry probe FIFO at 600 cycles of latency, and the ninth waits in
  // m2 for a slot. Killed CTA 3's kept hit on the kept ready must be
  // answered at once.
  task automatic kept_hit_beside_probe_wait(int unsigned split);
    int unsigned base = 25000 + split * 100;
    longint unsigned resident = longint'(base) * 64 + 300;
    int unsigned hit_req;
    longint pushed_at;
    int waited;
    send_q.push_back(load_req(resident, 3));
    drain("line for the kept hit");
    close_live_port(base, 1'b0, "kept hit beside a probe wait");
    rec_set[2] = record_at(10);
    rec_set[3] = record_at(10);
    kill_cta(2);
    kill_cta(3);
    for (int line = 0; line < 9; line++)
      send_q.push_back(with_seq(load_req(longint'(base) * 64 + 400 + line, 2), 5));
    while (send_q.size() > 0) @(posedge clk);
    wait_cycles(8);
    send_q.push_back(with_seq(load_req(resident, 3), 5));
    hit_req = send_q[$].lanes;
    pushed_at = cycle;
    while (!answered_at.exists(hit_req)) @(posedge clk);
    waited = int'(answered_at[hit_req] - pushed_at);
    $display(
        "split %0d: kept hit beside a kept miss waiting for a probe slot answered %0d cycles after it was offered",
        split, waited);
    if (waited > 20) fail("a killed CTA's kept hit waited behind another killed CTA's probe wait");
    drain("kept hit beside a probe wait");
    kill_set = '0;
    rec_set  = '0;
    normal_memory();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    req_offer_q           = 1'b0;
    lsu_l1_req_m1         = '0;
    lsu_l1_rsp_ready_m4   = 1'b0;
    ic_l1_refill_valid_f1 = 1'b0;
    ic_l1_refill_f1       = '0;
    lc_l1_zero_valid_l    = 1'b0;
    lc_l1_zero_row_l      = '0;
    lc_l1_split_l         = 2'd1;
    lc_l1_inval_req_l     = 1'b0;
    lc_l1_kill_l          = '0;
    lc_l1_rec_l           = '0;
    m_axi_arready         = 1'b0;
    m_axi_rvalid          = 1'b0;
    m_axi_rid             = '0;
    m_axi_rdata           = '0;
    m_axi_rresp           = '0;
    m_axi_rlast           = 1'b0;
    m_axi_awready         = 1'b0;
    m_axi_wready          = 1'b0;
    m_axi_bvalid          = 1'b0;
    m_axi_bid             = '0;
    m_axi_bresp           = '0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    for (int unsigned split = 1; split <= 3; split++) begin
      set_split(split);
      zero_rows(0, split * QUARTER_ROWS);
      directed(split);
      flight(split);
      if (!rate_check) kill_queue(split);
      fill_stream(split);
      p_rerr = 2;
      p_berr = 2;
      random_traffic(split, 1500);
      p_rerr = 0;
      p_berr = 0;
      $display(
          "split %0d done: %0d loads, %0d stores, %0d hits, %0d misses, %0d error answers, %0d answers to killed CTAs",
          split, n_loads, n_stores, n_hits, n_misses, n_errors_seen, n_killed_rsp);
    end

    reset_in_traffic(3);
    $display("reset in traffic done: %0d loads, %0d stores", n_loads, n_stores);

    // More misses than MSHRs, after the runs above so that their random
    // streams stay as they were.
    set_split(1);
    zero_rows(0, QUARTER_ROWS);
    flight_over(1);

    // The rate run leaves these out, so its figures stay as they were.
    if (!rate_check) begin
      shared_return(1);
      fifth_target(1);
      slice_stream(1);
      park_full_order(1);
      park_set_full(1);
      hits_under_misses(1);
      kill_park_full(1);
      kept_past_fill(1);
      kept_store_tracker(1, 15);
      kept_store_tracker(1, 16);
      kept_ready_alone(1);
      killed_behind_reentry(1);
      kept_atom_past_fill(1);
      atom_write_gap(1, 1'b0, 1'b0);
      atom_write_gap(1, 1'b1, 1'b0);
      atom_write_gap(1, 1'b1, 1'b1);
      kept_atom_after_store(1, 1'b0);
      kept_atom_after_store(1, 1'b1);
      killed_store_tracker_full(1);
      kept_hit_beside_store(1);
      kept_lines_back_to_back(1);
      kept_hit_beside_probe_wait(1);
    end
    if (ic_requests != ic_done) fail("refills left unanswered");
    if (errors == 0) $display("PASS oc_l1_tb ARRAY_KB=%0d seed=%0d", ARRAY_KB, seed);
    else $display("FAIL oc_l1_tb ARRAY_KB=%0d seed=%0d: %0d errors", ARRAY_KB, seed, errors);
    $finish;
  end

endmodule
