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

# ---- layout units ----
# The layout configuration is oc_sm with one sub-core, 8 warp slots and a
# 64 KB array. Each unit is laid out alone with the parameters it has inside
# that configuration. A unit past about 40,000 cells is laid out as one of
# its lanes, as its parts or with fewer slots or entries, and the list runs
# from the smallest cell count after synthesis to the largest. The units
# past 40,000 cells that have no size parameter are split into a control
# part and slices, which are laid out instead, and keep their own
# definitions below for pnr-synth: oc_dispatch, oc_lsu_ldtable,
# oc_lsu_l1req, oc_lsu_coalesce, oc_lsu_return and oc_lsu_atom. Slice 0
# stands for the others. The L1 park queue and probe FIFO and the
# load-store kept engine are children of parents that hold only instances,
# and stand at the end of the list.
PNR_UNITS := rf_bank lsu_event l1_lookup launch_smem lsu_drop dp4a_lane \
  launch_apb l1_excl launch_intake launch_warps launch_alloc bank_arb l1_tags \
  launch_done l1_bank fetch l1_serve launch_contain icache l1_rsp l1_wr \
  alu_lane collector_unit l1_mshr lsu_wrtrack launch_barrier lsu_agu issue \
  fp64_lane lsu_arb writeback lsu_cfg sfu_lane launch_member launch_sources \
  alu_ctrl fp64_ctrl dp4a_ctrl dispatch_ctrl dispatch_slice collect_alloc \
  collect_release subcore_port sfu_ctrl lsu_kill lsu_gate lsu_retire \
  lsu_ldtport lsu_fault lsu_l1req_ctrl lsu_l1req_slice l1_port l1_ctl l1_ar \
  l1_access lsu_atom_ctrl lsu_atom_slice lsu_return_ctrl lsu_return_slice \
  lsu_coalesce_ctrl lsu_coalesce_slice lsu_ldtable_ctrl lsu_ldtable_slice \
  l1_probe l1_park lsu_kept

LAUNCH_PARAMS := NUM_SUBCORES 1 WARP_SLOTS 8 ARRAY_KB 64
L1_PARAMS     := SET_W 7 TARGETS 4

# fetch and L1 instruction cache
UNIT_TOP_fetch               := oc_fetch
UNIT_PARAMS_fetch            := WARP_SLOTS 8
UNIT_TOP_icache              := oc_icache
UNIT_PARAMS_icache           := NUM_PORTS 1

# execution lanes, one of each
UNIT_TOP_alu_lane            := oc_alu_lane
UNIT_TOP_sfu_lane            := oc_sfu_lane
UNIT_TOP_fp64_lane           := oc_fma
UNIT_PARAMS_fp64_lane        := EXP_W 11 MAN_W 52 MUL_SLICES 8 NORM_STAGE 1
UNIT_TOP_dp4a_lane           := oc_dp4a_lane
UNIT_VARIANT_dp4a_lane       := inference

# launch unit parts
UNIT_TOP_launch_intake       := oc_launch_intake
UNIT_PARAMS_launch_intake    := $(LAUNCH_PARAMS)
UNIT_TOP_launch_alloc        := oc_launch_alloc
UNIT_PARAMS_launch_alloc     := $(LAUNCH_PARAMS)
# The hold repair after clock-tree synthesis adds 7,112 buffers (59% more
# cell area) on the outputs, and at 40% utilization global routing then
# left 456 overflows, so the core starts from 25%.
UNIT_FLOW_launch_alloc       := CORE_UTILIZATION=25
UNIT_TOP_launch_warps        := oc_launch_warps
UNIT_PARAMS_launch_warps     := SC_ID 0 NUM_SUBCORES 1 WARP_SLOTS 8
UNIT_TOP_launch_smem         := oc_launch_smem
UNIT_PARAMS_launch_smem      := ARRAY_KB 64
UNIT_TOP_launch_barrier      := oc_launch_barrier
UNIT_PARAMS_launch_barrier   := NUM_SUBCORES 1 WARP_SLOTS 8
UNIT_TOP_launch_contain      := oc_launch_contain
UNIT_PARAMS_launch_contain   := NUM_SUBCORES 1 WARP_SLOTS 8 NUM_SOURCES 4
UNIT_TOP_launch_done         := oc_launch_done
UNIT_PARAMS_launch_done      := RECORD_DEPTH 16
UNIT_TOP_launch_apb          := oc_launch_apb
UNIT_PARAMS_launch_apb       := $(LAUNCH_PARAMS) RECORD_CNT_W 5

