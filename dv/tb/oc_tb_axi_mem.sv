// ============================================================================
// oc_tb_axi_mem.sv : AXI4 slave memory model with random timing
// ============================================================================

module oc_tb_axi_mem #(
    parameter int unsigned ID_W   = 8,
    parameter int unsigned ADDR_W = 48,
    parameter int unsigned DATA_W = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic              awvalid,
    output logic              awready,
    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awlock,

    input  logic                wvalid,
    output logic                wready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,

    output logic            bvalid,
    input  logic            bready,
    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,

    input  logic              arvalid,
    output logic              arready,
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arlock,

    output logic              rvalid,
    input  logic              rready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast
);

  localparam int unsigned BYTES = DATA_W / 8;

  // ---- configuration, set by the testbench ----
  int unsigned     lat_min = 4;
  int unsigned     lat_max = 40;
  int unsigned     ready_pct = 80;  // chance a ready is high in a cycle
  int unsigned     resp_pct = 80;  // chance a pending response is offered
  bit              excl_monitor = 1'b1;
  bit              debug = 1'b0;
  int unsigned     max_reads = 1000;

  // Accesses in [slow_lo, slow_hi) answer after slow_lat cycles
  longint unsigned slow_lo = 0;
  longint unsigned slow_hi = 0;
  int unsigned     slow_lat = 0;

  // Latency ranges: an access in [lo, hi) answers after cycles, the first
  // matching range winning, ahead of the slow range
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     cycles;
  } lat_range_t;
  lat_range_t lat_ranges[$];

  // Long tail: long_pct of the transactions take lat_max to long_max cycles
  int unsigned long_pct = 0;
  int unsigned long_max = 0;

  // Stalls: each cycle starts, with stall_permille chance, a stall of up to
  // stall_max cycles in which no ready is given and no response is offered
  int unsigned stall_permille = 0;
  int unsigned stall_max = 0;
  int unsigned stall_left = 0;

  // Write responses of different IDs may overtake each other
  bit b_reorder = 1'b0;

  // When write_lat_max is set, a write outside the latency and slow ranges
  // answers after write_lat_min to write_lat_max cycles, drawn per write
  int unsigned write_lat_min = 0;
  int unsigned write_lat_max = 0;

  // With write_at_resp a write's bytes reach memory when its response is
  // accepted, so a read sent before that response returns the old data
  bit write_at_resp = 1'b0;

  // Read counters: each counts the reads in [lo, hi) accepted on AR
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     count;
  } ar_counter_t;
  ar_counter_t ar_counters[int unsigned];
  int unsigned ar_counter_next = 0;

  function automatic int unsigned ar_counter_open(longint unsigned lo, longint unsigned hi);
    ar_counters[ar_counter_next] = '{lo: lo, hi: hi, count: 0};
    return ar_counter_next++;
  endfunction

  // Error ranges: reads and writes answered SLVERR (2) or DECERR (3)
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              on_read;
    bit              on_write;
    logic [1:0]      resp;
  } err_range_t;
  err_range_t err_ranges[$];

  // Forced exclusive failures: the first count exclusive writes to a line
  // are answered OKAY and write nothing, whatever the reservation says
  typedef struct {
    longint unsigned line;
    int unsigned     count;
  } excl_fail_t;
  excl_fail_t        excl_fails           [$];
  bit                excl_fail_on = 1'b0;
  int unsigned       excl_fail_forced = 0;

  // ---- storage, one byte per entry ----
  logic        [7:0] mem                  [longint unsigned];

  function automatic logic [7:0] read_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic logic [31:0] read_word(longint unsigned addr);
    return {read_byte(addr + 3), read_byte(addr + 2), read_byte(addr + 1), read_byte(addr)};
  endfunction

  function automatic void write_word(longint unsigned addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) mem[addr+i] = value[8*i+:8];
  endfunction

  function automatic logic [1:0] error_for(longint unsigned addr, bit is_write);
    foreach (err_ranges[i]) begin
      if (addr >= err_ranges[i].lo && addr < err_ranges[i].hi &&
          (is_write ? err_ranges[i].on_write : err_ranges[i].on_read))
        return err_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic bit excl_fail_take(longint unsigned addr);
    foreach (excl_fails[i]) begin
      if (excl_fails[i].line == addr / 128 && excl_fails[i].count > 0) begin
        excl_fails[i].count--;
        excl_fail_forced++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Timing options of this model alone
  initial begin
    void'($value$plusargs("long_pct=%d", long_pct));
    void'($value$plusargs("long_max=%d", long_max));
    void'($value$plusargs("stall_permille=%d", stall_permille));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("write_lat_min=%d", write_lat_min));
    void'($value$plusargs("write_lat_max=%d", write_lat_max));
    write_at_resp = $test$plusargs("write_at_resp");
    b_reorder = $test$plusargs("b_reorder");
  end

  // Lines of "ADDR COUNT" from +excl_fail=FILE
  initial begin
    string           path;
    int              fd;
    longint unsigned addr;
    int unsigned     count;
    if ($value$plusargs("excl_fail=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      while ($fscanf(
          fd, "%h %d", addr, count
      ) == 2)
      excl_fails.push_back('{line: addr / 128, count: count});
      $fclose(fd);
      excl_fail_on = 1'b1;
    end
  end

  // Lines of "LO HI CYCLES" from +latency=FILE
  initial begin
    string           path;
    int              fd;
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     cycles;
    if ($value$plusargs("latency=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      while ($fscanf(
          fd, "%h %h %d", lo, hi, cycles
      ) == 3)
      lat_ranges.push_back('{lo: lo, hi: hi, cycles: cycles});
      $fclose(fd);
    end
  end

  // The run script fails a case that leaves forced failures unused
  final begin
    if (excl_fail_on) begin
      automatic int unsigned left = 0;
      foreach (excl_fails[i]) left += excl_fails[i].count;
      $display("exclusive write failures forced %0d, left %0d", excl_fail_forced, left);
    end
  end

  // ---- statistics ----
  int unsigned     reads_outstanding;
  int unsigned     reads_outstanding_max;
  longint unsigned reads_total;
  longint unsigned writes_total;
  longint unsigned r_beats;
  longint unsigned r_stall_cycles;  // rvalid high and rready low
  int unsigned     protocol_errors;

  // ---- read transactions ----
  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     beats_left;
    longint unsigned ready_at;
    bit              excl;
  } read_t;
  read_t reads[$];

  // exclusive monitor, one reservation per ID
  longint unsigned excl_addr[logic [ID_W-1:0]];

  longint unsigned cycle;

  int cur_read;  // index of the read whose beat is on the R channel, -1 none

  // ---- write transactions ----
  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     beats_left;
    bit              excl;
    logic [1:0]      resp;
    bit              excl_ok;
    longint unsigned line;
    longint unsigned serial;
  } write_t;
  write_t aw_queue[$];
  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned ready_at;
    longint unsigned serial;
  } bresp_t;
  bresp_t b_queue[$];
  longint unsigned write_serial;

  // Bytes of writes that wait for their response, under write_at_resp
  typedef struct {
    longint unsigned serial;
    longint unsigned addr;
    logic [7:0]      data;
  } held_byte_t;
  held_byte_t held_bytes[$];

  function automatic void commit_write(longint unsigned serial);
    int i = 0;
    while (i < held_bytes.size()) begin
      if (held_bytes[i].serial == serial) begin
        mem[held_bytes[i].addr] = held_bytes[i].data;
        held_bytes.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  int cur_bresp;  // index of the response on the B channel, -1 none

  function automatic bit coin(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic longint unsigned latency(longint unsigned addr);
    foreach (lat_ranges[i]) begin
      if (addr >= lat_ranges[i].lo && addr < lat_ranges[i].hi)
        return longint'(lat_ranges[i].cycles);
    end
    if (addr >= slow_lo && addr < slow_hi) return longint'(slow_lat);
    if (long_pct != 0 && coin(long_pct)) return longint'($urandom_range(long_max, lat_max));
    return longint'($urandom_range(lat_max, lat_min));
  endfunction

  function automatic longint unsigned write_latency(longint unsigned addr);
    if (write_lat_max == 0) return latency(addr);
    foreach (lat_ranges[i]) begin
      if (addr >= lat_ranges[i].lo && addr < lat_ranges[i].hi)
        return longint'(lat_ranges[i].cycles);
    end
    if (addr >= slow_lo && addr < slow_hi) return longint'(slow_lat);
    return longint'($urandom_range(write_lat_max, write_lat_min));
  endfunction

  // The oldest outstanding read of each ID, so one ID's reads return in order
  function automatic bit oldest_of_id(int index);
    for (int i = 0; i < index; i++) if (reads[i].id == reads[index].id) return 1'b0;
    return 1'b1;
  endfunction

  // Index of the write response to offer, -1 none
  function automatic int pick_bresp();
    int ready_idx[$];
    if (!b_reorder) return (b_queue.size() > 0 && b_queue[0].ready_at <= cycle) ? 0 : -1;
    foreach (b_queue[i]) begin
      automatic bit oldest = 1'b1;
      for (int j = 0; j < i; j++) if (b_queue[j].id == b_queue[i].id) oldest = 1'b0;
      if (oldest && b_queue[i].ready_at <= cycle) ready_idx.push_back(i);
    end
    if (ready_idx.size() == 0) return -1;
    return ready_idx[$urandom_range(ready_idx.size()-1)];
  endfunction

  // Outputs change at the falling edge, half a cycle after the decision, so
  // the design and its bound checkers never see them change on a rising edge.
  logic awready_n, wready_n, bvalid_n, arready_n, rvalid_n, rlast_n;
  logic [ID_W-1:0] bid_n, rid_n;
  logic [1:0] bresp_n, rresp_n;
  logic [DATA_W-1:0] rdata_n;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {awready, wready, bvalid, arready, rvalid, rlast} <= '0;
    end else begin
      {awready, wready, bvalid, arready, rvalid, rlast} <= {
        awready_n, wready_n, bvalid_n, arready_n, rvalid_n, rlast_n
      };
      {bid, rid, bresp, rresp, rdata} <= {bid_n, rid_n, bresp_n, rresp_n, rdata_n};
    end
  end

  // ---- channel process ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready_n <= 1'b0;
      wready_n  <= 1'b0;
      bvalid_n  <= 1'b0;
      arready_n <= 1'b0;
      rvalid_n  <= 1'b0;
      rlast_n   <= 1'b0;
      reads.delete();
      aw_queue.delete();
      b_queue.delete();
      held_bytes.delete();
      write_serial = 0;
      excl_addr.delete();
      reads_outstanding = 0;
      cur_read          = -1;
      cur_bresp         = -1;
      stall_left        = 0;
      cycle             = 0;
    end else begin
      cycle = cycle + 1;

      // stall window
      if (stall_left > 0) stall_left--;
      else if (stall_permille != 0 && $urandom_range(999) < stall_permille)
        stall_left = $urandom_range(stall_max, 1);

      // AR
      if (arvalid && arready) begin
        read_t rd;
        rd.id         = arid;
        rd.addr       = longint'(araddr);
        rd.beats_left = int'(arlen) + 1;
        rd.ready_at   = cycle + latency(longint'(araddr));
        rd.excl       = arlock;
        if (arsize != 3'd5 || arburst != 2'b01) protocol_errors++;
        if ((araddr % 128) + (64'(arlen) + 1) * BYTES > 128) protocol_errors++;
        if (arlock && excl_monitor) excl_addr[arid] = longint'(araddr);
        if (debug) $display("AXI %0d: AR id %02x addr %012x len %0d", cycle, arid, araddr, arlen);
        reads.push_back(rd);
        reads_outstanding = reads_outstanding + 1;
        reads_total++;
        foreach (ar_counters[c])
        if (longint'(araddr) >= ar_counters[c].lo && longint'(araddr) < ar_counters[c].hi)
          ar_counters[c].count++;
        if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
      end
      arready_n <= coin(ready_pct) && (reads.size() < max_reads) && stall_left == 0;

      // R: finish the beat on the channel, then maybe offer another
      if (rvalid && !rready) r_stall_cycles++;
      if (rvalid && rready) begin
        if (debug) $display("AXI %0d: R id %02x resp %0d last %0d", cycle, rid, rresp, rlast);
        r_beats++;
        reads[cur_read].beats_left--;
        reads[cur_read].addr += BYTES;
        if (reads[cur_read].beats_left == 0) begin
          reads.delete(cur_read);
          reads_outstanding = reads_outstanding - 1;
        end
        cur_read = -1;
        rvalid_n <= 1'b0;
      end
      if (!(rvalid && !rready) && cur_read < 0 && stall_left == 0 && coin(resp_pct)) begin
        automatic int ready_idx[$];
        foreach (reads[i])
        if (reads[i].ready_at <= cycle && oldest_of_id(i)) ready_idx.push_back(i);
        if (ready_idx.size() > 0) begin
          automatic int pick = ready_idx[$urandom_range(ready_idx.size()-1)];
          logic [DATA_W-1:0] data;
          logic [1:0] resp;
          for (int b = 0; b < BYTES; b++) data[8*b+:8] = read_byte(reads[pick].addr + b);
          resp = error_for(reads[pick].addr, 1'b0);
          if (resp == 2'b00 && reads[pick].excl && excl_monitor) resp = 2'b01;
          cur_read = pick;
          rvalid_n <= 1'b1;
          rid_n    <= reads[pick].id;
          rdata_n  <= (resp[1]) ? {DATA_W{1'bx}} : data;
          rresp_n  <= resp;
          rlast_n  <= (reads[pick].beats_left == 1);
        end
      end

      // AW
      if (awvalid && awready) begin
        write_t wr;
        wr.id = awid;
        wr.addr = longint'(awaddr);
        wr.beats_left = int'(awlen) + 1;
        wr.excl = awlock;
        wr.resp = error_for(longint'(awaddr), 1'b1);
        wr.line = longint'(awaddr);
        wr.serial = write_serial++;
        wr.excl_ok = awlock && excl_monitor && excl_addr.exists(awid) &&
            (excl_addr[awid] == longint'(awaddr));
        if (awlock && excl_monitor && wr.resp == 2'b00 && excl_fail_take(longint'(awaddr)))
          wr.excl_ok = 1'b0;

        // Every write that updates memory, a successful exclusive one
        // included, clears the other IDs' reservations on its line, so two
        // interleaved exclusive sequences on one line cannot both succeed.
        if (wr.resp == 2'b00 && (!awlock || wr.excl_ok)) begin
          foreach (excl_addr[id])
          if (id != awid && excl_addr[id] / 128 == longint'(awaddr) / 128) excl_addr.delete(id);
        end
        if (awsize != 3'd5 || awburst != 2'b01) protocol_errors++;
        if ((awaddr % 128) + (64'(awlen) + 1) * BYTES > 128) protocol_errors++;
        aw_queue.push_back(wr);
        if (debug) $display("AXI %0d: AW id %02x addr %012x len %0d", cycle, awid, awaddr, awlen);
        writes_total++;
      end
      awready_n <= coin(ready_pct) && (aw_queue.size() < 16) && stall_left == 0;

      // W, in AW order
      if (wvalid && wready) begin
        if (aw_queue.size() == 0) begin
          protocol_errors++;
        end else begin
          bit do_write;
          do_write = (aw_queue[0].resp == 2'b00) && (!aw_queue[0].excl || aw_queue[0].excl_ok);
          for (int b = 0; b < BYTES; b++) begin
            if (do_write && wstrb[b] && write_at_resp)
              held_bytes.push_back('{serial: aw_queue[0].serial, addr: aw_queue[0].addr + b,
                                   data: wdata[8*b+:8]});
            else if (do_write && wstrb[b]) mem[aw_queue[0].addr+b] = wdata[8*b+:8];
          end
          aw_queue[0].addr += BYTES;
          aw_queue[0].beats_left--;
          if (wlast != (aw_queue[0].beats_left == 0)) protocol_errors++;
          if (aw_queue[0].beats_left == 0) begin
            bresp_t br;
            br.id   = aw_queue[0].id;
            br.resp = aw_queue[0].resp;
            if (br.resp == 2'b00 && aw_queue[0].excl && aw_queue[0].excl_ok) begin
              br.resp = 2'b01;
              excl_addr.delete(aw_queue[0].id);
            end
            br.ready_at = cycle + write_latency(aw_queue[0].line);
            br.serial   = aw_queue[0].serial;
            b_queue.push_back(br);
            void'(aw_queue.pop_front());
          end
        end
      end
      wready_n <= coin(ready_pct) && (aw_queue.size() > 0) && stall_left == 0;

      // B, in order within an ID
      if (bvalid && bready) begin
        if (debug) $display("AXI %0d: B id %02x resp %0d", cycle, bid, bresp);
        commit_write(b_queue[cur_bresp].serial);
        b_queue.delete(cur_bresp);
        cur_bresp = -1;
        bvalid_n <= 1'b0;
      end else if (!bvalid && stall_left == 0) begin
        automatic int pick = pick_bresp();
        if (pick >= 0 && coin(resp_pct)) begin
          cur_bresp = pick;
          bvalid_n <= 1'b1;
          bid_n    <= b_queue[pick].id;
          bresp_n  <= b_queue[pick].resp;
        end
      end
    end
  end

endmodule
