// ============================================================================
// oc_decode.sv : instruction decoder with encoding and range checks
// ============================================================================

module oc_decode
  import oc_pkg::*;
#(
    parameter oc_variant_e VARIANT = OC_BUILD_VARIANT
) (
    input  oc_raw_instr_t                  fe_de_instr_d,
    input  oc_pc_t                         fe_de_pc_d,
    input  oc_cause_e                      fe_de_cause_d,
    input  logic          [OC_NREGS_W-1:0] de_nregs_d,
    output oc_instr_t                      de_ib_instr_d
);

  localparam logic [3:0] MOD_NONE = 4'b0000;
  localparam logic [3:0] MOD_UNS = 4'b0001;
  localparam logic [3:0] MOD_LOW3 = 4'b0111;
  localparam logic [3:0] MOD_ALL = 4'b1111;
  localparam logic [3:0] SUB_NONE = 4'b0000;
  localparam logic [3:0] SUB_PRED = 4'b0011;
  localparam logic [3:0] SUB_ALL = 4'b1111;

  localparam logic [2:0] CMP_MAX = 3'(OC_CMP_GE);
  localparam logic [2:0] SFU_MAX = 3'(OC_SFU_COS);
  localparam logic [3:0] SPACE_MAX = 4'(OC_SPACE_SHARED);
  localparam logic [7:0] SR_MAX = 8'(OC_SR_NTID);
  localparam logic [OC_BAR_COUNT_W-1:0] BAR_COUNT_MAX = OC_BAR_COUNT_W'(1024);

  // Immediate use
  typedef enum logic [2:0] {
    IMM_NONE,  // register format, imm[31:0] holds rb, rc and zeros
    IMM_OFS,   // register format with imm20
    IMM_FULL,  // imm32
    IMM_SR,    // imm[7:0]
    IMM_BAR    // imm[10:0]
  } imm_use_e;

  oc_instr_fields_t                  f;
  oc_reg_t                           rb;
  oc_reg_t                           rc;
  logic             [OC_IMM20_W-1:0] imm20;

  // ---- per-opcode field use ----
  logic                              known;
  oc_class_e                         unit_class;
  logic                              use_rd;
  logic                              use_pd;
  logic                              use_ra;
  logic                              use_rb;
  logic                              use_rc;
  logic                              pair;
  logic             [           3:0] mod_mask;
  logic             [           3:0] sub_mask;
  imm_use_e                          imm_use;
  logic                              value_bad;

  assign f     = oc_instr_fields_t'(fe_de_instr_d);
  assign rb    = f.imm[31:26];
  assign rc    = f.imm[25:20];
  assign imm20 = f.imm[OC_IMM20_W-1:0];

  always_comb begin
    known      = 1'b1;
    unit_class = OC_CLASS_ALU;
    use_rd     = 1'b0;
    use_pd     = 1'b0;
    use_ra     = 1'b0;
    use_rb     = 1'b0;
    use_rc     = 1'b0;
    pair       = 1'b0;
    mod_mask   = MOD_NONE;
    sub_mask   = SUB_NONE;
    imm_use    = IMM_NONE;
    value_bad  = 1'b0;

    case (f.opcode)
      OC_OP_NOP, OC_OP_EXIT, OC_OP_FENCE: begin
        unit_class = OC_CLASS_CTRL;
      end
      OC_OP_BRA: begin
        unit_class = OC_CLASS_CTRL;
        imm_use    = IMM_FULL;
      end
      OC_OP_BAR: begin
        unit_class = OC_CLASS_CTRL;
        mod_mask   = MOD_LOW3;
        imm_use    = IMM_BAR;
        value_bad  = (f.imm[4:0] != '0) || (f.imm[OC_BAR_COUNT_W-1:0] > BAR_COUNT_MAX);
      end
      OC_OP_MOV: begin
        use_rd = 1'b1;
        use_ra = 1'b1;
      end
      OC_OP_MOVI: begin
        use_rd  = 1'b1;
        imm_use = IMM_FULL;
      end
      OC_OP_S2R: begin
        use_rd    = 1'b1;
        imm_use   = IMM_SR;
        value_bad = f.imm[7:0] > SR_MAX;
      end
      OC_OP_SEL: begin
        use_rd   = 1'b1;
        use_ra   = 1'b1;
        use_rb   = 1'b1;
        sub_mask = SUB_PRED;
      end
      OC_OP_IADD, OC_OP_ISUB, OC_OP_IMUL, OC_OP_AND, OC_OP_OR, OC_OP_XOR, OC_OP_SHL, OC_OP_SHR,
      OC_OP_SRA, OC_OP_FADD, OC_OP_FMUL, OC_OP_FMIN, OC_OP_FMAX, OC_OP_HADD2, OC_OP_HMUL2: begin
        use_rd = 1'b1;
        use_ra = 1'b1;
        use_rb = 1'b1;
      end
      OC_OP_IMAD, OC_OP_FFMA, OC_OP_HFMA2: begin
        use_rd = 1'b1;
        use_ra = 1'b1;
        use_rb = 1'b1;
        use_rc = 1'b1;
      end
      OC_OP_IMIN, OC_OP_IMAX: begin
        use_rd   = 1'b1;
        use_ra   = 1'b1;
        use_rb   = 1'b1;
        mod_mask = MOD_UNS;
      end
      OC_OP_ISETP: begin
        use_pd    = 1'b1;
        use_ra    = 1'b1;
        use_rb    = 1'b1;
        mod_mask  = MOD_ALL;
        value_bad = f.modifier[2:0] > CMP_MAX;
      end
      OC_OP_FSETP: begin
        use_pd    = 1'b1;
        use_ra    = 1'b1;
        use_rb    = 1'b1;
        mod_mask  = MOD_LOW3;
        value_bad = f.modifier[2:0] > CMP_MAX;
      end
      OC_OP_F2I, OC_OP_I2F: begin
        use_rd   = 1'b1;
        use_ra   = 1'b1;
        mod_mask = MOD_UNS;
      end
      OC_OP_MUFU: begin
        unit_class = OC_CLASS_SFU;
        use_rd     = 1'b1;
        use_ra     = 1'b1;
        mod_mask   = MOD_LOW3;
        value_bad  = f.modifier[2:0] > SFU_MAX;
      end
      OC_OP_DADD, OC_OP_DMUL, OC_OP_DFMA: begin
        known      = (VARIANT == OC_VARIANT_COMPUTE);
        unit_class = OC_CLASS_VAR;
        use_rd     = 1'b1;
        use_ra     = 1'b1;
        use_rb     = 1'b1;
        use_rc     = (f.opcode == OC_OP_DFMA);
        pair       = 1'b1;
      end
      OC_OP_IDP4A: begin
        known      = (VARIANT == OC_VARIANT_INFERENCE);
        unit_class = OC_CLASS_VAR;
        use_rd     = 1'b1;
        use_ra     = 1'b1;
        use_rb     = 1'b1;
        use_rc     = 1'b1;
        mod_mask   = 4'b0011;
      end
      OC_OP_LD: begin
        unit_class = OC_CLASS_LSU;
        use_rd     = 1'b1;
        use_ra     = 1'b1;
        sub_mask   = SUB_ALL;
        imm_use    = IMM_OFS;
        value_bad  = f.sub > SPACE_MAX;
      end
      OC_OP_ST: begin
        unit_class = OC_CLASS_LSU;
        use_ra     = 1'b1;
        use_rb     = 1'b1;
        sub_mask   = SUB_ALL;
        imm_use    = IMM_OFS;
        value_bad  = f.sub > SPACE_MAX;
      end
      OC_OP_ATOM: begin
        unit_class = OC_CLASS_LSU;
        use_rd = 1'b1;
        use_ra = 1'b1;
        use_rb = 1'b1;
        use_rc = (f.modifier[2:0] == 3'(OC_ATOM_CAS));
        sub_mask = SUB_ALL;
        mod_mask = MOD_ALL;
        imm_use = IMM_OFS;
        value_bad  = (f.sub > SPACE_MAX) ||
                     (f.modifier[3] && !(f.modifier[2:0] inside {3'(OC_ATOM_MIN), 3'(OC_ATOM_MAX)}));
      end
      default: begin
        known      = 1'b0;
        unit_class = OC_CLASS_CTRL;
      end
    endcase
  end

  // ---- unused fields must be zero ----
  logic field_bad;
  logic guard_bad;
  logic pair_bad;
  logic illegal;

  always_comb begin
    field_bad = 1'b0;
    if (!use_rd && !use_pd && (f.rd != '0)) field_bad = 1'b1;
    if (use_pd && (f.rd[OC_REG_W-1:OC_PRED_W] != '0)) field_bad = 1'b1;
    if (!use_ra && (f.ra != '0)) field_bad = 1'b1;
    if ((f.modifier & ~mod_mask) != '0) field_bad = 1'b1;
    if ((f.sub & ~sub_mask) != '0) field_bad = 1'b1;

    case (imm_use)
      IMM_FULL: ;
      IMM_SR:   if (f.imm[31:8] != '0) field_bad = 1'b1;
      IMM_BAR:  if (f.imm[31:OC_BAR_COUNT_W] != '0) field_bad = 1'b1;
      default: begin
        if (!use_rb && (rb != '0)) field_bad = 1'b1;
        if (!use_rc && (rc != '0)) field_bad = 1'b1;
        if ((imm_use != IMM_OFS) && (imm20 != '0)) field_bad = 1'b1;
      end
    endcase
  end

  assign guard_bad = !f.guard_en && (f.guard_neg || (f.guard_pred != '0));
  assign pair_bad  = pair && (f.rd[0] || f.ra[0] || rb[0] || (use_rc && rc[0]));
  assign illegal   = !known || field_bad || guard_bad || value_bad || pair_bad;

  // ---- register range ----
  // The top register of a pair is the odd neighbour, so the range check
  // uses the index with bit 0 forced high.
  logic range_bad;

  function automatic logic out_of_range(input oc_reg_t r, input logic is_pair,
                                        input logic [OC_NREGS_W-1:0] nregs);
    oc_reg_t top;
    top = is_pair ? (r | oc_reg_t'(1)) : r;
    return {1'b0, top} >= nregs;
  endfunction

  assign range_bad = (use_rd && out_of_range(
      f.rd, pair, de_nregs_d
  )) || (use_ra && out_of_range(
      f.ra, pair, de_nregs_d
  )) || (use_rb && out_of_range(
      rb, pair, de_nregs_d
  )) || (use_rc && out_of_range(
      rc, pair, de_nregs_d
  ));

  // ---- decoded entry ----
  always_comb begin
    de_ib_instr_d            = '0;
    de_ib_instr_d.pc         = fe_de_pc_d;
    de_ib_instr_d.opcode     = f.opcode;
    de_ib_instr_d.unit_class = unit_class;
    de_ib_instr_d.modifier   = f.modifier;
    de_ib_instr_d.sub        = f.sub;
    de_ib_instr_d.guard_en   = f.guard_en;
    de_ib_instr_d.guard_neg  = f.guard_neg;
    de_ib_instr_d.guard_pred = f.guard_pred;
    de_ib_instr_d.rd         = f.rd;
    de_ib_instr_d.ra         = f.ra;
    de_ib_instr_d.rb         = rb;
    de_ib_instr_d.rc         = rc;
    de_ib_instr_d.rd_wr      = use_rd;
    de_ib_instr_d.pd_wr      = use_pd;
    de_ib_instr_d.pair       = pair;
    de_ib_instr_d.ra_rd      = use_ra;
    de_ib_instr_d.rb_rd      = use_rb;
    de_ib_instr_d.rc_rd      = use_rc;
    de_ib_instr_d.imm        = (imm_use == IMM_OFS) ? 32'(signed'(imm20)) : f.imm;

    if (fe_de_cause_d != OC_CAUSE_NONE) de_ib_instr_d.cause = fe_de_cause_d;
    else if (illegal) de_ib_instr_d.cause = OC_CAUSE_ILLEGAL;
    else if (range_bad) de_ib_instr_d.cause = OC_CAUSE_REG_RANGE;
    else de_ib_instr_d.cause = OC_CAUSE_NONE;
  end

endmodule
