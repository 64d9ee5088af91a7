// ============================================================================
// oc_lsu_tb.sv : load-store unit testbench with an L1 stand-in
// ============================================================================

module oc_lsu_tb
  import oc_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned ARRAY_KB = 128
);

  localparam int unsigned ARRAY_ROWS = ARRAY_KB * 1024 / OC_LINE_BYTES;
  localparam int unsigned NUM_CTAS = 4;
  localparam int unsigned NUM_WIN = 5;  // four global windows and the stack
  localparam longint unsigned STACK_BASE = 64'h0000_1000_0000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b1;

  // recorded warp of a killed CTA
  oc_rec_t [OC_CTA_SLOTS-1:0] lc_all_rec_l;

  always #5 clk = ~clk;

  logic                             lc_all_cta_cfg_valid_l;
  oc_cta_t                          lc_all_cta_cfg_slot_l;
  oc_cta_cfg_t                      lc_all_cta_cfg_l;
  logic          [OC_CTA_SLOTS-1:0] lc_all_kill_l;
  logic          [NUM_SUBCORES-1:0] sc_lsu_req_valid_c;
  oc_lsu_req_t   [NUM_SUBCORES-1:0] sc_lsu_req_c;
  logic          [NUM_SUBCORES-1:0] lsu_sc_req_ready_m0;
  logic          [NUM_SUBCORES-1:0] lsu_sc_ld_rsp_valid_m7;
  oc_ld_rsp_t    [NUM_SUBCORES-1:0] lsu_sc_ld_rsp_m7;
  logic          [NUM_SUBCORES-1:0] sc_lsu_ld_rsp_ready_w;
  logic          [NUM_SUBCORES-1:0] lsu_sc_event_valid_m;
  oc_mem_event_t [NUM_SUBCORES-1:0] lsu_sc_event_m;
  logic                             lsu_lc_fault_valid_m;
  oc_fault_t                        lsu_lc_fault_m;
  logic                             lsu_lc_smem_pass_m;
  logic                             lsu_l1_req_valid_m1;
  oc_l1_req_t                       lsu_l1_req_m1;
  logic                             l1_lsu_req_ready_m1;
  logic                             l1_lsu_kept_ready_m1;
  logic                             l1_lsu_kept_store_ready_m1;

  logic                             l1_lsu_rsp_valid_m4;
  oc_l1_rsp_t                       l1_lsu_rsp_m4;
  logic                             lsu_l1_rsp_ready_m4;
  logic                             l1_lsu_wr_rsp_valid_a;
  oc_l1_wr_rsp_t                    l1_lsu_wr_rsp_a;
  logic                             l1_lsu_atom_rsp_valid_a;
  oc_l1_rsp_t                       l1_lsu_atom_rsp_a;
  logic                             l1_lsu_atom_wr_rsp_valid_a;
  oc_l1_wr_rsp_t                    l1_lsu_atom_wr_rsp_a;
  logic          [             7:0] lc_lsu_atom_retry_l;

  oc_lsu #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .ARRAY_KB    (ARRAY_KB)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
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
      .lc_lsu_atom_retry_l       (lc_lsu_atom_retry_l)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // ---- CTA windows as the model sees them ----
  longint unsigned        win_base     [  NUM_CTAS]       [      NUM_WIN];
  longint unsigned        win_size     [  NUM_CTAS]       [      NUM_WIN];
  bit                     win_read     [  NUM_CTAS]       [      NUM_WIN];
  bit                     win_write    [  NUM_CTAS]       [      NUM_WIN];
  int unsigned            smem_bytes   [  NUM_CTAS];
  int unsigned            smem_row_base[  NUM_CTAS];

  // ---- memories: reference model and L1 stand-in ----
  bit              [31:0] gmem_ref     [longint unsigned];
  bit              [31:0] gmem_l1      [longint unsigned];
  bit              [31:0] smem_ref     [ARRAY_ROWS]       [OC_SMEM_BANKS];
  bit              [31:0] smem_l1      [ARRAY_ROWS]       [OC_SMEM_BANKS];

  function automatic bit [31:0] init_word(longint unsigned word_addr);
    return 32'(word_addr * 64'h9E37_79B1) ^ 32'h5BD1_E995;
  endfunction

  function automatic bit [31:0] ref_read(longint unsigned word_addr);
    if (gmem_ref.exists(word_addr)) return gmem_ref[word_addr];
    return init_word(word_addr);
  endfunction

  function automatic bit [31:0] l1_read(longint unsigned word_addr);
    if (gmem_l1.exists(word_addr)) return gmem_l1[word_addr];
    return init_word(word_addr);
  endfunction

  // ==========================================================================
  // Instruction records
  // ==========================================================================

  class instr_c;
    int                     id;
    int                     sc;
    oc_lsu_req_t            req;
    bit              [31:0] eff                                                [OC_LANES];
    bit                     faulted;
    oc_cause_e              cause;
    bit              [31:0] fault_lanes;
    bit                     returns;  // load, fill or atomic
    bit                     store;
    int                     path;  // 0 none, 1 global, 2 shared
    bit              [31:0] exp_data                                           [OC_LANES];
    // global lines still expected, line address -> lanes
    bit              [31:0] lines[longint unsigned];
    int                     line_count;
    // shared passes
    int                     exp_passes;
    int                     passes;
    bit              [31:0] served;
    // returns
    bit              [31:0] returned;
    bit              [31:0] err_lanes;
    bit                     decerr_seen;
    int                     err_lines;
    int                     answered;  // global lines answered
    bit                     last_seen;
    bit                     entered_ok;
    bit                     atomic;
    bit                     killed;
    bit              [31:0] pending_read;  // atomic lanes read, write pass due
    // global atomic: acceptance order, exclusive read in flight, outcome
    int                     order;
    bit                     gatom;
    longint unsigned        excl_line;
    bit                     excl_read;
    int                     retries;
    bit                     stopped;
  endclass

  instr_c recs[int];
  bit drop_ids[int];  // instructions that a kill drops before the L1
  bit decerr_ids[int];  // instructions whose lines the L1 answers with DECERR
  int delay_ids[int];  // fixed answer delay of an instruction's lines
  int ldt_row[int];  // load-table row of a global load, from its last line
  int n_killed_lines = 0;
  int n_kept_alone = 0;  // requests taken on the kept ready alone
  instr_c l1_order[$];  // access instructions in acceptance order
  instr_c gatom_q[$];  // global atomics in acceptance order, head in sequence
  int next_id = 1;
  int l1_reqs_of_cta[NUM_CTAS];  // every request the L1 took, by CTA

  // Oldest failed check of each warp slot, with its CTA. Every later
  // instruction of that CTA's warp is dropped before the L1, as the kill
  // that follows the fault would drop it, until the CTA slot is released or
  // admitted again. A warp slot holds one CTA at a time in an SM, so a
  // failure of another CTA in the slot replaces the entry, as in the unit.
  bit check_failed[NUM_SUBCORES][OC_MAX_WARP_SLOTS];
  int check_failed_cta[NUM_SUBCORES][OC_MAX_WARP_SLOTS];
  oc_seq_t check_failed_seq[NUM_SUBCORES][OC_MAX_WARP_SLOTS];

  function automatic bit after_failed_check(int sc, int cta, int wslot, oc_seq_t seq);
    oc_seq_t distance;
    if (!check_failed[sc][wslot] || check_failed_cta[sc][wslot] != cta) return 1'b0;
    distance = seq - check_failed_seq[sc][wslot];
    return (distance != 0) && !distance[OC_SEQ_W-1];
  endfunction

  // One CTA, or every CTA for -1
  function automatic void clear_failed_checks(int cta);
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      for (int w = 0; w < OC_MAX_WARP_SLOTS; w++) begin
        if (cta < 0 || cta == check_failed_cta[sc][w]) check_failed[sc][w] = 1'b0;
      end
    end
  endfunction

  // expected faults
  oc_fault_t exp_faults[$];

  // per-warp event accounting
  int exp_entered[NUM_SUBCORES][OC_MAX_WARP_SLOTS];
  int exp_load_done[NUM_SUBCORES][OC_MAX_WARP_SLOTS];
  int exp_store_done[NUM_SUBCORES][OC_MAX_WARP_SLOTS];
  int may_enter[NUM_SUBCORES][OC_MAX_WARP_SLOTS];
  int last_returns[NUM_SUBCORES][OC_MAX_WARP_SLOTS];
  int load_dones[NUM_SUBCORES][OC_MAX_WARP_SLOTS];

  // counters
  int n_accepted = 0;
  int n_faults_seen = 0;
  int n_passes_seen = 0;
  int n_lines_seen = 0;
  int n_fill_err = 0;
  int n_wr_err = 0;
  int n_multi_err = 0;
  int n_mixed_err = 0;
  int max_credit = 0;
  longint accept_at = 0;
  longint l1_at = 0;
  longint rsp_at = 0;
  longint return_at = 0;
  longint first_pass_cycle = -1;
  longint last_pass_cycle = -1;
  int n_excl_reads = 0;
  int n_excl_writes = 0;
  int n_excl_fail = 0;

  // ---- held return port ----
  bit [NUM_SUBCORES-1:0] held_ports = '0;
  bit hold_watch = 1'b0;
  bit hold_track = 1'b0;
  int loads_open[NUM_SUBCORES];
  int hold_returns[NUM_SUBCORES];
  int hold_accepts[NUM_SUBCORES];
  int return_gap[NUM_SUBCORES];
  int max_return_gap[NUM_SUBCORES];
  int held_answered[$];  // port 0 loads in the order their last line was answered
  // return latency of the streaming ports, from the last line's answer
  int latency_answer_at[int];
  int latency_ahead[int];
  bit latency_counted[int];
  int completed_open[NUM_SUBCORES];
  int latency_checked = 0;
  int latency_worst = 0;
  int held_returned[$];  // port 0 loads in the order they returned
  // acceptance and last return of every instruction, by id
  longint accept_cycle[int];
  longint last_return_cycle[int];
  int min_delay = 1;

  // Atomic result as the instruction set defines it
  function automatic bit [31:0] model_atom(oc_atom_e op, bit is_unsigned, bit [31:0] old,
                                           bit [31:0] b, bit [31:0] c);
    bit old_less;
    old_less = is_unsigned ? (old < b) : (int'(old) < int'(b));
    case (op)
      OC_ATOM_ADD:  return old + b;
      OC_ATOM_MIN:  return old_less ? old : b;
      OC_ATOM_MAX:  return old_less ? b : old;
      OC_ATOM_AND:  return old & b;
      OC_ATOM_OR:   return old | b;
      OC_ATOM_XOR:  return old ^ b;
      OC_ATOM_EXCH: return b;
      default:      return (old == c) ? b : old;
    endcase
  endfunction

  // ==========================================================================
  // Reference model of one accepted instruction
  // ==========================================================================

  function automatic void model_accept(int sc, oc_lsu_req_t req);
    instr_c r = new();
    int win;
    bit global_space;
    bit shared_space;
    bit need_read;
    bit need_write;
    bit [31:0] mis;
    bit [31:0] oor;
    bit perm_bad;
    int rows_per_bank[OC_SMEM_BANKS][$];

    r.id  = int'({req.tag.rd_loc, req.tag.rd_hi_loc});
    r.sc  = sc;
    r.req = req;
    n_accepted++;

    win = (req.space == OC_SPACE_LOCAL) ? 4 : int'(req.space[1:0]);
    global_space = req.space inside {OC_SPACE_G0, OC_SPACE_G1, OC_SPACE_G2, OC_SPACE_G3, OC_SPACE_LOCAL};
    shared_space = req.space == OC_SPACE_SHARED;
    need_read = req.op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM};
    need_write = req.op inside {OC_MEM_STORE, OC_MEM_SPILL, OC_MEM_ATOM};
    r.returns = need_read;
    r.store = req.op inside {OC_MEM_STORE, OC_MEM_SPILL};

    // An instruction that the kill drops makes no access and raises no fault,
    // nor does one behind a failed check of its warp.
    if (drop_ids.exists(
            r.id
        ) || after_failed_check(
            sc, int'(req.cta), int'(req.wslot), req.seq
        )) begin
      r.killed = 1'b1;
      r.path   = 0;
      may_enter[sc][req.wslot]++;
      exp_entered[sc][req.wslot]++;
      if (r.returns) exp_load_done[sc][req.wslot]++;
      else exp_store_done[sc][req.wslot]++;
      recs[r.id] = r;
      return;
    end

    mis = '0;
    oor = '0;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      longint unsigned end_byte;
      r.eff[lane] = req.addr[lane] + req.offset;
      end_byte    = longint'(r.eff[lane]) + 4;
      if (!req.mask[lane]) continue;
      if (r.eff[lane][1:0] != 0) mis[lane] = 1'b1;
      if (global_space) begin
        if (end_byte > win_size[req.cta][win]) oor[lane] = 1'b1;
      end else if (shared_space) begin
        if (end_byte > longint'(smem_bytes[req.cta])) oor[lane] = 1'b1;
      end else begin
        oor[lane] = 1'b1;
      end
    end
    perm_bad = global_space && ((need_read && !win_read[req.cta][win]) ||
                                (need_write && !win_write[req.cta][win]));

    r.faulted = 1'b1;
    if (mis != 0) begin
      r.cause       = OC_CAUSE_MISALIGNED;
      r.fault_lanes = mis;
    end else if (oor != 0) begin
      r.cause       = OC_CAUSE_ADDR_RANGE;
      r.fault_lanes = oor;
    end else if (perm_bad && req.mask != 0) begin
      r.cause       = OC_CAUSE_PERMISSION;
      r.fault_lanes = req.mask;
    end else begin
      r.faulted = 1'b0;
      r.cause   = OC_CAUSE_NONE;
    end

    if (r.faulted) begin
      oc_fault_t f;
      f.cta   = req.cta;
      f.sc    = oc_sc_t'(sc);
      f.wslot = req.wslot;
      f.seq   = req.seq;
      f.pc    = req.pc;
      f.cause = r.cause;
      f.lanes = r.fault_lanes;
      exp_faults.push_back(f);
      check_failed[sc][req.wslot]     = 1'b1;
      check_failed_cta[sc][req.wslot] = int'(req.cta);
      check_failed_seq[sc][req.wslot] = req.seq;
    end

    // ---- path and effect ----
    r.order = n_accepted;
    if (r.faulted || req.mask == 0) begin
      r.path = 0;
      may_enter[sc][req.wslot]++;
    end else if (req.op == OC_MEM_ATOM && !shared_space) begin
      // global atomic: lanes applied in lane order at its place in the stream
      r.path  = 3;
      r.gatom = 1'b1;
      may_enter[sc][req.wslot]++;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        longint unsigned word_addr;
        if (!req.mask[lane]) continue;
        word_addr = (win_base[req.cta][win] + longint'(r.eff[lane])) >> 2;
        r.exp_data[lane] = ref_read(word_addr);
        gmem_ref[word_addr] = model_atom(req.atom, req.atom_unsigned, r.exp_data[lane],
                                         req.data[lane], req.cmp[lane]);
        r.lines[word_addr>>5] |= (32'd1 << lane);
      end
      r.line_count = r.lines.num();
      gatom_q.push_back(r);
      if ($test$plusargs("atom_debug"))
        $display(
            "@%0d gatom id %0d accepted, mask %h, %0d lines", cycle, r.id, req.mask, r.line_count
        );
    end else if (shared_space) begin
      r.path   = 2;
      r.atomic = req.op == OC_MEM_ATOM;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        int unsigned row;
        int unsigned bank;
        if (!req.mask[lane]) continue;
        row  = smem_row_base[req.cta] + (r.eff[lane] >> 7);
        bank = (r.eff[lane] >> 2) % 32;
        if (r.returns) r.exp_data[lane] = smem_ref[row][bank];
        if (r.atomic) begin
          // lane order, each lane sees the previous lane's result
          smem_ref[row][bank] = model_atom(req.atom, req.atom_unsigned, smem_ref[row][bank],
                                           req.data[lane], req.cmp[lane]);
          rows_per_bank[bank].push_back(row);
        end else begin
          bit known = 1'b0;
          foreach (rows_per_bank[bank][i]) if (rows_per_bank[bank][i] == row) known = 1'b1;
          if (!known) rows_per_bank[bank].push_back(row);
        end
      end
      r.exp_passes = 0;
      for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
        if (rows_per_bank[bank].size() > r.exp_passes) r.exp_passes = rows_per_bank[bank].size();
      end
      if (r.atomic) r.exp_passes = 2 * r.exp_passes;
      if (r.store) begin
        for (int lane = 0; lane < OC_LANES; lane++) begin
          if (!req.mask[lane]) continue;
          smem_ref[smem_row_base[req.cta]+(r.eff[lane]>>7)][(r.eff[lane]>>2)%32] = req.data[lane];
        end
      end
      l1_order.push_back(r);
    end else begin
      r.path = 1;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        longint unsigned byte_addr;
        if (!req.mask[lane]) continue;
        byte_addr = win_base[req.cta][win] + longint'(r.eff[lane]);
        if (r.returns) r.exp_data[lane] = ref_read(byte_addr >> 2);
        r.lines[byte_addr>>7] |= (32'd1 << lane);
      end
      r.line_count = r.lines.num();
      if (r.store) begin
        for (int lane = 0; lane < OC_LANES; lane++) begin
          if (!req.mask[lane]) continue;
          gmem_ref[(win_base[req.cta][win]+longint'(r.eff[lane]))>>2] = req.data[lane];
        end
      end
      l1_order.push_back(r);
    end

    exp_entered[sc][req.wslot]++;
    if (r.returns) exp_load_done[sc][req.wslot]++;
    else exp_store_done[sc][req.wslot]++;
    recs[r.id] = r;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // test knobs
  int p_issue = 50;  // percent of cycles a port offers a new request
  int p_l1_ready = 70;
  int p_kept_alone = 0;  // percent of cycles with the kept ready set alone
  int p_sc_ready = 80;
  int p_err = 2;  // percent of L1 responses with an error
  int p_bad = 6;  // percent of requests with a bad lane
  int max_delay = 30;
  int max_wslot = OC_MAX_WARP_SLOTS - 1;
  int store_bias = 0;  // percent of requests forced to stores
  int force_pattern = -1;
  int write_delay = 0;  // fixed write-response delay when nonzero
  int p_excl_fail = 0;  // percent of exclusive writes answered OKAY
  int force_excl_fail = 0;  // exclusive writes answered OKAY before any EXOKAY
  bit excl_monitor = 1'b1;  // exclusive reads answered EXOKAY
  int atom_err = 0;  // 1 read, 2 write: the next exclusive access gets an error
  bit atom_decerr = 1'b0;
  bit [NUM_SUBCORES-1:0] active_ports = '1;
  string mode = "random";
  int stream_kind = 0;  // 0 shared unit stride, 1 global line, 2 stride 2
  int stream_cta = -1;  // CTA of every stream request, or -1 for any
  bit stim_on = 1'b0;
  int stim_left = 0;
  oc_seq_t seq_q[NUM_SUBCORES][OC_MAX_WARP_SLOTS];
  oc_lsu_req_t directed_q[$];  // requests for port 0, ahead of random ones
  longint first_req_cycle = -1;
  longint last_req_cycle = -1;

  // Mostly window 0 and shared memory, where most accesses pass the checks
  function automatic oc_space_e pick_space();
    int roll = $urandom_range(0, 99);
    if (roll < 40) return OC_SPACE_G0;
    if (roll < 75) return OC_SPACE_SHARED;
    if (roll < 83) return OC_SPACE_G1;
    if (roll < 91) return OC_SPACE_G2;
    return OC_SPACE_G3;
  endfunction

  function automatic oc_lsu_req_t gen_req(int sc);
    oc_lsu_req_t req;
    int win;
    int pattern;
    longint unsigned size;
    bit [31:0] start;
    bit [31:0] imm;
    bit [31:0] target[OC_LANES];
    int roll;

    req       = '0;
    req.cta   = oc_cta_t'($urandom_range(0, NUM_CTAS - 1));
    req.wslot = oc_wslot_t'($urandom_range(0, max_wslot));
    // A warp behind a failed check issues no more in a real SM, so another
    // warp is picked where one is free.
    for (int tries = 0; tries < 8; tries++) begin
      if (!after_failed_check(sc, int'(req.cta), int'(req.wslot), seq_q[sc][req.wslot])) break;
      req.cta   = oc_cta_t'($urandom_range(0, NUM_CTAS - 1));
      req.wslot = oc_wslot_t'($urandom_range(0, max_wslot));
    end
    req.epoch = oc_epoch_t'($urandom);
    req.seq   = seq_q[sc][req.wslot]++;
    req.pc    = oc_pc_t'($urandom);

    roll      = $urandom_range(0, 99);
    if (mode == "stream" && stream_cta >= 0) req.cta = oc_cta_t'(stream_cta);
    if (mode == "stream") begin
      req.op    = OC_MEM_LOAD;
      req.space = (stream_kind == 1) ? OC_SPACE_G0 : OC_SPACE_SHARED;
    end else if (roll < 45) begin
      req.op    = OC_MEM_LOAD;
      req.space = pick_space();
    end else if (roll < 85) begin
      req.op    = OC_MEM_STORE;
      req.space = pick_space();
    end else if (roll < 90) begin
      req.op    = OC_MEM_ATOM;
      req.space = ($urandom_range(0, 1) != 0) ? OC_SPACE_SHARED : OC_SPACE_G0;
    end else if (roll < 95) begin
      req.op    = OC_MEM_FILL;
      req.space = OC_SPACE_LOCAL;
    end else begin
      req.op    = OC_MEM_SPILL;
      req.space = OC_SPACE_LOCAL;
    end
    if ($urandom_range(0, 99) < store_bias) begin
      req.op    = OC_MEM_STORE;
      req.space = ($urandom_range(0, 2) != 0) ? OC_SPACE_G0 : OC_SPACE_SHARED;
    end
    req.atom          = oc_atom_e'($urandom_range(0, 7));
    req.atom_unsigned = 1'($urandom_range(0, 1));

    // ---- lane mask ----
    roll              = $urandom_range(0, 99);
    if (mode == "stream" || roll < 55) req.mask = '1;
    else if (roll < 90) req.mask = $urandom;
    else req.mask = 32'd1 << $urandom_range(0, 31);

    // ---- lane targets ----
    if (req.space == OC_SPACE_SHARED) size = smem_bytes[req.cta];
    else if (req.space == OC_SPACE_LOCAL) size = win_size[req.cta][4];
    else size = win_size[req.cta][req.space[1:0]];

    pattern = (mode == "stream") ? ((stream_kind == 2) ? 1 : 0) : $urandom_range(0, 5);
    if (force_pattern >= 0) pattern = force_pattern;
    if (mode == "stream" && stream_kind == 1) start = 32'(128 * $urandom_range(0, 20));
    else if (mode == "stream") start = 0;
    else if (size > 1024) start = 32'($urandom_range(0, int'(size) - 1024)) & ~32'h3;
    else start = 32'($urandom_range(0, int'(size) / 2)) & ~32'h3;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      unique case (pattern)
        0: target[lane] = start + 4 * lane;
        1: target[lane] = start + 8 * lane;
        2: target[lane] = start;
        3: target[lane] = start + 128 * (lane % 4) + 4 * (lane / 4);
        4: target[lane] = start + 128 * lane;
        default: target[lane] = 32'($urandom_range(0, (size > 4) ? int'(size) - 4 : 0)) & ~32'h3;
      endcase
    end
    if (mode != "stream" && $urandom_range(0, 99) < p_bad) begin
      int lane = $urandom_range(0, 31);
      unique case ($urandom_range(
          0, 3
      ))
        0: target[lane] += 32'($urandom_range(1, 3));
        1: target[lane] = 32'(size) - 32'($urandom_range(0, 2)) * 4;
        2: target[lane] = 32'hFFFF_FFFC;
        default: target[lane] = 32'(size) + 32'($urandom_range(0, 100)) * 4 + 1;
      endcase
    end

    imm        = 32'($urandom_range(0, 32)) * 4 - 32'd64;
    req.offset = imm;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = target[lane] - imm;
      // small atomic operands so compare-and-swap also hits
      req.data[lane] = (req.op == OC_MEM_ATOM && $urandom_range(0, 1) != 0) ?
          32'($urandom_range(0, 3)) : $urandom;
      req.cmp[lane] = (req.op == OC_MEM_ATOM && $urandom_range(0, 1) != 0) ?
          32'($urandom_range(0, 3)) : $urandom;
    end

    // unique tag names the instruction
    req.tag.wslot                       = req.wslot;
    req.tag.epoch                       = req.epoch;
    req.tag.sb_idx                      = 3'($urandom);
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(next_id++);
    req.tag.rd_wr                       = 1'b1;
    return req;
  endfunction

  // ==========================================================================
  // L1 stand-in state
  // ==========================================================================

  class line_rsp_c;
    instr_c     rec;
    oc_l1_rsp_t rsp;
    longint     due;
  endclass

  class wr_rsp_c;
    instr_c               rec;
    bit            [31:0] lanes;
    oc_l1_wr_rsp_t        rsp;
    longint               due;
  endclass

  line_rsp_c glob_pending[$];
  line_rsp_c smem_pending[$];
  wr_rsp_c wr_pending[$];
  line_rsp_c rsp_hold;  // offered, not yet accepted

  class atom_rsp_c;
    bit            is_write;
    oc_l1_rsp_t    rsp;
    oc_l1_wr_rsp_t wr_rsp;
    longint        due;
  endclass

  atom_rsp_c atom_pending[$];

  function automatic void gatom_fault(instr_c g, oc_cause_e cause, bit [31:0] lanes);
    oc_fault_t f;
    f.cta   = g.req.cta;
    f.sc    = oc_sc_t'(g.sc);
    f.wslot = g.req.wslot;
    f.seq   = g.req.seq;
    f.pc    = g.req.pc;
    f.cause = cause;
    f.lanes = lanes;
    exp_faults.push_back(f);
  endfunction

  // A line of a global atomic is done: the record leaves the queue with its
  // last line, faulting once for every line answered with an error.
  function automatic void gatom_line_done(instr_c g, longint unsigned line);
    g.lines.delete(line);
    g.retries = 0;
    if (g.lines.num() != 0) return;
    if (g.err_lanes != 0)
      gatom_fault(g, g.decerr_seen ? OC_CAUSE_DECERR : OC_CAUSE_SLVERR, g.err_lanes);
    gatom_drop(g);
  endfunction

  function automatic void gatom_drop(instr_c g);
    foreach (gatom_q[i]) begin
      if (gatom_q[i] == g) begin
        gatom_q.delete(i);
        return;
      end
    end
  endfunction

  // Exclusive read or write of the head global atomic
  function automatic void gatom_accept(oc_l1_req_t req);
    instr_c g;
    longint unsigned line = longint'(req.line);
    atom_rsp_c a = new();
    if (gatom_q.size() == 0) begin
      fail($sformatf(
           "exclusive access kind %0d line %h with no global atomic outstanding", req.kind, req.line
           ));
      return;
    end
    // A killed atomic starts no exclusive access, and one that is still in
    // the queue can sit ahead of the live sequence. An atomic of a killed
    // CTA that is older than the recorded fault is not marked killed and
    // keeps its place.
    g = null;
    foreach (gatom_q[i]) begin
      if (g == null && !(gatom_q[i].killed && lc_all_kill_l[gatom_q[i].req.cta])) g = gatom_q[i];
    end
    if (g == null) begin
      fail($sformatf(
           "exclusive access kind %0d line %h of no live global atomic", req.kind, req.line));
      return;
    end
    if (req.cta != g.req.cta)
      fail($sformatf(
           "exclusive access kind %0d of CTA %0d, expected CTA %0d", req.kind, req.cta, g.req.cta));
    if ($test$plusargs("atom_debug"))
      $display(
          "@%0d excl kind %0d line %h lanes %h id %0d lines left %0d",
          cycle,
          req.kind,
          line,
          req.lanes,
          g.id,
          g.lines.num()
      );
    if (!g.lines.exists(line)) begin
      fail($sformatf("id %0d: exclusive access to line %h", g.id, line));
      return;
    end
    if (req.lanes != g.lines[line])
      fail($sformatf("id %0d: exclusive lanes %h, expected %h", g.id, req.lanes, g.lines[line]));
    a.due = cycle + $urandom_range(1, max_delay);

    if (req.kind == OC_L1_ATOM_READ) begin
      n_excl_reads++;
      if (g.excl_read) fail($sformatf("id %0d: second exclusive read", g.id));
      foreach (l1_order[i]) begin
        if (l1_order[i].order < g.order && l1_order[i].path == 1 && l1_order[i].lines.exists(line))
          fail($sformatf("id %0d: exclusive read passed id %0d", g.id, l1_order[i].id));
      end
      a.is_write    = 1'b0;
      a.rsp         = '0;
      a.rsp.ldt_idx = req.ldt_idx;
      a.rsp.lanes   = req.lanes;
      a.rsp.err     = atom_err == 1;
      a.rsp.decerr  = a.rsp.err && atom_decerr;
      a.rsp.exokay  = excl_monitor && !a.rsp.err;
      for (int word = 0; word < OC_LINE_WORDS; word++) begin
        a.rsp.data[word*32+:32] = a.rsp.err ? 32'hDEAD_BEEF : l1_read((line << 5) + word);
      end
      if (a.rsp.err) begin
        atom_err = 0;
        g.err_lanes |= req.lanes;
        g.decerr_seen |= a.rsp.decerr;
        gatom_line_done(g, line);
      end else if (!a.rsp.exokay) begin
        g.stopped = 1'b1;
        gatom_fault(g, OC_CAUSE_ATOMIC, g.req.mask);
        gatom_drop(g);
      end else begin
        g.excl_read = 1'b1;
        g.excl_line = line;
      end
    end else begin
      bit [OC_LINE_WORDS-1:0] words = '0;
      n_excl_writes++;
      if (!g.excl_read || g.excl_line != line)
        fail($sformatf("id %0d: exclusive write without its read", g.id));
      g.excl_read = 1'b0;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        if (req.lanes[lane]) words[(r_word_of(g, lane))] = 1'b1;
      end
      for (int word = 0; word < OC_LINE_WORDS; word++) begin
        if (req.byte_en[word*4+:4] != {4{words[word]}})
          fail($sformatf("id %0d: exclusive write byte enables of word %0d", g.id, word));
      end
      a.is_write = 1'b1;
      a.wr_rsp   = '0;
      if (atom_err == 2) begin
        atom_err        = 0;
        a.wr_rsp.err    = 1'b1;
        a.wr_rsp.decerr = atom_decerr;
        g.err_lanes |= req.lanes;
        g.decerr_seen |= atom_decerr;
        gatom_line_done(g, line);
      end else if (force_excl_fail > 0 || $urandom_range(0, 99) < p_excl_fail) begin
        if (force_excl_fail > 0) force_excl_fail--;
        n_excl_fail++;
        g.retries++;
        if (g.retries > int'(lc_lsu_atom_retry_l)) begin
          g.stopped = 1'b1;
          gatom_fault(g, OC_CAUSE_ATOMIC, g.req.mask);
          gatom_drop(g);
        end
      end else begin
        a.wr_rsp.exokay = 1'b1;
        for (int word = 0; word < OC_LINE_WORDS; word++) begin
          if (words[word]) gmem_l1[(line<<5)+word] = req.data[word*32+:32];
        end
        gatom_line_done(g, line);
      end
    end
    if (atom_pending.size() > 0 && a.due < atom_pending[$].due) a.due = atom_pending[$].due;
    atom_pending.push_back(a);
  endfunction

  function automatic int r_word_of(instr_c g, int lane);
    return int'((g.eff[lane] >> 2) % 32);
  endfunction

  // A killed CTA's instruction whose fault could still replace the record
  function automatic bit kept(instr_c r);
    oc_seq_t distance = lc_all_rec_l[r.req.cta].seq - r.req.seq;
    if (!lc_all_kill_l[r.req.cta]) return 1'b0;
    if ({oc_sc_t'(r.sc), r.req.wslot} != lc_all_rec_l[r.req.cta].warp) return 1'b0;
    return lc_all_rec_l[r.req.cta].by_any ||
           (lc_all_rec_l[r.req.cta].by_seq && (distance != 0) && !distance[OC_SEQ_W-1]);
  endfunction

  // Check one accepted L1 request against the head instruction. A kept
  // load's line may pass the stream, because its data is discarded.
  function automatic void l1_accept(oc_l1_req_t req);
    instr_c r;
    int at;
    if (req.kind inside {OC_L1_ATOM_READ, OC_L1_ATOM_WRITE}) begin
      gatom_accept(req);
      return;
    end
    if (l1_order.size() == 0) begin
      fail("L1 request with no instruction outstanding");
      return;
    end
    at = 0;
    if (req.kind == OC_L1_LOAD && req.cta != l1_order[0].req.cta) begin
      foreach (l1_order[i]) begin
        if (at == 0 && l1_order[i].req.cta == req.cta && l1_order[i].path == 1 && kept(
                l1_order[i]
            ) && l1_order[i].lines.exists(
                longint'(req.line)
            ))
          at = i;
      end
    end
    // A killed CTA's shared pass may pass the stream too, since no other CTA
    // reads its rows.
    if ((req.kind inside {OC_L1_SMEM_READ, OC_L1_SMEM_WRITE}) &&
        (req.cta != l1_order[0].req.cta) && lc_all_kill_l[req.cta]) begin
      foreach (l1_order[i]) begin
        if (at == 0 && l1_order[i].req.cta == req.cta && l1_order[i].path == 2) at = i;
      end
    end
    r = l1_order[at];
    if (req.cta != r.req.cta)
      fail($sformatf("L1 request cta %0d, expected %0d", req.cta, r.req.cta));
    if (!r.entered_ok) begin
      r.entered_ok = 1'b1;
      may_enter[r.sc][r.req.wslot]++;
    end

    if (r.path == 1) begin
      longint unsigned line = longint'(req.line);
      n_lines_seen++;
      if (req.kind != (r.store ? OC_L1_STORE : OC_L1_LOAD))
        fail($sformatf("id %0d: wrong kind %0d", r.id, req.kind));
      foreach (gatom_q[i]) begin
        if (!kept(r) && gatom_q[i].order < r.order && gatom_q[i].lines.exists(line))
          fail($sformatf("id %0d: line %h passed global atomic id %0d", r.id, line, gatom_q[i].id));
      end
      if (!r.lines.exists(line)) begin
        fail($sformatf("id %0d: unexpected line %h", r.id, line));
      end else begin
        if (r.lines[line] != req.lanes) begin
          fail($sformatf(
               "id %0d: line %h lanes %h, expected %h", r.id, line, req.lanes, r.lines[line]));
        end
        r.lines.delete(line);
      end
      if (r.store) begin
        wr_rsp_c w = new();
        for (int word = 0; word < OC_LINE_WORDS; word++) begin
          bit [3:0] be = req.byte_en[word*4+:4];
          if (be == 4'hF) gmem_l1[(line<<5)+word] = req.data[word*32+:32];
          else if (be != 0) fail("partial word byte enable");
        end
        w.rec        = r;
        w.lanes      = req.lanes;
        w.rsp.err    = ($urandom_range(0, 99) < p_err);
        w.rsp.decerr = w.rsp.err && ($urandom_range(0, 1) != 0);
        w.due        = cycle + ((write_delay > 0) ? write_delay : $urandom_range(1, max_delay));
        if (wr_pending.size() > 0 && w.due < wr_pending[$].due) w.due = wr_pending[$].due;
        wr_pending.push_back(w);
      end else begin
        line_rsp_c l = new();
        l.rec         = r;
        l.rsp         = '0;
        l.rsp.ldt_idx = req.ldt_idx;
        l.rsp.lanes   = req.lanes;
        ldt_row[r.id] = int'(req.ldt_idx);
        l.rsp.err     = ($urandom_range(0, 99) < p_err);
        l.rsp.decerr  = l.rsp.err && ($urandom_range(0, 1) != 0);
        if (decerr_ids.exists(r.id)) begin
          l.rsp.err    = 1'b1;
          l.rsp.decerr = 1'b1;
        end
        // The L1 answers a kept line with the probe read's response code
        // alone, and a killed CTA's parked load without data.
        for (int word = 0; word < OC_LINE_WORDS; word++) begin
          l.rsp.data[word*32+:32] = (l.rsp.err || lc_all_kill_l[r.req.cta]) ? 32'h0 :
              l1_read((line << 5) + word);
        end
        if (lc_all_kill_l[r.req.cta]) n_killed_lines++;
        l.due = cycle +
            (delay_ids.exists(r.id) ? delay_ids[r.id] : $urandom_range(min_delay, max_delay));
        glob_pending.push_back(l);
      end
      if (r.lines.num() == 0) l1_order.delete(at);
    end else begin
      bit [31:0] lanes = req.lanes;
      n_passes_seen++;
      r.passes++;
      if (r.atomic) begin
        // read pass, then a write pass of the same lanes, one lane per bank
        if (req.kind == OC_L1_SMEM_READ) begin
          if (r.pending_read != 0) fail($sformatf("id %0d: atomic read before the write", r.id));
          if ((lanes & r.served) != 0) fail($sformatf("id %0d: atomic lane served twice", r.id));
          r.pending_read = lanes;
        end else if (req.kind == OC_L1_SMEM_WRITE) begin
          if (lanes != r.pending_read)
            fail($sformatf("id %0d: atomic write lanes %h", r.id, lanes));
          r.served |= lanes;
          r.pending_read = '0;
        end else begin
          fail($sformatf("id %0d: wrong atomic pass kind", r.id));
        end
        for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
          int in_bank = 0;
          for (int lane = 0; lane < OC_LANES; lane++) begin
            if (lanes[lane] && ((r.eff[lane] >> 2) % 32) == bank) in_bank++;
          end
          if (in_bank > 1)
            fail($sformatf("id %0d: atomic pass with two lanes in bank %0d", r.id, bank));
        end
      end else begin
        if (req.kind != (r.store ? OC_L1_SMEM_WRITE : OC_L1_SMEM_READ))
          fail($sformatf("id %0d: wrong pass kind", r.id));
        if ((lanes & r.served) != 0) fail($sformatf("id %0d: lane served twice", r.id));
        r.served |= lanes;
      end
      if ((lanes & ~r.req.mask) != 0) fail($sformatf("id %0d: pass serves inactive lane", r.id));
      for (int lane = 0; lane < OC_LANES; lane++) begin
        int unsigned row;
        int unsigned bank;
        if (!lanes[lane]) continue;
        row  = smem_row_base[r.req.cta] + (r.eff[lane] >> 7);
        bank = (r.eff[lane] >> 2) % 32;
        if (!req.bank_en[bank] || int'(req.bank_row[bank]) != row) begin
          fail($sformatf("id %0d: lane %0d bank %0d row %0d not in pass", r.id, lane, bank, row));
        end
      end
      // Banks the pass names that no pass lane needs are also flagged.
      for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
        bit used = 1'b0;
        for (int lane = 0; lane < OC_LANES; lane++) begin
          if (lanes[lane] && ((r.eff[lane] >> 2) % 32) == bank) used = 1'b1;
        end
        if (req.bank_en[bank] != used)
          fail($sformatf("id %0d: bank %0d enable %0d", r.id, bank, req.bank_en[bank]));
      end
      if (req.kind == OC_L1_SMEM_WRITE) begin
        for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
          if (req.bank_en[bank]) smem_l1[req.bank_row[bank]][bank] = req.data[bank*32+:32];
        end
      end else begin
        line_rsp_c l = new();
        l.rec         = r;
        l.rsp         = '0;
        l.rsp.ldt_idx = req.ldt_idx;
        l.rsp.lanes   = req.lanes;
        l.rsp.smem    = 1'b1;
        for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
          l.rsp.data[bank*32+:32] = req.bank_en[bank] ? smem_l1[req.bank_row[bank]][bank] : 32'h0BAD_0BAD;
        end
        l.due = cycle + 1;
        smem_pending.push_back(l);
      end
      if (r.served == r.req.mask) begin
        if (r.passes != r.exp_passes) begin
          fail($sformatf("id %0d: %0d passes, expected %0d", r.id, r.passes, r.exp_passes));
        end
        l1_order.delete(at);
      end
    end
  endfunction

  // ==========================================================================
  // Cycle process: drivers, stand-in and monitors
  // ==========================================================================

  function automatic void check_fault(oc_fault_t f);
    for (int i = 0; i < exp_faults.size(); i++) begin
      if (exp_faults[i] == f) begin
        exp_faults.delete(i);
        return;
      end
    end
    fail($sformatf(
         "unexpected fault sc %0d wslot %0d seq %0d pc %h cause %0d lanes %h",
         f.sc,
         f.wslot,
         f.seq,
         f.pc,
         f.cause,
         f.lanes
         ));
  endfunction

  function automatic void check_return(int sc, oc_ld_rsp_t rsp);
    int id = int'({rsp.tag.rd_loc, rsp.tag.rd_hi_loc});
    instr_c r;
    if (!recs.exists(id)) begin
      fail($sformatf("return for unknown id %0d", id));
      return;
    end
    r = recs[id];
    if (r.sc != sc) fail($sformatf("id %0d returned to sc %0d", id, sc));
    if (r.last_seen) fail($sformatf("id %0d: return after last", id));
    if (rsp.tag != r.req.tag) fail($sformatf("id %0d: tag changed", id));
    if (rsp.to_stack != (r.req.op == OC_MEM_FILL)) fail($sformatf("id %0d: to_stack", id));
    if ((rsp.mask & r.returned) != 0) fail($sformatf("id %0d: lane returned twice", id));
    if ((rsp.mask & r.err_lanes) != 0)
      fail($sformatf("id %0d: data returned for a line with a bus error", id));
    if (r.path == 0 && rsp.mask != 0)
      fail($sformatf("id %0d: data for an instruction without access", id));
    for (int lane = 0; lane < OC_LANES; lane++) begin
      if (rsp.mask[lane] && rsp.data[lane] != r.exp_data[lane]) begin
        fail($sformatf(
             "id %0d lane %0d: data %h, expected %h", id, lane, rsp.data[lane], r.exp_data[lane]));
      end
    end
    r.returned |= rsp.mask;
    if (rsp.last) begin
      r.last_seen = 1'b1;
      last_return_cycle[id] = cycle;
      last_returns[sc][r.req.wslot]++;
      // A killed CTA's shared instruction that ends without a pass never makes one.
      if (r.killed || (lc_all_kill_l[r.req.cta] && r.path == 2 && r.passes == 0)) begin
        foreach (l1_order[i]) if (l1_order[i] == r) l1_order.delete(i);
        foreach (gatom_q[i]) if (gatom_q[i] == r) gatom_q.delete(i);
      end else if (r.path != 0 && !r.stopped && !lc_all_kill_l[r.req.cta] &&
                   ((r.returned | r.err_lanes) != r.req.mask)) begin
        fail($sformatf(
             "id %0d: last return with lanes %h missing",
             id,
             r.req.mask & ~(r.returned | r.err_lanes)
             ));
      end
    end
  endfunction

  // A bus error faults the instruction once every line is answered: DECERR
  // if any line had one, the lanes of every line with an error.
  function automatic void line_answered(instr_c r, bit err, bit decerr, bit [31:0] lanes);
    r.answered++;
    if (err) begin
      r.err_lanes |= lanes;
      r.err_lines++;
      if (decerr) r.decerr_seen = 1'b1;
    end
    if ((r.answered == r.line_count) && (r.err_lanes != 0)) begin
      automatic oc_fault_t f;
      f.cta   = r.req.cta;
      f.sc    = oc_sc_t'(r.sc);
      f.wslot = r.req.wslot;
      f.seq   = r.req.seq;
      f.pc    = r.req.pc;
      f.cause = r.decerr_seen ? OC_CAUSE_DECERR : OC_CAUSE_SLVERR;
      f.lanes = r.err_lanes;
      exp_faults.push_back(f);
      if (r.err_lines > 1) n_multi_err++;
      if ((r.err_lines > 1) && r.decerr_seen) n_mixed_err++;
    end
  endfunction

  function automatic void check_event(int sc, oc_mem_event_t ev);
    int w = int'(ev.wslot);
    if (!(ev.entered || ev.load_done || ev.store_done)) fail("empty event");
    if (ev.entered) begin
      exp_entered[sc][w]--;
      may_enter[sc][w]--;
      if (exp_entered[sc][w] < 0) fail($sformatf("sc %0d w %0d: extra entered", sc, w));
      if (may_enter[sc][w] < 0)
        fail($sformatf("sc %0d w %0d: entered before the L1 took it", sc, w));
    end
    if (ev.load_done) begin
      exp_load_done[sc][w]--;
      load_dones[sc][w]++;
      if (exp_load_done[sc][w] < 0) fail($sformatf("sc %0d w %0d: extra load_done", sc, w));
      if (load_dones[sc][w] > last_returns[sc][w])
        fail($sformatf("sc %0d w %0d: load_done before last return", sc, w));
    end
    if (ev.store_done) begin
      exp_store_done[sc][w]--;
      if (exp_store_done[sc][w] < 0) fail($sformatf("sc %0d w %0d: extra store_done", sc, w));
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // ---- a kept instruction may enter ahead of its lines ----
      foreach (l1_order[i]) begin
        if (!l1_order[i].entered_ok && kept(l1_order[i])) begin
          l1_order[i].entered_ok = 1'b1;
          may_enter[l1_order[i].sc][l1_order[i].req.wslot]++;
        end
      end

      // ---- request handshakes, in acceptance order ----
      for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
        if (sc_lsu_req_valid_c[sc] && lsu_sc_req_ready_m0[sc]) begin
          model_accept(sc, sc_lsu_req_c[sc]);
          accept_at = cycle;
          accept_cycle[int'({sc_lsu_req_c[sc].tag.rd_loc, sc_lsu_req_c[sc].tag.rd_hi_loc})] = cycle;
          if (sc_lsu_req_c[sc].op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM}) loads_open[sc]++;
          if (hold_watch) hold_accepts[sc]++;

          // An access-free load is counted as queued from its acceptance, which
          // can only loosen the bound below.
          if (hold_watch && !held_ports[sc]) begin
            automatic int id = int'({sc_lsu_req_c[sc].tag.rd_loc, sc_lsu_req_c[sc].tag.rd_hi_loc});
            if (recs.exists(id) && recs[id].returns && (recs[id].path == 0)) begin
              latency_counted[id] = 1'b1;
              completed_open[sc]++;
            end
          end
        end
      end
      if ($countones(sc_lsu_req_valid_c & lsu_sc_req_ready_m0) > 1)
        fail("two requests accepted in a cycle");

      // ---- L1 request ----
      // On the kept ready alone the stand-in takes only a killed CTA's request.
      if (lsu_l1_req_valid_m1 && !l1_lsu_req_ready_m1) begin
        if (!l1_lsu_kept_ready_m1) fail("L1 request offered while neither ready is set");
        else if ((lsu_l1_req_m1.kind == OC_L1_STORE) && !l1_lsu_kept_store_ready_m1)
          fail("killed store offered on the kept ready without the kept store ready");
        else if (!lc_all_kill_l[lsu_l1_req_m1.cta])
          fail($sformatf("live CTA %0d offered a request on the kept ready alone", lsu_l1_req_m1.cta
               ));
        else n_kept_alone++;
      end
      if (lsu_l1_req_valid_m1 && (l1_lsu_req_ready_m1 || l1_lsu_kept_ready_m1)) begin
        if (int'(lsu_l1_req_m1.cta) < NUM_CTAS) l1_reqs_of_cta[lsu_l1_req_m1.cta]++;
        l1_accept(lsu_l1_req_m1);
        l1_at = cycle;
        if (first_req_cycle < 0) first_req_cycle = cycle;
        last_req_cycle = cycle;
        if (lsu_l1_req_m1.kind inside {OC_L1_SMEM_READ, OC_L1_SMEM_WRITE}) begin
          if (first_pass_cycle < 0) first_pass_cycle = cycle;
          last_pass_cycle = cycle;
        end
      end
      if (lsu_lc_smem_pass_m != (lsu_l1_req_valid_m1 && l1_lsu_kept_ready_m1 &&
                                 (lsu_l1_req_m1.kind inside {OC_L1_SMEM_READ, OC_L1_SMEM_WRITE}))) begin
        fail("smem pass count does not follow accepted passes");
      end

      // ---- L1 response accepted ----
      if (l1_lsu_rsp_valid_m4 && lsu_l1_rsp_ready_m4) begin
        automatic instr_c r = rsp_hold.rec;
        if (rsp_hold.rsp.err) n_fill_err++;
        if (r.path == 1) begin
          line_answered(r, rsp_hold.rsp.err, rsp_hold.rsp.decerr, rsp_hold.rsp.lanes);
          if (hold_track && (r.sc == 0) && (r.answered == r.line_count))
            held_answered.push_back(r.id);
          if (hold_watch && !held_ports[r.sc] && r.returns && (r.answered == r.line_count)) begin
            latency_answer_at[r.id] = int'(cycle);
            latency_ahead[r.id] = completed_open[r.sc];
            latency_counted[r.id] = 1'b1;
            completed_open[r.sc]++;
          end
        end
        rsp_hold = null;
        rsp_at   = cycle;
      end

      // ---- returns, events, faults ----
      for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
        automatic bit taken = lsu_sc_ld_rsp_valid_m7[sc] && sc_lsu_ld_rsp_ready_w[sc];
        if (taken) begin
          check_return(sc, lsu_sc_ld_rsp_m7[sc]);
          return_at = cycle;
          if (lsu_sc_ld_rsp_m7[sc].last) loads_open[sc]--;
          if (hold_track && (sc == 0) && lsu_sc_ld_rsp_m7[sc].last)
            held_returned.push_back(
                int'({lsu_sc_ld_rsp_m7[sc].tag.rd_loc, lsu_sc_ld_rsp_m7[sc].tag.rd_hi_loc}));
          if (lsu_sc_ld_rsp_m7[sc].last) check_return_latency(sc, lsu_sc_ld_rsp_m7[sc]);
        end
        if (hold_watch && !held_ports[sc]) begin
          if (taken) hold_returns[sc]++;
          if (taken || (loads_open[sc] == 0)) return_gap[sc] = 0;
          else return_gap[sc]++;
          if (return_gap[sc] > max_return_gap[sc]) max_return_gap[sc] = return_gap[sc];
        end
      end
      for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
        if (lsu_sc_event_valid_m[sc]) check_event(sc, lsu_sc_event_m[sc]);
      end
      if (lsu_lc_fault_valid_m) begin
        n_faults_seen++;
        check_fault(lsu_lc_fault_m);
      end
    end

    // ---- drive sub-core ports ----
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      automatic bit taken = sc_lsu_req_valid_c[sc] && lsu_sc_req_ready_m0[sc];
      if (!rst_n) begin
        sc_lsu_req_valid_c[sc] <= 1'b0;
      end else if (!sc_lsu_req_valid_c[sc] || taken) begin
        if (sc == 0 && directed_q.size() > 0) begin
          sc_lsu_req_valid_c[sc] <= 1'b1;
          sc_lsu_req_c[sc]       <= directed_q.pop_front();
        end else if (stim_on && stim_left > 0 && active_ports[sc] && $urandom_range(
                0, 99
            ) < p_issue) begin
          sc_lsu_req_valid_c[sc] <= 1'b1;
          sc_lsu_req_c[sc]       <= gen_req(sc);
          stim_left--;
        end else begin
          sc_lsu_req_valid_c[sc] <= 1'b0;
        end
      end
      sc_lsu_ld_rsp_ready_w[sc] <= !held_ports[sc] && ($urandom_range(0, 99) < p_sc_ready);
    end

    // ---- L1 stand-in outputs ----
    // The kept ready is set with the live one, and alone in some cycles. The
    // kept store ready follows the kept ready. The stand-in's line order
    // check expects a warp's kept lines in program order, which a kept store
    // held on its own ready would not keep, so that case is left to the
    // top-level cases with the L1.
    begin
      automatic bit live_ready = rst_n && ($urandom_range(0, 99) < p_l1_ready);
      automatic bit kept_alone = (p_kept_alone > 0) && ($urandom_range(0, 99) < p_kept_alone);
      l1_lsu_req_ready_m1        <= live_ready;
      l1_lsu_kept_ready_m1       <= live_ready || (rst_n && kept_alone);
      l1_lsu_kept_store_ready_m1 <= live_ready || (rst_n && kept_alone);
    end

    l1_lsu_atom_rsp_valid_a    <= 1'b0;
    l1_lsu_atom_wr_rsp_valid_a <= 1'b0;
    if (rst_n && atom_pending.size() > 0 && atom_pending[0].due <= cycle) begin
      automatic atom_rsp_c a = atom_pending.pop_front();
      if (a.is_write) begin
        l1_lsu_atom_wr_rsp_valid_a <= 1'b1;
        l1_lsu_atom_wr_rsp_a       <= a.wr_rsp;
      end else begin
        l1_lsu_atom_rsp_valid_a <= 1'b1;
        l1_lsu_atom_rsp_a       <= a.rsp;
      end
    end

    l1_lsu_wr_rsp_valid_a <= 1'b0;
    if (rst_n && wr_pending.size() > 0 && wr_pending[0].due <= cycle) begin
      automatic wr_rsp_c w = wr_pending.pop_front();
      l1_lsu_wr_rsp_valid_a <= 1'b1;
      l1_lsu_wr_rsp_a       <= w.rsp;
      if (w.rsp.err) n_wr_err++;
      line_answered(w.rec, w.rsp.err, w.rsp.decerr, w.lanes);
    end

    if (rst_n && rsp_hold == null) begin
      if (smem_pending.size() > 0 && smem_pending[0].due <= cycle) begin
        rsp_hold = smem_pending.pop_front();
      end else begin
        automatic int ready_idx[$];
        for (int i = 0; i < glob_pending.size(); i++)
        if (glob_pending[i].due <= cycle) ready_idx.push_back(i);
        if (ready_idx.size() > 0) begin
          automatic int pick = ready_idx[$urandom_range(0, ready_idx.size()-1)];
          rsp_hold = glob_pending[pick];
          glob_pending.delete(pick);
        end
      end
    end
    l1_lsu_rsp_valid_m4 <= rst_n && (rsp_hold != null);
    if (rsp_hold != null) l1_lsu_rsp_m4 <= rsp_hold.rsp;
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic program_ctas();
    for (int cta = 0; cta < NUM_CTAS; cta++) begin
      oc_cta_cfg_t cfg = '0;
      win_base[cta][0]  = 64'h0000_0100_0000 + cta * 64'h10_0000;
      win_size[cta][0]  = 16384;
      win_read[cta][0]  = 1;
      win_write[cta][0] = 1;
      win_base[cta][1]  = 64'h0000_0200_0000 + cta * 64'h10_0000;
      win_size[cta][1]  = 4096;
      win_read[cta][1]  = 1;
      win_write[cta][1] = 0;
      win_base[cta][2]  = 64'h0000_0300_0000 + cta * 64'h10_0000;
      win_size[cta][2]  = 4096;
      win_read[cta][2]  = 0;
      win_write[cta][2] = 1;
      // window 3 overlaps window 0 of the same CTA and ends inside a line
      win_base[cta][3]  = win_base[cta][0] + 256;
      win_size[cta][3]  = 300 + 4 * cta;
      win_read[cta][3]  = 1;
      win_write[cta][3] = 1;
      win_base[cta][4]  = STACK_BASE + cta * 64'h1_0000;
      win_size[cta][4]  = 128 * 32;
      win_read[cta][4]  = 1;
      win_write[cta][4] = 1;
      smem_bytes[cta]    = (cta % 2 == 0) ? 8192 : 4096 + 64;
      smem_row_base[cta] = cta * 80;

      for (int win = 0; win < OC_NUM_GWIN; win++) begin
        cfg.desc.gwin[win].base  = oc_addr_t'(win_base[cta][win]);
        cfg.desc.gwin[win].size  = 32'(win_size[cta][win]);
        cfg.desc.gwin[win].read  = win_read[cta][win];
        cfg.desc.gwin[win].write = win_write[cta][win];
      end
      cfg.desc.stack_base  = oc_addr_t'(win_base[cta][4]);
      cfg.desc.stack_bytes = 16'd128;
      cfg.desc.smem_bytes  = 17'(smem_bytes[cta]);
      cfg.smem_row_base    = 12'(smem_row_base[cta]);
      cfg.smem_rows        = 12'((smem_bytes[cta] + 127) / 128);

      lc_all_cta_cfg_valid_l <= 1'b1;
      lc_all_cta_cfg_slot_l  <= oc_cta_t'(cta);
      lc_all_cta_cfg_l       <= cfg;
      @(posedge clk);
    end
    lc_all_cta_cfg_valid_l <= 1'b0;
    clear_failed_checks(-1);
    @(posedge clk);
  endtask

  function automatic bit all_done();
    if (l1_order.size() != 0 || glob_pending.size() != 0 || smem_pending.size() != 0) return 0;
    if (wr_pending.size() != 0 || rsp_hold != null) return 0;
    if (gatom_q.size() != 0 || atom_pending.size() != 0) return 0;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      if (sc_lsu_req_valid_c[sc]) return 0;
      for (int w = 0; w < OC_MAX_WARP_SLOTS; w++) begin
        if (exp_entered[sc][w] != 0 || exp_load_done[sc][w] != 0 || exp_store_done[sc][w] != 0)
          return 0;
      end
    end
    return 1;
  endfunction

  task automatic run_phase(string name, int count);
    int wait_cycles = 0;
    $display("phase %s: %0d instructions", name, count);
    stim_left = count;
    stim_on   = 1'b1;
    while (stim_left > 0) @(posedge clk);
    stim_on = 1'b0;
    while (!all_done() && wait_cycles < 20000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (20) @(posedge clk);
    if (!all_done()) fail($sformatf("phase %s did not drain", name));
  endtask

  task automatic wait_drain(string name);
    int wait_cycles = 0;
    while (!all_done() && wait_cycles < 20000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!all_done()) fail($sformatf("%s did not drain", name));
  endtask

  // Pass or line count of one known instruction.
  // A port that takes every return gets a load four cycles after the answer
  // of its last line, plus one read round for each other completed load of
  // the same port that the port's turn passes to first. The turn passes
  // every other row of the port's slice at most once.
  function automatic void check_return_latency(int sc, oc_ld_rsp_t rsp);
    localparam int unsigned CREDITS = oc_lsu_pkg::oc_lsu_live_credits(
        OC_LDT_ENTRIES / NUM_SUBCORES
    );
    int id = int'({rsp.tag.rd_loc, rsp.tag.rd_hi_loc});
    if (latency_answer_at.exists(id)) begin
      int latency = int'(cycle) - latency_answer_at[id];
      int ahead = (latency_ahead[id] < int'(CREDITS) - 1) ? int'(CREDITS) - 1 : latency_ahead[id];
      int bound = 4 + (NUM_SUBCORES - 1) + NUM_SUBCORES * ahead;
      latency_checked++;
      if (latency > latency_worst) latency_worst = latency;
      if (latency > bound)
        fail($sformatf(
             "id %0d: returned %0d cycles after its last line, bound %0d with %0d ahead",
             id,
             latency,
             bound,
             latency_ahead[id]
             ));
      latency_answer_at.delete(id);
      latency_ahead.delete(id);
    end
    if (latency_counted.exists(id)) begin
      completed_open[sc]--;
      latency_counted.delete(id);
    end
  endfunction

  task automatic directed_single(string name, oc_space_e space, int stride_words, int start,
                                 int exp_requests);
    oc_lsu_req_t req;
    int count_before;
    int seen;
    count_before = (space == OC_SPACE_SHARED) ? n_passes_seen : n_lines_seen;
    req          = '0;
    req.op       = OC_MEM_LOAD;
    req.space    = space;
    req.cta      = 0;
    req.wslot    = 1;
    req.mask     = '1;
    req.seq      = seq_q[0][1]++;
    for (int lane = 0; lane < OC_LANES; lane++)
      req.addr[lane] = 32'(start + 4 * stride_words * lane);
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(next_id++);
    req.tag.wslot = 1;
    directed_q.push_back(req);
    repeat (2) @(posedge clk);
    wait_drain(name);
    seen = ((space == OC_SPACE_SHARED) ? n_passes_seen : n_lines_seen) - count_before;
    if (seen != exp_requests)
      fail($sformatf("%s: %0d requests, expected %0d", name, seen, exp_requests));
    else
      $display(
          "directed %s: %0d requests, accept to L1 %0d cycles, L1 data to return %0d cycles",
          name,
          seen,
          (seen == 1) ? l1_at - accept_at : 0,
          (seen == 1) ? return_at - rsp_at : 0
      );
  endtask

  // A killed CTA's 32-line load or 32-pass shared store is killed in the
  // coalescer after a few of its lines or passes; the rest must not reach
  // the L1, and the instruction must still finish its returns and events.
  task automatic directed_kill_cut(string name, oc_mem_op_e op, oc_space_e space, int kill_after);
    oc_lsu_req_t req;
    int id;
    int count_before;
    int seen;
    int total;
    count_before = (space == OC_SPACE_SHARED) ? n_passes_seen : n_lines_seen;
    req = '0;
    req.op = op;
    req.space = space;
    req.cta = 3;
    req.wslot = 7;
    req.mask = '1;
    req.seq = seq_q[0][7]++;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(128 * lane);
      req.data[lane] = 32'hC0DE_0000 + 32'(lane);
    end
    id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
    req.tag.wslot = 7;
    p_l1_ready = 30;
    directed_q.push_back(req);
    while (!recs.exists(id)) @(posedge clk);
    recs[id].killed = 1'b1;
    while (((space == OC_SPACE_SHARED) ? n_passes_seen : n_lines_seen) - count_before < kill_after)
      @(posedge clk);
    lc_all_kill_l[3] <= 1'b1;
    repeat (2) @(posedge clk);
    // a store has no return to take it off the L1 order, so its done event does
    if (op == OC_MEM_STORE) begin
      int waited = 0;
      while ((exp_store_done[0][7] != 0 || exp_entered[0][7] != 0) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      foreach (l1_order[i]) if (l1_order[i].id == id) l1_order.delete(i);
    end
    wait_drain(name);
    lc_all_kill_l <= '0;
    p_l1_ready = 100;
    total = ((space == OC_SPACE_SHARED) ? n_passes_seen : n_lines_seen) - count_before;
    // the model wrote every lane of a store, the array only the passes before the kill
    if (op == OC_MEM_STORE) smem_ref = smem_l1;
    seen = total;
    if (seen >= 32 || seen < kill_after)
      fail($sformatf("%s: %0d of 32 requests after a kill", name, seen));
    else $display("directed %s: %0d of 32 requests before the cut", name, seen);
    @(posedge clk);
  endtask

  // A killed CTA's instructions wait behind a live 32-pass shared load while
  // the L1 holds its port. After the kill they must retire without access
  // while the port is still held, except the two that can replace the record.
  // These are checked off the stream: one faults at once, and the other sends
  // its entered event and then its line ahead of the live load's passes.
  task automatic directed_kill_drop();
    oc_lsu_req_t req;
    int live_id;
    int checked_id;
    int older_id;
    int waited;
    int dropped_left;
    oc_mem_op_e ops[5] = '{OC_MEM_LOAD, OC_MEM_STORE, OC_MEM_LOAD, OC_MEM_STORE, OC_MEM_ATOM};
    oc_space_e spaces[5] = '{
        OC_SPACE_SHARED,
        OC_SPACE_SHARED,
        OC_SPACE_G0,
        OC_SPACE_G0,
        OC_SPACE_SHARED
    };

    p_l1_ready = 0;

    // live CTA 0: one bank, 32 rows
    req        = '0;
    req.op     = OC_MEM_LOAD;
    req.space  = OC_SPACE_SHARED;
    req.cta    = 0;
    req.wslot  = 1;
    req.mask   = '1;
    req.seq    = seq_q[0][1]++;
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(128 * lane);
    live_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(live_id);
    req.tag.wslot = 1;
    directed_q.push_back(req);

    // killed CTA 2, warp 5: dropped without a check
    for (int i = 0; i < 5; i++) begin
      int id = next_id++;
      req       = '0;
      req.op    = ops[i];
      req.space = spaces[i];
      req.cta   = 2;
      req.wslot = 5;
      req.mask  = '1;
      req.seq   = seq_q[0][5]++;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        req.addr[lane] = 32'(1024 + 4 * lane);
        req.data[lane] = 32'hD00D_0000 + 32'(lane);
      end
      {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
      req.tag.wslot = 5;
      drop_ids[id] = 1'b1;
      directed_q.push_back(req);
    end

    // killed CTA 2, warp 6: misaligned, older than the recorded fault, so it is checked
    req       = '0;
    req.op    = OC_MEM_LOAD;
    req.space = OC_SPACE_G0;
    req.cta   = 2;
    req.wslot = 6;
    req.mask  = '1;
    req.seq   = 8'd3;
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(2 + 4 * lane);
    checked_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(checked_id);
    req.tag.wslot = 6;
    directed_q.push_back(req);

    // killed CTA 2, warp 6: older than the checked load and in its window, so
    // it still makes its access
    req.seq = 8'd2;
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(2048 + 4 * lane);
    older_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(older_id);
    directed_q.push_back(req);

    // killed CTA 2, warp 6: misaligned but younger, so it is dropped
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(2 + 4 * lane);
    req.seq = 8'd12;
    begin
      int id = next_id++;
      {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
      drop_ids[id] = 1'b1;
    end
    directed_q.push_back(req);

    // kill once the stream has filled up behind the live load
    while (!recs.exists(live_id)) @(posedge clk);
    repeat (12) @(posedge clk);
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_rec_l[2].seq    <= 8'd10;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;

    // every dropped instruction retires while the L1 still holds its port
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      // the older load of warp 6 in its window still owes its load-done event
      dropped_left = exp_entered[0][5] + exp_load_done[0][5] + exp_store_done[0][5] +
                     exp_entered[0][6] + exp_load_done[0][6] - 1;
    end while ((directed_q.size() != 0 || dropped_left != 0) && waited < 60);
    if (dropped_left != 0 || directed_q.size() != 0)
      fail($sformatf("kill drop: %0d events missing after %0d cycles", dropped_left, waited));
    else
      $display(
          "directed kill drop: dropped instructions retired %0d cycles after the kill", waited
      );
    if (l1_order.size() != 2 || l1_order[0].id != live_id)
      fail("kill drop: the L1 does not wait for exactly the live load and the older load");
    begin
      bit fault_due = 1'b0;
      foreach (exp_faults[i])
      if (exp_faults[i].cta == 2 && exp_faults[i].seq == 8'd3) fault_due = 1;
      if (!recs.exists(checked_id) || fault_due)
        fail("kill drop: the checked load's fault waited behind the live load");
    end

    // the older load's line passes the live load's remaining passes
    p_l1_ready = 100;
    waited = 0;
    while (recs[older_id].lines.num() != 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (recs[older_id].lines.num() != 0 || recs[live_id].served == recs[live_id].req.mask)
      fail("kill drop: the older load's line did not pass the live load");
    else
      $display(
          "directed kill drop: kept line taken after %0d of 32 live passes", recs[live_id].passes
      );
    wait_drain("kill drop");
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    @(posedge clk);
  endtask

  // Lines of an instruction not yet taken by the L1, or not yet accepted
  function automatic bit lines_left(int id);
    return !recs.exists(id) || (recs[id].lines.num() != 0);
  endfunction

  // The L1 holds its live ready low throughout and sets the kept ready alone.
  // A kept global store of the recorded warp waits at the request port ahead
  // of a live load when its CTA is killed. The store, and the lines of a kept
  // global load issued after the kill, must be taken on the kept ready while
  // the live load still waits, and both must complete.
  task automatic directed_kill_kept_alone();
    oc_lsu_req_t req;
    int live_id;
    int store_id;
    int load_id;
    int taken_before;
    int waited;

    p_l1_ready   = 0;
    p_kept_alone = 0;

    // CTA 2, warp 6: one global store line, older than the recorded fault
    req          = '0;
    req.op       = OC_MEM_STORE;
    req.space    = OC_SPACE_G0;
    req.cta      = 2;
    req.wslot    = 6;
    req.mask     = '1;
    req.seq      = 8'd5;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(3072 + 4 * lane);
      req.data[lane] = 32'hCAFE_0000 + 32'(lane);
    end
    store_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(store_id);
    req.tag.wslot = 6;
    directed_q.push_back(req);

    // live CTA 0, warp 1: one global load line behind it
    req       = '0;
    req.op    = OC_MEM_LOAD;
    req.space = OC_SPACE_G0;
    req.cta   = 0;
    req.wslot = 1;
    req.mask  = '1;
    req.seq   = seq_q[0][1]++;
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(512 + 4 * lane);
    live_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(live_id);
    req.tag.wslot = 1;
    directed_q.push_back(req);

    // kill once the store waits at the port
    waited = 0;
    while (!(u_dut.u_l1req.valid_m5_q && (u_dut.u_l1req.out_m5_q.id.cta == 2)) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail("kept alone: the kept store never reached the request port");
    repeat (4) @(posedge clk);
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_rec_l[2].seq    <= 8'd20;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;
    @(posedge clk);

    // a kept global load over four lines, after the kill
    req       = '0;
    req.op    = OC_MEM_LOAD;
    req.space = OC_SPACE_G0;
    req.cta   = 2;
    req.wslot = 6;
    req.mask  = '1;
    req.seq   = 8'd6;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(4096 + 128 * (lane % 4) + 4 * (lane / 4));
    end
    load_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(load_id);
    req.tag.wslot = 6;
    directed_q.push_back(req);

    // both go on the kept ready alone, the live load still held
    taken_before = n_kept_alone;
    p_kept_alone = 100;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((lines_left(
        store_id
    ) || lines_left(
        load_id
    )) && waited < 200);
    if (lines_left(store_id) || lines_left(load_id))
      fail("kept alone: the kept requests waited behind the live load");
    else if (!lines_left(live_id)) fail("kept alone: the live load was taken on the kept ready");
    else
      $display(
          "directed kept alone: %0d kept requests taken in %0d cycles, live load held",
          n_kept_alone - taken_before,
          waited
      );

    // the kept instructions complete, the live load still held
    waited = 0;
    while ((exp_entered[0][6] + exp_load_done[0][6] + exp_store_done[0][6]) != 0 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if ((exp_entered[0][6] + exp_load_done[0][6] + exp_store_done[0][6]) != 0)
      fail("kept alone: the kept instructions did not complete while the live load was held");
    if (!lines_left(live_id)) fail("kept alone: the live load was taken on the kept ready");

    p_kept_alone = 0;
    p_l1_ready   = 100;
    wait_drain("kept alone");
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    @(posedge clk);
  endtask

  // A load of the recorded warp over four lines waits in the coalescer behind
  // a live load that the L1 holds in the port register when its CTA is
  // killed with a younger record. With the kept ready set alone, its four
  // lines must pass the held live load and the load must complete.
  task automatic directed_kill_kept_stream();
    oc_lsu_req_t req;
    int live_id;
    int load_id;
    int taken_before;
    int waited;

    p_l1_ready   = 0;
    p_kept_alone = 0;

    // live CTA 0, warp 1: one global load line, held in the port register
    req          = '0;
    req.op       = OC_MEM_LOAD;
    req.space    = OC_SPACE_G0;
    req.cta      = 0;
    req.wslot    = 1;
    req.mask     = '1;
    req.seq      = seq_q[0][1]++;
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(640 + 4 * lane);
    live_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(live_id);
    req.tag.wslot = 1;
    directed_q.push_back(req);

    // CTA 2, warp 6: a global load over four lines, older than the record
    req       = '0;
    req.op    = OC_MEM_LOAD;
    req.space = OC_SPACE_G0;
    req.cta   = 2;
    req.wslot = 6;
    req.mask  = '1;
    req.seq   = 8'd7;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(5120 + 128 * (lane % 4) + 4 * (lane / 4));
    end
    load_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(load_id);
    req.tag.wslot = 6;
    directed_q.push_back(req);

    // kill once the kept load has reached the coalescer
    waited = 0;
    while (!(u_dut.u_coalesce.valid_m3_q && (u_dut.u_coalesce.instr_m3_q.id.cta == 2)) &&
           waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail("kept stream: the kept load never reached the coalescer");
    repeat (4) @(posedge clk);
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_rec_l[2].seq    <= 8'd20;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;
    @(posedge clk);

    // its lines pass the held live load on the kept ready alone
    taken_before = n_kept_alone;
    p_kept_alone = 100;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (lines_left(
        load_id
    ) && waited < 200);
    if (lines_left(load_id)) fail("kept stream: the kept load's lines waited behind the live load");
    else if (!lines_left(live_id)) fail("kept stream: the live load was taken on the kept ready");
    else
      $display(
          "directed kept stream: %0d kept lines taken in %0d cycles, live load held",
          n_kept_alone - taken_before,
          waited
      );

    // the kept load completes, the live load still held
    waited = 0;
    while ((exp_entered[0][6] + exp_load_done[0][6]) != 0 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if ((exp_entered[0][6] + exp_load_done[0][6]) != 0)
      fail("kept stream: the kept load did not complete while the live load was held");
    if (!lines_left(live_id)) fail("kept stream: the live load was taken on the kept ready");

    p_kept_alone = 0;
    p_l1_ready   = 100;
    wait_drain("kept stream");
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    @(posedge clk);
  endtask

  // Kept instructions of the recorded warp wait behind a live 32-pass shared
  // load while the L1 holds its port. After the kill the kept shared load
  // retires without a pass and the kept global load sends its entered event,
  // both while the port is still held. Once the L1 takes requests again, the
  // global load's four lines pass the live load's remaining passes.
  task automatic directed_kill_kept();
    oc_lsu_req_t req;
    int live_id;
    int shared_id;
    int global_id;
    int waited;

    p_l1_ready = 0;

    // live CTA 0: one bank, 32 rows
    req        = '0;
    req.op     = OC_MEM_LOAD;
    req.space  = OC_SPACE_SHARED;
    req.cta    = 0;
    req.wslot  = 1;
    req.mask   = '1;
    req.seq    = seq_q[0][1]++;
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(128 * lane);
    live_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(live_id);
    req.tag.wslot = 1;
    directed_q.push_back(req);

    // killed CTA 2, warp 6, older than the recorded fault: a shared load
    req       = '0;
    req.op    = OC_MEM_LOAD;
    req.space = OC_SPACE_SHARED;
    req.cta   = 2;
    req.wslot = 6;
    req.mask  = '1;
    req.seq   = 8'd5;
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(512 + 4 * lane);
    shared_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(shared_id);
    req.tag.wslot = 6;
    directed_q.push_back(req);

    // then a global load over four lines
    req.space = OC_SPACE_G0;
    req.seq   = 8'd6;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(4096 + 128 * (lane % 4) + 4 * (lane / 4));
    end
    global_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(global_id);
    directed_q.push_back(req);

    // kill once both wait behind the live load
    while (directed_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_rec_l[2].seq    <= 8'd20;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;

    // the shared load retires and the global load enters, the port still held
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((!recs[shared_id].last_seen || exp_entered[0][6] != 0) && waited < 40);
    if (!recs[shared_id].last_seen || exp_entered[0][6] != 0 || recs[shared_id].passes != 0)
      fail("kill kept: the kept instructions waited behind the live load");
    else
      $display("directed kill kept: kept instructions entered %0d cycles after the kill", waited);

    // the global load's lines pass the live load's remaining passes
    p_l1_ready = 100;
    waited = 0;
    while (recs[global_id].lines.num() != 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (recs[global_id].lines.num() != 0 || recs[live_id].served == recs[live_id].req.mask)
      fail("kill kept: the kept global load's lines did not pass the live load");
    else
      $display(
          "directed kill kept: four kept lines taken after %0d of 32 live passes",
          recs[live_id].passes
      );

    p_l1_ready = 100;
    wait_drain("kill kept");
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    @(posedge clk);
  endtask

  // A killed CTA's instruction that waits in the coalescer behind two live
  // loads, which the L1 holds at its port, must retire without access while
  // the port is still held. A second killed instruction waits behind it.
  task automatic directed_kill_held(string name, oc_mem_op_e op, oc_space_e space, int first_addr);
    oc_lsu_req_t req;
    int live_ids[2];
    int waited;
    int left;

    p_l1_ready = 0;

    // live CTA 0, warp 1: two one-line loads
    for (int i = 0; i < 2; i++) begin
      req       = '0;
      req.op    = OC_MEM_LOAD;
      req.space = OC_SPACE_G0;
      req.cta   = 0;
      req.wslot = 1;
      req.mask  = '1;
      req.seq   = seq_q[0][1]++;
      for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(512 + 128 * i + 4 * lane);
      live_ids[i] = next_id++;
      {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(live_ids[i]);
      req.tag.wslot = 1;
      directed_q.push_back(req);
    end

    // killed CTA 2, warp 5: the instruction under test, then a global store
    for (int i = 0; i < 2; i++) begin
      int id = next_id++;
      req       = '0;
      req.op    = (i == 0) ? op : OC_MEM_STORE;
      req.space = (i == 0) ? space : OC_SPACE_G0;
      req.cta   = 2;
      req.wslot = 5;
      req.mask  = '1;
      req.seq   = seq_q[0][5]++;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        req.addr[lane] = 32'(((i == 0) ? first_addr : 1024) + 4 * lane);
        req.data[lane] = 32'hDEAD_0000 + 32'(lane);
      end
      {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
      req.tag.wslot = 5;
      drop_ids[id] = 1'b1;
      directed_q.push_back(req);
    end

    // kill once the first killed instruction waits in the coalescer
    waited = 0;
    while (!(u_dut.u_coalesce.valid_m3_q && (u_dut.u_coalesce.instr_m3_q.id.cta == 2)) &&
           waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200)
      fail($sformatf("%s: the killed instruction never reached the coalescer", name));
    repeat (4) @(posedge clk);
    lc_all_rec_l[2].warp <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_kill_l[2]     <= 1'b1;

    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      left = exp_entered[0][5] + exp_load_done[0][5] + exp_store_done[0][5];
    end while ((directed_q.size() != 0 || left != 0) && waited < 40);
    if (left != 0 || directed_q.size() != 0)
      fail($sformatf("%s: %0d events missing after %0d cycles", name, left, waited));
    else
      $display("directed %s: killed instructions retired %0d cycles after the kill", name, waited);
    if (l1_order.size() != 2 || l1_order[0].id != live_ids[0] || l1_order[1].id != live_ids[1])
      fail($sformatf("%s: the L1 port did not hold exactly the two live loads", name));

    p_l1_ready = 100;
    wait_drain(name);
    lc_all_kill_l <= '0;
    @(posedge clk);
  endtask

  // A load of the recorded warp that is older than the recorded fault waits
  // in the coalescer behind two live loads, which the L1 holds at its port,
  // when a younger fault kills its CTA. A younger load of the same warp is
  // dropped. An out-of-window load must report its fault while the port is
  // still held. A load in its window must still send its line, and the
  // DECERR of that line must be reported once the port opens.
  task automatic directed_kill_older_held(string name, bit in_window);
    oc_lsu_req_t req;
    int live_ids[2];
    int older_id;
    int waited;
    int lines_before;
    bit fault_due;

    p_l1_ready   = 0;
    lines_before = n_killed_lines;

    // live CTA 0, warp 1: two one-line loads
    for (int i = 0; i < 2; i++) begin
      req = load_req(0, 1, 512 + 128 * i, live_ids[i]);
      directed_q.push_back(req);
    end

    // killed CTA 2, warp 6: the older load, then a younger one
    req = load_req(2, 6, in_window ? 3072 : 16384 + 256, older_id);
    req.seq = 8'd40;
    if (in_window) decerr_ids[older_id] = 1'b1;
    directed_q.push_back(req);
    begin
      int id;
      req = load_req(2, 6, 3584, id);
      req.seq = 8'd42;
      drop_ids[id] = 1'b1;
      directed_q.push_back(req);
    end

    // kill once the older load waits in the coalescer
    waited = 0;
    while (!(u_dut.u_coalesce.valid_m3_q && (u_dut.u_coalesce.instr_m3_q.id.cta == 2)) &&
           waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail($sformatf("%s: the older load never reached the coalescer", name));
    repeat (4) @(posedge clk);
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_rec_l[2].seq    <= 8'd41;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;

    // the port stays held for 40 cycles
    repeat (40) @(posedge clk);
    fault_due = 1'b0;
    foreach (exp_faults[i]) if (exp_faults[i].cta == 2 && exp_faults[i].seq == 8'd40) fault_due = 1;
    if (!in_window && fault_due)
      fail($sformatf("%s: the older load's fault waited behind the live loads", name));
    if (in_window && !recs.exists(older_id))
      fail($sformatf("%s: the older load was not accepted", name));
    if (exp_entered[0][6] + exp_load_done[0][6] != (in_window ? 2 : 0))
      fail($sformatf("%s: events of warp 6 wrong while the port is held", name));

    p_l1_ready = 100;
    wait_drain(name);
    fault_due = 1'b0;
    foreach (exp_faults[i]) if (exp_faults[i].cta == 2) fault_due = 1;
    if (fault_due) fail($sformatf("%s: the older load's fault was not reported", name));
    else if (in_window && (n_killed_lines - lines_before != 1))
      fail($sformatf(
           "%s: %0d lines of the killed CTA reached the L1, expected 1",
           name,
           n_killed_lines - lines_before
           ));
    else $display("directed %s: the older load's fault was reported", name);
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    decerr_ids.delete();
    @(posedge clk);
  endtask

  // A load of warp 12 of CTA 1 fails its check, with a global store and a
  // load before it and one instruction of every kind after it, back to back
  // on one port. No kill arrives, as if the kill were late without bound.
  // The older store is written, the load faults, and none of the later
  // instructions reaches the L1. With kept set, the CTA is killed first with
  // a record younger than all of them, so every one is kept: two older kept
  // loads still send their lines, and the later ones are dropped all the
  // same.
  task automatic directed_check_fault(string name, oc_cause_e cause, bit kept);
    const int CTA = 1;
    const int WSLOT = 12;
    oc_lsu_req_t req;
    int requests_before;
    int requests;
    bit fault_due;
    oc_seq_t first_seq;

    p_l1_ready      = 100;
    p_kept_alone    = 0;
    requests_before = l1_reqs_of_cta[CTA];
    first_seq       = seq_q[0][WSLOT];
    if (kept) begin
      lc_all_rec_l[CTA].warp   <= OC_WARP_W'({2'd0, 4'(WSLOT)});
      lc_all_rec_l[CTA].seq    <= first_seq + 8'd40;
      lc_all_rec_l[CTA].by_seq <= 1'b1;
      lc_all_kill_l[CTA]       <= 1'b1;
      repeat (3) @(posedge clk);
    end

    for (int step = 0; step < 12; step++) begin
      req       = '0;
      req.cta   = oc_cta_t'(CTA);
      req.wslot = oc_wslot_t'(WSLOT);
      req.mask  = '1;
      req.seq   = seq_q[0][WSLOT]++;
      req.pc    = oc_pc_t'(16'h0100 + step);
      req.atom  = OC_ATOM_ADD;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        req.addr[lane] = 32'(4 * lane);
        req.data[lane] = 32'hC4EC_0000 + 32'(step * 64 + lane);
      end
      unique case (step)
        // A kept load passes an older kept store of its warp, so the kept
        // case starts with a load.
        0: begin
          req.op    = kept ? OC_MEM_LOAD : OC_MEM_STORE;
          req.space = OC_SPACE_G0;
          for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] += kept ? 32'd3072 : 32'd0;
        end
        1: begin
          req.op    = OC_MEM_LOAD;
          req.space = OC_SPACE_G0;
          for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] += 32'd2048;
        end
        2: begin
          // the failing load
          req.op    = OC_MEM_LOAD;
          req.space = (cause == OC_CAUSE_PERMISSION) ? OC_SPACE_G2 : OC_SPACE_G1;
          for (int lane = 0; lane < OC_LANES; lane++) begin
            if (cause == OC_CAUSE_MISALIGNED) req.addr[lane] += 32'd2;
            if (cause == OC_CAUSE_ADDR_RANGE) req.addr[lane] += 32'd4096;
          end
        end
        3, 4: begin
          req.op    = OC_MEM_STORE;
          req.space = OC_SPACE_G0;
          for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] += 32'(128 * (step - 2));
        end
        5: begin
          req.op    = OC_MEM_LOAD;
          req.space = OC_SPACE_G0;
          for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] += 32'd512;
        end
        6: begin
          req.op    = OC_MEM_STORE;
          req.space = OC_SPACE_SHARED;
        end
        7: begin
          req.op    = OC_MEM_LOAD;
          req.space = OC_SPACE_SHARED;
        end
        8: begin
          req.op    = OC_MEM_ATOM;
          req.space = OC_SPACE_G0;
          for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] += 32'd1024;
        end
        9: begin
          req.op    = OC_MEM_ATOM;
          req.space = OC_SPACE_SHARED;
          for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] += 32'd256;
        end
        10: begin
          req.op    = OC_MEM_SPILL;
          req.space = OC_SPACE_LOCAL;
        end
        default: begin
          req.op    = OC_MEM_FILL;
          req.space = OC_SPACE_LOCAL;
        end
      endcase
      {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(next_id++);
      req.tag.wslot = oc_wslot_t'(WSLOT);
      directed_q.push_back(req);
    end

    while (directed_q.size() != 0 || sc_lsu_req_valid_c[0]) @(posedge clk);
    wait_drain(name);
    repeat (10) @(posedge clk);
    requests  = l1_reqs_of_cta[CTA] - requests_before;
    fault_due = 1'b0;
    foreach (exp_faults[i]) if (exp_faults[i].cta == CTA) fault_due = 1'b1;
    if (fault_due) fail($sformatf("%s: the failed check was not reported", name));
    else if (requests != 2)
      fail($sformatf("%s: %0d requests reached the L1, expected the 2 older lines", name, requests
           ));
    else $display("directed %s: the 2 older lines reached the L1, no later request", name);

    if (kept) begin
      lc_all_kill_l[CTA]       <= 1'b0;
      lc_all_rec_l[CTA].by_seq <= 1'b0;
      @(posedge clk);
    end else begin
      program_ctas();
    end
    @(posedge clk);
  endtask

  // A killed CTA's load or shared store whose first lines wait at the L1
  // port, which the L1 holds, is withdrawn from the port. It must retire
  // while the port is still held and never reach the L1 afterwards.
  task automatic directed_kill_port(string name, oc_mem_op_e op, oc_space_e space, int stride);
    oc_lsu_req_t req;
    int id;
    int waited;
    int left;
    int lines_before;
    int passes_before;

    p_l1_ready    = 0;
    lines_before  = n_lines_seen;
    passes_before = n_passes_seen;

    req           = '0;
    req.op        = op;
    req.space     = space;
    req.cta       = 2;
    req.wslot     = 5;
    req.mask      = '1;
    req.seq       = seq_q[0][5]++;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(stride * lane);
      req.data[lane] = 32'hFEED_0000 + 32'(lane);
    end
    id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
    req.tag.wslot = 5;
    drop_ids[id] = 1'b1;
    directed_q.push_back(req);

    waited = 0;
    while (!(u_dut.u_l1req.valid_m5_q && (u_dut.u_l1req.out_m5_q.id.cta == 2)) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200)
      fail($sformatf("%s: no line of the killed instruction reached the port", name));
    repeat (4) @(posedge clk);
    lc_all_rec_l[2].warp <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_kill_l[2]     <= 1'b1;

    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      left = exp_entered[0][5] + exp_load_done[0][5] + exp_store_done[0][5];
    end while ((directed_q.size() != 0 || left != 0) && waited < 40);
    if (left != 0 || directed_q.size() != 0)
      fail($sformatf("%s: %0d events missing after %0d cycles", name, left, waited));
    else $display("directed %s: withdrawn and retired %0d cycles after the kill", name, waited);

    p_l1_ready = 100;
    wait_drain(name);
    if (n_lines_seen != lines_before || n_passes_seen != passes_before)
      fail($sformatf("%s: a withdrawn request reached the L1", name));
    lc_all_kill_l <= '0;
    @(posedge clk);
  endtask

  // A killed CTA's load line or shared pass without an AXI access of its own
  // waits in the stream behind live one-line loads, which the L1 holds at its
  // port with the live ready low. In_m3 puts the killed instruction in the
  // coalescer behind two held loads, otherwise its first beat waits in m4
  // behind one. Kept makes it an instruction of the recorded warp that is
  // older than the recorded fault. After the kill the L1 sets the kept ready
  // alone. A dropped instruction must complete within 40 cycles without
  // reaching the L1, and a kept one must have its lines taken within 40
  // cycles, while every live load is still held.
  task automatic directed_kill_behind_live(string name, oc_mem_op_e op, oc_space_e space,
                                           int stride, bit kept_instr, bit in_m3);
    oc_lsu_req_t req;
    int live_ids[$];
    int id;
    int wslot;
    int waited;
    int left;
    int seen_before;
    int live_count;
    bit live_held;

    p_l1_ready   = 0;
    p_kept_alone = 0;
    live_count   = in_m3 ? 2 : 1;
    wslot        = kept_instr ? 6 : 5;
    seen_before  = n_lines_seen + n_passes_seen;

    // live CTA 0, warp 1: one-line loads, held at the port
    for (int i = 0; i < live_count; i++) begin
      req = load_req(0, 1, 768 + 128 * i, id);
      live_ids.push_back(id);
      directed_q.push_back(req);
    end

    // killed CTA 2: the instruction under test
    req       = '0;
    req.op    = op;
    req.space = space;
    req.cta   = 2;
    req.wslot = oc_wslot_t'(wslot);
    req.mask  = '1;
    req.seq   = seq_q[0][wslot]++;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(((space == OC_SPACE_SHARED) ? 0 : 6144) + stride * lane);
      req.data[lane] = 32'hC0DE_0000 + 32'(lane);
    end
    id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
    req.tag.wslot = oc_wslot_t'(wslot);
    // A started atomic completes its pass pair, so the model keeps its lanes.
    if (!kept_instr && (op != OC_MEM_ATOM)) drop_ids[id] = 1'b1;
    directed_q.push_back(req);
    if (op == OC_MEM_ATOM) begin
      waited = 0;
      while (!recs.exists(
          id
      ) && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (recs.exists(id)) recs[id].killed = 1'b1;
    end

    // kill once it waits in its stage behind the held loads
    waited = 0;
    while (!(in_m3 ? (u_dut.u_coalesce.valid_m3_q && (u_dut.u_coalesce.instr_m3_q.id.cta == 2) &&
                      u_dut.u_l1req.valid_m4_q && u_dut.u_l1req.valid_m5_q)
                   : (u_dut.u_l1req.valid_m4_q &&
                      (u_dut.u_l1req.u_ctrl.beat_m4_q.id.cta == 2))) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail($sformatf("%s: the killed instruction never reached its stage", name));
    repeat (4) @(posedge clk);
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_rec_l[2].seq    <= req.seq + 8'd10;
    lc_all_rec_l[2].by_seq <= kept_instr;
    lc_all_kill_l[2]       <= 1'b1;
    @(posedge clk);
    p_kept_alone = 100;

    // A kept load's lines go to the L1 first, and it completes with their answers.
    waited = 0;
    if (kept_instr) begin
      while (lines_left(
          id
      ) && waited < 40) begin
        @(posedge clk);
        waited++;
      end
      if (lines_left(id))
        fail($sformatf("%s: its lines still wait %0d cycles after the kill", name, waited));
      else $display("directed %s: lines taken %0d cycles after the kill", name, waited);
    end
    do begin
      @(posedge clk);
      waited++;
      left = exp_entered[0][wslot] + exp_load_done[0][wslot] + exp_store_done[0][wslot];
    end while ((directed_q.size() != 0 || left != 0) && waited < (kept_instr ? 400 : 40));
    live_held = 1'b1;
    foreach (live_ids[i]) live_held &= lines_left(live_ids[i]);
    if (left != 0 || directed_q.size() != 0)
      fail($sformatf("%s: %0d events missing after %0d cycles", name, left, waited));
    else if (!live_held) fail($sformatf("%s: a live load was taken on the kept ready", name));
    else $display("directed %s: completed %0d cycles after the kill", name, waited);

    p_kept_alone = 0;
    p_l1_ready   = 100;
    wait_drain(name);
    // the model applied every lane of the atomic, the array only its first pair
    if (op == OC_MEM_ATOM) smem_ref = smem_l1;
    if (!kept_instr && (op != OC_MEM_ATOM) &&
        (n_lines_seen + n_passes_seen != seen_before + live_count))
      fail($sformatf("%s: a dropped request reached the L1", name));
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    @(posedge clk);
  endtask

  // A shared atomic from port 0 on one word or on distinct banks, optionally
  // killed after a few passes.
  task automatic directed_atomic(string name, oc_atom_e op, int stride_words, int kill_after,
                                 int exp_passes);
    oc_lsu_req_t req;
    int count_before;
    int seen;
    int id;
    count_before    = n_passes_seen;
    first_req_cycle = -1;
    req             = '0;
    req.op          = OC_MEM_ATOM;
    req.atom        = op;
    req.space       = OC_SPACE_SHARED;
    req.cta         = 1;
    req.wslot       = 3;
    req.mask        = '1;
    req.seq         = seq_q[0][3]++;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(512 + 4 * stride_words * lane);
      req.data[lane] = 32'(lane + 1);
      req.cmp[lane]  = 32'($urandom_range(0, 40));
    end
    id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
    req.tag.wslot = 3;
    directed_q.push_back(req);
    if (kill_after > 0) begin
      while (!recs.exists(id)) @(posedge clk);
      recs[id].killed = 1'b1;
      while (n_passes_seen - count_before < kill_after) @(posedge clk);
      lc_all_kill_l[1] <= 1'b1;
    end
    repeat (2) @(posedge clk);
    wait_drain(name);
    lc_all_kill_l <= '0;
    seen = n_passes_seen - count_before;
    if (kill_after > 0) begin
      // the model applied every lane, the array only the passes before the kill
      smem_ref = smem_l1;
      if (seen >= exp_passes || seen < kill_after)
        fail($sformatf("%s: %0d passes after a kill", name, seen));
      else $display("directed %s: %0d of %0d passes before the abort", name, seen, exp_passes);
    end else begin
      if (seen != exp_passes)
        fail($sformatf("%s: %0d passes, expected %0d", name, seen, exp_passes));
      else
        $display(
            "directed %s: %0d passes in %0d cycles",
            name,
            seen,
            last_req_cycle - first_req_cycle + 1
        );
    end
  endtask

  // A global atomic from port 0. The knobs set before the call choose the
  // answers of its exclusive accesses; a kill follows the given number of
  // exclusive reads. Memory is taken from the stand-in afterwards when the
  // sequence was cut short, because the model applied every lane.
  task automatic directed_gatom(string name, oc_atom_e op, int stride_words, int start,
                                int kill_after_reads, int exp_reads, int exp_writes, bit cut_short);
    oc_lsu_req_t req;
    int reads_before;
    int writes_before;
    int id;
    longint started;
    reads_before  = n_excl_reads;
    writes_before = n_excl_writes;
    req           = '0;
    req.op        = OC_MEM_ATOM;
    req.atom      = op;
    req.space     = OC_SPACE_G0;
    req.cta       = 2;
    req.wslot     = 5;
    req.mask      = '1;
    req.seq       = seq_q[0][5]++;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(start + 4 * stride_words * lane);
      req.data[lane] = 32'(lane + 1);
      req.cmp[lane]  = 32'(lane);
    end
    id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
    req.tag.wslot = 5;
    started = cycle;
    directed_q.push_back(req);
    if (kill_after_reads > 0) begin
      while (!recs.exists(id)) @(posedge clk);
      recs[id].killed = 1'b1;
      while (n_excl_reads - reads_before < kill_after_reads) @(posedge clk);
      lc_all_kill_l[2] <= 1'b1;
    end
    repeat (2) @(posedge clk);
    wait_drain(name);
    lc_all_kill_l <= '0;
    repeat (5) @(posedge clk);
    if (exp_faults.size() != 0) fail($sformatf("%s: expected fault not reported", name));
    if (n_excl_reads - reads_before != exp_reads || n_excl_writes - writes_before != exp_writes)
      fail($sformatf(
           "%s: %0d exclusive reads and %0d writes, expected %0d and %0d",
           name,
           n_excl_reads - reads_before,
           n_excl_writes - writes_before,
           exp_reads,
           exp_writes
           ));
    else
      $display(
          "directed %s: %0d exclusive reads, %0d writes, %0d cycles",
          name,
          n_excl_reads - reads_before,
          n_excl_writes - writes_before,
          cycle - started
      );
    if (cut_short) begin
      gmem_ref.delete();
      foreach (gmem_l1[addr]) gmem_ref[addr] = gmem_l1[addr];
    end
  endtask

  // ==========================================================================
  // Global atomics under a kill
  // ==========================================================================

  function automatic oc_lsu_req_t gatom_req(int cta, int wslot, oc_atom_e op, int start,
                                            int stride_words, output int id);
    oc_lsu_req_t req;
    req       = '0;
    req.op    = OC_MEM_ATOM;
    req.atom  = op;
    req.space = OC_SPACE_G0;
    req.cta   = oc_cta_t'(cta);
    req.wslot = oc_wslot_t'(wslot);
    req.mask  = '1;
    req.seq   = seq_q[0][wslot]++;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(start + 4 * stride_words * lane);
      req.data[lane] = 32'(lane + 7);
      req.cmp[lane]  = 32'(lane);
    end
    id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
    req.tag.wslot = oc_wslot_t'(wslot);
    return req;
  endfunction

  // The model applied every lane of a killed atomic; its words keep what the
  // stand-in holds.
  function automatic void gatom_forget(instr_c r);
    for (int lane = 0; lane < OC_LANES; lane++) begin
      longint unsigned word_addr;
      if (!r.req.mask[lane]) continue;
      word_addr = (win_base[r.req.cta][0] + longint'(r.eff[lane])) >> 2;
      gmem_ref[word_addr] = l1_read(word_addr);
    end
  endfunction

  // The L1 port is held low while the sequencer waits with its exclusive
  // read, or with its write after the read was answered, and the CTA is
  // killed. The access must not be sent and no lane may return data.
  task automatic gatom_kill_port_held(string name, bit at_write);
    int id;
    int reads_before;
    int writes_before;
    int exp_reads;
    bit waited;
    reads_before  = n_excl_reads;
    writes_before = n_excl_writes;
    exp_reads     = at_write ? 1 : 0;
    p_l1_ready    = at_write ? 100 : 0;
    directed_q.push_back(gatom_req(2, 6, OC_ATOM_ADD, 5120, 1, id));
    while (!recs.exists(id)) @(posedge clk);
    recs[id].killed = 1'b1;
    if (at_write) begin
      while (n_excl_reads == reads_before) @(posedge clk);
      p_l1_ready = 0;
    end
    while (!u_dut.at_l1q_req_valid) @(posedge clk);
    repeat (6) @(posedge clk);
    waited = u_dut.at_l1q_req_valid && !l1_lsu_req_ready_m1;
    lc_all_kill_l[2] <= 1'b1;
    repeat (6) @(posedge clk);
    p_l1_ready = 100;
    wait_drain(name);
    lc_all_kill_l <= '0;
    repeat (5) @(posedge clk);
    if (!waited) fail($sformatf("%s: the exclusive access did not wait at the kill", name));
    if (n_excl_reads - reads_before != exp_reads || n_excl_writes - writes_before != 0)
      fail($sformatf(
           "%s: %0d exclusive reads and %0d writes, expected %0d and 0",
           name,
           n_excl_reads - reads_before,
           n_excl_writes - writes_before,
           exp_reads
           ));
    else if (recs[id].returned != 0)
      fail($sformatf("%s: lanes %h returned data", name, recs[id].returned));
    else $display("directed %s: no exclusive access after the kill", name);
    if (exp_faults.size() != 0) fail($sformatf("%s: expected fault not reported", name));
    gatom_forget(recs[id]);
  endtask

  // A live CTA's atomic keeps the sequencer busy with retries, the given
  // number of live atomics wait behind it, and then another CTA's atomic,
  // which is killed. The killed one must finish without an exclusive access
  // and before the first live sequence ends.
  task automatic gatom_kill_waiting(string name, int ahead);
    int live_id;
    int dead_id;
    int other_id;
    int reads_before;
    int writes_before;
    longint kill_at;
    longint dead_done;
    reads_before    = n_excl_reads;
    writes_before   = n_excl_writes;
    p_l1_ready      = 100;
    force_excl_fail = 6;
    directed_q.push_back(gatom_req(0, 7, OC_ATOM_ADD, 6144, 0, live_id));
    for (int i = 0; i < ahead; i++)
      directed_q.push_back(gatom_req(2 * i + 1, 9 + i, OC_ATOM_MAX, 8192 + 256 * i, 1, other_id));
    directed_q.push_back(gatom_req(2, 8, OC_ATOM_XOR, 7168, 1, dead_id));
    while (!recs.exists(dead_id)) @(posedge clk);
    recs[dead_id].killed = 1'b1;
    repeat (20) @(posedge clk);
    if (recs[live_id].last_seen) fail($sformatf("%s: the live sequence ended too early", name));
    lc_all_kill_l[2] <= 1'b1;
    kill_at = cycle;
    while (!recs[dead_id].last_seen && !recs[live_id].last_seen) @(posedge clk);
    dead_done = cycle;
    if (!recs[dead_id].last_seen || recs[live_id].last_seen)
      fail($sformatf("%s: the killed atomic waited for the live sequence", name));
    wait_drain(name);
    lc_all_kill_l <= '0;
    repeat (5) @(posedge clk);
    if (n_excl_reads - reads_before != 7 + ahead || n_excl_writes - writes_before != 7 + ahead)
      fail($sformatf(
           "%s: %0d exclusive reads and %0d writes, expected %0d and %0d",
           name,
           n_excl_reads - reads_before,
           n_excl_writes - writes_before,
           7 + ahead,
           7 + ahead
           ));
    else if (recs[dead_id].returned != 0)
      fail($sformatf("%s: lanes %h of the killed atomic returned data", name, recs[dead_id].returned
           ));
    else
      $display(
          "directed %s: killed atomic done %0d cycles after its kill", name, dead_done - kill_at
      );
    if (exp_faults.size() != 0) fail($sformatf("%s: expected fault not reported", name));
    gatom_forget(recs[dead_id]);
  endtask

  function automatic oc_lsu_req_t load_req(int cta, int wslot, int start, output int id);
    oc_lsu_req_t req;
    req       = '0;
    req.op    = OC_MEM_LOAD;
    req.space = OC_SPACE_G0;
    req.cta   = oc_cta_t'(cta);
    req.wslot = oc_wslot_t'(wslot);
    req.mask  = '1;
    req.seq   = seq_q[0][wslot]++;
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(start + 4 * lane);
    id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
    req.tag.wslot = oc_wslot_t'(wslot);
    return req;
  endfunction

  // A second global atomic waits for the sequencer without holding the
  // stream: a load to another line enters the L1 while the first atomic
  // still retries, and a load to the second atomic's line returns its result.
  task automatic gatom_queue_pass(string name);
    int first_id;
    int second_id;
    int other_id;
    int same_id;
    bit other_early;
    p_l1_ready      = 100;
    force_excl_fail = 4;
    directed_q.push_back(gatom_req(0, 7, OC_ATOM_ADD, 6144, 0, first_id));
    directed_q.push_back(gatom_req(1, 9, OC_ATOM_ADD, 8192, 1, second_id));
    directed_q.push_back(load_req(3, 10, 2048, other_id));
    directed_q.push_back(load_req(1, 11, 8192, same_id));
    while (!recs.exists(first_id)) @(posedge clk);
    other_early = 1'b0;
    while (!recs[first_id].last_seen) begin
      if (recs.exists(other_id) && recs[other_id].lines.num() == 0) other_early = 1'b1;
      @(posedge clk);
    end
    wait_drain(name);
    repeat (5) @(posedge clk);
    if (!other_early)
      fail($sformatf("%s: a load to another line waited for the first atomic", name));
    else $display("directed %s: a load passed the waiting atomic", name);
  endtask

  // The recorded warp's atomic, older than the recorded fault, is killed
  // after its first exclusive read. It must still retry up to ATOM_RETRY and
  // fault with ATOMIC, because that fault replaces the record.
  task automatic gatom_kill_older(string name);
    oc_lsu_req_t req;
    int id;
    int reads_before;
    int writes_before;
    reads_before        = n_excl_reads;
    writes_before       = n_excl_writes;
    p_l1_ready          = 100;
    lc_lsu_atom_retry_l = 8'd2;
    force_excl_fail     = 3;
    req                 = gatom_req(2, 6, OC_ATOM_ADD, 9216, 0, id);
    directed_q.push_back(req);

    // kill with a record two instructions younger
    while (n_excl_reads == reads_before) @(posedge clk);
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_rec_l[2].seq    <= req.seq + 8'd2;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;

    repeat (2) @(posedge clk);
    wait_drain(name);
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    lc_lsu_atom_retry_l = 8'd16;
    repeat (5) @(posedge clk);
    if (n_excl_reads - reads_before != 3 || n_excl_writes - writes_before != 3)
      fail($sformatf(
           "%s: %0d exclusive reads and %0d writes, expected 3 and 3",
           name,
           n_excl_reads - reads_before,
           n_excl_writes - writes_before
           ));
    else if (exp_faults.size() != 0) fail($sformatf("%s: ATOMIC fault not reported", name));
    else $display("directed %s: sequence ran to its ATOMIC fault after the kill", name);
    gatom_forget(recs[id]);
  endtask

  // A live CTA's atomic retries while two atomics of the recorded warp wait
  // in the queue, one older and one younger than the recorded fault. At the
  // kill the younger one must return at once without access, and the older
  // one must keep its place and run its sequence after the live one.
  task automatic gatom_kill_queue_older(string name);
    oc_lsu_req_t older;
    oc_lsu_req_t younger;
    int live_id;
    int older_id;
    int younger_id;
    int reads_before;
    int writes_before;
    reads_before    = n_excl_reads;
    writes_before   = n_excl_writes;
    p_l1_ready      = 100;
    force_excl_fail = 6;
    directed_q.push_back(gatom_req(0, 7, OC_ATOM_ADD, 6144, 0, live_id));
    older = gatom_req(2, 6, OC_ATOM_MAX, 10240, 1, older_id);
    directed_q.push_back(older);

    // the recorded fault takes the sequence number between the two
    seq_q[0][6]++;
    younger = gatom_req(2, 6, OC_ATOM_XOR, 11264, 1, younger_id);
    directed_q.push_back(younger);
    while (!recs.exists(younger_id)) @(posedge clk);
    recs[younger_id].killed = 1'b1;
    repeat (20) @(posedge clk);
    if (recs[live_id].last_seen) fail($sformatf("%s: the live sequence ended too early", name));
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_rec_l[2].seq    <= older.seq + 8'd1;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;

    while (!recs[younger_id].last_seen && !recs[live_id].last_seen) @(posedge clk);
    if (!recs[younger_id].last_seen || recs[live_id].last_seen)
      fail($sformatf("%s: the younger atomic waited for the live sequence", name));
    if (recs[older_id].last_seen)
      fail($sformatf("%s: the older atomic returned before its sequence", name));
    wait_drain(name);
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    repeat (5) @(posedge clk);
    if (n_excl_reads - reads_before != 8 || n_excl_writes - writes_before != 8)
      fail($sformatf(
           "%s: %0d exclusive reads and %0d writes, expected 8 and 8",
           name,
           n_excl_reads - reads_before,
           n_excl_writes - writes_before
           ));
    else if (recs[younger_id].returned != 0)
      fail($sformatf(
           "%s: lanes %h of the younger atomic returned data", name, recs[younger_id].returned));
    else $display("directed %s: the older atomic ran its sequence after the kill", name);
    if (exp_faults.size() != 0) fail($sformatf("%s: expected fault not reported", name));
    gatom_forget(recs[younger_id]);
  endtask

  // The recorded warp's atomic, older than the recorded fault, waits in the
  // coalescer behind a full queue when its CTA is killed. It must stay and
  // run its sequence after the live ones.
  task automatic gatom_kill_coalesce_older(string name);
    oc_lsu_req_t older;
    int live_id;
    int other_id;
    int older_id;
    int reads_before;
    int writes_before;
    int waited;
    reads_before    = n_excl_reads;
    writes_before   = n_excl_writes;
    p_l1_ready      = 100;
    force_excl_fail = 6;
    directed_q.push_back(gatom_req(0, 7, OC_ATOM_ADD, 6144, 0, live_id));
    for (int i = 0; i < 2; i++)
      directed_q.push_back(gatom_req(2 * i + 1, 9 + i, OC_ATOM_MAX, 8192 + 256 * i, 1, other_id));
    older = gatom_req(2, 6, OC_ATOM_MIN, 13312, 1, older_id);
    directed_q.push_back(older);

    // kill once the older atomic waits in the coalescer
    waited = 0;
    while (!(u_dut.u_coalesce.valid_m3_q && (u_dut.u_coalesce.instr_m3_q.id.cta == 2)) &&
           waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail($sformatf("%s: the older atomic never reached the coalescer", name));
    repeat (4) @(posedge clk);
    if (recs[live_id].last_seen) fail($sformatf("%s: the live sequence ended too early", name));
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd6});
    lc_all_rec_l[2].seq    <= older.seq + 8'd1;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;

    wait_drain(name);
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    repeat (5) @(posedge clk);
    if (n_excl_reads - reads_before != 10 || n_excl_writes - writes_before != 10)
      fail($sformatf(
           "%s: %0d exclusive reads and %0d writes, expected 10 and 10",
           name,
           n_excl_reads - reads_before,
           n_excl_writes - writes_before
           ));
    else $display("directed %s: the older atomic left the coalescer for its sequence", name);
    if (exp_faults.size() != 0) fail($sformatf("%s: expected fault not reported", name));
  endtask

  // Store-done events of one warp pile up while another warp's entered
  // events hold the port: 24 single-line stores answered in a burst while
  // a stream of shared loads of another warp retires one per cycle.
  task automatic event_contention_phase();
    string name = "event contention";
    oc_lsu_req_t req;
    p_l1_ready  = 100;
    p_sc_ready  = 100;
    p_err       = 0;
    write_delay = 150;
    for (int i = 0; i < 224; i++) begin
      req       = '0;
      req.cta   = 0;
      req.wslot = (i < 24) ? 4'd0 : 4'd1;
      req.seq   = seq_q[0][req.wslot]++;
      req.mask  = '1;
      if (i < 24) begin
        req.op    = OC_MEM_STORE;
        req.space = OC_SPACE_G0;
        for (int lane = 0; lane < OC_LANES; lane++) begin
          req.addr[lane] = 32'(128 * i + 4 * lane);
          req.data[lane] = $urandom;
        end
      end else begin
        req.op    = OC_MEM_LOAD;
        req.space = OC_SPACE_SHARED;
        for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(4 * lane);
      end
      {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(next_id++);
      req.tag.wslot = req.wslot;
      directed_q.push_back(req);
    end
    repeat (2) @(posedge clk);
    wait_drain(name);
    write_delay = 0;
    $display("event contention: most store credits in use %0d", max_credit);
  endtask

  // Back-to-back conflict-free instructions from every port with the L1
  // always ready: one pass or line per cycle.
  task automatic stream_phase(int kind, int count);
    string name = $sformatf("stream %0d", kind);
    int requests_before;
    int requests;
    longint span;
    mode            = "stream";
    stream_kind     = kind;
    p_issue         = 100;
    p_l1_ready      = 100;
    p_sc_ready      = 100;
    p_err           = 0;
    first_req_cycle = -1;
    last_req_cycle  = -1;
    requests_before = n_passes_seen + n_lines_seen;
    stim_left       = count;
    stim_on         = 1'b1;
    while (stim_left > 0) @(posedge clk);
    stim_on = 1'b0;
    repeat (2) @(posedge clk);
    wait_drain(name);
    requests = n_passes_seen + n_lines_seen - requests_before;
    span     = last_req_cycle - first_req_cycle + 1;
    $display("stream kind %0d: %0d instructions, %0d L1 requests in %0d cycles", kind, count,
             requests, span);
    if (requests != ((kind == 2) ? 2 * count : count))
      fail($sformatf("stream kind %0d: %0d requests", kind, requests));
    if (span != longint'(requests))
      fail($sformatf("stream kind %0d: requests not back to back", kind));
    mode = "random";
  endtask

  // Port 0 takes no return for hold_cycles while ports 1 to 3 stream global
  // lines. Port 0 may hold exactly its credits of loads and no more, the
  // other ports must keep one return a cycle between them with no long gap,
  // and port 0 must get every load after release, in the order in which
  // their last lines were answered.
  task automatic held_port_phase(int hold_cycles, int held_loads);
    localparam int unsigned CREDITS = oc_lsu_pkg::oc_lsu_live_credits(
        OC_LDT_ENTRIES / NUM_SUBCORES
    );
    localparam int GAP_BOUND = 64;
    oc_lsu_req_t req;
    int free_returns;
    int worst_gap;
    mode        = "stream";
    stream_kind = 1;
    p_issue     = 100;
    p_l1_ready  = 100;
    p_sc_ready  = 100;
    p_err       = 0;
    max_delay   = 8;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      hold_returns[sc]   = 0;
      hold_accepts[sc]   = 0;
      return_gap[sc]     = 0;
      max_return_gap[sc] = 0;
    end
    held_answered.delete();
    held_returned.delete();

    // ---- loads of one to eight lines for the held port ----
    for (int i = 0; i < held_loads; i++) begin
      int stride_words = 1 << $urandom_range(0, 3);
      req       = '0;
      req.op    = OC_MEM_LOAD;
      req.space = OC_SPACE_G0;
      req.cta   = 0;
      req.wslot = 3;
      req.mask  = '1;
      req.seq   = seq_q[0][3]++;
      for (int lane = 0; lane < OC_LANES; lane++)
      req.addr[lane] = 32'(128 * $urandom_range(0, 7) + 4 * stride_words * lane);
      {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(next_id++);
      req.tag.wslot = 3;
      directed_q.push_back(req);
    end

    active_ports = 4'b1110;
    held_ports   = 4'b0001;
    hold_track   = 1'b1;
    stim_left    = 1 << 30;
    stim_on      = 1'b1;
    begin
      int wait_cycles = 0;
      while (loads_open[0] < CREDITS && wait_cycles < 2000) begin
        @(posedge clk);
        wait_cycles++;
      end
    end
    if (loads_open[0] != CREDITS)
      fail($sformatf("held port: %0d loads accepted, expected %0d", loads_open[0], CREDITS));
    repeat (100) @(posedge clk);
    hold_watch = 1'b1;
    repeat (hold_cycles) @(posedge clk);
    hold_watch = 1'b0;
    stim_on    = 1'b0;
    stim_left  = 0;
    held_ports = '0;
    wait_drain("held port");
    hold_track = 1'b0;

    // ---- other ports: full rate, bounded wait ----
    free_returns = 0;
    worst_gap    = 0;
    for (int sc = 1; sc < NUM_SUBCORES; sc++) begin
      free_returns += hold_returns[sc];
      if (max_return_gap[sc] > worst_gap) worst_gap = max_return_gap[sc];
    end
    $display("held port: %0d cycles, ports 1-3 took %0d returns (%0d %0d %0d), longest gap %0d",
             hold_cycles, free_returns, hold_returns[1], hold_returns[2], hold_returns[3],
             worst_gap);
    if (free_returns < hold_cycles * 95 / 100)
      fail($sformatf(
           "held port: ports 1-3 took %0d returns in %0d cycles", free_returns, hold_cycles));
    if (worst_gap > GAP_BOUND)
      fail($sformatf("held port: a port with loads waited %0d cycles for a return", worst_gap));

    // ---- held port: its credits, then every load once ----
    if (hold_accepts[0] != 0)
      fail($sformatf("held port: %0d loads accepted while its credits were used", hold_accepts[0]));
    if (held_returned.size() != held_loads)
      fail($sformatf("held port: %0d of %0d loads returned", held_returned.size(), held_loads));
    if (held_answered.size() != held_loads)
      fail($sformatf("held port: %0d of %0d loads answered", held_answered.size(), held_loads));
    held_returned.sort();
    held_answered.sort();
    if (held_returned != held_answered)
      fail("held port: the returned loads are not the answered ones");
    $display("held port: %0d loads returned after release, %0d held at the port",
             held_returned.size(), held_loads - CREDITS);
    $display("held port: %0d returns of ports 1-3 timed from their last line, longest %0d cycles",
             latency_checked, latency_worst);
    if (latency_checked == 0) fail("held port: no return of ports 1-3 was timed");

    mode         = "random";
    active_ports = '1;
  endtask

  // Port 0's credits are all held by live loads in long misses while the
  // port takes every return. A killed CTA's global atomic and load then come
  // to the port. Each must be taken on the credits kept for killed work and
  // return within the bound, long before the live loads are answered. A
  // global load of the recorded warp that is older than the recorded fault
  // follows them. It takes a credit and a load-table entry kept for killed
  // work, so its line must reach the L1 before any live load returns.
  task automatic kill_no_credit_phase();
    localparam int unsigned CREDITS = oc_lsu_pkg::oc_lsu_live_credits(
        OC_LDT_ENTRIES / NUM_SUBCORES
    );
    localparam int ACCEPT_BOUND = 4;
    localparam int RETURN_BOUND = 8;
    int dead_ids[2];
    int live_ids[$];
    int kept_id;
    oc_lsu_req_t kept_req;
    int waited;
    longint kill_at;
    stim_on    = 1'b0;
    p_l1_ready = 100;
    p_sc_ready = 100;
    p_err      = 0;
    min_delay  = 300;
    max_delay  = 400;

    for (int i = 0; i < int'(CREDITS); i++) begin
      int id;
      directed_q.push_back(load_req(0, 3, 8192 + 128 * i, id));
      live_ids.push_back(id);
    end
    waited = 0;
    while (loads_open[0] < int'(CREDITS) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (loads_open[0] != int'(CREDITS))
      fail($sformatf(
           "kill without credit: %0d live loads accepted, expected %0d", loads_open[0], CREDITS));

    // ---- kill, then the killed CTA's atomic and load and the kept load ----
    kept_req = load_req(2, 7, 12288 + 256, kept_id);
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd7});
    lc_all_rec_l[2].seq    <= kept_req.seq + 8'd1;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;
    @(posedge clk);
    kill_at = cycle;
    directed_q.push_back(gatom_req(2, 6, OC_ATOM_ADD, 12288, 1, dead_ids[0]));
    directed_q.push_back(load_req(2, 6, 12288 + 128, dead_ids[1]));
    directed_q.push_back(kept_req);
    foreach (dead_ids[i]) drop_ids[dead_ids[i]] = 1'b1;
    waited = 0;
    while (!(last_return_cycle.exists(
        dead_ids[0]
    ) && last_return_cycle.exists(
        dead_ids[1]
    )) && waited < 250) begin
      @(posedge clk);
      waited++;
    end

    foreach (dead_ids[i]) begin
      string kind = (i == 0) ? "atomic" : "load";
      if (!accept_cycle.exists(dead_ids[i]) || !last_return_cycle.exists(dead_ids[i])) begin
        fail($sformatf("kill without credit: the killed %s did not return", kind));
        continue;
      end
      $display(
          "kill without credit: killed %s taken %0d cycles after the kill, returned %0d cycles after it was taken",
          kind, accept_cycle[dead_ids[i]] - kill_at,
          last_return_cycle[dead_ids[i]] - accept_cycle[dead_ids[i]]);
      if (accept_cycle[dead_ids[i]] - kill_at > longint'(ACCEPT_BOUND + 2 * i))
        fail($sformatf("kill without credit: the killed %s waited at its port", kind));
      if (last_return_cycle[dead_ids[i]] - accept_cycle[dead_ids[i]] > longint'(RETURN_BOUND))
        fail($sformatf("kill without credit: the killed %s returned late", kind));
    end
    foreach (live_ids[i]) begin
      if (last_return_cycle.exists(live_ids[i]))
        fail("kill without credit: a live load returned before the killed instructions");
    end
    if (!accept_cycle.exists(kept_id) || !recs.exists(kept_id) || (recs[kept_id].lines.num() != 0))
      fail("kill without credit: the kept load's line waited for a live credit");
    else
      $display(
          "kill without credit: kept load taken %0d cycles after the kill, line sent",
          accept_cycle[kept_id] - kill_at
      );

    min_delay = 1;
    wait_drain("kill without credit");
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    repeat (5) @(posedge clk);
    max_delay = 30;
  endtask

  // Live stores of CTA 0 hold every store credit of port 0 while their write
  // responses are late. A global store of the recorded warp of killed CTA 2,
  // older than the recorded fault, then arrives at the same port. It takes a
  // store credit kept for killed work, so its line must reach the L1 before
  // any live store has its write response.
  task automatic kill_store_credit_phase();
    localparam int CREDITS = int'(oc_lsu_pkg::LSU_STORE_CREDITS);
    localparam int WRITE_DELAY = 400;
    localparam int SEND_BOUND = 40;
    oc_lsu_req_t req;
    int kept_id;
    int waited;
    int live_done;
    longint kill_at;
    stim_on     = 1'b0;
    p_l1_ready  = 100;
    p_sc_ready  = 100;
    p_err       = 0;
    write_delay = WRITE_DELAY;

    // ---- live stores on every store credit of port 0 ----
    for (int i = 0; i < CREDITS; i++) begin
      req       = '0;
      req.op    = OC_MEM_STORE;
      req.space = OC_SPACE_G0;
      req.cta   = 0;
      req.wslot = 3;
      req.seq   = seq_q[0][3]++;
      req.mask  = '1;
      for (int lane = 0; lane < OC_LANES; lane++) begin
        req.addr[lane] = 32'(128 * i + 4 * lane);
        req.data[lane] = $urandom;
      end
      {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(next_id++);
      req.tag.wslot = 3;
      directed_q.push_back(req);
    end
    waited = 0;
    while (int'(u_dut.u_wrtrack.credit_q[0]) < CREDITS && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (int'(u_dut.u_wrtrack.credit_q[0]) != CREDITS)
      fail($sformatf(
           "kill store credit: %0d live stores hold credits, expected %0d",
           int'(u_dut.u_wrtrack.credit_q[0]),
           CREDITS
           ));
    live_done = exp_store_done[0][3];

    // ---- kill, then the kept store ----
    req       = '0;
    req.op    = OC_MEM_STORE;
    req.space = OC_SPACE_G0;
    req.cta   = 2;
    req.wslot = 7;
    req.seq   = seq_q[0][7]++;
    req.mask  = '1;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      req.addr[lane] = 32'(8192 + 4 * lane);
      req.data[lane] = $urandom;
    end
    kept_id = next_id++;
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(kept_id);
    req.tag.wslot = 7;
    lc_all_rec_l[2].warp   <= OC_WARP_W'({2'd0, 4'd7});
    lc_all_rec_l[2].seq    <= req.seq + 8'd1;
    lc_all_rec_l[2].by_seq <= 1'b1;
    lc_all_kill_l[2]       <= 1'b1;
    @(posedge clk);
    kill_at = cycle;
    directed_q.push_back(req);
    waited = 0;
    while (!(recs.exists(
        kept_id
    ) && recs[kept_id].lines.num() == 0) && waited < SEND_BOUND) begin
      @(posedge clk);
      waited++;
    end
    if (!recs.exists(kept_id) || recs[kept_id].lines.num() != 0)
      fail("kill store credit: the kept store waited for the write responses of live stores");
    else if (exp_store_done[0][3] != live_done)
      fail("kill store credit: a live store had its write response first");
    else
      $display(
          "kill store credit: kept store line sent %0d cycles after the kill", cycle - kill_at
      );

    write_delay = 0;
    wait_drain("kill store credit");
    lc_all_kill_l          <= '0;
    lc_all_rec_l[2].by_seq <= 1'b0;
    repeat (5) @(posedge clk);
  endtask

  // Two killed CTAs' loads wait behind a held return port. The load of CTA 2
  // completes after CTA 2 is killed, in a higher load-table row than a load
  // of CTA 1 that was accepted after that kill and completes first. CTA 1 is
  // killed last, so CTA 2's load became ready first and must return first.
  task automatic kill_order_phase();
    int fill_ids[2];
    int older_id;
    int younger_id;
    int waited;
    stim_on       = 1'b0;
    p_l1_ready    = 100;
    p_sc_ready    = 100;
    p_err         = 0;
    held_ports[0] = 1'b1;

    // two live loads fill the held port's return queue
    for (int i = 0; i < 2; i++) begin
      directed_q.push_back(load_req(0, 1, 512 + 128 * i, fill_ids[i]));
      delay_ids[fill_ids[i]] = 4;
    end
    directed_q.push_back(load_req(2, 5, 1024, older_id));
    delay_ids[older_id] = 120;
    waited = 0;
    while (!(last_return_cycle.exists(
        fill_ids[1]
    ) || (u_dut.u_return.out_count[0] == 2)) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    lc_all_kill_l[2] <= 1'b1;
    @(posedge clk);

    // CTA 1's load takes a lower row and completes before CTA 2's
    directed_q.push_back(load_req(1, 4, 1536, younger_id));
    delay_ids[younger_id] = 4;
    waited = 0;
    while (!(recs.exists(
        older_id
    ) && recs[older_id].answered == recs[older_id].line_count) && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    lc_all_kill_l[1] <= 1'b1;
    repeat (8) @(posedge clk);
    held_ports[0] = 1'b0;

    wait_drain("kill order");
    if (!last_return_cycle.exists(older_id) || !last_return_cycle.exists(younger_id))
      fail("kill order: a killed load did not return");
    else if (last_return_cycle[older_id] > last_return_cycle[younger_id])
      fail("kill order: the load that became ready later returned first");
    else
      $display(
          "kill order: killed loads returned in the order they became ready, rows %0d and %0d",
          ldt_row[older_id],
          ldt_row[younger_id]
      );
    lc_all_kill_l <= '0;
    delay_ids.delete();
    repeat (5) @(posedge clk);
  endtask

  function automatic int answered_loads(int ids[$]);
    int answered = 0;
    foreach (ids[i]) begin
      if (recs.exists(ids[i]) && (recs[ids[i]].answered == recs[ids[i]].line_count)) answered++;
    end
    return answered;
  endfunction

  // Port 0 holds its return ready low while loads of CTA 2 take every live
  // credit and complete, so their returns wait behind the held port. CTA 2 is
  // killed, loads that the kill drops take the killed-instruction credits, and
  // the port opens. Every return must then reach the port within four cycles
  // plus one for each other credit of the sub-core.
  task automatic kill_backlog_phase();
    localparam int unsigned SLICE = OC_LDT_ENTRIES / NUM_SUBCORES;
    localparam int unsigned LIVE_MAX = oc_lsu_pkg::oc_lsu_live_credits(SLICE);
    localparam int BOUND = 4 + int'(LIVE_MAX + oc_lsu_pkg::LSU_KILL_CREDITS) - 1;
    int ids[$];
    int live = 0;
    int waited;
    int worst;
    longint open_at;
    stim_on       = 1'b0;
    p_l1_ready    = 100;
    p_sc_ready    = 100;
    p_err         = 0;
    min_delay     = 1;
    max_delay     = 8;
    held_ports    = '0;
    held_ports[0] = 1'b1;

    // ---- live loads on every live credit ----
    while (u_dut.ret_arb_credit_ok_m0[0] && live < int'(SLICE)) begin
      int id;
      directed_q.push_back(load_req(2, live % 8, 128 * live, id));
      ids.push_back(id);
      live++;
      waited = 0;
      while (!accept_cycle.exists(
          id
      ) && waited < 50) begin
        @(posedge clk);
        waited++;
      end
      @(posedge clk);
    end
    waited = 0;
    while (answered_loads(
        ids
    ) < live && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (answered_loads(ids) != live)
      fail($sformatf(
           "kill backlog: %0d of %0d loads answered behind the held port", answered_loads(ids), live
           ));

    // ---- kill, then dropped loads on the killed-instruction credits ----
    lc_all_kill_l[2] <= 1'b1;
    @(posedge clk);
    for (int i = 0; i < int'(oc_lsu_pkg::LSU_KILL_CREDITS); i++) begin
      int id;
      directed_q.push_back(load_req(2, 7, 8192 + 128 * i, id));
      drop_ids[id] = 1'b1;
      ids.push_back(id);
    end
    waited = 0;
    while (!accept_cycle.exists(
        ids[$]
    ) && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (!accept_cycle.exists(ids[$])) fail("kill backlog: a dropped load was not taken");
    repeat (20) @(posedge clk);

    // ---- open the port ----
    held_ports = '0;
    open_at    = cycle;
    waited     = 0;
    while (waited < 500) begin
      bit all_back = 1'b1;
      foreach (ids[i]) all_back &= last_return_cycle.exists(ids[i]);
      if (all_back) break;
      @(posedge clk);
      waited++;
    end
    worst = 0;
    foreach (ids[i]) begin
      if (!last_return_cycle.exists(ids[i])) begin
        fail($sformatf("kill backlog: id %0d did not return", ids[i]));
      end else if (int'(last_return_cycle[ids[i]] - open_at) > worst) begin
        worst = int'(last_return_cycle[ids[i]] - open_at);
      end
    end
    $display(
        "kill backlog: %0d live and %0d dropped loads of a killed CTA returned within %0d cycles of the port opening, bound %0d",
        live, oc_lsu_pkg::LSU_KILL_CREDITS, worst, BOUND);
    if (worst > BOUND)
      fail($sformatf("kill backlog: a return took %0d cycles, bound %0d", worst, BOUND));

    wait_drain("kill backlog");
    lc_all_kill_l <= '0;
    repeat (5) @(posedge clk);
    max_delay = 30;
  endtask

  // A killed load waits in the port drop register while the other ports
  // stream live shared loads at full rate. No request is accepted behind it,
  // so it must leave within a few cycles of the L1 taking requests again.
  task automatic kill_port_stream_phase();
    localparam int LEAVE_BOUND = 12;
    oc_lsu_req_t req;
    int          id;
    int          dead_id;
    int          waited;
    longint      release_at;
    stim_on    = 1'b0;
    p_sc_ready = 100;
    p_err      = 0;
    p_l1_ready = 0;

    // ---- live shared loads of port 0 fill the stream up to the skid ----
    waited     = 0;
    while (!u_dut.u_arb.skid_valid_q && waited < 10) begin
      req       = '0;
      req.op    = OC_MEM_LOAD;
      req.space = OC_SPACE_SHARED;
      req.cta   = 0;
      req.wslot = 2;
      req.mask  = '1;
      req.seq   = seq_q[0][2]++;
      for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(4 * lane);
      id = next_id++;
      {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(id);
      req.tag.wslot = 2;
      directed_q.push_back(req);
      repeat (3) @(posedge clk);
      while (!accept_cycle.exists(
          id
      ) && waited < 10) begin
        @(posedge clk);
        waited++;
      end
    end
    if (!u_dut.u_arb.skid_valid_q) fail("kill beside a stream: the skid never filled");

    // ---- the other ports wait with their stream behind the full skid ----
    mode         = "stream";
    stream_kind  = 0;
    stream_cta   = 1;
    p_issue      = 100;
    active_ports = 4'b1110;
    stim_left    = 200;
    stim_on      = 1'b1;

    // ---- the killed load goes to the drop register as the L1 opens ----
    // The L1 takes requests again from the cycle after the drop register
    // is loaded, so every later cycle has a stream event to compete with.
    lc_all_kill_l[2] <= 1'b1;
    @(posedge clk);
    directed_q.push_back(load_req(2, 6, 12288, dead_id));
    drop_ids[dead_id] = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(sc_lsu_req_valid_c[0] && (sc_lsu_req_c[0].cta == 2)) && waited < 20);
    p_l1_ready = 100;
    @(posedge clk);
    #1;
    if (!u_dut.u_arb.port_valid_q) fail("kill beside a stream: the drop register never took it");
    release_at = cycle;
    waited     = 0;
    while (u_dut.u_arb.port_valid_q && waited < 400) begin
      @(posedge clk);
      #1;
      waited++;
    end
    $display("kill beside a stream: the drop register emptied %0d cycles after it was loaded",
             cycle - release_at);
    if (waited > LEAVE_BOUND)
      fail($sformatf("kill beside a stream: the killed load waited %0d cycles", waited));

    while (stim_left > 0) @(posedge clk);
    stim_on = 1'b0;
    repeat (2) @(posedge clk);
    wait_drain("kill beside a stream");
    lc_all_kill_l <= '0;
    mode         = "random";
    stream_cta   = -1;
    active_ports = '1;
    repeat (5) @(posedge clk);
  endtask

  // Drop every expectation of the traffic that a reset cut off. The L1
  // stand-in keeps its memories, so the model continues from them.
  function automatic void clear_state();
    recs.delete();
    l1_order.delete();
    glob_pending.delete();
    smem_pending.delete();
    wr_pending.delete();
    gatom_q.delete();
    atom_pending.delete();
    directed_q.delete();
    exp_faults.delete();
    rsp_hold = null;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      for (int w = 0; w < OC_MAX_WARP_SLOTS; w++) begin
        exp_entered[sc][w]    = 0;
        exp_load_done[sc][w]  = 0;
        exp_store_done[sc][w] = 0;
        may_enter[sc][w]      = 0;
        last_returns[sc][w]   = 0;
        load_dones[sc][w]     = 0;
      end
      loads_open[sc] = 0;
    end
    clear_failed_checks(-1);
    gmem_ref.delete();
    foreach (gmem_l1[addr]) gmem_ref[addr] = gmem_l1[addr];
    smem_ref = smem_l1;
  endfunction

  // Reset in the middle of traffic, then a request in the first cycle after
  // reset, which finds every window unconfigured.
  task automatic reset_phase(int count);
    longint unsigned saved_size[NUM_CTAS][NUM_WIN];
    int unsigned saved_smem[NUM_CTAS];
    oc_lsu_req_t req;

    // Faults still due when reset falls are lost with it, so every earlier
    // fault must have been reported by now.
    if (exp_faults.size() != 0)
      fail($sformatf("%0d expected faults not reported before the reset phase", exp_faults.size()));
    mode       = "random";
    p_issue    = 80;
    p_l1_ready = 60;
    p_sc_ready = 60;
    p_err      = 2;
    max_delay  = 30;
    stim_left  = count;
    stim_on    = 1'b1;
    repeat ($urandom_range(50, 400)) @(posedge clk);
    #2 rst_n = 1'b0;
    stim_on   = 1'b0;
    stim_left = 0;
    repeat (3) @(posedge clk);
    clear_state();
    saved_size = win_size;
    saved_smem = smem_bytes;
    for (int cta = 0; cta < NUM_CTAS; cta++) begin
      for (int win = 0; win < NUM_WIN; win++) win_size[cta][win] = 0;
      smem_bytes[cta] = 0;
    end
    req       = '0;
    req.op    = OC_MEM_LOAD;
    req.space = OC_SPACE_G0;
    req.wslot = 2;
    req.mask  = '1;
    req.seq   = seq_q[0][2]++;
    for (int lane = 0; lane < OC_LANES; lane++) req.addr[lane] = 32'(4 * lane);
    {req.tag.rd_loc, req.tag.rd_hi_loc} = 18'(next_id++);
    req.tag.wslot = 2;
    directed_q.push_back(req);
    @(negedge clk);
    rst_n = 1'b1;
    begin
      int accepted_before = n_accepted;
      repeat (2) @(posedge clk);
      #1;
      if (n_accepted != accepted_before + 1)
        fail("request in the first cycle after reset not accepted");
    end
    wait_drain("reset phase");
    repeat (10) @(posedge clk);
    if (exp_faults.size() != 0) fail("fault of the first request after reset missing");
    else $display("reset phase: first request after reset accepted and faulted");
    win_size   = saved_size;
    smem_bytes = saved_smem;
    program_ctas();
  endtask

  // ---- final memories and summary ----
  task automatic finish_run(int seed);
    foreach (gmem_ref[addr]) begin
      if (l1_read(addr) != gmem_ref[addr]) begin
        fail($sformatf("global word %h: L1 %h, model %h", addr << 2, l1_read(addr), gmem_ref[addr]
             ));
      end
    end
    foreach (gmem_l1[addr]) begin
      if (gmem_l1[addr] != ref_read(addr))
        fail($sformatf("global word %h written unexpectedly", addr << 2));
    end
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
        if (smem_l1[row][bank] != smem_ref[row][bank])
          fail($sformatf("shared row %0d bank %0d differs", row, bank));
      end
    end
    if (exp_faults.size() != 0)
      fail($sformatf("%0d expected faults not reported", exp_faults.size()));

    $display("most store credits in use on one port: %0d", max_credit);
    $display("accepted %0d, faults %0d, lines %0d, passes %0d, fill errors %0d, write errors %0d",
             n_accepted, n_faults_seen, n_lines_seen, n_passes_seen, n_fill_err, n_wr_err);
    $display("bus-error faults over several lines %0d, with DECERR among them %0d", n_multi_err,
             n_mixed_err);
    $display("requests taken on the kept ready alone %0d", n_kept_alone);
    if (n_kept_alone == 0) fail("no request was taken on the kept ready alone");
    if ((n_multi_err < 10) || (n_mixed_err < 5)) fail("too few faults over several lines");
    if (errors == 0) $display("PASS oc_lsu_tb seed %0d", seed);
    else $display("FAIL oc_lsu_tb seed %0d: %0d errors", seed, errors);
    $finish;
  endtask

  initial begin
    int seed;
    int count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 3000;
    void'($urandom(seed));
    #1 rst_n = 1'b0;
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
        smem_ref[row][bank] = init_word(64'h8000_0000 + row * 32 + bank);
        smem_l1[row][bank]  = smem_ref[row][bank];
      end
    end
    lc_all_cta_cfg_valid_l = 1'b0;
    lc_all_cta_cfg_slot_l  = '0;
    lc_all_cta_cfg_l       = '0;
    lc_all_kill_l          = '0;
    lc_all_rec_l           = '0;
    sc_lsu_req_valid_c     = '0;
    for (int sc = 0; sc < NUM_SUBCORES; sc++) sc_lsu_req_c[sc] = '0;
    sc_lsu_ld_rsp_ready_w      = '0;
    l1_lsu_req_ready_m1        = 1'b0;
    l1_lsu_rsp_valid_m4        = 1'b0;
    l1_lsu_rsp_m4              = '0;
    l1_lsu_wr_rsp_valid_a      = 1'b0;
    l1_lsu_wr_rsp_a            = '0;
    l1_lsu_atom_rsp_valid_a    = 1'b0;
    l1_lsu_atom_rsp_a          = '0;
    l1_lsu_atom_wr_rsp_valid_a = 1'b0;
    l1_lsu_atom_wr_rsp_a       = '0;
    lc_lsu_atom_retry_l        = 8'd16;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    program_ctas();

    // ---- pnr configuration: one sub-core ----
    if (NUM_SUBCORES == 1) begin
      kill_backlog_phase();
      kill_no_credit_phase();
      kill_store_credit_phase();
      directed_kill_kept_alone();
      directed_kill_kept_stream();
      directed_kill_behind_live("killed load line in m4 behind a held live load", OC_MEM_LOAD,
                                OC_SPACE_G0, 128, 1'b0, 1'b0);
      directed_kill_behind_live("kept load lines in m3 behind two held live loads", OC_MEM_LOAD,
                                OC_SPACE_G0, 32, 1'b1, 1'b1);
      directed_check_fault("later instructions after a misaligned load", OC_CAUSE_MISALIGNED, 1'b0);
      directed_check_fault("later kept instructions after a misaligned kept load",
                           OC_CAUSE_MISALIGNED, 1'b1);
      p_excl_fail = 20;
      mode        = "random";
      p_issue     = 50;
      p_l1_ready  = 70;
      p_sc_ready  = 80;
      p_err       = 2;
      run_phase("random", count / 2);
      p_issue    = 70;
      p_l1_ready = 80;
      p_sc_ready = 80;
      max_delay  = 30;
      p_err      = 35;
      run_phase("bus errors", count / 4);
      finish_run(seed);
    end

    // ---- directed: passes and lines of one instruction ----
    p_l1_ready = 100;
    p_sc_ready = 100;
    p_err      = 0;
    directed_single("shared unit stride", OC_SPACE_SHARED, 1, 0, 1);
    directed_single("shared stride 2", OC_SPACE_SHARED, 2, 0, 2);
    directed_single("shared broadcast", OC_SPACE_SHARED, 0, 256, 1);
    directed_single("shared stride 32", OC_SPACE_SHARED, 32, 0, 32);
    directed_single("shared stride 3", OC_SPACE_SHARED, 3, 4, 1);
    directed_single("global aligned line", OC_SPACE_G0, 1, 512, 1);
    directed_single("global split line", OC_SPACE_G0, 1, 64, 2);
    directed_single("global stride 2", OC_SPACE_G0, 2, 0, 2);
    directed_single("global stride 32", OC_SPACE_G0, 32, 0, 32);

    // ---- shared atomics ----
    directed_atomic("atomic add distinct banks", OC_ATOM_ADD, 1, 0, 2);
    directed_atomic("atomic add one word", OC_ATOM_ADD, 0, 0, 64);
    directed_atomic("atomic max stride 2", OC_ATOM_MAX, 2, 0, 4);
    directed_atomic("atomic cas one word", OC_ATOM_CAS, 0, 0, 64);
    directed_atomic("atomic killed", OC_ATOM_ADD, 0, 10, 64);
    directed_kill_drop();
    directed_kill_kept();
    directed_kill_kept_alone();
    directed_kill_kept_stream();
    directed_kill_cut("killed load cut", OC_MEM_LOAD, OC_SPACE_G0, 4);
    directed_kill_cut("killed shared load cut", OC_MEM_LOAD, OC_SPACE_SHARED, 4);
    directed_kill_cut("killed shared store cut", OC_MEM_STORE, OC_SPACE_SHARED, 4);
    directed_kill_held("killed global load held", OC_MEM_LOAD, OC_SPACE_G0, 2048);
    directed_kill_held("killed shared load held", OC_MEM_LOAD, OC_SPACE_SHARED, 1024);
    directed_kill_held("killed shared store held", OC_MEM_STORE, OC_SPACE_SHARED, 1024);
    directed_kill_held("killed shared atomic held", OC_MEM_ATOM, OC_SPACE_SHARED, 1024);
    directed_kill_held("killed global atomic held", OC_MEM_ATOM, OC_SPACE_G0, 2048);
    directed_kill_held("killed misaligned load held", OC_MEM_LOAD, OC_SPACE_G0, 2050);
    directed_kill_port("killed global load at the port", OC_MEM_LOAD, OC_SPACE_G0, 128);
    directed_kill_behind_live("killed load line in m4 behind a held live load", OC_MEM_LOAD,
                              OC_SPACE_G0, 128, 1'b0, 1'b0);
    directed_kill_behind_live("killed shared load pass in m4 behind a held live load", OC_MEM_LOAD,
                              OC_SPACE_SHARED, 128, 1'b0, 1'b0);
    directed_kill_behind_live("killed shared store pass in m4 behind a held live load",
                              OC_MEM_STORE, OC_SPACE_SHARED, 128, 1'b0, 1'b0);
    directed_kill_behind_live("killed shared atomic pass in m4 behind a held live load",
                              OC_MEM_ATOM, OC_SPACE_SHARED, 128, 1'b0, 1'b0);
    directed_kill_behind_live("kept load lines in m3 behind two held live loads", OC_MEM_LOAD,
                              OC_SPACE_G0, 32, 1'b1, 1'b1);
    directed_kill_behind_live("kept load lines in m4 behind a held live load", OC_MEM_LOAD,
                              OC_SPACE_G0, 32, 1'b1, 1'b0);
    directed_kill_older_held("older out-of-window load held", 1'b0);
    directed_kill_older_held("older decerr load held", 1'b1);
    directed_kill_port("killed shared load at the port", OC_MEM_LOAD, OC_SPACE_SHARED, 128);
    directed_kill_port("killed shared store at the port", OC_MEM_STORE, OC_SPACE_SHARED, 128);
    directed_check_fault("later instructions after a misaligned load", OC_CAUSE_MISALIGNED, 1'b0);
    directed_check_fault("later instructions after an out-of-window load", OC_CAUSE_ADDR_RANGE,
                         1'b0);
    directed_check_fault("later instructions after a load without permission", OC_CAUSE_PERMISSION,
                         1'b0);
    directed_check_fault("later kept instructions after a misaligned kept load",
                         OC_CAUSE_MISALIGNED, 1'b1);

    // ---- global atomics: exclusive sequences ----
    directed_gatom("global atomic add one word", OC_ATOM_ADD, 0, 1024, 0, 1, 1, 0);
    directed_gatom("global atomic cas one word", OC_ATOM_CAS, 0, 1024, 0, 1, 1, 0);
    directed_gatom("global atomic max distinct words", OC_ATOM_MAX, 1, 1024, 0, 1, 1, 0);
    directed_gatom("global atomic exch two lines", OC_ATOM_EXCH, 1, 1088, 0, 2, 2, 0);
    directed_gatom("global atomic xor stride 32", OC_ATOM_XOR, 32, 0, 0, 32, 32, 0);
    force_excl_fail = 3;
    directed_gatom("global atomic three retries", OC_ATOM_ADD, 0, 2048, 0, 4, 4, 0);
    force_excl_fail = 3;
    lc_lsu_atom_retry_l = 8'd2;
    directed_gatom("global atomic past the retry limit", OC_ATOM_ADD, 0, 2048, 0, 3, 3, 1);
    lc_lsu_atom_retry_l = 8'd16;
    excl_monitor = 1'b0;
    directed_gatom("global atomic without a monitor", OC_ATOM_OR, 1, 1088, 0, 1, 0, 1);
    excl_monitor = 1'b1;
    atom_err = 1;
    atom_decerr = 1'b0;
    directed_gatom("global atomic read slverr", OC_ATOM_AND, 1, 1088, 0, 2, 1, 1);
    atom_err = 1;
    atom_decerr = 1'b1;
    directed_gatom("global atomic read decerr", OC_ATOM_ADD, 0, 3072, 0, 1, 0, 1);
    atom_err = 2;
    atom_decerr = 1'b0;
    directed_gatom("global atomic write slverr", OC_ATOM_ADD, 1, 3072, 0, 1, 1, 1);
    atom_err = 2;
    atom_decerr = 1'b1;
    directed_gatom("global atomic write decerr", OC_ATOM_MIN, 1, 1088, 0, 2, 2, 1);
    directed_gatom("global atomic killed", OC_ATOM_ADD, 0, 4096, 1, 1, 0, 1);
    gatom_kill_port_held("global atomic killed at a held read", 1'b0);
    gatom_kill_port_held("global atomic killed at a held write", 1'b1);
    gatom_kill_waiting("global atomic killed behind a sequence", 0);
    gatom_kill_waiting("global atomic killed behind a waiting atomic", 1);
    gatom_kill_waiting("global atomic killed with the waiting atomics full", 2);
    gatom_queue_pass("global atomic waits beside the stream");
    gatom_kill_older("global atomic older than the recorded fault");
    gatom_kill_queue_older("global atomics of the recorded warp in the queue");
    gatom_kill_coalesce_older("global atomic of the recorded warp in the coalescer");

    // ---- completion events behind a stream of entered events ----
    event_contention_phase();

    // ---- throughput ----
    stream_phase(0, 64);
    stream_phase(1, 64);
    stream_phase(2, 32);

    // ---- one port takes no returns while the others stream ----
    held_port_phase(20000, 40);

    // ---- killed work on a port whose credits are all held ----
    kill_no_credit_phase();
    kill_store_credit_phase();

    // ---- killed CTAs' returns in the order they became ready ----
    kill_order_phase();

    // ---- a killed load in the drop register beside a stream ----
    kill_port_stream_phase();

    // ---- random with backpressure and errors ----
    p_excl_fail = 20;
    mode        = "random";
    p_issue     = 50;
    p_l1_ready  = 70;
    p_sc_ready  = 80;
    p_err       = 2;
    run_phase("random", count);
    p_issue      = 90;
    p_l1_ready   = 30;
    p_kept_alone = 40;
    p_sc_ready   = 20;
    max_delay    = 120;
    run_phase("backpressure", count / 2);
    p_kept_alone = 0;
    p_issue    = 100;
    p_l1_ready = 100;
    p_sc_ready = 100;
    max_delay  = 8;
    run_phase("full rate", count / 2);

    // ---- many bus errors: several failing lines in one instruction ----
    p_issue    = 70;
    p_l1_ready = 80;
    p_sc_ready = 80;
    max_delay  = 30;
    p_err      = 35;
    run_phase("bus errors", count / 4);
    p_err      = 2;

    // ---- one warp per port: completion events of one warp meet ----
    max_wslot  = 0;
    store_bias = 70;
    p_issue    = 90;
    p_l1_ready = 90;
    p_sc_ready = 90;
    max_delay  = 6;
    run_phase("one warp", count / 2);

    // ---- many global stores in flight: store credits run out ----
    max_wslot     = OC_MAX_WARP_SLOTS - 1;
    store_bias    = 95;
    force_pattern = 0;
    active_ports  = 4'b0001;
    p_bad         = 0;
    p_issue       = 100;
    p_l1_ready    = 100;
    max_delay     = 400;
    run_phase("long writes", count / 6);
    store_bias    = 0;
    force_pattern = -1;
    active_ports  = '1;
    p_bad         = 6;

    // ---- reset under traffic ----
    reset_phase(2000);
    reset_phase(2000);
    p_issue    = 60;
    p_l1_ready = 70;
    p_sc_ready = 80;
    p_err      = 2;
    max_delay  = 30;
    run_phase("after reset", count / 2);

    finish_run(seed);
  end

  // ---- a kill that ends releases the CTA slot ----
  logic [OC_CTA_SLOTS-1:0] kill_seen = '0;
  always @(posedge clk) begin
    for (int cta = 0; cta < NUM_CTAS; cta++) begin
      if (kill_seen[cta] && !lc_all_kill_l[cta]) clear_failed_checks(cta);
    end
    kill_seen <= lc_all_kill_l;
  end

  // ---- store credits used, for the summary ----
  always @(posedge clk) begin
    for (int sc = 0; sc < NUM_SUBCORES; sc++) begin
      if (int'(u_dut.u_wrtrack.credit_q[sc]) > max_credit)
        max_credit = int'(u_dut.u_wrtrack.credit_q[sc]);
    end
  end

  // ---- progress watchdog ----
  longint last_progress = 0;
  always @(posedge clk) begin
    if (!rst_n || (sc_lsu_req_valid_c & lsu_sc_req_ready_m0) != 0 || lsu_l1_req_valid_m1 ||
        (sc_lsu_req_valid_c == 0 && l1_order.size() == 0)) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > 3000) begin
      $display("FAIL oc_lsu_tb: no progress since cycle %0d, %0d instructions waiting for the L1",
               last_progress, l1_order.size());
      if (l1_order.size() > 0) begin
        $display("  head id %0d path %0d atomic %0d served %h mask %h passes %0d", l1_order[0].id,
                 l1_order[0].path, l1_order[0].atomic, l1_order[0].served, l1_order[0].req.mask,
                 l1_order[0].passes);
      end
      $display(
          "  m3 valid %0d path %0d atomic %0d state %0d remain %h | m4 %0d m5 %0d m5 path %0d | rsp v%0d r%0d",
          u_dut.u_coalesce.valid_m3_q, u_dut.u_coalesce.instr_m3_q.path,
          u_dut.u_coalesce.instr_m3_q.atomic, u_dut.u_coalesce.atom_state_q,
          u_dut.u_coalesce.remain_m3_q, u_dut.u_l1req.valid_m4_q, u_dut.u_l1req.valid_m5_q,
          u_dut.u_l1req.out_m5_q.path, l1_lsu_rsp_valid_m4, lsu_l1_rsp_ready_m4);
      $display("  m2 valid %0d ready %0d ldt busy %h", u_dut.u_agu.valid_m2_q,
               u_dut.co_agu_ready_m2, u_dut.ldt_busy_q);
      $finish;
    end
  end

  initial begin
    #50_000_000;
    $display("FAIL oc_lsu_tb: timeout");
    $finish;
  end

endmodule
