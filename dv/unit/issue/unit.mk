# ============================================================================
# unit.mk : issue-unit tests (decoder, scoreboard, SIMT stack, issue)
# ============================================================================

ISSUE_DV    := dv/unit/issue
ISSUE_BUILD := $(BUILD)/unit/issue
ISSUE_RTL   := -F rtl/pkg/oc_pkg.f -F rtl/common/oc_common.f -F rtl/issue/oc_issue.f \
               -F rtl/oc_sim_models.f -F rtl/chk/oc_issue_chk.f \
               rtl/chk/oc_fifo_chk.sv rtl/chk/oc_rr_arb_chk.sv rtl/chk/oc_common_bind.sv
# The C++ compile takes most of the test's time, so the generated code is
# compiled without optimization.
ISSUE_VLT   := --binary --timing --assert -j 2 -O1 -Wno-fatal -Wno-lint -Wno-style \
               -x-assign unique -x-initial unique -CFLAGS -O0 $(COVERAGE_FLAGS)
ISSUE_RUN   := +verilator+seed+1 +verilator+rand+reset+2 +seed=1

UNIT_TESTS += test-issue

.PHONY: test-issue test-issue-decode test-issue-decode-inference test-issue-scoreboard \
        test-issue-simt test-issue-top
test-issue: test-issue-decode test-issue-decode-inference test-issue-scoreboard test-issue-simt \
            test-issue-top

# ---- decoder, both builds ----
test-issue-decode:
	@mkdir -p $(ISSUE_BUILD)/decode $(COVERAGE_DIR)/test-issue
	@rm -f $(COVERAGE_DIR)/test-issue/decode.dat
	$(VERILATOR) $(ISSUE_VLT) --top-module oc_decode_tb -Mdir $(ISSUE_BUILD)/decode/obj \
	  $(ISSUE_RTL) $(ISSUE_DV)/oc_decode_tb.sv
	$(ISSUE_BUILD)/decode/obj/Voc_decode_tb $(ISSUE_RUN) $(call coverage_file,test-issue/decode)

test-issue-decode-inference:
	@mkdir -p $(ISSUE_BUILD)/decode_inf $(COVERAGE_DIR)/test-issue
	@rm -f $(COVERAGE_DIR)/test-issue/decode-inference.dat
	$(VERILATOR) $(ISSUE_VLT) +define+OC_BUILD_INFERENCE --top-module oc_decode_tb \
	  -Mdir $(ISSUE_BUILD)/decode_inf/obj $(ISSUE_RTL) $(ISSUE_DV)/oc_decode_tb.sv
	$(ISSUE_BUILD)/decode_inf/obj/Voc_decode_tb $(ISSUE_RUN) $(call coverage_file,test-issue/decode-inference)

# ---- scoreboard against a pending-write model ----
test-issue-scoreboard:
	@mkdir -p $(ISSUE_BUILD)/scoreboard $(COVERAGE_DIR)/test-issue
	@rm -f $(COVERAGE_DIR)/test-issue/scoreboard.dat
	$(VERILATOR) $(ISSUE_VLT) --top-module oc_scoreboard_tb -Mdir $(ISSUE_BUILD)/scoreboard/obj \
	  $(ISSUE_RTL) $(ISSUE_DV)/oc_scoreboard_tb.sv
	$(ISSUE_BUILD)/scoreboard/obj/Voc_scoreboard_tb $(ISSUE_RUN) $(call coverage_file,test-issue/scoreboard)

# ---- SIMT stack against a stack model ----
test-issue-simt:
	@mkdir -p $(ISSUE_BUILD)/simt $(COVERAGE_DIR)/test-issue
	@rm -f $(COVERAGE_DIR)/test-issue/simt.dat
	$(VERILATOR) $(ISSUE_VLT) --top-module oc_simt_stack_tb -Mdir $(ISSUE_BUILD)/simt/obj \
	  $(ISSUE_RTL) $(ISSUE_DV)/oc_simt_stack_tb.sv
	$(ISSUE_BUILD)/simt/obj/Voc_simt_stack_tb $(ISSUE_RUN) $(call coverage_file,test-issue/simt)

# ---- whole issue unit, directed hazards and scheduling ----
test-issue-top:
	@mkdir -p $(ISSUE_BUILD)/top $(COVERAGE_DIR)/test-issue
	@rm -f $(COVERAGE_DIR)/test-issue/top.dat
	$(VERILATOR) $(ISSUE_VLT) --top-module oc_issue_tb -Mdir $(ISSUE_BUILD)/top/obj \
	  $(ISSUE_RTL) $(ISSUE_DV)/oc_issue_tb.sv
	$(ISSUE_BUILD)/top/obj/Voc_issue_tb $(ISSUE_RUN) $(call coverage_file,test-issue/top)
