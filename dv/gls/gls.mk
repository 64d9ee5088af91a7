# ============================================================================
# gls.mk : gate-level simulation of a synthesized netlist
# ============================================================================

# The default netlist is that of make -C syn synth TOP=oc_sm RUN=pnr
# PARAMS="NUM_SUBCORES 1 WARP_SLOTS 8 ARRAY_KB 64". GLS_UNIT names a single
# unit instead, whose netlist is then simulated inside the RTL of the rest.
GLS_RUN     ?= oc_sm-compute-pnr
GLS_NETLIST ?= $(firstword $(wildcard $(foreach f,1_synth.v 1_2_yosys.v,\
                 $(BUILD)/syn/$(GLS_RUN)/results/asap7/ocotea/$(GLS_RUN)/$(f))))
GLS_UNIT    ?=
GLS_CASE    ?= rand_pnr_1
GLS_BUILD   ?= $(BUILD)/gls
GLS_PARAMS  := -GNUM_SUBCORES=1 -GWARP_SLOTS=8 -GARRAY_KB=64

# ---- cell and macro models ----
# Read where the flow keeps them. Icarus takes the PDK's Verilog models with
# their flop tables.
GLS_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_MACROS   := $(addprefix rtl/macros/,$(shell cat rtl/macros/oc_macros.f))

