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

  logic clk = 1'b0;
  logic rst_n = 1'b0;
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
  beat_q_t descs[$];
  beat_q_t descs_after_reset[$];

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } range_t;
  range_t          dump_ranges      [$];

  string           out_path;
  int              out_fd;
  int unsigned     seed;
  longint unsigned max_cycles;
  longint unsigned idle_limit;
  longint unsigned reset_at;
  int unsigned     gap_pct;
  int unsigned     done_ready_pct;
  longint unsigned cycle;
  longint unsigned last_progress;
  bit              poll_enable;
  bit              poll_busy;
  longint unsigned busy_first_cycle;
  longint unsigned busy_last_cycle;
  longint unsigned busy_last_value;
  int unsigned     errors;

  task automatic load_mem(string path);
    int fd;
    longint unsigned addr;
    logic [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open memory file %s", path);
    while ($fscanf(fd, "%h %h", addr, word) == 2) u_mem.write_word(addr, word);
    $fclose(fd);
  endtask

  // One descriptor per line: hex beats; the last beat on the line gets TLAST
  task automatic load_descs(string path, bit after_reset);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open descriptor file %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      beat_q_t beats;
      int pos = 0;
      logic [63:0] beat;
      string token;
      while (pos < line.len()) begin
        while (pos < line.len() && (line[pos] == " " || line[pos] == "\n" || line[pos] == "\t"))
        pos++;
        if (pos >= line.len()) break;
        token = "";
        while (pos < line.len() && !(line[pos] == " " || line[pos] == "\n" || line[pos] == "\t")) begin
          token = {token, string'(line[pos])};
          pos++;
        end
        if (token[0] == "#") break;
        void'($sscanf(token, "%h", beat));
        beats.push_back(beat);
      end
      if (beats.size() > 0) begin
        if (after_reset) descs_after_reset.push_back(beats);
        else descs.push_back(beats);
      end
    end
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
  bit          driver_enable;

  task automatic drive_descs(bit after_reset);
    beat_q_t list     [$];
    bit      accepted;
    list = after_reset ? descs_after_reset : descs;
    foreach (list[d]) begin
      foreach (list[d][b]) begin
        while ($urandom_range(
            99
        ) < gap_pct) begin
          s_axis_cta_tvalid <= 1'b0;
          @(posedge clk);
        end
        s_axis_cta_tvalid <= 1'b1;
        s_axis_cta_tdata  <= list[d][b];
        s_axis_cta_tlast  <= (b == list[d].size() - 1);
        // tready is sampled half a cycle before the edge that transfers
        do begin
          @(negedge clk);
          accepted = s_axis_cta_tready;
          @(posedge clk);
        end while (!accepted);
      end
      descs_sent++;
    end
    s_axis_cta_tvalid <= 1'b0;
    s_axis_cta_tlast  <= 1'b0;
  endtask

  // ==========================================================================
  // Completion monitor
  // ==========================================================================

  logic [63:0] dones[$];

  always @(posedge clk) begin
    if (rst_n && m_axis_done_tvalid && m_axis_done_tready) begin
      dones.push_back(m_axis_done_tdata);
      last_progress <= cycle;
    end
    m_axis_done_tready <= ($urandom_range(99) < done_ready_pct);
  end

  // ==========================================================================
  // APB driver
  // ==========================================================================

  bit apb_busy;

  // Several tasks share the driver, so a transfer waits for the one in progress.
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
    do @(negedge clk); while (!pready);
    rdata = prdata;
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
  // Error-record service
  // ==========================================================================

  // The record queue holds 16 entries and a full queue holds back faulting
  // CTAs and rejections, so records are read on the interrupt during the run.
  string       records    [$];
  bit          record_service;
  bit          record_busy;

  task automatic read_records();
    logic [31:0] count, tag, info, pc, lanes;
    apb_read(OC_REG_ERR_COUNT, count);
    for (int i = 0; i < int'(count); i++) begin
      apb_read(OC_REG_ERR_TAG, tag);
      apb_read(OC_REG_ERR_INFO, info);
      apb_read(OC_REG_ERR_PC, pc);
      apb_read(OC_REG_ERR_LANES, lanes);
      apb_write(OC_REG_ERR_POP, 32'h0);
      records.push_back($sformatf("ERR %08x %0d %0d %08x %08x", tag, info[4:0], info[12:8], pc,
                                  lanes));
    end
  endtask

  // The status is cleared before the queue is read, so a record queued
  // meanwhile raises the interrupt again.
  task automatic serve_records();
    record_busy = 1'b1;
    apb_write(OC_REG_IRQ_ENABLE, 32'h1);
    while (record_service) begin
      if (irq) begin
        apb_write(OC_REG_IRQ_STATUS, 32'h1);
        read_records();
      end else begin
        @(posedge clk);
      end
    end
    record_busy = 1'b0;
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

  // No port may transfer while the block is in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (s_axis_cta_tready || m_axis_done_tvalid || awvalid || wvalid || arvalid) begin
        $display("TB ERROR: port active during reset");
        errors++;
      end
    end
  end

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
  // APB kill
  // ==========================================================================

  // KILL_TAG is written once, at a cycle or at the first write address that
  // falls in a range, so a kill can be timed into a spill or an atomic.
  localparam logic [11:0] KILL_TAG_OFFSET = 12'h024;

  logic [31:0]     kill_tag;
  longint unsigned kill_cycle;
  longint unsigned kill_lo;
  longint unsigned kill_hi;
  bit              kill_armed;
  bit              kill_write_seen;

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && longint'(awaddr) >= kill_lo && longint'(awaddr) < kill_hi)
      kill_write_seen <= 1'b1;
  end

  task automatic kill_when_due();
    while (kill_armed && !kill_write_seen && !(kill_cycle != 0 && cycle >= kill_cycle))
      @(posedge clk);
    if (kill_armed) begin
      apb_write(KILL_TAG_OFFSET, kill_tag);
      $display("TB: KILL_TAG %08x written at cycle %0d", kill_tag, cycle);
      kill_armed = 1'b0;
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  task automatic run_and_wait(bit after_reset);
    int unsigned expect_dones;
    expect_dones = after_reset ? descs_after_reset.size() : descs.size();
    fork
      drive_descs(after_reset);
    join_none
    while (dones.size() < expect_dones) @(posedge clk);
    while (descs_sent < expect_dones) @(posedge clk);
  endtask

  task automatic write_results();
    logic [31:0] value;
    longint unsigned counter;
    string names[6] = '{"cycles", "issued", "fp32_busy", "l1_hit", "l1_miss", "smem_pass"};

    foreach (dones[i]) begin
      oc_done_t done;
      done = oc_done_t'(dones[i]);
      $fdisplay(out_fd, "DONE %08x %0d %0d", done.tag, done.status, done.cause);
    end

    read_records();
    foreach (records[i]) $fdisplay(out_fd, "%s", records[i]);
    apb_read(OC_REG_ERR_COUNT, value);
    if (value != 0) begin
      $display("TB ERROR: %0d error records left after popping", value);
      errors++;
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
    $fdisplay(out_fd, "STAT tb_errors %0d", errors);
    $fdisplay(out_fd, "STAT tb_cycles %0d", cycle);

    foreach (dump_ranges[r]) begin
      for (longint unsigned addr = dump_ranges[r].lo; addr < dump_ranges[r].hi; addr += 4)
      $fdisplay(out_fd, "MEM %012x %08x", addr, u_mem.read_word(addr));
    end
  endtask

  initial begin
    string path;
    logic [31:0] id_value;
    logic [31:0] value;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("idle_limit=%d", idle_limit)) idle_limit = 200_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("done_ready_pct=%d", done_ready_pct)) done_ready_pct = 70;
    if ($value$plusargs("lat_min=%d", u_mem.lat_min));
    if ($value$plusargs("lat_max=%d", u_mem.lat_max));
    if ($value$plusargs("ready_pct=%d", u_mem.ready_pct));
    if ($value$plusargs("resp_pct=%d", u_mem.resp_pct));
    if ($test$plusargs("no_excl")) u_mem.excl_monitor = 1'b0;
    if ($test$plusargs("axi_debug")) u_mem.debug = 1'b1;
    if (!$value$plusargs("out=%s", out_path)) out_path = "tb_out.txt";
    if ($value$plusargs("mem=%s", path)) load_mem(path);
    if ($value$plusargs("desc=%s", path)) load_descs(path, 1'b0);
    if ($value$plusargs("desc_after_reset=%s", path)) load_descs(path, 1'b1);
    if ($value$plusargs("errors=%s", path)) load_errors(path);
    if ($value$plusargs("dump=%s", path)) load_dumps(path);

    out_fd = $fopen(out_path, "w");
    cycle = 0;
    last_progress = 0;
    errors = 0;
    descs_sent = 0;
    poll_busy = 1'b0;
    poll_enable = 1'b0;
    apb_busy = 1'b0;
    record_service = 1'b0;
    record_busy = 1'b0;
    m_axis_done_tready = 1'b0;

    apply_reset(5);

    if (reset_at != 0) begin
      // Traffic, reset in the middle of it, then a descriptor beat and an
      // APB read in the first cycle after reset.
      fork
        drive_descs(1'b0);
      join_none
      repeat (int'(reset_at)) @(posedge clk);
      disable fork;
      apply_reset(3);
      dones.delete();
      descs_sent = 0;
      // The internal reset ends two edges after rst_n rises, and the ports
      // open one cycle later.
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
      join_none
      record_service = 1'b1;
      record_busy    = 1'b1;
      fork
        begin
          apb_read(OC_REG_ID, id_value);
          serve_records();
        end
      join_none
      run_and_wait(1'b1);
      record_service = 1'b0;
      while (record_busy) @(posedge clk);
      if (id_value != OC_ID_VALUE) begin
        $display("TB ERROR: ID read after reset gave %08x", id_value);
        errors++;
      end
    end else begin
      @(posedge clk);
      if ($value$plusargs("bar_watchdog=%d", value)) apb_write(OC_REG_BAR_WATCHDOG, value);
      if ($value$plusargs("starve_bound=%d", value)) apb_write(OC_REG_STARVE_BOUND, value);
      poll_enable = $test$plusargs("poll_busy");
      kill_write_seen = 1'b0;
      if ($value$plusargs("kill_tag=%h", kill_tag)) begin
        if (!$value$plusargs("kill_cycle=%d", kill_cycle)) kill_cycle = 0;
        if (!$value$plusargs("kill_lo=%h", kill_lo)) kill_lo = 0;
        if (!$value$plusargs("kill_hi=%h", kill_hi)) kill_hi = 0;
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
      record_service = 1'b1;
      record_busy    = 1'b1;
      fork
        serve_records();
      join_none
      run_and_wait(1'b0);
      record_service = 1'b0;
      poll_enable    = 1'b0;
      if (kill_armed) begin
        $display("TB ERROR: the kill was never due");
        errors++;
        kill_armed = 1'b0;
      end
      while (poll_busy || record_busy) @(posedge clk);
    end

    repeat (20) @(posedge clk);
    write_results();
    $fclose(out_fd);
    $display("TB: finished after %0d cycles, %0d errors", cycle, errors);
    $finish;
  end

endmodule
