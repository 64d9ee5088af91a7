// ============================================================================
// oc_alu_tb.sv : vector testbench for the FP32/INT32 lanes
// ============================================================================

module oc_alu_tb
  import oc_pkg::*;
;

  localparam int unsigned MAX_VECTORS = 16384;
  localparam int unsigned FIELDS = 7 + 4 * OC_HALF_LANES;

  typedef struct {
    logic [7:0]    opcode;
    logic [3:0]    modifier;
    logic [31:0]   imm;
    logic          half;
    oc_half_mask_t mask;
    oc_half_mask_t psel;
    oc_half_data_t a;
    oc_half_data_t b;
    oc_half_data_t c;
    oc_half_data_t result;
    oc_half_mask_t pred;
  } vector_t;

  typedef struct {
    int unsigned index;
    longint      due;
    oc_wb_tag_t  tag;
    logic        last;
  } pending_t;

  logic        clk;
  logic        rst_n;
  logic        req_valid;
  oc_alu_req_t req;
  logic        rsp_valid;
  oc_alu_rsp_t rsp;
  logic        busy;

  vector_t     vectors     [MAX_VECTORS];
  int unsigned num_vectors;
  pending_t    pending     [          $];
  longint      cycle;
  int unsigned errors;
  int unsigned checked;
  logic        accepted_q;

  oc_alu u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .co_alu_req_valid_c (req_valid),
      .co_alu_req_c       (req),
      .alu_wb_rsp_valid_e4(rsp_valid),
      .alu_wb_rsp_e4      (rsp),
      .alu_lc_fp32_busy_e1(busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---- vector file ----
  logic [31:0] image[1 + MAX_VECTORS * FIELDS];

  task automatic load_vectors(string path);
    int unsigned base;
    $readmemh(path, image);
    num_vectors = image[0];
    if (num_vectors == 0 || num_vectors > MAX_VECTORS) $fatal(1, "bad vector count in %s", path);
    for (int unsigned n = 0; n < num_vectors; n++) begin
      base                = 1 + n * FIELDS;
      vectors[n].opcode   = image[base][7:0];
      vectors[n].modifier = image[base+1][3:0];
      vectors[n].imm      = image[base+2];
      vectors[n].half     = image[base+3][0];
      vectors[n].mask     = image[base+4][15:0];
      vectors[n].psel     = image[base+5][15:0];
      for (int l = 0; l < OC_HALF_LANES; l++) begin
        vectors[n].a[l]      = image[base+6+l];
        vectors[n].b[l]      = image[base+6+OC_HALF_LANES+l];
        vectors[n].c[l]      = image[base+6+2*OC_HALF_LANES+l];
        vectors[n].result[l] = image[base+6+3*OC_HALF_LANES+l];
      end
      vectors[n].pred = image[base+FIELDS-1][15:0];
    end
  endtask

  function automatic logic is_compare(logic [7:0] opcode);
    return opcode == 8'(OC_OP_FSETP) || opcode == 8'(OC_OP_ISETP);
  endfunction

  // ---- response check ----
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && busy != accepted_q) begin
      $display("ERROR cycle %0d: busy %0b for accepted %0b", cycle, busy, accepted_q);
      errors++;
    end
    accepted_q <= rst_n && req_valid;
    if (rst_n && rsp_valid) begin
      pending_t p;
      vector_t  v;
      if (pending.size() == 0) begin
        $display("ERROR cycle %0d: response without request", cycle);
        errors++;
      end else begin
        p = pending.pop_front();
        v = vectors[p.index];
        if (cycle != p.due) begin
          $display("ERROR cycle %0d: response due in cycle %0d", cycle, p.due);
          errors++;
        end
        if (rsp.mask != v.mask || rsp.half != v.half || rsp.tag != p.tag || rsp.last != p.last) begin
          $display("ERROR vector %0d: control fields differ", p.index);
          errors++;
        end
        for (int l = 0; l < OC_HALF_LANES; l++) begin
          if (v.mask[l]) begin
            checked++;
            if (is_compare(v.opcode)) begin
              if (rsp.pred[l] !== v.pred[l]) begin
                errors++;
                if (errors < 40)
                  $display(
                      "MISMATCH op %02h mod %h lane %0d a %08h b %08h expected pred %0b seen %0b",
                      v.opcode,
                      v.modifier,
                      l,
                      v.a[l],
                      v.b[l],
                      v.pred[l],
                      rsp.pred[l]
                  );
              end
            end else if (rsp.data[l] !== v.result[l]) begin
              errors++;
              if (errors < 40)
                $display(
                    "MISMATCH op %02h mod %h imm %08h lane %0d a %08h b %08h c %08h expected %08h seen %08h",
                    v.opcode,
                    v.modifier,
                    v.imm,
                    l,
                    v.a[l],
                    v.b[l],
                    v.c[l],
                    v.result[l],
                    rsp.data[l]
                );
            end
          end
        end
      end
    end
  end

  // ---- stimulus ----
  task automatic drive(int unsigned index);
    vector_t v;
    v = vectors[index];
    req_valid    <= 1'b1;
    req.opcode   <= oc_opcode_e'(v.opcode);
    req.modifier <= v.modifier;
    req.imm      <= v.imm;
    req.half     <= v.half;
    req.last     <= v.half;
    req.mask     <= v.mask;
    req.psel     <= v.psel;
    req.sel      <= {OC_HALF_LANES{oc_alu_decode(oc_opcode_e'(v.opcode))}};
    req.a        <= v.a;
    req.b        <= v.b;
    req.c        <= v.c;
    req.tag      <= oc_wb_tag_t'({$urandom(), $urandom()});
  endtask

  initial begin
    string path;
    int    seed;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);
    cycle      = 0;
    errors     = 0;
    checked    = 0;
    accepted_q = 1'b0;
    req_valid  = 1'b0;
    req        = '0;
    rst_n      = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned i = 0; i < num_vectors; i++) begin
      @(negedge clk);
      // Reset in mid-traffic once: in-flight requests must vanish
      if (i == num_vectors / 2) begin
        req_valid <= 1'b0;
        rst_n     <= 1'b0;
        pending.delete();
        repeat (2) @(negedge clk);
        rst_n <= 1'b1;
      end
      while ($urandom_range(
          7
      ) == 0) begin
        req_valid <= 1'b0;
        @(negedge clk);
      end
      drive(i);
      #1;
      pending.push_back('{index: i, due: cycle + OC_ALU_LATENCY, tag: req.tag, last: req.last});
    end
    @(negedge clk);
    req_valid <= 1'b0;
    repeat (OC_ALU_LATENCY + 3) @(posedge clk);

    if (pending.size() != 0) begin
      $display("ERROR: %0d responses missing", pending.size());
      errors++;
    end
    $display("oc_alu_tb: %0d requests, %0d lane results checked, %0d errors", num_vectors, checked,
             errors);
    if (errors != 0) $fatal(1, "FAILED");
    $display("PASSED");
    $finish;
  end

endmodule