# Parts that hold the parents' own logic, not yet sized after synthesis,
# so they stand at the end of the list (the parts of oc_dispatch and the
# collector have their lines below)
UNIT_TOP_launch_member       := oc_launch_member
UNIT_PARAMS_launch_member    := NUM_WARPS 8
UNIT_TOP_launch_sources      := oc_launch_sources
UNIT_PARAMS_launch_sources   := NUM_SUBCORES 1
UNIT_TOP_alu_ctrl            := oc_alu_ctrl
UNIT_TOP_fp64_ctrl           := oc_variant_fp64_ctrl
UNIT_TOP_dp4a_ctrl           := oc_variant_dp4a_ctrl
UNIT_VARIANT_dp4a_ctrl       := inference
UNIT_TOP_sfu_ctrl            := oc_sfu_ctrl

# issue, operand collector and write-back
# oc_issue passes 40,000 cells with 4 warp slots or more, so it is laid out
# whole with 2. The variant unit's collector unit (SLOTS=6, 42,653 cells) is
# laid out with the 3 slots of the others. oc_dispatch (48,086 cells) has no
# size parameter and no submodule, so it is left out.
UNIT_TOP_issue               := oc_issue
UNIT_PARAMS_issue            := SC_ID 0 WARP_SLOTS 2
UNIT_TOP_collector_unit      := oc_collector_unit
UNIT_PARAMS_collector_unit   := SLOTS 3
UNIT_TOP_rf_bank             := oc_rf_bank
UNIT_TOP_bank_arb            := oc_bank_arb
UNIT_TOP_dispatch            := oc_dispatch
UNIT_TOP_dispatch_ctrl       := oc_dispatch_ctrl
UNIT_TOP_dispatch_slice      := oc_dispatch_slice
UNIT_TOP_collect_alloc       := oc_collect_alloc
UNIT_TOP_collect_release     := oc_collect_release
UNIT_TOP_subcore_port        := oc_subcore_port
UNIT_TOP_writeback           := oc_writeback
UNIT_PARAMS_writeback        := WARP_SLOTS 8

