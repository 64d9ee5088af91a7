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

# ---- reduced layout configuration ----
PNR_PARAMS := NUM_SUBCORES 1 WARP_SLOTS 8 ARRAY_KB 64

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
PNR_RUN   := pnr-$(VARIANT)

.PHONY: synth pnr pnr-unit pnr-report clean

# ---- synthesis and slow-corner timing ----
synth:
	@mkdir -p $(SYN_BUILD)/$(SYNTH_RUN)
	$(call FLOW,$(SYNTH_RUN),$(PARAMS),$(TOP)) synth
	$(call FLOW,$(SYNTH_RUN),$(PARAMS),$(TOP)) run RUN_SCRIPT=$(CURDIR)/report_synth.tcl \
	  RUN_LOG_NAME_STEM=synth_timing SYN_REPORT_PATHS=$(PATHS)

# ---- reduced configuration through layout ----
pnr:
	@mkdir -p $(SYN_BUILD)/$(PNR_RUN)
	$(call FLOW,$(PNR_RUN),$(PNR_PARAMS),oc_sm) finish

pnr-report:
	$(call FLOW,$(PNR_RUN),$(PNR_PARAMS),oc_sm) elapsed

# ---- one unit through layout, for blocks too large to place whole ----
pnr-unit:
	@mkdir -p $(SYN_BUILD)/pnr-$(SYNTH_RUN)
	$(call FLOW,pnr-$(SYNTH_RUN),$(PARAMS),$(TOP)) finish

clean:
	rm -rf $(SYN_BUILD)
