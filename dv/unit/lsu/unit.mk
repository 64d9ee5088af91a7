# ============================================================================
# unit.mk : load-store unit testbench
# ============================================================================

LSU_DV    := dv/unit/lsu
LSU_BUILD := $(BUILD)/unit/lsu
LSU_RTL   := -F rtl/pkg/oc_pkg.f -F rtl/common/oc_common.f -F rtl/macros/oc_macros.f \
             -F rtl/lsu/oc_lsu.f -F rtl/chk/oc_lsu_chk.f \
             rtl/chk/oc_fifo_chk.sv rtl/chk/oc_rr_arb_chk.sv rtl/chk/oc_common_bind.sv
LSU_VLT   := --binary --timing --assert -j 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
             -x-assign unique -x-initial unique $(COVERAGE_FLAGS)
LSU_SEEDS := 1 2 3

UNIT_TESTS += test-lsu

# ---- load-store unit against the L1 stand-in ----
# The second build is the pnr configuration, one sub-core with a 64 KB array.
test-lsu:
	@mkdir -p $(LSU_BUILD)
	@rm -rf $(COVERAGE_DIR)/test-lsu && mkdir -p $(COVERAGE_DIR)/test-lsu
	$(VERILATOR) $(LSU_VLT) --top-module oc_lsu_tb -Mdir $(LSU_BUILD)/obj $(LSU_RTL) $(LSU_DV)/oc_lsu_tb.sv
	$(VERILATOR) $(LSU_VLT) --top-module oc_lsu_tb -Mdir $(LSU_BUILD)/obj_pnr \
	  -GNUM_SUBCORES=1 -GARRAY_KB=64 $(LSU_RTL) $(LSU_DV)/oc_lsu_tb.sv
	@for seed in $(LSU_SEEDS); do \
	  $(LSU_BUILD)/obj/Voc_lsu_tb +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call coverage_file,test-lsu/seed$$seed) | tee $(LSU_BUILD)/seed$$seed.log; \
	  grep -q "^PASS oc_lsu_tb" $(LSU_BUILD)/seed$$seed.log || exit 1; \
	done
	@for seed in $(LSU_SEEDS); do \
	  $(LSU_BUILD)/obj_pnr/Voc_lsu_tb +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(call coverage_file,test-lsu/pnr_seed$$seed) | tee $(LSU_BUILD)/pnr_seed$$seed.log; \
	  grep -q "^PASS oc_lsu_tb" $(LSU_BUILD)/pnr_seed$$seed.log || exit 1; \
	done