# load-store unit parts
UNIT_TOP_lsu_arb             := oc_lsu_arb
UNIT_PARAMS_lsu_arb          := NUM_SUBCORES 1
UNIT_TOP_lsu_cfg             := oc_lsu_cfg
UNIT_TOP_lsu_agu             := oc_lsu_agu
UNIT_PARAMS_lsu_agu          := ARRAY_KB 64
UNIT_TOP_lsu_drop            := oc_lsu_drop
UNIT_PARAMS_lsu_drop         := SOURCES 6
UNIT_TOP_lsu_coalesce        := oc_lsu_coalesce
UNIT_TOP_lsu_coalesce_ctrl   := oc_lsu_coalesce_ctrl
UNIT_TOP_lsu_coalesce_slice  := oc_lsu_coalesce_slice
UNIT_TOP_lsu_ldtable         := oc_lsu_ldtable
UNIT_PARAMS_lsu_ldtable      := NUM_SUBCORES 1
UNIT_TOP_lsu_ldtable_ctrl    := oc_lsu_ldtable_ctrl
UNIT_PARAMS_lsu_ldtable_ctrl := NUM_SUBCORES 1
UNIT_TOP_lsu_ldtable_slice   := oc_lsu_ldtable_slice
UNIT_TOP_lsu_l1req           := oc_lsu_l1req
UNIT_TOP_lsu_atom            := oc_lsu_atom
UNIT_TOP_lsu_atom_ctrl       := oc_lsu_atom_ctrl
UNIT_TOP_lsu_atom_slice      := oc_lsu_atom_slice
UNIT_TOP_lsu_return          := oc_lsu_return
UNIT_PARAMS_lsu_return       := NUM_SUBCORES 1
UNIT_TOP_lsu_return_ctrl     := oc_lsu_return_ctrl
UNIT_PARAMS_lsu_return_ctrl  := NUM_SUBCORES 1
UNIT_TOP_lsu_return_slice    := oc_lsu_return_slice
UNIT_PARAMS_lsu_return_slice := NUM_SUBCORES 1
UNIT_TOP_lsu_wrtrack         := oc_lsu_wrtrack
UNIT_PARAMS_lsu_wrtrack      := NUM_SUBCORES 1
UNIT_TOP_lsu_event           := oc_lsu_event
UNIT_PARAMS_lsu_event        := NUM_SUBCORES 1
UNIT_TOP_lsu_kill            := oc_lsu_kill
# Every input goes straight to a flop and every output comes straight from
# one, so the hold repair after clock-tree synthesis found 590 endpoints at
# up to -38.9 ps and added 1,907 buffers (74% more cell area). At 40%
# utilization the detailed placement then found no site for 337 instances,
# so the core starts from 20% and the buffered unit fills about half of it.
UNIT_FLOW_lsu_kill           := CORE_UTILIZATION=20
UNIT_TOP_lsu_gate            := oc_lsu_gate
UNIT_PARAMS_lsu_gate         := NUM_SUBCORES 1
UNIT_TOP_lsu_retire          := oc_lsu_retire
UNIT_TOP_lsu_ldtport         := oc_lsu_ldtport
UNIT_TOP_lsu_fault           := oc_lsu_fault
UNIT_TOP_lsu_kept            := oc_lsu_kept
UNIT_PARAMS_lsu_kept         := ARRAY_KB 64
UNIT_TOP_lsu_l1req_ctrl      := oc_lsu_l1req_ctrl
# One of the four word slices of the request port
UNIT_TOP_lsu_l1req_slice     := oc_lsu_l1req_slice
UNIT_PARAMS_lsu_l1req_slice  := FIRST_WORD 0 WORDS 8

# L1 parts, with the shared array inside the bank unit
UNIT_TOP_l1_tags             := oc_l1_tags
UNIT_PARAMS_l1_tags          := SET_W 7 TAG_W 36
# The MSHR file has 43,134 cells with its 64 entries, so it is laid out
# with 32 (23,004 cells).
UNIT_TOP_l1_mshr             := oc_l1_mshr
UNIT_PARAMS_l1_mshr          := $(L1_PARAMS) ENTRIES 32
UNIT_TOP_l1_wr               := oc_l1_wr
UNIT_PARAMS_l1_wr            := SET_W 7
UNIT_TOP_l1_serve            := oc_l1_serve
UNIT_PARAMS_l1_serve         := $(L1_PARAMS)
UNIT_TOP_l1_excl             := oc_l1_excl
UNIT_TOP_l1_lookup           := oc_l1_lookup
UNIT_PARAMS_l1_lookup        := TAG_W 36
UNIT_TOP_l1_rsp              := oc_l1_rsp
UNIT_TOP_l1_bank             := oc_l1_bank
UNIT_PARAMS_l1_bank          := ROWS 512
# The request port has 46,602 cells, and 8,060 of its 8,163 flops are five
# copies of the 1,605-bit request (hold, pass, two kept and m2) with their
# set. PARK_ENTRIES only sets the width of the park count (47,234 cells with
# 4), so no parameter brings the port under 40,000 cells. It keeps the
# parameters of the layout configuration and needs a split into a control
# part and data slices, as oc_lsu_l1req has.
UNIT_TOP_l1_port             := oc_l1_port
UNIT_PARAMS_l1_port          := SET_W 7 PARK_ENTRIES 8
UNIT_TOP_l1_ctl              := oc_l1_ctl
UNIT_PARAMS_l1_ctl           := SET_W 7
UNIT_TOP_l1_ar               := oc_l1_ar
UNIT_TOP_l1_access           := oc_l1_access
UNIT_PARAMS_l1_access        := SET_W 7
UNIT_TOP_l1_probe            := oc_l1_probe
UNIT_PARAMS_l1_probe         := DEPTH 8
# The park queue has 65,588 cells with its 8 entries, because each entry
# holds a whole request and the pick reads any of them, so it is laid out
# with 4 (26,116 cells). With 6 it has 40,582.
UNIT_TOP_l1_park             := oc_l1_park
UNIT_PARAMS_l1_park          := SET_W 7 ENTRIES 4

