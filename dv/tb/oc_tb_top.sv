// ============================================================================
// oc_tb_top.sv : top-level testbench of oc_sm
// ============================================================================

module oc_tb_top;
  import oc_pkg::*;

  parameter int unsigned NUM_SUBCORES = 4;
  parameter int unsigned WARP_SLOTS = 16;
  parameter int unsigned ARRAY_KB = 128;

  // ==========================================================================
  // Clock, reset and the design
  // ==========================================================================

  // Reset falls at time zero, so the asynchronous resets take effect before
  // the first clock edge also when flops start from random values.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic                      s_axis_cta_tvalid;
  logic                      s_axis_cta_tready;
  logic [OC_AXIS_DATA_W-1:0] s_axis_cta_tdata;
  logic                      s_axis_cta_tlast;
  logic                      m_axis_done_tvalid;
  logic                      m_axis_done_tready;
  logic [OC_AXIS_DATA_W-1:0] m_axis_done_tdata;

  logic awvalid, awready, awlock, wvalid, wready, wlast, bvalid, bready;
  logic [OC_AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [OC_AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [OC_AXI_DATA_W-1:0] wdata, rdata;
  logic [OC_AXI_STRB_W-1:0] wstrb;
  logic arvalid, arready, arlock, rvalid, rready, rlast;

  logic psel, penable, pwrite, pready, pslverr;
  logic [OC_APB_ADDR_W-1:0] paddr;
  logic [OC_APB_DATA_W-1:0] pwdata, prdata;
  logic irq;

  oc_sm #(
      .NUM_SUBCORES(NUM_SUBCORES),
      .WARP_SLOTS  (WARP_SLOTS),
      .ARRAY_KB    (ARRAY_KB)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_cta_tvalid (s_axis_cta_tvalid),
      .s_axis_cta_tready (s_axis_cta_tready),
      .s_axis_cta_tdata  (s_axis_cta_tdata),
      .s_axis_cta_tlast  (s_axis_cta_tlast),
      .m_axis_done_tvalid(m_axis_done_tvalid),
      .m_axis_done_tready(m_axis_done_tready),
      .m_axis_done_tdata (m_axis_done_tdata),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awlock      (awlock),
      .m_axi_awcache     (awcache),
      .m_axi_awprot      (awprot),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_bvalid      (bvalid),
      .m_axi_bready      (bready),
      .m_axi_bid         (bid),
      .m_axi_bresp       (bresp),
      .m_axi_arvalid     (arvalid),
      .m_axi_arready     (arready),
      .m_axi_arid        (arid),
      .m_axi_araddr      (araddr),
      .m_axi_arlen       (arlen),
      .m_axi_arsize      (arsize),
      .m_axi_arburst     (arburst),
      .m_axi_arlock      (arlock),
      .m_axi_arcache     (arcache),
      .m_axi_arprot      (arprot),
      .m_axi_rvalid      (rvalid),
      .m_axi_rready      (rready),
      .m_axi_rid         (rid),
      .m_axi_rdata       (rdata),
      .m_axi_rresp       (rresp),
      .m_axi_rlast       (rlast),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (4'hF),
      .s_apb_pprot       (3'b000),
      .s_apb_pready      (pready),
      .s_apb_prdata      (prdata),
      .s_apb_pslverr     (pslverr),
      .irq               (irq)
  );

  oc_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // ==========================================================================
  // Test inputs
  // ==========================================================================

  typedef logic [63:0] beat_q_t[$];

  // A descriptor, or a host action between descriptors
  typedef enum int {
    STEP_DESC,
    STEP_SYNC,
    STEP_WORD,
    STEP_INVALIDATE,
    STEP_READS
  } step_kind_e;

  class tb_step;
    step_kind_e             kind;
    beat_q_t                beats;
    longint unsigned        addr;
    logic            [31:0] value;
    longint unsigned        hi;
    int unsigned            count;
  endclass

  tb_step steps[$];
  tb_step steps_after_reset[$];

  typedef struct {
    longint unsigned cycle;
    logic [31:0]     tag;
  } kill_t;
  kill_t kills[$];

  typedef struct packed {
    logic [31:0] tag;
    logic [31:0] info;
    logic [31:0] pc;
    logic [31:0] lanes;
  } record_t;
  record_t records[$];

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } range_t;
  range_t                 dump_ranges       [$];

  string                  out_path;
  int                     out_fd;
  int unsigned            seed;
  longint unsigned        max_cycles;
  longint unsigned        idle_limit;
  longint unsigned        reset_at;
  bit                     reset_in_apb;
  bit                     reset_registers;
  bit                     reset_first_write;
  int unsigned            gap_pct;
  int unsigned            done_ready_pct;
  longint unsigned        done_hold_from;
  longint unsigned        done_hold_to;
  longint unsigned        record_from;
  int unsigned            record_gap;
  int unsigned            kill_repeat;
  logic            [31:0] bar_watchdog;
  logic            [31:0] starve_bound;
  logic            [31:0] atom_retry;
  bit                     set_bar_watchdog;
  bit                     set_starve_bound;
  bit                     set_atom_retry;
  longint unsigned        cycle;
  longint unsigned        last_progress;
  bit                     poll_enable;
  bit                     poll_busy;
  longint unsigned        busy_first_cycle;
  longint unsigned        busy_last_cycle;
  longint unsigned        busy_last_value;
  int unsigned            errors;

  task automatic load_mem(string path);
    int fd;
    longint unsigned addr;
    logic [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open memory file %s", path);
    while ($fscanf(fd, "%h %h", addr, word) == 2) u_mem.write_word(addr, word);
    $fclose(fd);
  endtask

  typedef string token_q_t[$];

  function automatic token_q_t tokens_of(string line);
    token_q_t tokens;
    string token = "";
    for (int pos = 0; pos <= line.len(); pos++) begin
      if (pos == line.len() || line[pos] == " " || line[pos] == "\n" || line[pos] == "\t") begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(line[pos])};
      end
    end
    return tokens;
  endfunction

  // One descriptor per line as hex beats, TLAST on the last; host actions
  // start with @ (sync, word ADDR VALUE, invalidate, reads LO HI N)
  task automatic load_descs(string path, bit after_reset);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open descriptor file %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      token_q_t tokens;
      tb_step   step;
      tokens = tokens_of(line);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      step = new;
      if (tokens[0] == "@sync") begin
        step.kind = STEP_SYNC;
      end else if (tokens[0] == "@invalidate") begin
        step.kind = STEP_INVALIDATE;
      end else if (tokens[0] == "@reads" && tokens.size() == 4) begin
        step.kind = STEP_READS;
        void'($sscanf(tokens[1], "%h", step.addr));
        void'($sscanf(tokens[2], "%h", step.hi));
        void'($sscanf(tokens[3], "%d", step.count));
      end else if (tokens[0] == "@word" && tokens.size() == 3) begin
        step.kind = STEP_WORD;
        void'($sscanf(tokens[1], "%h", step.addr));
        void'($sscanf(tokens[2], "%h", step.value));
      end else if (tokens[0][0] == "@") begin
        $fatal(1, "unknown step %s in %s", tokens[0], path);
      end else begin
        step.kind = STEP_DESC;
        foreach (tokens[t]) begin
          logic [63:0] beat;
          void'($sscanf(tokens[t], "%h", beat));
          step.beats.push_back(beat);
        end
      end
      if (after_reset) steps_after_reset.push_back(step);
      else steps.push_back(step);
    end
    $fclose(fd);
  endtask

  // Lines: CYCLE TAG, the tag in hex
  task automatic load_kills(string path);
    int fd;
    kill_t kill;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open kill file %s", path);
    while ($fscanf(fd, "%d %h", kill.cycle, kill.tag) == 2) kills.push_back(kill);
    $fclose(fd);
  endtask

  // Lines: R|W|RW SLVERR|DECERR lo hi
  task automatic load_errors(string path);
    int fd;
    string kind, resp;
    longint unsigned lo, hi;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open error file %s", path);
    while ($fscanf(
        fd, "%s %s %h %h", kind, resp, lo, hi
    ) == 4) begin
      u_mem.err_ranges.push_back('{lo: lo, hi: hi, on_read: (kind != "W"),
                                 on_write: (kind != "R"), resp: (resp == "DECERR") ? 2'b11 : 2'b10
                                 });
    end
    $fclose(fd);
  endtask

  task automatic load_dumps(string path);
    int fd;
    longint unsigned lo, hi;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open dump file %s", path);
    while ($fscanf(fd, "%h %h", lo, hi) == 2) dump_ranges.push_back('{lo: lo, hi: hi});
    $fclose(fd);
  endtask

  // ==========================================================================
  // Cycle count and watchdog
  // ==========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TB ERROR: watchdog, %0d cycles without finishing", cycle);
      $fatal(1, "watchdog");
    end
    if (cycle - last_progress > idle_limit) begin
      $display("TB ERROR: watchdog, no completion for %0d cycles", idle_limit);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Descriptor driver
  // ==========================================================================

  int unsigned descs_sent;

  task automatic send_desc(beat_q_t beats, bit first_no_gap);
    bit accepted;
    foreach (beats[b]) begin
      while (!(first_no_gap && b == 0) && $urandom_range(
          99
      ) < gap_pct) begin
        s_axis_cta_tvalid <= 1'b0;
        @(posedge clk);
      end
      s_axis_cta_tvalid <= 1'b1;
      s_axis_cta_tdata  <= beats[b];
      s_axis_cta_tlast  <= (b == beats.size() - 1);
      // tready is sampled half a cycle before the edge that transfers
      do begin
        @(negedge clk);
        if (!s_axis_cta_tvalid || s_axis_cta_tdata != beats[b]) begin
          $display("TB ERROR: descriptor beat %0d missing from the port at cycle %0d", b, cycle);
          errors++;
        end
        accepted = s_axis_cta_tready;
        @(posedge clk);
      end while (!accepted);
    end
    accept_cycles[beats[0][31:0]] = cycle;
    descs_sent++;
  endtask

  // Wait until count reads in [lo, hi) have been accepted on AR since the
  // step started. The memory counts them at the rising edge that accepts
  // them, because its ready moves at the falling edge.
  task automatic wait_reads(longint unsigned lo, longint unsigned hi, int unsigned count);
    int unsigned counter;
    counter = u_mem.ar_counter_open(lo, hi);
    do @(negedge clk); while (u_mem.ar_counters[counter].count < count);
    u_mem.ar_counters.delete(counter);
    @(posedge clk);
    $display("TB: %0d reads in %012x to %012x accepted by cycle %0d", count, lo, hi, cycle);
  endtask

  // Write CTRL.INVALIDATE and wait until it reads back zero
  task automatic invalidate_caches();
    logic [31:0] value;
    apb_write(OC_REG_CTRL, 32'h1);
    do begin
      apb_read(OC_REG_CTRL, value);
    end while (value[0]);
  endtask

  // The first descriptor after a reset goes out in the first cycle, without a gap
  task automatic drive_descs(bit after_reset);
    tb_step list[$];
    bit first;
    list  = after_reset ? steps_after_reset : steps;
    first = after_reset;
    foreach (list[i]) begin
      if (list[i].kind == STEP_DESC) begin
        send_desc(list[i].beats, first);
        first = 1'b0;
        continue;
      end
      // The stream goes idle in a time step of its own. Verilator 5.052 can
      // apply this deassertion after the next beat's assertion when both fall
      // in one time step, which kept the first beat of a descriptor after a
      // memory write off the port.
      if (s_axis_cta_tvalid) begin
        s_axis_cta_tvalid <= 1'b0;
        s_axis_cta_tlast  <= 1'b0;
        @(posedge clk);
      end
      case (list[i].kind)
        STEP_SYNC: while (dones.size() < descs_sent) @(posedge clk);
        STEP_WORD: u_mem.write_word(list[i].addr, list[i].value);
        STEP_READS: wait_reads(list[i].addr, list[i].hi, list[i].count);
        default: invalidate_caches();
      endcase
    end
    s_axis_cta_tvalid <= 1'b0;
    s_axis_cta_tlast  <= 1'b0;
  endtask

  function automatic int unsigned descs_in(bit after_reset);
    int unsigned count = 0;
    if (after_reset) begin
      foreach (steps_after_reset[i]) count += (steps_after_reset[i].kind == STEP_DESC);
    end else begin
      foreach (steps[i]) count += (steps[i].kind == STEP_DESC);
    end
    return count;
  endfunction

  // ==========================================================================
  // Completion monitor
  // ==========================================================================

  logic [63:0] dones[$];
  bit done_tags[logic [31:0]];

  // Cycle of each descriptor's last beat and of its completion, by tag
  longint unsigned accept_cycles[logic [31:0]];
  longint unsigned done_cycles[logic [31:0]];

  // tready is held low over the hold window, otherwise random
  always @(posedge clk) begin
    if (rst_n && m_axis_done_tvalid && m_axis_done_tready) begin
      dones.push_back(m_axis_done_tdata);
      done_tags[m_axis_done_tdata[31:0]]   = 1'b1;
      done_cycles[m_axis_done_tdata[31:0]] = cycle;
      last_progress <= cycle;
    end
    m_axis_done_tready <= ($urandom_range(
        99
    ) < done_ready_pct) && !(cycle >= done_hold_from && cycle < done_hold_to);
  end

  // ==========================================================================
  // APB driver
  // ==========================================================================

  // Several processes share the APB driver, one transfer at a time
  bit          apb_busy;
  bit          apb_slverr;
  int unsigned apb_wait_states;

  task automatic apb_transfer(logic write, logic [11:0] addr, logic [31:0] wdata,
                              output logic [31:0] rdata);
    while (apb_busy) @(posedge clk);
    apb_busy = 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    apb_wait_states = 0;
    @(negedge clk);
    while (!pready) begin
      apb_wait_states++;
      @(negedge clk);
    end
    rdata = prdata;
    apb_slverr = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    // One idle cycle between transfers, so the next setup phase never shares
    // a time step with this deassertion.
    @(posedge clk);
    apb_busy = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb_transfer(1'b1, addr, data, unused);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    apb_transfer(1'b0, addr, 32'h0, data);
  endtask

  task automatic apb_read64(logic [11:0] addr, output longint unsigned value);
    logic [31:0] lo, hi;
    apb_read(addr, lo);
    apb_read(addr + 12'h4, hi);
    value = {hi, lo};
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic apply_reset(int unsigned cycles);
    rst_n             <= 1'b0;
    s_axis_cta_tvalid <= 1'b0;
    s_axis_cta_tlast  <= 1'b0;
    psel              <= 1'b0;
    penable           <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // No port may transfer while the block is in reset. After a reset in
  // traffic the check also covers the ready outputs and the two edges that
  // the synchronizer takes.
  int unsigned edges_since_reset;
  bit          reset_in_traffic;

  // The first edge of the run is not checked. The synchronized reset inside
  // the block can start low without a falling edge, and its flops then hold
  // random initial values until that edge.
  always @(posedge clk) begin
    if (!rst_n && (cycle != 0) &&
        (s_axis_cta_tready || m_axis_done_tvalid || awvalid || wvalid || arvalid)) begin
      $display("TB ERROR: port active during reset at cycle %0d", cycle);
      errors++;
    end
    if (reset_in_traffic && (!rst_n || edges_since_reset < 2) && (s_axis_cta_tready ||
        m_axis_done_tvalid || awvalid || wvalid || arvalid || rready || bready || pready)) begin
      $display(
          "TB ERROR: port active during reset at cycle %0d: tready %0d done %0d aw %0d w %0d ar %0d rready %0d bready %0d pready %0d",
          cycle, s_axis_cta_tready, m_axis_done_tvalid, awvalid, wvalid, arvalid, rready, bready,
          pready);
      errors++;
    end
    if (!rst_n) edges_since_reset <= 0;
    else if (edges_since_reset < 2) edges_since_reset <= edges_since_reset + 1;
  end

  // Registers written before a reset in traffic, and their reset values
  localparam logic [31:0] PRE_RESET_IRQ_ENABLE = 32'h0000_0003;
  localparam logic [31:0] PRE_RESET_STARVE_BOUND = 32'h0000_1234;
  localparam logic [31:0] PRE_RESET_ATOM_RETRY = 32'h0000_0005;
  localparam logic [31:0] FIRST_WRITE_STARVE_BOUND = 32'h0000_0321;
  localparam logic [31:0] RESET_STARVE_BOUND = 32'h0000_0040;
  localparam logic [31:0] RESET_ATOM_RETRY = 32'h0000_0010;

  task automatic write_before_reset();
    apb_write(OC_REG_IRQ_ENABLE, PRE_RESET_IRQ_ENABLE);
    if (!set_starve_bound) apb_write(OC_REG_STARVE_BOUND, PRE_RESET_STARVE_BOUND);
    if (!set_atom_retry) apb_write(OC_REG_ATOM_RETRY, PRE_RESET_ATOM_RETRY);
  endtask

  task automatic expect_register(logic [11:0] addr, logic [31:0] value, string name);
    logic [31:0] seen;
    apb_read(addr, seen);
    if (seen != value || apb_slverr) begin
      $display("TB ERROR: %s reads %08x after the reset, %08x expected", name, seen, value);
      errors++;
    end
  endtask

  // The first access starts its setup phase in the first cycle after the
  // internal reset ends and must complete without a wait state.
  task automatic access_after_reset(output logic [31:0] id_value);
    if (reset_first_write) apb_write(OC_REG_STARVE_BOUND, FIRST_WRITE_STARVE_BOUND);
    else apb_read(OC_REG_ID, id_value);
    if (reset_first_write)
      $display(
          "TB: first APB write after the reset ended at cycle %0d, %0d wait states",
          cycle,
          apb_wait_states
      );
    else
      $display(
          "TB: first APB read after the reset ended at cycle %0d, %0d wait states",
          cycle,
          apb_wait_states
      );
    if (apb_wait_states != 0 || apb_slverr) begin
      $display("TB ERROR: first APB access after the reset took %0d wait states, pslverr %0d",
               apb_wait_states, apb_slverr);
      errors++;
    end
    if (reset_first_write) apb_read(OC_REG_ID, id_value);
    if (!reset_registers) return;

    if (irq) begin
      $display("TB ERROR: irq high after the reset");
      errors++;
    end
    expect_register(OC_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    expect_register(OC_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_register(OC_REG_ERR_COUNT, 32'h0, "ERR_COUNT");
    expect_register(OC_REG_ERR_TAG, 32'h0, "ERR_TAG");
    if (!set_starve_bound)
      expect_register(OC_REG_STARVE_BOUND,
                      reset_first_write ? FIRST_WRITE_STARVE_BOUND : RESET_STARVE_BOUND,
                      "STARVE_BOUND");
    if (!set_atom_retry) expect_register(OC_REG_ATOM_RETRY, RESET_ATOM_RETRY, "ATOM_RETRY");
    $display("TB: registers read after the reset, from cycle %0d", cycle);
  endtask

  // ==========================================================================
  // Error records and kills, beside the traffic
  // ==========================================================================

  bit readers_enable;
  int unsigned kills_written;

  task automatic read_record(output bit got);
    logic [31:0] count;
    record_t record;
    apb_read(OC_REG_ERR_COUNT, count);
    got = (count != 0);
    if (!got) return;
    apb_read(OC_REG_ERR_TAG, record.tag);
    apb_read(OC_REG_ERR_INFO, record.info);
    apb_read(OC_REG_ERR_PC, record.pc);
    apb_read(OC_REG_ERR_LANES, record.lanes);
    apb_write(OC_REG_ERR_POP, 32'h0);
    records.push_back(record);
  endtask

  // One record per gap, so a full queue holds CTA slots while the reader is slow
  task automatic record_reader();
    bit got;
    while (readers_enable) begin
      repeat (record_gap) @(posedge clk);
      if (readers_enable && cycle >= record_from) read_record(got);
    end
  endtask

  // A kill written before its CTA is admitted has no effect, so the write is
  // repeated until the CTA completes.
  task automatic run_kill(kill_t kill);
    while (cycle < kill.cycle) @(posedge clk);
    while (readers_enable && !done_tags.exists(
        kill.tag
    )) begin
      apb_write(OC_REG_KILL_TAG, kill.tag);
      if (kill_done_cycle == 0) kill_done_cycle = cycle;
      kills_written++;
      repeat (kill_repeat) @(posedge clk);
    end
  endtask

  task automatic start_background(bit after_reset);
    readers_enable = 1'b1;
    fork
      record_reader();
    join_none
    foreach (kills[k]) begin
      if ((reset_at != 0 && kills[k].cycle >= reset_at) == after_reset) begin
        fork
          automatic kill_t kill = kills[k];
          run_kill(kill);
        join_none
      end
    end
  endtask

  task automatic write_settings();
    logic [31:0] value;
    if (set_bar_watchdog) apb_write(OC_REG_BAR_WATCHDOG, bar_watchdog);
    if (set_starve_bound) apb_write(OC_REG_STARVE_BOUND, starve_bound);
    if (set_atom_retry) begin
      apb_write(OC_REG_ATOM_RETRY, atom_retry);
      apb_read(OC_REG_ATOM_RETRY, value);
      if (value != (atom_retry & 32'hFF)) begin
        $display("TB ERROR: ATOM_RETRY reads %08x after writing %08x", value, atom_retry);
        errors++;
      end
    end
  endtask

  // ==========================================================================
  // FP32 busy window, sampled through APB
  // ==========================================================================

  // The busy counter is read every 32 cycles; the window runs from the last
  // sample that read zero to the first sample that read the final value.
  task automatic poll_busy_counter();
    longint unsigned value;
    busy_first_cycle = 0;
    busy_last_cycle  = 0;
    busy_last_value  = 0;
    poll_busy        = 1'b1;
    while (poll_enable) begin
      longint unsigned sample_cycle;
      sample_cycle = cycle;
      apb_read64(OC_REG_CNT_BASE + 12'(8 * OC_CNT_FP32_BUSY), value);
      if (value == 0) busy_first_cycle = sample_cycle;
      if (value != busy_last_value) begin
        busy_last_value = value;
        busy_last_cycle = cycle;
      end
      repeat (32) @(posedge clk);
    end
    poll_busy = 1'b0;
  endtask

  // ==========================================================================
  // APB kill at a cycle or a write address
  // ==========================================================================

  // KILL_TAG is written once, at a cycle or at the first write address that
  // falls in a range, so a kill can be timed into a spill or an atomic.
  logic            [31:0] kill_tag;
  longint unsigned        kill_cycle;
  longint unsigned        kill_lo;
  longint unsigned        kill_hi;
  bit                     kill_armed;
  bit                     kill_write_seen;
  longint unsigned        kill_done_cycle;

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && longint'(awaddr) >= kill_lo && longint'(awaddr) < kill_hi)
      kill_write_seen <= 1'b1;
  end

  // A kill can also follow the first read address in [kill_read_lo,
  // kill_read_hi) by kill_delay cycles, to land in the middle of a miss.
  longint unsigned kill_read_lo;
  longint unsigned kill_read_hi;
  longint unsigned kill_delay;
  longint unsigned kill_read_cycle;

  always @(posedge clk) begin
    if (rst_n && arvalid && arready && kill_read_cycle == 0 &&
        longint'(araddr) >= kill_read_lo && longint'(araddr) < kill_read_hi)
      kill_read_cycle <= cycle;
  end

  function automatic bit kill_read_due();
    return kill_read_cycle != 0 && cycle >= kill_read_cycle + kill_delay;
  endfunction

  // A kill can also follow the last beat of its CTA's own descriptor by
  // kill_accept_delay cycles, to land during admission.
  bit              kill_after_accept;
  longint unsigned kill_accept_delay;

  function automatic bit kill_accept_due();
    return kill_after_accept && accept_cycles.exists(kill_tag) &&
        cycle >= accept_cycles[kill_tag] + kill_accept_delay;
  endfunction

  // A CTA that completes before its trigger ends the wait, because a later
  // write would name no resident CTA
  task automatic kill_when_due();
    while (kill_armed && !kill_write_seen && !kill_read_due() && !kill_accept_due() &&
           !(kill_cycle != 0 && cycle >= kill_cycle) && !done_tags.exists(
        kill_tag
    ))
      @(posedge clk);
    if (kill_armed && done_tags.exists(kill_tag)) return;
    if (kill_armed) begin
      apb_write(OC_REG_KILL_TAG, kill_tag);
      $display("TB: KILL_TAG %08x written at cycle %0d", kill_tag, cycle);
      if (kill_after_accept)
        $display(
            "TB: the kill ended %0d cycles after the descriptor's last beat",
            cycle - accept_cycles[kill_tag]
        );
      kill_done_cycle = cycle;
      kill_armed = 1'b0;
    end
  endtask

  // A kill that was never due is an error, unless its CTA ended first on a
  // fault of its own, which the model then expects in place of KILLED
  task automatic check_kill_moot();
    bit own_fault = 1'b0;
    foreach (dones[i]) begin
      oc_done_t done;
      done = oc_done_t'(dones[i]);
      if (done.tag == kill_tag && done.status == OC_DONE_FAULT && done.cause != OC_CAUSE_KILLED)
        own_fault = 1'b1;
    end
    if (own_fault) begin
      $display("TB: kill of CTA %08x not written, the CTA faulted before its trigger", kill_tag);
    end else begin
      $display("TB ERROR: the kill was never due");
      errors++;
    end
    kill_armed = 1'b0;
  endtask

  // ==========================================================================
  // Register read through APB
  // ==========================================================================

  // +reg_offset and +reg_value name a read-only register and its value. It
  // is read after reset and at the end, and a write between must not change
  // it.
  bit          reg_check;
  logic [11:0] reg_offset;
  logic [31:0] reg_value;

  task automatic check_register(string when);
    logic [31:0] value;
    apb_read(reg_offset, value);
    $display("TB: register %03x reads %08x %s, pslverr %0d", reg_offset, value, when, apb_slverr);
    if (value != reg_value || apb_slverr) begin
      $display("TB ERROR: register %03x reads %08x with pslverr %0d, expected %08x", reg_offset,
               value, apb_slverr, reg_value);
      errors++;
    end
  endtask

  // ==========================================================================
  // Kept accesses during a live fill
  // ==========================================================================

  // A live CTA's read fills each line of [fill_watch_lo, fill_watch_hi) while
  // a faulting CTA's kept load and store of that line arrive. Both must reach
  // AXI before the fill's last beat, the store as a write and the load as a
  // second read.
  typedef struct {
    longint unsigned        read_cycle;
    logic [OC_AXI_ID_W-1:0] read_id;
    longint unsigned        last_cycle;
    longint unsigned        write_cycle;
    int unsigned            reads_during;
  } fill_watch_t;

  longint unsigned fill_watch_lo;
  longint unsigned fill_watch_hi;
  fill_watch_t     fill_watches  [longint unsigned];

  function automatic bit fill_watched(logic [OC_AXI_ADDR_W-1:0] addr);
    return longint'(addr) >= fill_watch_lo && longint'(addr) < fill_watch_hi;
  endfunction

  always @(posedge clk) begin
    if (rst_n && fill_watch_hi != 0) begin
      if (arvalid && arready && fill_watched(araddr)) begin
        automatic longint unsigned line = longint'(araddr) / 128;
        if (!fill_watches.exists(line)) begin
          fill_watches[line] = '{
              read_cycle: cycle,
              read_id: arid,
              last_cycle: 0,
              write_cycle: 0,
              reads_during: 0
          };
        end else if (fill_watches[line].last_cycle == 0) begin
          fill_watches[line].reads_during++;
        end
      end
      if (awvalid && awready && fill_watched(awaddr)) begin
        automatic longint unsigned line = longint'(awaddr) / 128;
        if (fill_watches.exists(line) && fill_watches[line].write_cycle == 0)
          fill_watches[line].write_cycle = cycle;
      end
      if (rvalid && rready && rlast) begin
        foreach (fill_watches[line]) begin
          if (fill_watches[line].last_cycle == 0 && fill_watches[line].read_id == rid)
            fill_watches[line].last_cycle = cycle;
        end
      end
    end
  end

  task automatic check_fill_watch();
    for (longint unsigned line = fill_watch_lo / 128; line < fill_watch_hi / 128; line++) begin
      if (!fill_watches.exists(line)) begin
        $display("TB ERROR: watched line %012x was never read", line * 128);
        errors++;
        continue;
      end
      $display("TB: line %012x filled from cycle %0d to %0d, first write at %0d, %0d more reads",
               line * 128, fill_watches[line].read_cycle, fill_watches[line].last_cycle,
               fill_watches[line].write_cycle, fill_watches[line].reads_during);
      if (fill_watches[line].write_cycle == 0 ||
          fill_watches[line].write_cycle > fill_watches[line].last_cycle) begin
        $display("TB ERROR: the kept store to line %012x did not reach AXI during its fill",
                 line * 128);
        errors++;
      end
      if (fill_watches[line].reads_during == 0) begin
        $display("TB ERROR: the kept load of line %012x sent no read during its fill", line * 128);
        errors++;
      end
    end
  endtask

  // ==========================================================================
  // Exclusive accesses after the kill
  // ==========================================================================

  // At most one exclusive read or write to [excl_watch_lo, excl_watch_hi) may
  // first show its valid after the KILL_TAG write, the one that the atomic
  // had already handed to the L1. Its delay is printed but not bounded,
  // because it can wait in the L1 behind another CTA's miss.
  longint unsigned excl_watch_lo;
  longint unsigned excl_watch_hi;
  int unsigned     excl_before_kill;
  int unsigned     excl_after_kill;
  logic            arvalid_held;
  logic            awvalid_held;

  function automatic bit excl_watched(logic [OC_AXI_ADDR_W-1:0] addr);
    return longint'(addr) >= excl_watch_lo && longint'(addr) < excl_watch_hi;
  endfunction

  task automatic excl_started(string channel, logic [OC_AXI_ADDR_W-1:0] addr);
    if (kill_done_cycle == 0) begin
      excl_before_kill++;
      return;
    end
    excl_after_kill++;
    $display("TB: exclusive %s %012x at cycle %0d, %0d cycles after the kill", channel, addr,
             cycle, cycle - kill_done_cycle);
    if (excl_after_kill > 1) begin
      $display("TB ERROR: exclusive %s %012x is access %0d of the killed CTA after the kill",
               channel, addr, excl_after_kill);
      errors++;
    end
  endtask

  // A valid that was refused at the last edge belongs to the same transfer
  always @(posedge clk) begin
    arvalid_held <= rst_n && arvalid && !arready;
    awvalid_held <= rst_n && awvalid && !awready;
  end

  always @(negedge clk) begin
    if (rst_n && excl_watch_hi != 0) begin
      if (arvalid && arlock && !arvalid_held && excl_watched(araddr)) excl_started("read", araddr);
      if (awvalid && awlock && !awvalid_held && excl_watched(awaddr)) excl_started("write", awaddr);
    end
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  task automatic run_and_wait(bit after_reset);
    int unsigned expect_dones;
    expect_dones = descs_in(after_reset);
    fork
      drive_descs(after_reset);
    join_none
    while (dones.size() < expect_dones) @(posedge clk);
    while (descs_sent < expect_dones) @(posedge clk);
  endtask

  task automatic write_results();
    logic [31:0] value;
    longint unsigned counter;
    bit got;
    string names[6] = '{"cycles", "issued", "fp32_busy", "l1_hit", "l1_miss", "smem_pass"};

    foreach (dones[i]) begin
      oc_done_t done;
      done = oc_done_t'(dones[i]);
      $fdisplay(out_fd, "DONE %08x %0d %0d", done.tag, done.status, done.cause);
    end
    foreach (done_cycles[tag]) begin
      $fdisplay(out_fd, "TIME %08x %0d %0d", tag, accept_cycles.exists(tag
                ) ? accept_cycles[tag] : 0, done_cycles[tag]);
    end

    for (int i = 0; i < 64; i++) begin
      read_record(got);
      if (!got) break;
    end
    apb_read(OC_REG_ERR_COUNT, value);
    if (value != 0) begin
      $display("TB ERROR: %0d error records left after popping", value);
      errors++;
    end
    foreach (records[i]) begin
      $fdisplay(out_fd, "ERR %08x %0d %0d %08x %08x", records[i].tag, records[i].info[4:0],
                records[i].info[12:8], records[i].pc, records[i].lanes);
    end

    for (int n = 0; n < OC_NUM_COUNTERS; n++) begin
      apb_read64(OC_REG_CNT_BASE + 12'(8 * n), counter);
      $fdisplay(out_fd, "STAT %s %0d", names[n], counter);
    end
    if (busy_last_cycle > busy_first_cycle)
      $fdisplay(out_fd, "STAT issue_window_cycles %0d", busy_last_cycle - busy_first_cycle);
    $fdisplay(out_fd, "STAT axi_reads_max_outstanding %0d", u_mem.reads_outstanding_max);
    $fdisplay(out_fd, "STAT axi_reads %0d", u_mem.reads_total);
    $fdisplay(out_fd, "STAT axi_writes %0d", u_mem.writes_total);
    $fdisplay(out_fd, "STAT axi_r_beats %0d", u_mem.r_beats);
    $fdisplay(out_fd, "STAT axi_r_stall_cycles %0d", u_mem.r_stall_cycles);
    $fdisplay(out_fd, "STAT axi_protocol_errors %0d", u_mem.protocol_errors);
    $fdisplay(out_fd, "STAT kills_written %0d", kills_written);
    $fdisplay(out_fd, "STAT tb_errors %0d", errors);
    $fdisplay(out_fd, "STAT tb_cycles %0d", cycle);

    foreach (dump_ranges[r]) begin
      for (longint unsigned addr = dump_ranges[r].lo; addr < dump_ranges[r].hi; addr += 4)
      $fdisplay(out_fd, "MEM %012x %08x", addr, u_mem.read_word(addr));
    end
  endtask

  // Stops the background processes between APB transfers
  task automatic stop_background();
    readers_enable = 1'b0;
    poll_enable = 1'b0;
    while (poll_busy) @(posedge clk);
    while (apb_busy) @(posedge clk);
    disable fork;
  endtask

  initial begin
    string path;
    logic [31:0] id_value;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("idle_limit=%d", idle_limit)) idle_limit = 200_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    reset_in_apb = $test$plusargs("reset_in_apb");
    reset_registers = $test$plusargs("reset_registers");
    reset_first_write = $test$plusargs("reset_first_write");
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("done_ready_pct=%d", done_ready_pct)) done_ready_pct = 70;
    if (!$value$plusargs("done_hold_from=%d", done_hold_from)) done_hold_from = 0;
    if (!$value$plusargs("done_hold_to=%d", done_hold_to)) done_hold_to = 0;
    if (!$value$plusargs("record_from=%d", record_from)) record_from = 0;
    if (!$value$plusargs("record_gap=%d", record_gap)) record_gap = 64;
    if (!$value$plusargs("kill_repeat=%d", kill_repeat)) kill_repeat = 4000;
    set_bar_watchdog = $value$plusargs("bar_watchdog=%d", bar_watchdog);
    set_starve_bound = $value$plusargs("starve_bound=%d", starve_bound);
    set_atom_retry   = $value$plusargs("atom_retry=%d", atom_retry);
    if (!$value$plusargs("excl_watch_lo=%h", excl_watch_lo)) excl_watch_lo = 0;
    if (!$value$plusargs("excl_watch_hi=%h", excl_watch_hi)) excl_watch_hi = 0;
    if (!$value$plusargs("fill_watch_lo=%h", fill_watch_lo)) fill_watch_lo = 0;
    if (!$value$plusargs("fill_watch_hi=%h", fill_watch_hi)) fill_watch_hi = 0;
    if ($value$plusargs("lat_min=%d", u_mem.lat_min));
    if ($value$plusargs("lat_max=%d", u_mem.lat_max));
    if ($value$plusargs("ready_pct=%d", u_mem.ready_pct));
    if ($value$plusargs("resp_pct=%d", u_mem.resp_pct));
    if ($value$plusargs("slow_lo=%h", u_mem.slow_lo));
    if ($value$plusargs("slow_hi=%h", u_mem.slow_hi));
    if ($value$plusargs("slow_lat=%d", u_mem.slow_lat));
    if ($test$plusargs("no_excl")) u_mem.excl_monitor = 1'b0;
    if ($test$plusargs("axi_debug")) u_mem.debug = 1'b1;
    if (!$value$plusargs("out=%s", out_path)) out_path = "tb_out.txt";
    if ($value$plusargs("mem=%s", path)) load_mem(path);
    if ($value$plusargs("desc=%s", path)) load_descs(path, 1'b0);
    if ($value$plusargs("desc_after_reset=%s", path)) load_descs(path, 1'b1);
    if ($value$plusargs("kills=%s", path)) load_kills(path);
    if ($value$plusargs("errors=%s", path)) load_errors(path);
    if ($value$plusargs("dump=%s", path)) load_dumps(path);

    out_fd = $fopen(out_path, "w");
    cycle = 0;
    last_progress = 0;
    errors = 0;
    descs_sent = 0;
    kills_written = 0;
    kill_done_cycle = 0;
    kill_read_cycle = 0;
    excl_before_kill = 0;
    excl_after_kill = 0;
    arvalid_held = 1'b0;
    awvalid_held = 1'b0;
    apb_busy = 1'b0;
    apb_slverr = 1'b0;
    reset_in_traffic = 1'b0;
    poll_busy = 1'b0;
    poll_enable = 1'b0;
    m_axis_done_tready = 1'b0;

    apply_reset(5);
    @(posedge clk);
    reg_check = $value$plusargs("reg_offset=%h", reg_offset);
    if (reg_check && !$value$plusargs("reg_value=%h", reg_value))
      $fatal(1, "+reg_offset needs +reg_value");
    if (reg_check) begin
      check_register("after reset");
      apb_write(reg_offset, ~reg_value);
      check_register("after a write");
    end
    write_settings();
    start_background(1'b0);

    if (reset_at != 0) begin
      // Traffic, a reset in the middle of it, then a descriptor beat and an
      // APB read in the first cycle after the reset ends.
      fork
        drive_descs(1'b0);
      join_none
      if (reset_registers) write_before_reset();
      while (cycle < reset_at) @(posedge clk);
      if (reset_in_apb) begin
        while (apb_busy) @(posedge clk);
        fork
          apb_read(OC_REG_STATUS, id_value);
        join_none
        do @(negedge clk); while (!(psel && penable));
        $display("TB: reset asserted in the access phase of an APB read at cycle %0d", cycle);
      end
      disable fork;
      apb_busy = 1'b0;
      reset_in_traffic = 1'b1;
      $display("TB: reset at cycle %0d, %0d reads and %0d writes outstanding", cycle,
               u_mem.reads.size(), u_mem.aw_queue.size() + u_mem.b_queue.size());
      apply_reset(3);
      dones.delete();
      done_tags.delete();
      accept_cycles.delete();
      done_cycles.delete();
      records.delete();
      descs_sent = 0;

      // The internal reset ends two edges after rst_n rises
      repeat (2) @(posedge clk);
      fork
        begin
          @(negedge clk);
          if (s_axis_cta_tready) begin
            $display("TB ERROR: descriptor port ready in the first cycle after reset");
            errors++;
          end
          @(negedge clk);
          if (!s_axis_cta_tready) begin
            $display("TB ERROR: descriptor port not ready in the second cycle after reset");
            errors++;
          end
        end
        access_after_reset(id_value);
        run_and_wait(1'b1);
        begin
          @(posedge clk);
          write_settings();
          start_background(1'b1);
        end
      join
      if (id_value != OC_ID_VALUE) begin
        $display("TB ERROR: ID read after reset gave %08x", id_value);
        errors++;
      end
    end else begin
      poll_enable = $test$plusargs("poll_busy");
      kill_write_seen = 1'b0;
      if ($value$plusargs("kill_tag=%h", kill_tag)) begin
        if (!$value$plusargs("kill_cycle=%d", kill_cycle)) kill_cycle = 0;
        if (!$value$plusargs("kill_lo=%h", kill_lo)) kill_lo = 0;
        if (!$value$plusargs("kill_hi=%h", kill_hi)) kill_hi = 0;
        if (!$value$plusargs("kill_read_lo=%h", kill_read_lo)) kill_read_lo = 0;
        if (!$value$plusargs("kill_read_hi=%h", kill_read_hi)) kill_read_hi = 0;
        if (!$value$plusargs("kill_delay=%d", kill_delay)) kill_delay = 0;
        kill_after_accept = $value$plusargs("kill_accept=%d", kill_accept_delay);
        kill_armed = 1'b1;
        fork
          kill_when_due();
        join_none
      end
      if (poll_enable) begin
        fork
          poll_busy_counter();
        join_none
        @(posedge clk);
      end
      run_and_wait(1'b0);
      if (kill_armed) check_kill_moot();
    end
    stop_background();

    // The watch proves nothing unless a kill landed on a running atomic
    if (excl_watch_hi != 0) begin
      $display("TB: exclusive accesses to the watched range, %0d before and %0d after the kill",
               excl_before_kill, excl_after_kill);
      if (kill_done_cycle == 0 || excl_before_kill == 0) begin
        $display("TB ERROR: the exclusive watch saw no kill or no exclusive access before it");
        errors++;
      end
    end

    repeat (20) @(posedge clk);
    if (fill_watch_hi != 0) check_fill_watch();
    if (reg_check) check_register("at the end");
    write_results();
    $fclose(out_fd);
    $display("TB: finished after %0d cycles, %0d errors", cycle, errors);
    $finish;
  end

endmodule
