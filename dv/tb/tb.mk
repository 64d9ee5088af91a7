# ============================================================================
# tb.mk : top-level testbench build and tests
# ============================================================================

TB_DIR    := dv/tb
case_config = $(or $(shell sed -n 's/^config[[:space:]]\+\([a-z-]*\).*/\1/p' dv/tests/cases/$(1).run),full-compute)
TB_SRCS   := $(TB_DIR)/oc_tb_axi_mem.sv $(TB_DIR)/oc_tb_top.sv
# The three configurations build side by side, so each takes half the cores
TB_JOBS   ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n / 2 : 1 )))
# The code that runs once at start-up (Verilator's slow files) is compiled at
# -O0, which takes a third of the time of -O1 there. With coverage it also
# registers every point of the flattened design in one function that gcc at
# -O1 takes over an hour to compile. The cases run the fast files, which stay
# at -O1. A fixed number of output groups keeps a build with one job from
# compiling the whole testbench as a single file.
TB_GROUPS ?= 8
TB_VFLAGS := --binary --timing --assert -j $(TB_JOBS) -O2 -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique --output-groups $(TB_GROUPS) \
             -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
             $(COVERAGE_FLAGS)

# build/tb/<config>/Voc_tb_top for config full-compute, full-inference, pnr-compute
$(BUILD)/tb/full-%/Voc_tb_top: $(shell find rtl dv/tb -name '*.sv' -o -name '*.f' 2>/dev/null) \
                              $(BUILD)/tb/full-%/coverage_flags.txt
	@mkdir -p $(BUILD)/tb/full-$*
	$(VERILATOR) $(TB_VFLAGS) --top-module oc_tb_top -Mdir $(BUILD)/tb/full-$* \
	  -F rtl/oc_sm_$*.f -F $(SIM_MODELS) -F $(CHECKERS) $(TB_SRCS) >$(BUILD)/tb/full-$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb/full-$*/build.log; exit 1)

$(BUILD)/tb/pnr-%/Voc_tb_top: $(shell find rtl dv/tb -name '*.sv' -o -name '*.f' 2>/dev/null) \
                             $(BUILD)/tb/pnr-%/coverage_flags.txt
	@mkdir -p $(BUILD)/tb/pnr-$*
	$(VERILATOR) $(TB_VFLAGS) --top-module oc_tb_top -Mdir $(BUILD)/tb/pnr-$* \
	  -GNUM_SUBCORES=1 -GWARP_SLOTS=8 -GARRAY_KB=64 \
	  -F rtl/oc_sm_$*.f -F $(SIM_MODELS) -F $(CHECKERS) $(TB_SRCS) >$(BUILD)/tb/pnr-$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb/pnr-$*/build.log; exit 1)

TB_CONFIGS := $(sort $(foreach c,$(MODEL_CASES),$(call case_config,$(c))))
TB_BINS    := $(foreach c,$(TB_CONFIGS),$(BUILD)/tb/$(c)/Voc_tb_top)
TEST_PREREQS += $(TB_BINS) $(MODEL_BIN)

tb-build: $(TB_BINS)

# ---- one top-level test per modelled case ----

.SECONDEXPANSION:
top-%: $(BUILD)/model/cases/%/expect.txt $$(BUILD)/tb/$$(call case_config,$$*)/Voc_tb_top
	$(PYTHON) $(TB_DIR)/oc_run_case.py $* --build $(BUILD) \
	  --coverage $(COVERAGE_DIR)/top-$*/seed1.dat

# Cases that run for more than a few minutes stay out of make test
LONG_CASES := $(shell sed 's/\#.*//' dv/tests/long_cases.txt 2>/dev/null)
TOP_TESTS  += $(foreach c,$(filter-out $(LONG_CASES),$(MODEL_CASES)),top-$(c))

.PHONY: long
long:
	$(PYTHON) dv/tools/run_tests.py --jobs $(JOBS) --known dv/known_failures.txt \
	  --summary long --prereq "$(TEST_PREREQS)" $(foreach c,$(LONG_CASES),top-$(c))
