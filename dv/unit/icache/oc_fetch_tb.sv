// ============================================================================
// oc_fetch_tb.sv : front-end testbench, four fetch units on one cache
// ============================================================================

module oc_fetch_tb
  import oc_pkg::*;
#(
    parameter int unsigned SUBCORES = OC_IC_PORTS,
    parameter int unsigned WARPS    = 16
);

  localparam int unsigned CTAS_PER_SC = 4;
  localparam int unsigned WARPS_PER_CTA = WARPS / CTAS_PER_SC;
  localparam int unsigned CTAS = SUBCORES * CTAS_PER_SC;
  localparam int unsigned PROGRAMS = 4;
  localparam int unsigned PROG_LEN = 120;
  localparam int unsigned STACK_DEPTH = 4;
  localparam int unsigned HANG_LIMIT = 4000;
  localparam int unsigned LOOP_LEN = 7;
  localparam int unsigned PERF_WARPS = 8;
  localparam int unsigned PERF_START = 2000;
  localparam real PERF_MIN_RATE = 0.9;
  localparam logic [OC_ADDR_W-1:0] PROG_REGION = 48'h0000_4000_0000;
  localparam logic [OC_ADDR_W-1:0] PROG_STRIDE = 48'h0000_0000_1000;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                                                  clk;
  logic                                                  rst_n;
  logic                                                  lc_all_cta_cfg_valid_l;
  oc_cta_t                                               lc_all_cta_cfg_slot_l;
  oc_cta_cfg_t                                           lc_all_cta_cfg_l;
  logic               [OC_CTA_SLOTS-1:0]                 lc_all_kill_l;
  logic               [    SUBCORES-1:0]                 lc_sc_warp_init_valid_l;
  oc_warp_init_t      [    SUBCORES-1:0]                 lc_sc_warp_init_l;
  logic               [    SUBCORES-1:0]                 lc_sc_warp_free_valid_l;
  oc_wslot_t          [    SUBCORES-1:0]                 lc_sc_warp_free_wslot_l;
  logic               [    SUBCORES-1:0]                 fe_ic_req_valid_f0;
  oc_ic_req_t         [    SUBCORES-1:0]                 fe_ic_req_f0;
  logic               [    SUBCORES-1:0]                 ic_fe_req_ready_f0;
  logic               [    SUBCORES-1:0]                 ic_fe_rsp_valid_f1;
  oc_ic_rsp_t         [    SUBCORES-1:0]                 ic_fe_rsp_f1;
  logic                                                  ic_fe_fill_valid_f1;
  oc_ic_fill_t                                           ic_fe_fill_f1;
  logic                                                  ic_l1_refill_valid_f1;
  oc_ic_refill_req_t                                     ic_l1_refill_f1;
  logic                                                  l1_ic_refill_ready_a;
  logic                                                  l1_ic_beat_valid_a;
  oc_ic_refill_beat_t                                    l1_ic_beat_a;
  logic                                                  lc_ic_inval_req_l;
  logic                                                  ic_lc_inval_done_f1;
  logic               [    SUBCORES-1:0]                 fe_de_bundle_valid_f1;
  oc_fetch_bundle_t   [    SUBCORES-1:0]                 fe_de_bundle_f1;
  logic               [    SUBCORES-1:0][WARPS-1:0][1:0] de_fe_ibuf_free_d;
  logic               [    SUBCORES-1:0]                 is_fe_redirect_valid_i;
  oc_redirect_t       [    SUBCORES-1:0]                 is_fe_redirect_i;
  logic               [    SUBCORES-1:0][WARPS-1:0]      ss_fe_rpc_valid_i;
  oc_pc_t             [    SUBCORES-1:0][WARPS-1:0]      ss_fe_rpc_i;

  oc_icache #(
      .NUM_PORTS(SUBCORES)
  ) u_icache (
      .clk                  (clk),
      .rst_n                (rst_n),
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

  for (genvar sc = 0; sc < SUBCORES; sc++) begin : g_sc
    oc_fetch #(
        .WARP_SLOTS(WARPS)
    ) u_fetch (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .lc_all_cta_cfg_valid_l (lc_all_cta_cfg_valid_l),
        .lc_all_cta_cfg_slot_l  (lc_all_cta_cfg_slot_l),
        .lc_all_cta_cfg_l       (lc_all_cta_cfg_l),
        .lc_all_kill_l          (lc_all_kill_l),
        .lc_sc_warp_init_valid_l(lc_sc_warp_init_valid_l[sc]),
        .lc_sc_warp_init_l      (lc_sc_warp_init_l[sc]),
        .lc_sc_warp_free_valid_l(lc_sc_warp_free_valid_l[sc]),
        .lc_sc_warp_free_wslot_l(lc_sc_warp_free_wslot_l[sc]),
        .fe_ic_req_valid_f0     (fe_ic_req_valid_f0[sc]),
        .fe_ic_req_f0           (fe_ic_req_f0[sc]),
        .ic_fe_req_ready_f0     (ic_fe_req_ready_f0[sc]),
        .ic_fe_rsp_valid_f1     (ic_fe_rsp_valid_f1[sc]),
        .ic_fe_rsp_f1           (ic_fe_rsp_f1[sc]),
        .ic_fe_fill_valid_f1    (ic_fe_fill_valid_f1),
        .ic_fe_fill_f1          (ic_fe_fill_f1),
        .fe_de_bundle_valid_f1  (fe_de_bundle_valid_f1[sc]),
        .fe_de_bundle_f1        (fe_de_bundle_f1[sc]),
        .de_fe_ibuf_free_d      (de_fe_ibuf_free_d[sc]),
        .is_fe_redirect_valid_i (is_fe_redirect_valid_i[sc]),
        .is_fe_redirect_i       (is_fe_redirect_i[sc]),
        .ss_fe_rpc_valid_i      (ss_fe_rpc_valid_i[sc]),
        .ss_fe_rpc_i            (ss_fe_rpc_i[sc])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Programs and memory
  // ==========================================================================

  oc_opcode_e alu_ops[] = '{
      OC_OP_NOP,
      OC_OP_MOV,
      OC_OP_IADD,
      OC_OP_FFMA,
      OC_OP_FMUL,
      OC_OP_LD,
      OC_OP_ST,
      OC_OP_MUFU,
      OC_OP_ISETP,
      OC_OP_SEL
  };

  logic [63:0] prog[PROGRAMS][PROG_LEN];
  oc_addr_t prog_base[PROGRAMS];
  int unsigned prog_bytes[PROGRAMS];

  // Lines of the last program past its 64th instruction answer with errors.
  function automatic logic [1:0] line_resp(oc_line_addr_t line);
    oc_addr_t addr;
    addr = {line, 7'b0};
    if ((addr >= prog_base[PROGRAMS-1] + 64 * 8) && (addr < prog_base[PROGRAMS-1] + PROG_LEN * 8)) begin
      return line[0] ? OC_AXI_DECERR : OC_AXI_SLVERR;
    end
    return OC_AXI_OKAY;
  endfunction

  function automatic logic [63:0] mem_word(oc_addr_t addr);
    for (int k = 0; k < PROGRAMS; k++) begin
      if ((addr >= prog_base[k]) && (addr < prog_base[k] + PROG_LEN * 8)) begin
        return prog[k][(addr-prog_base[k])>>3];
      end
    end
    return 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
  endfunction

  function automatic logic [OC_SECTOR_W-1:0] mem_sector(oc_line_addr_t line, int unsigned sector);
    logic [OC_SECTOR_W-1:0] data;
    for (int i = 0; i < 4; i++) data[i*64+:64] = mem_word({line, 2'(sector), 2'(i), 3'b0});
    return data;
  endfunction

  task automatic make_programs();
    for (int k = 0; k < PROGRAMS; k++) begin
      // program 1 starts in the last instruction of a sector
      prog_base[k]  = PROG_REGION + PROG_STRIDE * k + ((k == 1) ? 24 : 0);
      prog_bytes[k] = (k == 2) ? (PROG_LEN - 10) * 8 : PROG_LEN * 8;
      for (int i = 0; i < PROG_LEN; i++) begin
        oc_instr_fields_t f;
        int unsigned      r;
        f = oc_instr_fields_t'({$urandom(), $urandom()});
        r = $urandom_range(999);
        if (r < 60) begin
          int unsigned target;
          int unsigned rpc;
          target = $urandom_range(PROG_LEN + 4);
          rpc    = $urandom_range(1) ? 0 : target + $urandom_range(12, 2);
          f.opcode = OC_OP_BRA;
          f.imm    = {16'(rpc), 16'(target)};
        end else if (r < 80) f.opcode = OC_OP_BAR;
        else if (r < 100) f.opcode = OC_OP_FENCE;
        else if (r < 112) f.opcode = OC_OP_EXIT;
        else f.opcode = alu_ops[$urandom_range(alu_ops.size()-1)];
        // loop mode: six independent FMAs and a branch back, the kernel of the
        // dependent-FMA occupancy target
        if (perf) begin
          f        = oc_instr_fields_t'({$urandom(), $urandom()});
          f.opcode = OC_OP_FFMA;
          if (i % LOOP_LEN == LOOP_LEN - 1) begin
            f.opcode = OC_OP_BRA;
            f.imm    = {16'd0, 16'(i - (LOOP_LEN - 1))};
          end
        end
        prog[k][i] = f;
      end
    end
  endtask

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  typedef struct {
    oc_pc_t      pc;
    logic [63:0] raw;
    oc_cause_e   cause;
  } ibuf_entry_t;

  typedef struct {
    longint    due;
    oc_wslot_t wslot;
    oc_pc_t    pc;
  } redirect_t;

  typedef struct {
    int unsigned   entry;
    oc_line_addr_t line;
    longint        ready_cycle;
    int unsigned   beats;
  } refill_t;

  typedef struct {
    logic        active;
    logic        exited;
    logic        wait_redirect;
    oc_pc_t      pc;
    oc_pc_t      stack[$];
    ibuf_entry_t ibuf[$];
    longint      progress;
  } warp_t;

  typedef struct {
    logic        live;
    logic        killed;
    longint      kill_cycle;
    int unsigned prog_id;
    int unsigned generation;
  } cta_t;

  longint cycle;
  int errors;
  int unsigned free_lag;
  int unsigned perf;
  longint n_perf_issue;
  warp_t warps[SUBCORES][WARPS];
  logic [1:0] free_prev[SUBCORES][WARPS];
  cta_t ctas[OC_CTA_SLOTS];
  redirect_t redirects[SUBCORES][$];
  refill_t refills[$];
  int launch_q[$];  // CTA slots waiting for configuration and warps
  int free_q[SUBCORES][$];  // warp slots to free
  int init_q[SUBCORES][$];  // warp slots to start

  logic inval_active;
  logic inval_done_seen;
  longint inval_next;

  longint n_bundle;
  longint n_pair;
  longint n_issue;
  longint n_range;
  longint n_refill_err;
  longint n_kill;
  longint n_exit;
  longint n_pop;
  longint n_inval;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic oc_cta_t cta_of(int sc, int w);
    return oc_cta_t'(sc * CTAS_PER_SC + w / WARPS_PER_CTA);
  endfunction

  function automatic oc_addr_t code_base(int c);
    return prog_base[ctas[c].prog_id];
  endfunction

  // ==========================================================================
  // Reference execution of one issued instruction
  // ==========================================================================

  task automatic send_redirect(int sc, int w, oc_pc_t pc);
    redirect_t r;
    r.due   = perf ? cycle + 1 : cycle + $urandom_range(8, 1);
    r.wslot = OC_WSLOT_W'(w);
    r.pc    = pc;
    redirects[sc].push_back(r);
    warps[sc][w].wait_redirect = 1'b1;
  endtask

  task automatic kill_cta(int c);
    if (ctas[c].killed) return;
    ctas[c].killed     = 1'b1;
    ctas[c].kill_cycle = cycle;
    n_kill++;
  endtask

  task automatic issue_one(int sc, int w);
    ibuf_entry_t       e;
    oc_pc_t            pc;
    int                c;
    oc_cause_e         exp_cause;
    logic        [1:0] resp;
    oc_addr_t          addr;
    e = warps[sc][w].ibuf.pop_front();
    c = cta_of(sc, w);
    pc = warps[sc][w].pc;
    warps[sc][w].progress = cycle;
    n_issue++;
    if (e.pc != pc) begin
      fail($sformatf("sc %0d warp %0d: issued pc %0d, expected %0d", sc, w, e.pc, pc));
      kill_cta(c);
      return;
    end

    addr      = code_base(c) + 48'(pc) * 8;
    resp      = line_resp(addr[OC_ADDR_W-1:OC_LINE_OFS_W]);
    exp_cause = OC_CAUSE_NONE;
    if (int'(pc) * 8 >= prog_bytes[ctas[c].prog_id]) exp_cause = OC_CAUSE_PC_RANGE;
    else if (resp == OC_AXI_SLVERR) exp_cause = OC_CAUSE_SLVERR;
    else if (resp == OC_AXI_DECERR) exp_cause = OC_CAUSE_DECERR;
    if (e.cause != exp_cause) begin
      fail($sformatf(
           "sc %0d warp %0d pc %0d: cause %s, expected %s",
           sc,
           w,
           pc,
           e.cause.name(),
           exp_cause.name()
           ));
    end
    if (exp_cause != OC_CAUSE_NONE) begin
      if (exp_cause == OC_CAUSE_PC_RANGE) n_range++;
      else n_refill_err++;
      kill_cta(c);
      return;
    end
    if (e.raw != mem_word(addr)) begin
      fail($sformatf(
           "sc %0d warp %0d pc %0d: instruction %h, expected %h", sc, w, pc, e.raw, mem_word(addr)
           ));
    end

    begin
      oc_instr_fields_t f;
      logic             popped;
      f      = e.raw;
      popped = (warps[sc][w].stack.size() != 0) && (pc + 1'b1 == warps[sc][w].stack[$]);
      if (popped) begin
        void'(warps[sc][w].stack.pop_back());
        n_pop++;
      end
      unique case (f.opcode)
        OC_OP_EXIT: begin
          warps[sc][w].exited = 1'b1;
          n_exit++;
          free_q[sc].push_back(w);
        end
        OC_OP_BRA: begin
          if ((f.imm[31:16] != 0) && (warps[sc][w].stack.size() < STACK_DEPTH)) begin
            warps[sc][w].stack.push_back(f.imm[31:16]);
          end
          send_redirect(sc, w, f.imm[15:0]);
        end
        OC_OP_BAR, OC_OP_FENCE: send_redirect(sc, w, pc + 1'b1);
        default: begin
          if (popped) send_redirect(sc, w, pc + 1'b1);
        end
      endcase
      warps[sc][w].pc = pc + 1'b1;
    end
  endtask

  // ==========================================================================
  // Drive one cycle
  // ==========================================================================

  logic [SUBCORES-1:0] init_sent;
  int                  init_slot [SUBCORES];

  task automatic drive();
    // ---- launch: configuration, then warps ----
    lc_all_cta_cfg_valid_l  = 1'b0;
    lc_sc_warp_init_valid_l = '0;
    lc_sc_warp_free_valid_l = '0;
    init_sent               = '0;
    if (launch_q.size() != 0) begin
      int c;
      c                                = launch_q.pop_front();
      lc_all_cta_cfg_valid_l           = 1'b1;
      lc_all_cta_cfg_slot_l            = oc_cta_t'(c);
      lc_all_cta_cfg_l                 = '0;
      lc_all_cta_cfg_l.desc.code_base  = code_base(c);
      lc_all_cta_cfg_l.desc.code_bytes = OC_CODE_BYTES_W'(prog_bytes[ctas[c].prog_id]);
      lc_all_cta_cfg_l.desc.tag        = 32'(ctas[c].generation);
      for (int k = 0; k < WARPS_PER_CTA; k++) begin
        init_q[c/CTAS_PER_SC].push_back((c % CTAS_PER_SC) * WARPS_PER_CTA + k);
      end
    end
    for (int sc = 0; sc < SUBCORES; sc++) begin
      if (free_q[sc].size() != 0) begin
        int w;
        w = free_q[sc][0];
        if ($urandom_range(3) == 0) begin
          void'(free_q[sc].pop_front());
          lc_sc_warp_free_valid_l[sc] = 1'b1;
          lc_sc_warp_free_wslot_l[sc] = OC_WSLOT_W'(w);
          warps[sc][w].active = 1'b0;
          warps[sc][w].ibuf.delete();
          if (!ctas[cta_of(sc, w)].killed) init_q[sc].push_back(w);
        end
      end else if ((init_q[sc].size() != 0) && !lc_all_cta_cfg_valid_l) begin
        int w;
        w = init_q[sc].pop_front();
        if (ctas[cta_of(sc, w)].killed || (perf && (w >= PERF_WARPS))) continue;
        lc_sc_warp_init_valid_l[sc] = 1'b1;
        lc_sc_warp_init_l[sc]       = '0;
        lc_sc_warp_init_l[sc].wslot = OC_WSLOT_W'(w);
        lc_sc_warp_init_l[sc].cta   = cta_of(sc, w);
        lc_sc_warp_init_l[sc].pc    = oc_pc_t'($urandom_range(PROG_LEN - 1));
        if (perf)
          lc_sc_warp_init_l[sc].pc = oc_pc_t'(LOOP_LEN * $urandom_range(PROG_LEN / LOOP_LEN - 1));
        warps[sc][w].active        = 1'b1;
        warps[sc][w].exited        = 1'b0;
        warps[sc][w].wait_redirect = 1'b0;
        warps[sc][w].pc            = lc_sc_warp_init_l[sc].pc;
        warps[sc][w].stack.delete();
        warps[sc][w].ibuf.delete();
        warps[sc][w].progress = cycle;
      end
    end

    // ---- kill level and the drain of killed CTAs ----
    for (int c = 0; c < CTAS; c++) begin
      lc_all_kill_l[c] = ctas[c].killed;
      if (ctas[c].killed) begin
        int sc;
        sc = c / CTAS_PER_SC;
        for (int k = 0; k < WARPS_PER_CTA; k++) begin
          int w;
          w = (c % CTAS_PER_SC) * WARPS_PER_CTA + k;
          warps[sc][w].ibuf.delete();
          warps[sc][w].wait_redirect = 1'b0;
        end
        if (cycle == ctas[c].kill_cycle + 40) begin
          for (int k = 0; k < WARPS_PER_CTA; k++) begin
            int w;
            w = (c % CTAS_PER_SC) * WARPS_PER_CTA + k;
            if (warps[sc][w].active && !warps[sc][w].exited) free_q[sc].push_back(w);
          end
        end
        if ((cycle > ctas[c].kill_cycle + 40) && (free_q[sc].size() == 0)) begin
          ctas[c].killed  = 1'b0;
          ctas[c].prog_id = $urandom_range(PROGRAMS - 1);
          ctas[c].generation++;
          for (int k = init_q[sc].size() - 1; k >= 0; k--) begin
            if (cta_of(sc, init_q[sc][k]) == oc_cta_t'(c)) init_q[sc].delete(k);
          end
          launch_q.push_back(c);
        end
      end
    end
    for (int sc = 0; sc < SUBCORES; sc++) begin
      for (int k = redirects[sc].size() - 1; k >= 0; k--) begin
        if (ctas[cta_of(sc, redirects[sc][k].wslot)].killed) redirects[sc].delete(k);
      end
    end

    // ---- occasional kill written through APB ----
    if (!perf && ($urandom_range(2999) == 0)) begin
      int c;
      c = $urandom_range(CTAS - 1);
      if (ctas[c].live && !ctas[c].killed) kill_cta(c);
    end

    // ---- issue stand-in ----
    for (int sc = 0; sc < SUBCORES; sc++) begin
      if (perf || ($urandom_range(99) < 60)) begin
        int start;
        start = $urandom_range(WARPS - 1);
        for (int k = 0; k < WARPS; k++) begin
          int w;
          w = (start + k) % WARPS;
          if (warps[sc][w].active && !ctas[cta_of(
                  sc, w
              )].killed && (warps[sc][w].ibuf.size() != 0)) begin
            issue_one(sc, w);
            if (cycle >= PERF_START) n_perf_issue++;
            break;
          end
        end
      end
    end

    // ---- redirects, SIMT stack top and free entries ----
    for (int sc = 0; sc < SUBCORES; sc++) begin
      is_fe_redirect_valid_i[sc] = 1'b0;
      is_fe_redirect_i[sc]       = '0;
      if ((redirects[sc].size() != 0) && (redirects[sc][0].due <= cycle)) begin
        redirect_t r;
        r                                = redirects[sc].pop_front();
        is_fe_redirect_valid_i[sc]       = 1'b1;
        is_fe_redirect_i[sc].wslot       = r.wslot;
        is_fe_redirect_i[sc].pc          = r.pc;
        warps[sc][r.wslot].wait_redirect = 1'b0;
        warps[sc][r.wslot].pc            = r.pc;
      end
      for (int w = 0; w < WARPS; w++) begin
        logic [1:0] free_now;
        free_now                 = 2'(2 - warps[sc][w].ibuf.size());
        // a lagging count models a decode unit that registers its free count
        de_fe_ibuf_free_d[sc][w] = free_lag ? free_prev[sc][w] : free_now;
        free_prev[sc][w]         = free_now;
        ss_fe_rpc_valid_i[sc][w] = (warps[sc][w].stack.size() != 0);
        ss_fe_rpc_i[sc][w]       = (warps[sc][w].stack.size() != 0) ? warps[sc][w].stack[$] : '0;
      end
    end

    // ---- refill model ----
    l1_ic_refill_ready_a = ($urandom_range(99) < 70);
    l1_ic_beat_valid_a   = 1'b0;
    l1_ic_beat_a         = '0;
    if (refills.size() != 0) begin
      int ready_idx[$];
      foreach (refills[i]) if (refills[i].ready_cycle <= cycle) ready_idx.push_back(i);
      if ((ready_idx.size() != 0) && ($urandom_range(99) < 75)) begin
        int i;
        i = ready_idx[$urandom_range(ready_idx.size()-1)];
        l1_ic_beat_valid_a = 1'b1;
        l1_ic_beat_a.entry = OC_IC_MISS_W'(refills[i].entry);
        l1_ic_beat_a.last = (refills[i].beats == OC_AXI_BEATS - 1);
        l1_ic_beat_a.resp = (refills[i].beats == 1) ? line_resp(refills[i].line) : OC_AXI_OKAY;
        l1_ic_beat_a.data = mem_sector(refills[i].line, refills[i].beats);
        refills[i].beats++;
        if (l1_ic_beat_a.last) refills.delete(i);
      end
    end

    // ---- invalidate ----
    if (!inval_active && !perf && (cycle >= inval_next)) begin
      inval_active      = 1'b1;
      inval_done_seen   = 1'b0;
      lc_ic_inval_req_l = 1'b1;
      n_inval++;
    end else if (inval_active && inval_done_seen) begin
      inval_active      = 1'b0;
      lc_ic_inval_req_l = 1'b0;
      inval_next        = cycle + $urandom_range(5000, 1500);
    end
  endtask

  // ==========================================================================
  // Sample one cycle
  // ==========================================================================

  task automatic sample ();
    for (int sc = 0; sc < SUBCORES; sc++) begin
      if (fe_de_bundle_valid_f1[sc]) begin
        oc_fetch_bundle_t b;
        int               w;
        b = fe_de_bundle_f1[sc];
        w = int'(b.wslot);
        n_bundle++;
        if (b.count == 2) n_pair++;
        if (!warps[sc][w].active || warps[sc][w].exited) begin
          fail($sformatf("sc %0d: bundle for idle warp %0d", sc, w));
        end else if (warps[sc][w].ibuf.size() + b.count > 2) begin
          fail($sformatf("sc %0d warp %0d: I-buffer overflow", sc, w));
        end else if (!ctas[cta_of(sc, w)].killed) begin
          for (int i = 0; i < b.count; i++) begin
            ibuf_entry_t e;
            e.pc    = b.pc + oc_pc_t'(i);
            e.raw   = b.instr[i];
            e.cause = b.cause;
            warps[sc][w].ibuf.push_back(e);
          end
        end
      end
    end

    if (ic_l1_refill_valid_f1 && l1_ic_refill_ready_a) begin
      refill_t r;
      r.entry       = ic_l1_refill_f1.entry;
      r.line        = ic_l1_refill_f1.line;
      r.ready_cycle = cycle + $urandom_range(60, 2);
      r.beats       = 0;
      refills.push_back(r);
    end

    if (ic_lc_inval_done_f1) inval_done_seen = 1'b1;

    // ---- progress ----
    for (int sc = 0; sc < SUBCORES; sc++) begin
      for (int w = 0; w < WARPS; w++) begin
        if (warps[sc][w].active && !warps[sc][w].exited && !ctas[cta_of(
                sc, w
            )].killed && (cycle - warps[sc][w].progress > HANG_LIMIT)) begin
          fail($sformatf("sc %0d warp %0d makes no progress at pc %0d", sc, w, warps[sc][w].pc));
          warps[sc][w].progress = cycle;
        end
      end
    end
  endtask

  // Reset in the middle of traffic, then launch every CTA again in the first
  // cycle after the reset.
  task automatic reset_phase(int cycles);
    rst_n = 1'b0;
    for (int sc = 0; sc < SUBCORES; sc++) begin
      redirects[sc].delete();
      free_q[sc].delete();
      init_q[sc].delete();
      for (int w = 0; w < WARPS; w++) begin
        warps[sc][w].active = 1'b0;
        warps[sc][w].ibuf.delete();
        warps[sc][w].stack.delete();
        free_prev[sc][w] = 2'd2;
      end
    end
    refills.delete();
    launch_q.delete();
    inval_active            = 1'b0;
    lc_ic_inval_req_l       = 1'b0;
    lc_all_cta_cfg_valid_l  = 1'b0;
    lc_sc_warp_init_valid_l = '0;
    lc_sc_warp_free_valid_l = '0;
    is_fe_redirect_valid_i  = '0;
    l1_ic_beat_valid_a      = 1'b0;
    lc_all_kill_l           = '0;
    for (int c = 0; c < CTAS; c++) begin
      ctas[c].killed = 1'b0;
      launch_q.push_back(c);
    end
    repeat (cycles) begin
      #1;
      if ((fe_ic_req_valid_f0 != '0) || (fe_de_bundle_valid_f1 != '0) || (ic_fe_req_ready_f0 != '0)) begin
        fail("fetch active in reset");
      end
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  task automatic step();
    drive();
    #1;
    sample ();
    cycle++;
    @(negedge clk);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    longint run_cycles;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
    if (!$value$plusargs("free_lag=%d", free_lag)) free_lag = 0;
    if (!$value$plusargs("perf=%d", perf)) perf = 0;
    n_perf_issue = 0;
    cycle        = 0;
    errors       = 0;
    inval_active = 1'b0;
    inval_next   = 3000;
    make_programs();
    for (int c = 0; c < CTAS; c++) begin
      ctas[c].live       = 1'b1;
      ctas[c].killed     = 1'b0;
      ctas[c].prog_id    = c % PROGRAMS;
      ctas[c].generation = 0;
      launch_q.push_back(c);
    end
    for (int sc = 0; sc < SUBCORES; sc++) begin
      for (int w = 0; w < WARPS; w++) begin
        warps[sc][w].active = 1'b0;
        free_prev[sc][w]    = 2'd2;
      end
    end
    lc_all_kill_l = '0;
    for (int c = 0; c < OC_CTA_SLOTS; c++) ctas[c].killed = 1'b0;
    lc_ic_inval_req_l      = 1'b0;
    is_fe_redirect_valid_i = '0;
    rst_n                  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (run_cycles / 2) step();
    if (!perf) reset_phase(3);
    repeat (run_cycles / 2) step();

    $display("bundles %0d pairs %0d issued %0d pops %0d exits %0d", n_bundle, n_pair, n_issue,
             n_pop, n_exit);
    $display("range faults %0d refill faults %0d kills %0d invalidates %0d", n_range, n_refill_err,
             n_kill, n_inval);
    if (perf) begin
      real rate;
      rate = real'(n_perf_issue) / real'(SUBCORES) / real'(cycle - PERF_START);
      $display("loop of %0d with %0d warps per sub-core: %0.3f instructions issued per cycle",
               LOOP_LEN, PERF_WARPS, rate);
      if (rate < PERF_MIN_RATE) fail("fetch does not keep up with issue");
    end else if ((n_pair == 0) || (n_pop == 0) || (n_range == 0) || (n_refill_err == 0) || (n_exit == 0) ||
        (n_inval == 0)) begin
      fail("a required case was not reached");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS oc_fetch_tb");
    $finish;
  end

endmodule