UNIT     ?= fetch
UNIT_RUN  = pnr-$(UNIT)
VARIANT  := $(or $(UNIT_VARIANT_$(UNIT)),$(VARIANT))

# ---- sources ----
# Expand a -F file list: nested lists are read relative to their own folder.
# Plus options (+define+) are left out, because the build defines follow VARIANT.
expand_f = $(foreach w,$(shell cat $(1)),$(if $(filter -F +%,$(w)),,$(if $(filter %.f,$(w)),$(call expand_f,$(dir $(1))$(w)),$(abspath $(dir $(1))$(w)))))

FILES   ?= rtl/oc_sm_$(VARIANT).f syn/oc_macros_bb.f
SOURCES := $(foreach f,$(FILES),$(call expand_f,$(REPO)/$(f)))
DEFINES := $(if $(filter inference,$(VARIANT)),-D OC_BUILD_INFERENCE)

# The flow runs its steps one at a time. Some of its results are written as a
# side effect of another step and have no rule, so under a parallel make (the
# jobserver of make pnr) the flow stops at the first of them.
FLOW = $(MAKE) -j1 --no-keep-going -f $(FLOW_HOME)/Makefile \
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

.PHONY: synth synth-unit synth-build synth-cut synth-blocks synth-timing pnr pnr-unit pnr-synth \
  pnr-step pnr-timing pnr-list pnr-report clean

# ---- one module, synthesis and slow-corner timing ----
synth-unit:
	@mkdir -p $(SYN_BUILD)/$(SYNTH_RUN)
	$(call FLOW,$(SYNTH_RUN),$(PARAMS),$(TOP)) synth
	$(call FLOW,$(SYNTH_RUN),$(PARAMS),$(TOP)) run RUN_SCRIPT=$(CURDIR)/report_synth.tcl \
	  RUN_LOG_NAME_STEM=synth_timing SYN_REPORT_PATHS=$(PATHS)

# ---- whole block, bottom-up ----
# oc_sm at full size does not fit one run, so it is cut into blocks. Each
# block is synthesized alone with its child blocks as black boxes, children
# first, and the netlists are linked for timing. A block is given as a name
# and a glob of its instance paths below oc_sm. The first instance stands for
# all of them, so a glob takes only instances with the same parameters. A
# narrower glob is listed ahead of a wider one that would also match.
SUBCORES := g_subcore[*].u_subcore

