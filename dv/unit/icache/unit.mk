# ============================================================================
# unit.mk : instruction-cache unit test
# ============================================================================

ICACHE_TB_DIR  := dv/unit/icache
ICACHE_BUILD   ?= build/unit/icache
ICACHE_SEEDS   ?= 1 2 3
ICACHE_CYCLES  ?= 20000
ICACHE_VFLAGS  := --binary --timing --assert -j 2 -Wno-fatal \
                  --x-assign unique --x-initial unique \
                  --top-module oc_icache_tb
ICACHE_SOURCES := -F rtl/pkg/oc_pkg.f -F rtl/common/oc_common.f \
                  -F rtl/macros/oc_macros.f -F rtl/fetch/oc_fetch.f \
                  rtl/chk/oc_fifo_chk.sv rtl/chk/oc_rr_arb_chk.sv rtl/chk/oc_common_bind.sv \
                  -F rtl/chk/oc_fetch_chk.f \
                  $(ICACHE_TB_DIR)/oc_icache_tb.sv

$(ICACHE_BUILD)/Voc_icache_tb: $(ICACHE_TB_DIR)/oc_icache_tb.sv rtl/fetch/*.sv rtl/chk/*.sv
	verilator $(ICACHE_VFLAGS) --Mdir $(ICACHE_BUILD) $(ICACHE_SOURCES)

.PHONY: test-icache
test-icache: $(ICACHE_BUILD)/Voc_icache_tb
	for seed in $(ICACHE_SEEDS); do \
	  $(ICACHE_BUILD)/Voc_icache_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +cycles=$(ICACHE_CYCLES) || exit 1; \
	done

UNIT_TESTS += test-icache
