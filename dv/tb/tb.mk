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

# ---- make long: the long cases and random kernels on many seeds ----
# Each seed draws its own kill, faults and AXI timing. Spill and global
# atomics alternate with the seed. A seed's run file, model output and log
# stay in its own case folder, long_<config>_<seed>.
LONG_CONFIGS ?= full-compute full-inference pnr-compute
LONG_FIRST   ?= 1001
LONG_SEEDS   ?= 70
LONG_JOBS    ?= 4
LONG_NAME    ?= long
LONG_TARGETS := $(foreach s,$(shell seq $(LONG_FIRST) $$(( $(LONG_FIRST) + $(LONG_SEEDS) - 1 ))),$(foreach c,$(LONG_CONFIGS),long-$(c)-$(s)))
LONG_BINS    := $(foreach c,$(LONG_CONFIGS),$(BUILD)/tb/$(c)/Voc_tb_top)

long-%: $(MODEL_BIN)
	@seed=$(lastword $(subst -, ,$*)); config=$(patsubst %-$(lastword $(subst -, ,$*)),%,$*); \
	name=long_$$(echo $$config | tr - _)_$$seed; dir=$(BUILD)/model/cases/$$name; \
	rm -rf $$dir && mkdir -p $$dir && \
	$(PYTHON) $(MODEL_DIR)/oc_rand_kernel.py --seed $$seed --config $$config --name $$name --outdir $$dir \
	  --causes 1 --axi 1 --kill any --spill $$(( seed % 2 )) --global-atomics $$(( seed / 2 % 2 )) && \
	$(PYTHON) $(MODEL_DIR)/oc_case.py $$dir/$$name.run $$dir --model $(MODEL_BIN) && \
	$(PYTHON) $(TB_DIR)/oc_run_case.py $$name --build $(BUILD)

# The tally comes from run_tests.py, the drain from each log's last figure
.PHONY: long
long:
	@status=0; \
	$(PYTHON) dv/tools/run_tests.py --jobs $(LONG_JOBS) --known dv/known_failures.txt --after "" \
	  --summary $(LONG_NAME) --prereq "$(sort $(TEST_PREREQS) $(LONG_BINS) $(MODEL_BIN))" \
	  $(foreach c,$(LONG_CASES),top-$(c)) $(LONG_TARGETS) || status=$$?; \
	cd $(BUILD)/results && \
	grep -H -o 'drain after kill, maximum [0-9]*' $(foreach t,$(LONG_TARGETS) $(foreach c,$(LONG_CASES),top-$(c)),$(t).log) 2>/dev/null | \
	  awk -F'[:, ]' '$$NF > worst { worst = $$NF; where = $$1 } END { print "largest drain after a kill:", worst + 0, "cycles in", where }'; \
	awk -F'\t' 'NR > 1 && $$1 ~ /^long-/ { n++; if ($$2 != 0) { bad++; seeds = seeds " " $$1 } } \
	  END { print "random seeds:", n + 0, "run,", n - bad, "passed,", bad + 0, "failed" (bad ? ":" seeds : "") }' $(LONG_NAME).tsv; \
	exit $$status