# Verilator updates the output of a flop table at once, so a flop can take
# the value that another flop stored on the same edge. Its netlist is
# therefore flattened by Yosys against the slow-corner Liberty files that
# synthesis mapped to, whose cell functions stand in for the Verilog models.
GLS_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GLS_LIBS      = $(addprefix $(GLS_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
                  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
                  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
GLS_TOP       = $(or $(GLS_UNIT),oc_sm)
GLS_PIECES    = $(GLS_BUILD)/pieces
GLS_FLAT      = $(GLS_PIECES)/$(GLS_TOP)_flat.v

# Yosys and Verilator each need 12 to 18 KB per cell, so a netlist past
# GLS_LIMIT cells is split into subtrees of at most that size. Each subtree
# of at least GLS_MINIMUM cells is verilated alone into a library, and the
# top keeps what is left.
GLS_LIMIT    ?= 200000
GLS_MINIMUM  ?= 3000

# The RTL around a unit's netlist
GLS_RTL = $(if $(GLS_UNIT),$(filter-out %/$(GLS_UNIT).sv,$(call gls_expand,rtl/oc_sm_compute.f)),\
            rtl/pkg/oc_pkg.sv)
gls_expand = $(foreach w,$(shell cat $(1)),$(if $(filter -F,$(w)),,$(if $(filter %.f,$(w)),\
               $(call gls_expand,$(dir $(1))$(w)),$(dir $(1))$(w))))

# The netlist has no parameters, so the testbench's parameter pins are
# dropped (PINNOTFOUND). GLS_OPT_FAST=-O0 shortens the C++ compile of a
# large netlist, and the case then runs slower.
GLS_JOBS     ?= 2
GLS_OPT_FAST ?= -O1
GLS_VFLAGS   := --binary --timing -j $(GLS_JOBS) -O1 -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
                --x-assign unique --x-initial unique --timescale 1ns/1ps --top-module oc_tb_top \
                -MAKEFLAGS OPT_FAST=$(GLS_OPT_FAST) -MAKEFLAGS OPT_SLOW=-O0

.PHONY: gls gls-top gls-pieces gls-reset gls-check-netlist
gls: gls-top gls-reset

gls-check-netlist:
	@test -n "$(GLS_NETLIST)" && test -f "$(GLS_NETLIST)" || \
	  (echo "FAIL: no netlist (set GLS_NETLIST, or synthesize $(GLS_RUN))"; exit 1)
	@test -n "$(FLOW_HOME)" && test -f $(GLS_CELL_DIR)/empty.v && ls $(GLS_LIBS) > /dev/null || \
	  (echo "FAIL: no ASAP7 cell models or Liberty files under FLOW_HOME"; exit 1)

# ---- top-level case on the netlist, Verilator ----
# The macros stay black boxes in the netlist and take the project's models.
# Internal net names are dropped, which takes about a third off Verilator's
# memory and time. Long port concatenations are broken into lines, because
# Verilator refuses a line of more than 40,000 tokens.
gls-pieces: gls-check-netlist
	rm -rf $(GLS_PIECES)
	$(PYTHON) dv/gls/oc_gls_pieces.py $(GLS_NETLIST) $(GLS_PIECES) --top $(GLS_TOP) \
	  --limit $(GLS_LIMIT) --minimum $(GLS_MINIMUM)
	sort -k2 -nr $(GLS_PIECES)/pieces.txt | cut -d' ' -f1 | \
	  GLS_LIBS="$(GLS_LIBS)" GLS_MACROS="$(GLS_MACROS)" GLS_OPT_FAST=$(GLS_OPT_FAST) VERILATOR=$(VERILATOR) \
	  xargs -P $(GLS_JOBS) -I{} dv/gls/oc_gls_piece.sh {} $(GLS_PIECES)
	/usr/bin/time -a -o $(GLS_PIECES)/top.time -f "top yosys %e s %M KB" \
	  yosys -q -l $(GLS_PIECES)/top.yosys.log -p "read_liberty -ignore_miss_func $(GLS_LIBS); \
	  read_verilog -sv -lib syn/oc_macros_bb.sv; read_verilog -lib $(GLS_PIECES)/oc_gls_stubs.v; \
	  read_verilog $(GLS_PIECES)/oc_gls_top.v; hierarchy -check -top $(GLS_TOP); flatten; rename -hide; \
	  opt_clean -purge; select -assert-none t:*_ASAP7_75t_R; stat; write_verilog -noattr $(GLS_FLAT).tmp"
	awk 'length($$0) > 10000 { gsub(/, /, ",\n    ") } { print }' $(GLS_FLAT).tmp > $(GLS_FLAT)
	rm -f $(GLS_FLAT).tmp

gls-top: gls-pieces $(BUILD)/model/cases/$(GLS_CASE)/expect.txt
	@mkdir -p $(GLS_BUILD)/vl $(GLS_BUILD)/$(GLS_CASE)
	/usr/bin/time -a -o $(GLS_PIECES)/top.time -f "top verilator %e s %M KB" \
	  $(VERILATOR) $(GLS_VFLAGS) --Mdir $(GLS_BUILD)/vl $(GLS_PARAMS) $(GLS_RTL) $(GLS_FLAT) \
	  $(wildcard $(GLS_PIECES)/*.vl/oc_gls_piece_*.sv) \
	  $(abspath $(wildcard $(GLS_PIECES)/*.vl/liboc_gls_piece_*.a)) \
	  $(GLS_MACROS) $(TB_SRCS) > $(GLS_BUILD)/vl/build.log 2>&1 \
	  || (tail -40 $(GLS_BUILD)/vl/build.log; exit 1)
	case=$(BUILD)/model/cases/$(GLS_CASE); out=$(GLS_BUILD)/$(GLS_CASE)/tb_out.txt; rm -f $$out; \
	grep -qx 'pnr-compute' $$case/config.txt || { echo "FAIL: $(GLS_CASE) is not a pnr-compute case"; exit 1; }; \
	extra=""; for f in errors kills desc_after_reset excl_fail; do \
	  test -f $$case/$$f.txt && extra="$$extra +$$f=$$case/$$f.txt"; done; \
	$(GLS_BUILD)/vl/Voc_tb_top +verilator+rand+reset+2 +seed=1 +out=$$out +mem=$$case/mem.txt \
	  +desc=$$case/desc.txt +dump=$$case/dump.txt $$extra $$(grep -v '^#' $$case/plusargs.txt 2>/dev/null) \
	  || { echo "FAIL: testbench exited with an error"; exit 1; }; \
	test -f $$out || { echo "FAIL: no result file"; exit 1; }; \
	$(PYTHON) dv/model/oc_compare.py $$case/expect.txt $$out || { echo "FAIL: results differ from the model"; exit 1; }; \
	grep -qx 'STAT tb_errors 0' $$out && grep -qx 'STAT axi_protocol_errors 0' $$out \
	  || { echo "FAIL: testbench or AXI protocol errors"; exit 1; }; \
	echo "PASS: gls-top $(GLS_CASE) on $(GLS_NETLIST)"

# ---- reset from unknown values, Icarus ----
# A unit's netlist is checked alone, by its own reset testbench.
GLS_RESET_TB = oc_gls_$(if $(GLS_UNIT),$(patsubst oc_%,%,$(GLS_UNIT))_)reset_tb

gls-reset: gls-check-netlist
	@test -f dv/gls/$(GLS_RESET_TB).sv || (echo "FAIL: no reset testbench for $(GLS_UNIT)"; exit 1)
	@mkdir -p $(GLS_BUILD)/iv
	iverilog -g2012 -o $(GLS_BUILD)/iv/$(GLS_RESET_TB).vvp -s $(GLS_RESET_TB) \
	  dv/gls/$(GLS_RESET_TB).sv $(GLS_NETLIST) $(GLS_CELLS) $(GLS_MACROS) \
	  > $(GLS_BUILD)/iv/build.log 2>&1 || (tail -40 $(GLS_BUILD)/iv/build.log; exit 1)
	@! grep -i 'port.*width\|padding\|pruning' $(GLS_BUILD)/iv/build.log \
	  || (echo "FAIL: port widths of the testbench and the netlist differ"; exit 1)
	vvp -n $(GLS_BUILD)/iv/$(GLS_RESET_TB).vvp | tee $(GLS_BUILD)/iv/run.log
	@grep -qx 'PASS: every control output known after reset' $(GLS_BUILD)/iv/run.log

# ---- reset of every layout unit, Icarus ----
# Each layout unit with a synthesized netlist is checked alone, with a
# testbench written from its ports. Inputs are held at zero, and an output
# whose name holds a control word (valid, ready, grant and the like) must
# be known in each of 64 cycles after reset. A unit whose outputs are all
# data has the output of every flop with a reset checked instead. A unit
# without a netlist, or without either, is listed as such and is not a pass.
GLS_UNITS_BUILD = $(GLS_BUILD)/units
gls_unit_netlist = $(BUILD)/syn/pnr-$(1)/results/asap7/ocotea/pnr-$(1)/1_2_yosys.v

.PHONY: gls-reset-units
gls-reset-units:
	@test -n "$(FLOW_HOME)" && test -f $(GLS_CELL_DIR)/empty.v || \
	  (echo "FAIL: no ASAP7 cell models under FLOW_HOME"; exit 1)
	@mkdir -p $(GLS_UNITS_BUILD)
	@rm -f $(GLS_UNITS_BUILD)/summary.txt
	@$(MAKE) -s -C syn pnr-list > $(GLS_UNITS_BUILD)/units.txt
	@status=0; while read unit top; do \
	  dir=$(GLS_UNITS_BUILD)/$$unit; net=$(call gls_unit_netlist,$$unit); \
	  if [ ! -f $$net ]; then echo "$$unit no-netlist" >> $(GLS_UNITS_BUILD)/summary.txt; continue; fi; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  $(PYTHON) dv/gls/oc_gls_unit_reset.py $$net $$top $$dir/oc_gls_unit_reset_tb.sv > $$dir/build.log 2>&1 && \
	  iverilog -g2012 -o $$dir/tb.vvp -s oc_gls_unit_reset_tb $$dir/oc_gls_unit_reset_tb.sv $$net \
	    $(GLS_CELLS) $(GLS_MACROS) >> $$dir/build.log 2>&1 && \
	  ! grep -i 'port.*width\|padding\|pruning' $$dir/build.log > /dev/null && \
	  vvp -n $$dir/tb.vvp > $$dir/run.log 2>&1; \
	  if grep -qx 'PASS: every control output known after reset' $$dir/run.log 2>/dev/null; then \
	    result=pass; elif grep -qx 'NONE: no control output' $$dir/run.log 2>/dev/null; then \
	    result=none; else result=fail; status=1; fi; \
	  echo "$$unit $$result $$(grep -h 'control outputs checked' $$dir/run.log 2>/dev/null | tr -dc 0-9)" \
	    "$$(grep -h 'reset flops checked' $$dir/run.log 2>/dev/null | tr -dc 0-9)" \
	    >> $(GLS_UNITS_BUILD)/summary.txt; \
	done < $(GLS_UNITS_BUILD)/units.txt; \
	column -t $(GLS_UNITS_BUILD)/summary.txt; exit $$status