BLOCK_PATH_fetch          := $(SUBCORES).u_fetch
BLOCK_PATH_decode         := $(SUBCORES).u_issue.g_decode[*].u_decode
BLOCK_PATH_ibuffer        := $(SUBCORES).u_issue.u_ibuffer
BLOCK_PATH_scoreboard     := $(SUBCORES).u_issue.u_scoreboard
BLOCK_PATH_pred_file      := $(SUBCORES).u_issue.u_pred_file
BLOCK_PATH_simt_stack     := $(SUBCORES).u_issue.u_simt_stack
BLOCK_PATH_warp_sched     := $(SUBCORES).u_issue.u_warp_sched
BLOCK_PATH_bank_arb       := $(SUBCORES).u_opcoll.u_bank_arb
BLOCK_PATH_rf_bank        := $(SUBCORES).u_opcoll.g_bank[*].u_rf_bank
BLOCK_PATH_unit_wide      := $(SUBCORES).u_opcoll.g_unit[7].u_unit
BLOCK_PATH_unit_narrow    := $(SUBCORES).u_opcoll.g_unit[*].u_unit
BLOCK_PATH_dispatch       := $(SUBCORES).u_opcoll.u_dispatch
BLOCK_PATH_opcoll         := $(SUBCORES).u_opcoll
BLOCK_PATH_alu_lane       := $(SUBCORES).u_alu.g_lane[*].u_lane
BLOCK_PATH_alu            := $(SUBCORES).u_alu
BLOCK_PATH_sfu_lane       := $(SUBCORES).u_sfu.g_lane[*].u_lane
BLOCK_PATH_sfu            := $(SUBCORES).u_sfu
BLOCK_PATH_variant_lane   := $(SUBCORES).u_variant.g_*.g_lane[*].u_*
BLOCK_PATH_variant        := $(SUBCORES).u_variant
BLOCK_PATH_writeback      := $(SUBCORES).u_writeback
BLOCK_PATH_launch_intake  := u_launch.u_intake
BLOCK_PATH_launch_alloc   := u_launch.u_alloc
BLOCK_PATH_launch_smem    := u_launch.u_smem
BLOCK_PATH_launch_barrier := u_launch.u_barrier
BLOCK_PATH_launch_contain := u_launch.u_contain
BLOCK_PATH_launch_done    := u_launch.u_done
BLOCK_PATH_launch_apb     := u_launch.u_apb
BLOCK_PATH_launch         := u_launch
BLOCK_PATH_icache         := u_icache
BLOCK_PATH_lsu_arb        := u_lsu.u_arb
BLOCK_PATH_lsu_cfg        := u_lsu.u_cfg
BLOCK_PATH_lsu_agu        := u_lsu.u_agu
BLOCK_PATH_lsu_kept       := u_lsu.u_kept
BLOCK_PATH_lsu_drop       := u_lsu.u_retire.u_drop
BLOCK_PATH_lsu_coalesce   := u_lsu.u_coalesce
BLOCK_PATH_lsu_l1req      := u_lsu.u_l1req
BLOCK_PATH_lsu_atom       := u_lsu.u_atom
BLOCK_PATH_lsu_ldtable    := u_lsu.u_ldtable
BLOCK_PATH_lsu_return     := u_lsu.u_return
BLOCK_PATH_lsu_wrtrack    := u_lsu.u_wrtrack
BLOCK_PATH_lsu_event      := u_lsu.u_event
BLOCK_PATH_lsu            := u_lsu
BLOCK_PATH_l1_tags        := u_l1.u_tags
BLOCK_PATH_l1_lookup      := u_l1.u_lookup
BLOCK_PATH_l1_fill        := u_l1.u_fill
BLOCK_PATH_l1_wr          := u_l1.u_wr
BLOCK_PATH_l1_excl        := u_l1.u_excl
BLOCK_PATH_l1_bank        := u_l1.u_bank
BLOCK_PATH_l1_rsp         := u_l1.u_rsp
BLOCK_PATH_l1             := u_l1
BLOCK_PATH_sm             := .

# The issue unit, its warp setup in the launch unit and the sub-core carry
# the sub-core number, so each sub-core has its own block of them.
SUBCORE_IDS := 0 1 2 3
$(foreach i,$(SUBCORE_IDS),$(eval BLOCK_PATH_issue$(i) := g_subcore[$(i)].u_subcore.u_issue))
$(foreach i,$(SUBCORE_IDS),$(eval BLOCK_PATH_launch_warps$(i) := u_launch.g_warps[$(i)].u_warps))
$(foreach i,$(SUBCORE_IDS),$(eval BLOCK_PATH_subcore$(i) := g_subcore[$(i)].u_subcore))

