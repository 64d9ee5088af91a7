// ============================================================================
// oc_variant_tb.sv : vector testbench for the variant unit
// ============================================================================

module oc_variant_tb
  import oc_pkg::*;
;

  localparam int unsigned MAX_CHUNKS = 32768;
  localparam int unsigned FIELDS = 5 + 4 * OC_VAR_SLOTS;
  localparam int unsigned FULL_RATE_CHUNKS = 2000;

  typedef logic [OC_VAR_SLOTS-1:0][OC_WORD_W-1:0] slots_t;

  typedef struct {
    logic [7:0]              opcode;
    logic [3:0]              modifier;
    logic [2:0]              chunk;
    logic                    last;
    logic [OC_VAR_SLOTS-1:0] mask;
    slots_t                  a;
    slots_t                  b;
    slots_t                  c;
    slots_t                  result;
  } vector_t;

  typedef struct {
    int unsigned index;
    oc_wb_tag_t  tag;
  } pending_t;

  logic               clk;
  logic               rst_n;
  logic               req_valid;
  oc_var_req_t        req;
  logic               req_ready;
  logic               rsp_valid;
  oc_var_rsp_t        rsp;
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

  oc_variant u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .co_var_req_valid_c (req_valid),
      .co_var_req_c       (req),
      .var_co_req_ready_c (req_ready),
      .var_wb_rsp_valid_e8(rsp_valid),
      .var_wb_rsp_e8      (rsp),
      .wb_var_rsp_ready_w (rsp_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---- vector file ----
  task automatic load_vectors(string path);
    int unsigned base;
    $readmemh(path, image);
    num_vectors = image[0];
    if (num_vectors == 0 || num_vectors > MAX_CHUNKS) $fatal(1, "bad vector count in %s", path);
    for (int unsigned n = 0; n < num_vectors; n++) begin
      base                = 1 + n * FIELDS;
      vectors[n].opcode   = image[base][7:0];
      vectors[n].modifier = image[base+1][3:0];
      vectors[n].chunk    = image[base+2][2:0];
      vectors[n].last     = image[base+3][0];
      vectors[n].mask     = image[base+4][OC_VAR_SLOTS-1:0];
      for (int s = 0; s < OC_VAR_SLOTS; s++) begin
        vectors[n].a[s]      = image[base+5+s];
        vectors[n].b[s]      = image[base+5+OC_VAR_SLOTS+s];
        vectors[n].c[s]      = image[base+5+2*OC_VAR_SLOTS+s];
        vectors[n].result[s] = image[base+5+3*OC_VAR_SLOTS+s];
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
        for (int s = 0; s < OC_VAR_SLOTS; s++) begin
          if (v.mask[s]) begin
            checked++;
            if (rsp.data[s] !== v.result[s]) begin
              errors++;
              if (errors < 40) begin
                if (v.opcode == 8'(OC_OP_IDP4A))
                  $display(
                      "MISMATCH op %02h mod %h slot %0d a %08h b %08h c %08h expected %08h seen %08h",
                      v.opcode,
                      v.modifier,
                      s,
                      v.a[s],
                      v.b[s],
                      v.c[s],
                      v.result[s],
                      rsp.data[s]
                  );
                else
                  $display(
                      "MISMATCH op %02h slot %0d a %08h_%08h b %08h_%08h c %08h_%08h expected %08h seen %08h",
                      v.opcode,
                      s,
                      v.a[s|1],
                      v.a[s&~1],
                      v.b[s|1],
                      v.b[s&~1],
                      v.c[s|1],
                      v.c[s&~1],
                      v.result[s],
                      rsp.data[s]
                  );
              end
            end
          end
        end
      end
    end
  end

  // ---- stimulus ----
  task automatic send(int unsigned index);
    vector_t v;
    v            = vectors[index];
    req_valid    = 1'b1;
    req.opcode   = oc_opcode_e'(v.opcode);
    req.modifier = v.modifier;
    req.chunk    = v.chunk;
    req.last     = v.last;
    req.mask     = v.mask;
    req.a        = v.a;
    req.b        = v.b;
    req.c        = v.c;
    req.tag      = oc_wb_tag_t'({$urandom(), $urandom()});
    pending.push_back('{index: index, tag: req.tag});
    do @(posedge clk); while (!req_ready);
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  initial begin
    string path;
    int    seed;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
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
    rst_n <= 1'b1;

    for (int unsigned i = 0; i < num_vectors; i++) begin
      // Full rate first: no gaps and write-back always ready
      full_rate    = (i > 0) && (i < FULL_RATE_CHUNKS);
      random_ready = (i >= FULL_RATE_CHUNKS);
      if (i == FULL_RATE_CHUNKS + (num_vectors - FULL_RATE_CHUNKS) / 2) begin
        rst_n <= 1'b0;
        pending.delete();
        repeat (2) @(negedge clk);
        rst_n <= 1'b1;
      end
      if (random_ready) begin
        while ($urandom_range(5) == 0) @(negedge clk);
      end
      send(i);
    end
    full_rate    = 1'b0;
    random_ready = 1'b0;
    repeat (40) @(posedge clk);

    if (pending.size() != 0) begin
      $display("ERROR: %0d responses missing", pending.size());
      errors++;
    end
    if (stalls != 0) begin
      $display("ERROR: %0d stall cycles at full rate", stalls);
      errors++;
    end
    $display("oc_variant_tb: %0d chunks, %0d slot results checked, %0d errors", num_vectors,
             checked, errors);
    if (errors != 0) $fatal(1, "FAILED");
    $display("PASSED");
    $finish;
  end

endmodule
