# ============================================================================
# unit.mk : execution-unit vector tests
# ============================================================================

EXEC_DV    := dv/unit/exec
EXEC_BUILD := $(BUILD)/unit/exec
EXEC_RTL   := -F rtl/pkg/oc_pkg.f -F rtl/exec/oc_exec.f -F rtl/chk/oc_exec_chk.f
EXEC_VLT   := --binary --timing --assert -j 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
              -x-assign unique -x-initial unique

UNIT_TESTS += test-alu

# ---- FP32/INT32 lanes ----
test-alu:
	@mkdir -p $(EXEC_BUILD)/alu
	cd $(EXEC_DV) && $(PYTHON) gen_alu_vectors.py --seed 1 --out $(abspath $(EXEC_BUILD))/alu/vectors.txt
	$(VERILATOR) $(EXEC_VLT) --top-module oc_alu_tb -Mdir $(EXEC_BUILD)/alu/obj \
	  $(EXEC_RTL) $(EXEC_DV)/oc_alu_tb.sv
	$(EXEC_BUILD)/alu/obj/Voc_alu_tb +vectors=$(EXEC_BUILD)/alu/vectors.txt +seed=1 \
	  +verilator+seed+1 +verilator+rand+reset+2