# Children first. The load-store unit and the L1 come last, so the rest is
# timed first when they change.
BLOCKS := fetch decode ibuffer scoreboard pred_file simt_stack warp_sched \
  $(addprefix issue,$(SUBCORE_IDS)) bank_arb rf_bank unit_wide unit_narrow \
  dispatch opcoll alu_lane alu sfu_lane sfu variant_lane variant writeback \
  $(addprefix subcore,$(SUBCORE_IDS)) launch_intake launch_alloc \
  $(addprefix launch_warps,$(SUBCORE_IDS)) launch_smem launch_barrier \
  launch_contain launch_done launch_apb launch icache lsu_arb lsu_cfg lsu_agu \
  lsu_kept lsu_drop lsu_coalesce lsu_l1req lsu_atom lsu_ldtable lsu_return \
  lsu_wrtrack lsu_event lsu l1_tags l1_lookup l1_fill l1_wr l1_excl l1_bank \
  l1_rsp l1 sm

# Each block reports this many endpoints, so that twenty distinct paths
# remain once the bits of one bus are merged.
ENDPOINTS   ?= 1000

BLOCK_BUILD  = $(SYN_BUILD)/blocks
BUILD_DIR    = $(BLOCK_BUILD)/$(VARIANT)
BLOCK_RESULT = results/asap7/ocotea/$(1)
BUILDS      ?= compute inference

# Every Yosys run can be serialized through a lock file shared with other
# builds on the machine (flock), one block at a time.
SYNTH_LOCK  ?=
LOCK         = $(if $(SYNTH_LOCK),flock $(SYNTH_LOCK))

BLOCK_FLOW = $(MAKE) -j1 --no-keep-going -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk \
  WORK_HOME=$(BLOCK_BUILD)/$(1) \
  FLOW_VARIANT=$(1) \
  NUM_CORES=$(NUM_CORES) \
  SYN_DIR=$(CURDIR) \
  SYN_SOURCES="$(SOURCES)" \
  SYN_DEFINES="$(DEFINES)" \
  SYN_TOP=$(2)

# A unit, a parameter set or a named run keeps the single run of synth-unit
ifeq ($(TOP)$(PARAMS)$(RUN),oc_sm)
synth:
	$(foreach b,$(BUILDS),$(MAKE) synth-build VARIANT=$(b) &&) true
else
synth: synth-unit
endif

synth-build:
	$(MAKE) synth-cut
	$(MAKE) synth-blocks
	$(MAKE) synth-timing

# ---- elaboration and cut ----
# One elaboration of oc_sm writes a checkpoint per block. A block whose
# checkpoint, synthesis settings and constraints hash as before keeps its
# netlist (the stamp in its run folder). The synthesis settings are the
# part of config.mk ahead of its floorplan section, so a layout setting
# does not start every block again. The blocks are independent once cut, so
# SYNTH_ORDER may run them in any order. A failed block leaves the others
# running and fails the target at the end.
SYNTH_ORDER ?= $(BLOCKS)
SYNTH_SETTINGS = cat - config.mk | sed '/^\# ---- floorplan/,$$d'

# A block without a netlist or timing is a black box in the timing of its
# parent when ALLOW_MISSING is set, so paths through it are not timed.
ALLOW_MISSING ?=

synth-cut:
	@mkdir -p $(BUILD_DIR)
	@rm -rf $(BUILD_DIR)/cut
	$(LOCK) $(call BLOCK_FLOW,elaborate-$(VARIANT),oc_sm) do-yosys-canonicalize \
	  SYNTH_CANONICALIZE_TCL=$(CURDIR)/block_split.tcl SYNTH_CUT_DIR=$(BUILD_DIR)/cut \
	  SYNTH_BLOCKS="$(foreach b,$(BLOCKS),$(b) $(BLOCK_PATH_$(b)))"

