// ============================================================================
// oc_decode_tb.sv : decoder legality and field test
// ============================================================================

module oc_decode_tb;
  import oc_pkg::*;

  // ==========================================================================
  // Reference table
  // ==========================================================================

  // Bit masks of the 64-bit word, below the opcode and guard
  localparam logic [63:0] B_MOD = 64'h000F_0000_0000_0000;
  localparam logic [63:0] B_MOD0 = 64'h0001_0000_0000_0000;
  localparam logic [63:0] B_MOD01 = 64'h0003_0000_0000_0000;
  localparam logic [63:0] B_MOD3 = 64'h0007_0000_0000_0000;
  localparam logic [63:0] B_RD = 64'h0000_FC00_0000_0000;
  localparam logic [63:0] B_PD = 64'h0000_0C00_0000_0000;
  localparam logic [63:0] B_RA = 64'h0000_03F0_0000_0000;
  localparam logic [63:0] B_SUB = 64'h0000_000F_0000_0000;
  localparam logic [63:0] B_SUBP = 64'h0000_0003_0000_0000;
  localparam logic [63:0] B_IMM = 64'h0000_0000_FFFF_FFFF;
  localparam logic [63:0] B_RB = 64'h0000_0000_FC00_0000;
  localparam logic [63:0] B_RC = 64'h0000_0000_03F0_0000;
  localparam logic [63:0] B_I20 = 64'h0000_0000_000F_FFFF;
  localparam logic [63:0] B_SR = 64'h0000_0000_0000_00FF;
  localparam logic [63:0] B_BAR = 64'h0000_0000_0000_07FF;
  localparam logic [63:0] B_BODY = 64'h00FF_FFFF_FFFF_FFFF & ~64'h00F0_0000_0000_0000;

  typedef enum int {
    V_NONE,
    V_BAR,
    V_SR,
    V_CMP,
    V_MUFU,
    V_SPACE,
    V_ATOM,
    V_PAIR3,
    V_PAIR4
  } vkind_e;

  typedef struct {
    bit          defined;
    bit          this_build;
    logic [63:0] used;
    vkind_e      vkind;
    oc_class_e   cls;
    int          nregs_src;   // number of source registers read (ra, rb, rc in order)
    bit          writes_rd;
    bit          writes_pd;
  } spec_t;

  function automatic spec_t spec_of(input logic [7:0] op);
    spec_t s;
    bit compute;
    compute      = (OC_BUILD_VARIANT == OC_VARIANT_COMPUTE);
    s.defined    = 1;
    s.this_build = 1;
    s.used       = '0;
    s.vkind      = V_NONE;
    s.cls        = OC_CLASS_ALU;
    s.nregs_src  = 0;
    s.writes_rd  = 0;
    s.writes_pd  = 0;
    case (op)
      8'h00, 8'h01, 8'h04: s.cls = OC_CLASS_CTRL;
      8'h02: begin
        s.cls  = OC_CLASS_CTRL;
        s.used = B_IMM;
      end
      8'h03: begin
        s.cls   = OC_CLASS_CTRL;
        s.used  = B_MOD3 | B_BAR;
        s.vkind = V_BAR;
      end
      8'h08: begin
        s.used = B_RD | B_RA;
        s.writes_rd = 1;
        s.nregs_src = 1;
      end
      8'h09: begin
        s.used = B_RD | B_IMM;
        s.writes_rd = 1;
      end
      8'h0A: begin
        s.used = B_RD | B_SR;
        s.writes_rd = 1;
        s.vkind = V_SR;
      end
      8'h0B: begin
        s.used = B_RD | B_RA | B_RB | B_SUBP;
        s.writes_rd = 1;
        s.nregs_src = 2;
      end
      8'h10, 8'h11, 8'h12, 8'h14, 8'h15, 8'h16, 8'h17, 8'h18, 8'h19, 8'h20, 8'h21, 8'h23, 8'h24,
      8'h30, 8'h31: begin
        s.used = B_RD | B_RA | B_RB;
        s.writes_rd = 1;
        s.nregs_src = 2;
      end
      8'h13, 8'h22, 8'h32: begin
        s.used = B_RD | B_RA | B_RB | B_RC;
        s.writes_rd = 1;
        s.nregs_src = 3;
      end
      8'h1B, 8'h1C: begin
        s.used = B_RD | B_RA | B_RB | B_MOD0;
        s.writes_rd = 1;
        s.nregs_src = 2;
      end
      8'h1D: begin
        s.used = B_PD | B_RA | B_RB | B_MOD;
        s.writes_pd = 1;
        s.nregs_src = 2;
        s.vkind = V_CMP;
      end
      8'h25: begin
        s.used = B_PD | B_RA | B_RB | B_MOD3;
        s.writes_pd = 1;
        s.nregs_src = 2;
        s.vkind = V_CMP;
      end
      8'h26, 8'h27: begin
        s.used = B_RD | B_RA | B_MOD0;
        s.writes_rd = 1;
        s.nregs_src = 1;
      end
      8'h38: begin
        s.cls = OC_CLASS_SFU;
        s.used = B_RD | B_RA | B_MOD3;
        s.writes_rd = 1;
        s.nregs_src = 1;
        s.vkind = V_MUFU;
      end
      8'h40, 8'h41: begin
        s.cls = OC_CLASS_VAR;
        s.this_build = compute;
        s.used = B_RD | B_RA | B_RB;
        s.writes_rd = 1;
        s.nregs_src = 2;
        s.vkind = V_PAIR3;
      end
      8'h42: begin
        s.cls = OC_CLASS_VAR;
        s.this_build = compute;
        s.used = B_RD | B_RA | B_RB | B_RC;
        s.writes_rd = 1;
        s.nregs_src = 3;
        s.vkind = V_PAIR4;
      end
      8'h48: begin
        s.cls = OC_CLASS_VAR;
        s.this_build = !compute;
        s.used = B_RD | B_RA | B_RB | B_RC | B_MOD01;
        s.writes_rd = 1;
        s.nregs_src = 3;
      end
      8'h50: begin
        s.cls = OC_CLASS_LSU;
        s.used = B_RD | B_RA | B_SUB | B_I20;
        s.writes_rd = 1;
        s.nregs_src = 1;
        s.vkind = V_SPACE;
      end
      8'h51: begin
        s.cls = OC_CLASS_LSU;
        s.used = B_RA | B_RB | B_SUB | B_I20;
        s.nregs_src = 2;
        s.vkind = V_SPACE;
      end
      8'h52: begin
        s.cls = OC_CLASS_LSU;
        s.used = B_RD | B_RA | B_RB | B_RC | B_SUB | B_I20 | B_MOD;
        s.writes_rd = 1;
        s.nregs_src = 3;
        s.vkind = V_ATOM;
      end
      default: s.defined = 0;
    endcase
    return s;
  endfunction

  // ---- value rules ----
  function automatic bit values_ok(input logic [63:0] word, input vkind_e k);
    logic [3:0] md;
    logic [3:0] sb;
    md = word[51:48];
    sb = word[35:32];
    case (k)
      V_BAR: return (word[4:0] == 0) && (word[10:0] <= 1024);
      V_SR: return word[7:0] <= 6;
      V_CMP: return md[2:0] <= 5;
      V_MUFU: return md[2:0] != 7;
      V_SPACE: return sb <= 4;
      V_ATOM:
      return (sb <= 4) && (!md[3] || (md[2:0] == 1) || (md[2:0] == 2)) &&
          ((md[2:0] == 7) || (word[25:20] == 0));
      V_PAIR3: return !word[42] && !word[36] && !word[26];
      V_PAIR4: return !word[42] && !word[36] && !word[26] && !word[20];
      default: return 1;
    endcase
  endfunction

  function automatic bit legal(input logic [63:0] word);
    spec_t s;
    s = spec_of(word[63:56]);
    if (!s.defined || !s.this_build) return 0;
    if ((word & B_BODY & ~s.used) != 0) return 0;
    if (!word[55] && (word[54:52] != 0)) return 0;
    return values_ok(word, s.vkind);
  endfunction

  // Highest register index touched, pairs counted with their odd half
  function automatic int top_reg(input logic [63:0] word);
    spec_t s;
    int    top;
    int    pair;
    s    = spec_of(word[63:56]);
    top  = -1;
    pair = (s.vkind == V_PAIR3) || (s.vkind == V_PAIR4);
    if (s.writes_rd) top = int'(word[47:42]) + pair;
    if (s.nregs_src >= 1) top = max(top, int'(word[41:36]) + pair);
    if (s.nregs_src >= 2) top = max(top, int'(word[31:26]) + pair);
    if ((s.nregs_src >= 3) && ((s.vkind != V_ATOM) || (word[50:48] == 7)))
      top = max(top, int'(word[25:20]) + pair);
    return top;
  endfunction

  function automatic int max(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Device
  // ==========================================================================

  oc_raw_instr_t                  instr;
  oc_pc_t                         pc;
  oc_cause_e                      cause_in;
  logic          [OC_NREGS_W-1:0] nregs;
  oc_instr_t                      dec;

  oc_decode u_dut (
      .fe_de_instr_d(instr),
      .fe_de_pc_d   (pc),
      .fe_de_cause_d(cause_in),
      .de_nregs_d   (nregs),
      .de_ib_instr_d(dec)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int errors = 0;
  int checks = 0;
  int hist[oc_cause_e];

  task automatic check(input logic [63:0] word, input int nr, input oc_cause_e fetch_cause,
                       input string what);
    spec_t     s;
    oc_cause_e want;
    instr    = word;
    nregs    = OC_NREGS_W'(nr);
    cause_in = fetch_cause;
    pc       = 16'($urandom);
    #1;
    s = spec_of(word[63:56]);
    if (fetch_cause != OC_CAUSE_NONE) want = fetch_cause;
    else if (!legal(word)) want = OC_CAUSE_ILLEGAL;
    else if (top_reg(word) >= nr) want = OC_CAUSE_REG_RANGE;
    else want = OC_CAUSE_NONE;
    checks++;
    hist[want]++;
    if (dec.cause != want) begin
      errors++;
      if (errors < 20)
        $display(
            "ERROR %s: word %016h nregs %0d cause %0d expected %0d", what, word, nr, dec.cause, want
        );
    end
    if ((want == OC_CAUSE_NONE) && !check_fields(word, s)) begin
      errors++;
      if (errors < 20) $display("ERROR %s: fields of %016h", what, word);
    end
  endtask

  function automatic bit check_fields(input logic [63:0] word, input spec_t s);
    bit ok;
    bit mem;
    ok  = 1;
    mem = (s.cls == OC_CLASS_LSU);
    ok &= (dec.pc == pc);
    ok &= (dec.opcode == oc_opcode_e'(word[63:56]));
    ok &= (dec.unit_class == s.cls);
    ok &= (dec.rd_wr == s.writes_rd);
    ok &= (dec.pd_wr == s.writes_pd);
    ok &= (dec.ra_rd == (s.nregs_src >= 1));
    ok &= (dec.rb_rd == (s.nregs_src >= 2));
    ok &= (dec.rc_rd == ((s.nregs_src >= 3) && ((s.vkind != V_ATOM) || (word[50:48] == 7))));
    ok &= (dec.pair == ((s.vkind == V_PAIR3) || (s.vkind == V_PAIR4)));
    ok &= (dec.rd == word[47:42]) && (dec.ra == word[41:36]);
    ok &= (dec.rb == word[31:26]) && (dec.rc == word[25:20]);
    ok &= (dec.guard_en == word[55]) && (dec.guard_neg == word[54]) && (dec.guard_pred == word[53:52]);
    ok &= (dec.modifier == word[51:48]) && (dec.sub == word[35:32]);
    if (mem) ok &= (dec.imm == {{12{word[19]}}, word[19:0]});
    else ok &= (dec.imm == word[31:0]);
    return ok;
  endfunction

  // ---- stimulus helpers ----
  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  // A legal word for opcode op: random used fields, then values repaired
  function automatic logic [63:0] legal_word(input logic [7:0] op);
    spec_t        s;
    logic  [63:0] w;
    s = spec_of(op);
    w = rand64() & s.used;
    w[63:56] = op;
    if ($urandom_range(1)) w[55:52] = {1'b1, 3'($urandom)};
    case (s.vkind)
      V_BAR: w[10:0] = 11'($urandom_range(32) * 32);
      V_SR: w[7:0] = 8'($urandom_range(6));
      V_CMP: w[50:48] = 3'($urandom_range(5));
      V_MUFU: w[50:48] = 3'($urandom_range(6));
      V_SPACE: w[35:32] = 4'($urandom_range(4));
      V_ATOM: begin
        w[35:32] = 4'($urandom_range(4));
        if (!(w[50:48] inside {3'd1, 3'd2})) w[51] = 1'b0;
        if (w[50:48] != 3'd7) w[25:20] = '0;
      end
      V_PAIR3, V_PAIR4: begin
        w[42] = 0;
        w[36] = 0;
        w[26] = 0;
        w[20] = 0;
      end
      default: ;
    endcase
    return w;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // every opcode value, random body
    for (int op = 0; op < 256; op++) begin
      for (int n = 0; n < 40; n++) begin
        logic [63:0] w;
        w = rand64();
        w[63:56] = 8'(op);
        if (n < 20) w = w & ({8'hFF, 56'h0} | spec_of(8'(op)).used | 64'h00F0_0000_0000_0000);
        check(w, 64, OC_CAUSE_NONE, "any");
      end
    end

    // legal words of every defined opcode, then each illegal class
    for (int op = 0; op < 256; op++) begin
      spec_t s;
      s = spec_of(8'(op));
      if (!s.defined) continue;
      for (int n = 0; n < 200; n++) begin
        logic [63:0] w;
        int          bit_index;
        w = legal_word(8'(op));
        check(w, 64, OC_CAUSE_NONE, "legal");

        // one unused bit set
        if ((B_BODY & ~s.used) != 0) begin
          logic [63:0] spare;
          spare = B_BODY & ~s.used;
          do bit_index = $urandom_range(55); while (!spare[bit_index]);
          check(w | (64'd1 << bit_index), 64, OC_CAUSE_NONE, "unused bit");
        end

        // guard fields without guard enable
        begin
          logic [63:0] g;
          g = w;
          g[55] = 0;
          g[54:52] = 3'($urandom_range(1, 7));
          check(g, 64, OC_CAUSE_NONE, "guard");
        end

        // values outside their tables
        begin
          logic [63:0] v;
          v = w;
          case (s.vkind)
            V_BAR:
            if ($urandom_range(1)) v[10:0] = 11'($urandom_range(1025, 2047));
            else v[4:0] = 5'($urandom_range(1, 31));
            V_SR: v[7:0] = 8'($urandom_range(7, 255));
            V_CMP: v[50:48] = 3'($urandom_range(6, 7));
            V_MUFU: v[50:48] = 3'd7;
            V_SPACE: v[35:32] = 4'($urandom_range(5, 15));
            V_ATOM:
            if ($urandom_range(1)) v[35:32] = 4'($urandom_range(5, 15));
            else begin
              v[50:48] = 3'(($urandom_range(1) != 0) ? 0 : $urandom_range(3, 7));
              v[51] = 1'b1;
            end
            V_PAIR3, V_PAIR4: begin
              case ($urandom_range(
                  s.vkind == V_PAIR4 ? 3 : 2
              ))
                0: v[42] = 1;
                1: v[36] = 1;
                2: v[26] = 1;
                default: v[20] = 1;
              endcase
            end
            default: ;
          endcase
          check(v, 64, OC_CAUSE_NONE, "value");
        end

        // register range, and illegal ahead of range
        check(w, $urandom_range(1, 64), OC_CAUSE_NONE, "range");
        check(w, $urandom_range(1, 8), OC_CAUSE_NONE, "small range");

        // fetch causes pass through
        check(rand64(), $urandom_range(1, 64), oc_cause_e'(($urandom_range(2
              ) == 0) ? OC_CAUSE_PC_RANGE : ($urandom_range(1
              ) == 0) ? OC_CAUSE_SLVERR : OC_CAUSE_DECERR), "fetch");
      end
    end

    $display("decode: %0d checks, %0d legal, %0d illegal, %0d range, %0d fetch", checks,
             hist[OC_CAUSE_NONE], hist[OC_CAUSE_ILLEGAL], hist[OC_CAUSE_REG_RANGE],
             hist[OC_CAUSE_PC_RANGE] + hist[OC_CAUSE_SLVERR] + hist[OC_CAUSE_DECERR]);
    if ((errors == 0) && (hist[OC_CAUSE_NONE] > 1000) && (hist[OC_CAUSE_ILLEGAL] > 1000) &&
        (hist[OC_CAUSE_REG_RANGE] > 100)) begin
      $display("PASS oc_decode_tb");
    end else begin
      $fatal(1, "FAIL oc_decode_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
