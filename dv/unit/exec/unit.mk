# ============================================================================
# unit.mk : execution-unit vector tests
# ============================================================================

EXEC_DV    := dv/unit/exec
EXEC_BUILD := $(BUILD)/unit/exec
EXEC_RTL   := -F rtl/pkg/oc_pkg.f -F rtl/exec/oc_exec.f -F rtl/chk/oc_exec_chk.f
# The C++ compile takes most of the test's time, so the generated code is
# compiled without optimization.
EXEC_VLT   := --binary --timing --assert -j 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
              -x-assign unique -x-initial unique -CFLAGS -O0 $(COVERAGE_FLAGS)

UNIT_TESTS += test-alu

# ---- FP32/INT32 lanes ----
test-alu:
	@mkdir -p $(EXEC_BUILD)/alu
	@rm -rf $(COVERAGE_DIR)/test-alu && mkdir -p $(COVERAGE_DIR)/test-alu
	cd $(EXEC_DV) && $(PYTHON) gen_alu_vectors.py --seed 1 --out $(abspath $(EXEC_BUILD))/alu/vectors.txt
	$(VERILATOR) $(EXEC_VLT) --top-module oc_alu_tb -Mdir $(EXEC_BUILD)/alu/obj \
	  $(EXEC_RTL) $(EXEC_DV)/oc_alu_tb.sv
	$(EXEC_BUILD)/alu/obj/Voc_alu_tb +vectors=$(EXEC_BUILD)/alu/vectors.txt +seed=1 \
	  +verilator+seed+1 +verilator+rand+reset+2 $(call coverage_file,test-alu/seed1)

UNIT_TESTS += test-variant

# ---- variant unit, both builds ----
test-variant: test-variant-compute test-variant-inference

test-variant-%:
	@mkdir -p $(EXEC_BUILD)/variant-$* $(COVERAGE_DIR)/test-variant
	@rm -f $(COVERAGE_DIR)/test-variant/$*.dat
	cd $(EXEC_DV) && $(PYTHON) gen_var_vectors.py --variant $* --seed 2 \
	  --instructions $(if $(filter compute,$*),400,1000) \
	  --out $(abspath $(EXEC_BUILD))/variant-$*/vectors.txt
	$(VERILATOR) $(EXEC_VLT) $(if $(filter inference,$*),+define+OC_BUILD_INFERENCE) \
	  --top-module oc_variant_tb -Mdir $(EXEC_BUILD)/variant-$*/obj \
	  -F rtl/common/oc_common.f $(EXEC_RTL) $(EXEC_DV)/oc_variant_tb.sv
	$(EXEC_BUILD)/variant-$*/obj/Voc_variant_tb +vectors=$(EXEC_BUILD)/variant-$*/vectors.txt \
	  +seed=2 +verilator+seed+2 +verilator+rand+reset+2 $(call coverage_file,test-variant/$*)

UNIT_TESTS += test-sfu

# ---- special-function unit ----
test-sfu:
	@mkdir -p $(EXEC_BUILD)/sfu
	@rm -rf $(COVERAGE_DIR)/test-sfu && mkdir -p $(COVERAGE_DIR)/test-sfu
	cd $(EXEC_DV) && $(PYTHON) gen_sfu_vectors.py --seed 3 --out $(abspath $(EXEC_BUILD))/sfu/vectors.txt
	$(VERILATOR) $(EXEC_VLT) --top-module oc_sfu_tb -Mdir $(EXEC_BUILD)/sfu/obj \
	  -F rtl/common/oc_common.f $(EXEC_RTL) $(EXEC_DV)/oc_sfu_tb.sv
	$(EXEC_BUILD)/sfu/obj/Voc_sfu_tb +vectors=$(EXEC_BUILD)/sfu/vectors.txt \
	  +dump=$(EXEC_BUILD)/sfu/results.txt +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  $(call coverage_file,test-sfu/seed3)
	cd $(EXEC_DV) && $(PYTHON) sfu_accuracy.py $(abspath $(EXEC_BUILD))/sfu/results.txt