synth-blocks:
	@for b in $(BLOCKS); do \
	  hash=$$(cat $(BUILD_DIR)/cut/$$b.rtlil constraint.sdc | $(SYNTH_SETTINGS) | md5sum | cut -c1-12); \
	  echo "$$b $$(cat $(BUILD_DIR)/cut/$$b.top) $(BLOCK_BUILD)/$$b-$$hash"; \
	done > $(BUILD_DIR)/blocks.txt
	@failed=; for b in $(SYNTH_ORDER); do \
	  set -- $$(grep "^$$b " $(BUILD_DIR)/blocks.txt); top=$$2; run=$$3; \
	  tag=$$(basename $$run); \
	  if [ -f $$run/stamp ]; then echo "block $$b unchanged ($$tag)"; continue; fi; \
	  echo "block $$b ($$tag) $$(date +%H:%M:%S)"; \
	  rm -rf $$run; mkdir -p $$run/$(call BLOCK_RESULT,$$tag); \
	  cp $(BUILD_DIR)/cut/$$b.rtlil $$run/$(call BLOCK_RESULT,$$tag)/1_1_yosys_canonicalize.rtlil; \
	  if $(LOCK) $(call BLOCK_FLOW,$$tag,$$top) do-yosys > $$run.log 2>&1; then \
	    date > $$run/stamp; \
	  else \
	    tail -20 $$run.log; failed="$$failed $$b"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "blocks failed:$$failed"; exit 1; fi

# ---- linked timing ----
# A flat link of the whole block needs about 3.5 KB per cell in OpenSTA,
# about 17 GB at full size, so each block is timed over the timing models
# of its children and writes its own model for its parent. OpenROAD times
# the blocks, because it buffers each netlist before the model is written.
# A block whose netlist, child models and scripts hash as before keeps its
# timing.
synth-timing:
	$(call BLOCK_FLOW,elaborate-$(VARIANT),oc_sm) print-LIB_FILES | sed -n 's/^LIB_FILES: //p' \
	  > $(BUILD_DIR)/libs.txt
	$(call BLOCK_FLOW,elaborate-$(VARIANT),oc_sm) print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS \
	  | sed -n 's/^[A-Z_]*LEFS*: //p' | tr '\n' ' ' > $(BUILD_DIR)/lefs.txt
	@mkdir -p $(BUILD_DIR)/timing; rm -f $(BUILD_DIR)/timing/timed.txt $(BUILD_DIR)/timing/models.txt
	@set -e; cd $(BUILD_DIR)/timing; touch timed.txt models.txt; \
	parents=$$(while read b top run; do \
	  [ -f $$run/stamp ] && grep -o 'oc_[A-Za-z0-9_]*__[A-Za-z0-9_]*' \
	    $$run/results/asap7/ocotea/$$(basename $$run)/1_2_yosys.v | sort -u | grep -vx $$top || true; \
	  done < ../blocks.txt | sort -u); \
	while read b top run; do \
	  netlist=$$run/results/asap7/ocotea/$$(basename $$run)/1_2_yosys.v; \
	  if [ ! -f $$run/stamp ]; then \
	    echo "block $$b has no netlist"; [ -n "$(ALLOW_MISSING)" ] || exit 1; continue; \
	  fi; \
	  children=$$(grep -o 'oc_[A-Za-z0-9_]*__[A-Za-z0-9_]*' $$netlist | sort -u | grep -vx $$top || true); \
	  use=; lost=; \
	  for c in $$children; do \
	    lib=$$(sed -n "s/^$$c //p" models.txt); \
	    if [ -n "$$lib" ]; then use="$$use $$lib"; else lost="$$lost $$c"; fi; \
	  done; \
	  if [ -n "$$lost" ]; then \
	    echo "block $$b has no model of$$lost"; [ -n "$(ALLOW_MISSING)" ] || exit 1; \
	  fi; \
	  model=$$(echo "$$parents" | grep -qx $$top && echo 1 || echo 0); \
	  key=$$( (cat $$netlist $$use $(CURDIR)/constraint.sdc $(CURDIR)/block_timing.tcl; \
	    echo $(ENDPOINTS) $$lost $$model) | md5sum); \
	  if [ "$$key" = "$$(cat $$b.key 2>/dev/null)" ]; then \
	    echo "block $$b timing unchanged"; \
	  else \
	    rm -f $$b.key; echo "block $$b timing $$(date +%H:%M:%S)"; \
	    DESIGN_NAME=$$top SDC_FILE=$(CURDIR)/constraint.sdc STA_BLOCK=$$b STA_PATHS=$(ENDPOINTS) \
	      STA_LIBS="$$(cat ../libs.txt)" STA_LEFS="$$(cat ../lefs.txt)" STA_MODELS="$$use" \
	      STA_BOXES="$$lost" STA_CHECKPOINT=../cut/$$b.rtlil STA_NETLIST=$$netlist STA_MODEL=$$model \
	      /usr/bin/time -v openroad -no_splash -threads 1 -exit $(CURDIR)/block_timing.tcl \
	      > $$b.log 2> $$b.time \
	      || { tail -n 20 $$b.log $$b.time; exit 1; }; \
	    echo "$$key" > $$b.key; \
	  fi; \
	  [ $$model = 0 ] || echo "$$top $$PWD/$$b.lib" >> models.txt; \
	  echo "$$b $$top $$run" >> timed.txt; \
	done < ../blocks.txt
	python3 $(CURDIR)/report_blocks.py $(BUILD_DIR) $(if $(ALLOW_MISSING),--allow-missing) \
	  > $(BUILD_DIR)/summary.txt || { cat $(BUILD_DIR)/summary.txt; exit 1; }
	cat $(BUILD_DIR)/summary.txt

