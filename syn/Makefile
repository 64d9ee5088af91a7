# ============================================================================
# Makefile : ASAP7 synthesis, timing and layout through OpenROAD
# ============================================================================

REPO      := $(abspath $(CURDIR)/..)
SYN_BUILD ?= $(REPO)/build/syn

ifeq ($(strip $(FLOW_HOME)),)
$(error FLOW_HOME must name the flow folder of OpenROAD-flow-scripts)
endif

TOP       ?= oc_sm
VARIANT   ?= compute
NUM_CORES ?= 4
PATHS     ?= 20
PARAMS    ?=

# ---- sources ----
# Expand a -F file list: nested lists are read relative to their own folder
expand_f = $(foreach w,$(shell cat $(1)),$(if $(filter -F,$(w)),,$(if $(filter %.f,$(w)),$(call expand_f,$(dir $(1))$(w)),$(abspath $(dir $(1))$(w)))))

FILES   ?= rtl/oc_sm_$(VARIANT).f syn/oc_macros_bb.f
SOURCES := $(foreach f,$(FILES),$(call expand_f,$(REPO)/$(f)))
DEFINES := $(if $(filter inference,$(VARIANT)),-D OC_BUILD_INFERENCE)

# ---- layout units ----
# The layout configuration is oc_sm with one sub-core, 8 warp slots and a
# 64 KB array. Each unit is laid out alone with the parameters it has inside
# that configuration. A unit past about 40,000 cells is laid out as one of
# its lanes or parts.
PNR_UNITS := fetch icache writeback

UNIT_TOP_fetch        := oc_fetch
UNIT_PARAMS_fetch     := WARP_SLOTS 8
UNIT_TOP_icache       := oc_icache
UNIT_PARAMS_icache    := NUM_PORTS 1
UNIT_TOP_writeback    := oc_writeback
UNIT_PARAMS_writeback := WARP_SLOTS 8

UNIT    ?= fetch
UNIT_RUN = pnr-$(UNIT)$(if $(filter inference,$(VARIANT)),-inference)

FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk \
  WORK_HOME=$(SYN_BUILD)/$(1) \
  FLOW_VARIANT=$(1) \
  NUM_CORES=$(NUM_CORES) \
  SYN_DIR=$(CURDIR) \
  SYN_SOURCES="$(SOURCES)" \
  SYN_DEFINES="$(DEFINES)" \
  SYN_PARAMS="$(2)" \
  SYN_TOP=$(3)

SYNTH_RUN := $(TOP)-$(VARIANT)$(if $(RUN),-$(RUN))

.PHONY: synth pnr pnr-unit pnr-report clean

# ---- synthesis and slow-corner timing ----
synth:
	@mkdir -p $(SYN_BUILD)/$(SYNTH_RUN)
	$(call FLOW,$(SYNTH_RUN),$(PARAMS),$(TOP)) synth
	$(call FLOW,$(SYNTH_RUN),$(PARAMS),$(TOP)) run RUN_SCRIPT=$(CURDIR)/report_synth.tcl \
	  RUN_LOG_NAME_STEM=synth_timing SYN_REPORT_PATHS=$(PATHS)

# ---- layout, unit by unit ----
pnr:
	$(MAKE) -j2 $(addprefix pnr-unit-,$(PNR_UNITS))
	python3 $(CURDIR)/report_pnr.py $(addprefix $(SYN_BUILD)/pnr-,$(PNR_UNITS))

pnr-unit-%:
	$(MAKE) pnr-unit UNIT=$*

pnr-unit:
	@test -n "$(UNIT_TOP_$(UNIT))" || { echo "unknown layout unit $(UNIT)"; exit 1; }
	@mkdir -p $(SYN_BUILD)/$(UNIT_RUN)
	/usr/bin/time -v -o $(SYN_BUILD)/$(UNIT_RUN)/time.log \
	  $(call FLOW,$(UNIT_RUN),$(UNIT_PARAMS_$(UNIT)),$(UNIT_TOP_$(UNIT))) finish

pnr-report:
	python3 $(CURDIR)/report_pnr.py $(SYN_BUILD)/$(UNIT_RUN)

clean:
	rm -rf $(SYN_BUILD)
