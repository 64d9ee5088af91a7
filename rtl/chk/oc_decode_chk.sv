// ============================================================================
// oc_decode_chk.sv : decoded entry consistency assertions
// ============================================================================

module oc_decode_chk
  import oc_pkg::*;
(
    // Checkers watch whole structs and read a few fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input oc_cause_e fe_de_cause_d,
    input oc_instr_t de_ib_instr_d
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The decoder has no clock, so its invariants are immediate assertions.
  always_comb begin
    if (fe_de_cause_d != OC_CAUSE_NONE) begin
      a_fetch_cause_kept : assert (de_ib_instr_d.cause == fe_de_cause_d);
    end
    if (de_ib_instr_d.cause == OC_CAUSE_NONE) begin
      a_one_destination : assert (!(de_ib_instr_d.rd_wr && de_ib_instr_d.pd_wr));
      a_ctrl_no_regs :
      assert ((de_ib_instr_d.unit_class != OC_CLASS_CTRL) ||
              !(de_ib_instr_d.rd_wr || de_ib_instr_d.pd_wr || de_ib_instr_d.ra_rd ||
                de_ib_instr_d.rb_rd || de_ib_instr_d.rc_rd));
      a_pair_even :
      assert (!de_ib_instr_d.pair || (!de_ib_instr_d.rd[0] && !de_ib_instr_d.ra[0] &&
                                      !de_ib_instr_d.rb[0] &&
                                      (!de_ib_instr_d.rc_rd || !de_ib_instr_d.rc[0])));
      a_pd_range : assert (!de_ib_instr_d.pd_wr || (de_ib_instr_d.rd[OC_REG_W-1:OC_PRED_W] == '0));
      a_guard_clean :
      assert (de_ib_instr_d.guard_en || (!de_ib_instr_d.guard_neg && (de_ib_instr_d.guard_pred == '0)));
    end
  end

endmodule