# ---- layout, unit by unit ----
# A failed unit leaves the others running, and the table reports it.
pnr:
	-$(MAKE) -k -j2 $(addprefix pnr-unit-,$(PNR_UNITS))
	python3 $(CURDIR)/report_pnr.py $(addprefix $(SYN_BUILD)/pnr-,$(PNR_UNITS))

pnr-unit-%:
	$(MAKE) pnr-unit UNIT=$*

# The commit of the run is kept beside it for the result table. A unit's
# own flow settings (UNIT_FLOW_<unit>) override those of config.mk.
pnr-unit:
	@test -n "$(UNIT_TOP_$(UNIT))" || { echo "unknown layout unit $(UNIT)"; exit 1; }
	@mkdir -p $(SYN_BUILD)/$(UNIT_RUN)
	git -C $(REPO) describe --always --dirty --abbrev=7 > $(SYN_BUILD)/$(UNIT_RUN)/commit.txt
	$(call FLOW,$(UNIT_RUN),$(UNIT_PARAMS_$(UNIT)),$(UNIT_TOP_$(UNIT))) $(UNIT_FLOW_$(UNIT)) finish
	$(MAKE) pnr-timing UNIT=$(UNIT)

# Synthesis alone, to size a unit against the 40,000-cell limit
pnr-synth:
	@test -n "$(UNIT_TOP_$(UNIT))" || { echo "unknown layout unit $(UNIT)"; exit 1; }
	@mkdir -p $(SYN_BUILD)/$(UNIT_RUN)
	$(call FLOW,$(UNIT_RUN),$(UNIT_PARAMS_$(UNIT)),$(UNIT_TOP_$(UNIT))) synth

# One step of the flow (STEP=floorplan, place, cts, route or finish), which
# also runs the steps before it that are out of date
pnr-step:
	@test -n "$(UNIT_TOP_$(UNIT))" || { echo "unknown layout unit $(UNIT)"; exit 1; }
	@mkdir -p $(SYN_BUILD)/$(UNIT_RUN)
	$(call FLOW,$(UNIT_RUN),$(UNIT_PARAMS_$(UNIT)),$(UNIT_TOP_$(UNIT))) $(UNIT_FLOW_$(UNIT)) $(STEP)

pnr-timing:
	$(call FLOW,$(UNIT_RUN),$(UNIT_PARAMS_$(UNIT)),$(UNIT_TOP_$(UNIT))) $(UNIT_FLOW_$(UNIT)) run \
	  RUN_SCRIPT=$(CURDIR)/report_pnr.tcl RUN_LOG_NAME_STEM=pnr_timing

# Unit and top module of every layout unit, one pair a line
pnr-list:
	@$(foreach u,$(PNR_UNITS),echo $(u) $(UNIT_TOP_$(u));)

pnr-report:
	python3 $(CURDIR)/report_pnr.py $(SYN_BUILD)/$(UNIT_RUN)

clean:
	rm -rf $(SYN_BUILD)
