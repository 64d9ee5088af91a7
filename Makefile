# ============================================================================
# Makefile : lint, elaboration, tests, models and synthesis of Ocotea-SM
# ============================================================================

BUILD    ?= build
JOBS     ?= 4
PYTHON   ?= python3
VERILATOR ?= verilator

RTL_COMPUTE   := rtl/oc_sm_compute.f
RTL_INFERENCE := rtl/oc_sm_inference.f
SIM_MODELS    := rtl/oc_sim_models.f
CHECKERS      := rtl/oc_sm_chk.f
LINT_WAIVERS  := rtl/oc_lint.vlt

UNIT_TESTS   :=
TOP_TESTS    :=
FORMAL       :=
TEST_FIRST   :=
TEST_PREREQS :=
TEST_CHAINS  :=
DURATIONS    := dv/tools/durations.txt

# ---- coverage ----
# make test builds every testbench with COVERAGE=1. Each run then writes its
# own file under COVERAGE_DIR, named after its test target, and make coverage
# merges them. A binary built without coverage ignores the file argument.
COVERAGE       ?=
COVERAGE_DIR   := $(BUILD)/coverage
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
coverage_file   = +verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat

# A binary that make keeps depends on this stamp, so turning coverage on or
# off rebuilds it
.PHONY: FORCE
.PRECIOUS: %/coverage_flags.txt
%/coverage_flags.txt: FORCE
	@mkdir -p $(@D)
	@echo '$(COVERAGE_FLAGS)' | cmp -s - $@ || echo '$(COVERAGE_FLAGS)' > $@

# Proofs that finish in a few minutes run in CI

.PHONY: all lint elab test coverage formal model synth pnr clean
all: lint elab test

# ---- lint ----
lint: lint-compute lint-inference lint-doc

# The documents must parse cleanly and the register header must compile
lint-doc:
	for f in doc/*.rst; do $(PYTHON) -m docutils --halt=warning --report=warning $$f > /dev/null || exit 1; done
	$(CC) -fsyntax-only -Wall -Wextra -Werror -x c sw/oc_sm_regs.h

lint-%:
	$(VERILATOR) --lint-only -Wall --top-module oc_sm $(LINT_WAIVERS) \
	  -F rtl/oc_sm_$*.f -F $(SIM_MODELS) -F $(CHECKERS)
	slang --quiet --top oc_sm -Wextra -Werror -F rtl/oc_sm_$*.f -F $(SIM_MODELS) -F $(CHECKERS)

# ---- elaboration ----
elab: elab-compute elab-inference

elab-%:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang --top oc_sm -F rtl/oc_sm_$*.f -F syn/oc_macros_bb.f; \
	  tee -o $(BUILD)/elab/$*.check.log check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

# ---- tests ----
include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/model/model.mk)
include $(wildcard dv/model/rand.mk)
include $(wildcard dv/tb/tb.mk)
include $(wildcard dv/formal/*.mk)
include $(wildcard dv/protocol/model.mk)
include $(wildcard dv/mutants/mutants.mk)
include $(wildcard dv/mutants/equiv.mk)
include $(wildcard dv/gls/gls.mk)

# The model builds before any test starts, and the top-level binaries once,
# beside the unit tests. Each shared output has one make writing it.
test:
	COVERAGE=1 $(PYTHON) dv/tools/run_tests.py --jobs $(JOBS) --known dv/known_failures.txt \
	  --summary test --durations $(DURATIONS) --chains "$(TEST_CHAINS)" --first "$(TEST_FIRST)" \
	  --prereq "$(TEST_PREREQS)" $(UNIT_TESTS) $(TOP_TESTS)

# Status 3 is a figure below the goal, 1 a broken run. test-model runs the
# reference model alone, so it writes no coverage file.
COVERAGE_TESTS ?= $(filter-out test-model,$(UNIT_TESTS)) $(TOP_TESTS)
coverage:
	$(PYTHON) dv/tools/coverage.py --dir $(COVERAGE_DIR) --goal 90 \
	  --scope $(RTL_COMPUTE) $(RTL_INFERENCE) --exclusions dv/coverage/exclusions.txt \
	  --known dv/known_failures.txt $(COVERAGE_TESTS)

formal:
	$(PYTHON) dv/tools/run_tests.py --jobs $(JOBS) --known dv/known_failures.txt \
	  --summary formal --durations $(DURATIONS) $(FORMAL)

# ---- synthesis and layout ----
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
