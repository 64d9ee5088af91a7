// ============================================================================
// oc_sfu_tb.sv : vector testbench for the special-function unit
// ============================================================================

module oc_sfu_tb
  import oc_pkg::*;
;

  localparam int unsigned MAX_CHUNKS = 16384;
  localparam int unsigned FIELDS = 4 + 3 * OC_SFU_LANES;
  localparam int unsigned FULL_RATE_CHUNKS = 1000;

  typedef logic [OC_SFU_LANES-1:0][OC_WORD_W-1:0] words_t;

  typedef struct {
    logic [2:0]              fn;
    logic [2:0]              chunk;
    logic                    last;
    logic [OC_SFU_LANES-1:0] mask;
    words_t                  x;
    words_t                  low;
    words_t                  high;
  } vector_t;

  typedef struct {
    int unsigned index;
    oc_wb_tag_t  tag;
  } pending_t;

  logic               clk;
  logic               rst_n;
  logic               req_valid;
  oc_sfu_req_t        req;
  logic               req_ready;
  logic               rsp_valid;
  oc_sfu_rsp_t        rsp;
  logic               rsp_ready;

  logic        [31:0] image        [1 + MAX_CHUNKS * FIELDS];
  vector_t            vectors      [             MAX_CHUNKS];
  int unsigned        num_vectors;
  pending_t           pending      [                      $];
  int unsigned        errors;
  int unsigned        checked;
  int unsigned        stalls;
  logic               full_rate;
  logic               random_ready;
  int                 dump;

  oc_sfu u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .co_sfu_req_valid_c (req_valid),
      .co_sfu_req_c       (req),
      .sfu_co_req_ready_c (req_ready),
      .sfu_wb_rsp_valid_e8(rsp_valid),
      .sfu_wb_rsp_e8      (rsp),
      .wb_sfu_rsp_ready_w (rsp_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Ordered key: -0 and +0 are neighbours, larger floats have larger keys
  function automatic logic [31:0] order_key(logic [31:0] bits);
    return bits[31] ? ~bits : (bits | 32'h8000_0000);
  endfunction

  // ---- vector file ----
  task automatic load_vectors(string path);
    int unsigned base;
    $readmemh(path, image);
    num_vectors = image[0];
    if (num_vectors == 0 || num_vectors > MAX_CHUNKS) $fatal(1, "bad vector count in %s", path);
    for (int unsigned n = 0; n < num_vectors; n++) begin
      base             = 1 + n * FIELDS;
      vectors[n].fn    = image[base][2:0];
      vectors[n].chunk = image[base+1][2:0];
      vectors[n].last  = image[base+2][0];
      vectors[n].mask  = image[base+3][OC_SFU_LANES-1:0];
      for (int l = 0; l < OC_SFU_LANES; l++) begin
        vectors[n].x[l]    = image[base+4+l];
        vectors[n].low[l]  = image[base+4+OC_SFU_LANES+l];
        vectors[n].high[l] = image[base+4+2*OC_SFU_LANES+l];
      end
    end
  endtask

  // ---- write-back side ----
  always @(negedge clk) begin
    rsp_ready <= random_ready ? ($urandom_range(3) != 0) : 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && full_rate && req_valid && !req_ready) stalls++;
    if (rst_n && rsp_valid && rsp_ready) begin
      pending_t p;
      vector_t  v;
      if (pending.size() == 0) begin
        $display("ERROR: response without request");
        errors++;
      end else begin
        p = pending.pop_front();
        v = vectors[p.index];
        if (rsp.mask != v.mask || rsp.chunk != v.chunk || rsp.last != v.last || rsp.tag != p.tag)
        begin
          $display("ERROR vector %0d: control fields differ", p.index);
          errors++;
        end
        for (int l = 0; l < OC_SFU_LANES; l++) begin
          if (v.mask[l]) begin
            logic [31:0] k;
            checked++;
            k = order_key(rsp.data[l]);
            if (dump != 0) $fdisplay(dump, "%0d %08h %08h", v.fn, v.x[l], rsp.data[l]);
            if ($isunknown(rsp.data[l]) || k < v.low[l] || k > v.high[l]) begin
              errors++;
              if (errors < 40)
                $display(
                    "MISMATCH fn %0d x %08h seen %08h accepted keys %08h..%08h (seen key %08h)",
                    v.fn,
                    v.x[l],
                    rsp.data[l],
                    v.low[l],
                    v.high[l],
                    k
                );
            end
          end
        end
      end
    end
  end

  // ---- stimulus ----
  task automatic send(int unsigned index);
    vector_t v;
    v         = vectors[index];
    req_valid = 1'b1;
    req.fn    = oc_sfu_fn_e'(v.fn);
    req.chunk = v.chunk;
    req.last  = v.last;
    req.mask  = v.mask;
    req.a     = v.x;
    req.tag   = oc_wb_tag_t'({$urandom(), $urandom()});
    pending.push_back('{index: index, tag: req.tag});
    do @(posedge clk); while (!req_ready);
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  initial begin
    string path;
    string dump_path;
    int    seed;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    dump = 0;
    if ($value$plusargs("dump=%s", dump_path)) dump = $fopen(dump_path, "w");
    void'($urandom(seed));
    load_vectors(path);
    errors       = 0;
    checked      = 0;
    stalls       = 0;
    full_rate    = 1'b0;
    random_ready = 1'b0;
    req_valid    = 1'b0;
    req          = '0;
    rst_n        = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned i = 0; i < num_vectors; i++) begin
      // Full rate first: no gaps and write-back always ready
      full_rate    = (i > 0) && (i < FULL_RATE_CHUNKS);
      random_ready = (i >= FULL_RATE_CHUNKS);
      if (i == FULL_RATE_CHUNKS + (num_vectors - FULL_RATE_CHUNKS) / 2) begin
        rst_n = 1'b0;
        pending.delete();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
      if (random_ready) begin
        while ($urandom_range(5) == 0) @(negedge clk);
      end
      send(i);
    end
    full_rate    = 1'b0;
    random_ready = 1'b0;
    repeat (40) @(posedge clk);
    if (dump != 0) $fclose(dump);

    if (pending.size() != 0) begin
      $display("ERROR: %0d responses missing", pending.size());
      errors++;
    end
    if (stalls != 0) begin
      $display("ERROR: %0d stall cycles at full rate", stalls);
      errors++;
    end
    $display("oc_sfu_tb: %0d chunks, %0d lane results checked, %0d errors", num_vectors, checked,
             errors);
    if (errors != 0) $fatal(1, "FAILED");
    $display("PASSED");
    $finish;
  end

endmodule
