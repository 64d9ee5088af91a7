=====================================
Ocotea-SM Synthesis and Timing
=====================================

1 Flow
======

The block is synthesized and timed with the stock OpenROAD flow
(OpenROAD-flow-scripts) on the ASAP7 platform. The project keeps one flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) for every run. Every run writes under
``build/syn/`` and nothing from the flow or the PDK is copied into the
repository. The flow is found through ``$FLOW_HOME``. The settings are given
in the following table.

=========================== ===================================================
Setting                     Value
=========================== ===================================================
Platform                    asap7, RVT cells, NLDM Liberty
HDL front end               slang (``SYNTH_HDL_FRONTEND = slang``)
Synthesis options           ``SYNTH_ARGS = -noabc``, empty ``ADDER_MAP_FILE``,
                            hierarchical (``SYNTH_HIERARCHICAL = 1``)
RAM macros                  fakeram7_256x32, fakeram7_256x256,
                            fakeregfile_128x64, fakeregfile_64x64
Corners                     WC (slow, 0.63 V, 100 C) for setup,
                            BC (fast, 0.77 V, 25 C) for hold
Floorplan                   40 % core utilization, 0.55 placement density,
                            2 um macro halo
=========================== ===================================================

2 Constraints
=============

The block has one clock. Every data port gets an input or output delay
relative to it, with separate minimum and maximum values. A unit boundary
gets a fifth of the cycle on each side. The values are listed in the
following table (times in picoseconds).

=========================== ===================================================
Constraint                  Value
=========================== ===================================================
Clock ``clk``               2500 (400 MHz), uncertainty 50
Input delay                 maximum 500, minimum 50, every input except ``clk``
Output delay                maximum 500, minimum 0, every output
Input drive                 BUFx2_ASAP7_75t_R
Output load                 2 fF
Exception                   false path from ``rst_n`` when the top is oc_sm
=========================== ===================================================

The raw ``rst_n`` port asserts asynchronously and is released through the
reset synchronizer inside oc_sm, so it has no cycle relation to ``clk``. A
unit synthesized alone receives the synchronized reset and keeps its input
delay. Recovery and removal checks are left out of the synthesis report,
because the reset nets are unbuffered before placement.

3 Commands
==========

Synthesis followed by the slow-corner timing report is run from the
repository root. The commands are listed in the following table.

=============================================== ===============================
Command                                         Result
=============================================== ===============================
``make synth``                                  whole block, oc_sm
``make -C syn synth TOP=oc_alu``                one unit (any module name)
``make -C syn synth TOP=oc_variant``            variant unit, inference build
``VARIANT=inference``
``make -C syn synth TOP=oc_fma``                one module with parameters
``PARAMS="EXP_W 11 MAN_W 52 MUL_SLICES 8``
``NORM_STAGE 1"``
``make pnr``                                    reduced configuration through
                                                layout: oc_sm with
                                                NUM_SUBCORES=1, WARP_SLOTS=8,
                                                ARRAY_KB=64
``make -C syn pnr-unit TOP=oc_icache``          one unit through layout
=============================================== ===============================

``FILES`` narrows the source lists that slang reads (default: the build's
top-level list and the macro port lists). For the execution units
``FILES="rtl/pkg/oc_pkg.f rtl/common/oc_common.f rtl/exec/oc_exec.f"`` is
enough. The report lands in
``build/syn/<top>-<build>/reports/asap7/ocotea/<top>-<build>/synth_timing_wc.rpt``
with the worst twenty endpoints, the worst path in full and the worst hold
endpoints. ``NUM_CORES`` defaults to 4.

4 Results
=========

All figures are taken after synthesis and before placement: the clock is
ideal, wires have no parasitics and high-fanout nets are not yet buffered.
Layout will add wire delay, so a unit with less than about 300 ps of setup
slack here is at risk. Hold slack before clock-tree synthesis is a few
picoseconds negative on input ports in every unit and is left to the
layout's hold repair.

4.1 Execution units
-------------------

The execution units were synthesized from the working tree after the fixes
of section 5. The results are given in the following table.

=================== ========= =========== ====================================
Unit                Cells     WNS (ps)    Worst path
=================== ========= =========== ====================================
oc_alu              @ALU_CELLS @ALU_WNS   @ALU_PATH
oc_alu_lane         21,052    +428        FFMA operand select into the
                                          24x12 slice products of stage 1
oc_variant          @VAR_CELLS @VAR_WNS   @VAR_PATH
(compute)
oc_variant          60,609    +921        byte products of the dot-product
(inference)                               lane, stage 1
oc_sfu              @SFU_CELLS @SFU_WNS   @SFU_PATH
oc_sfu_lane         37,387    +324        24x33 product of the sine and
                                          cosine range reduction, stage c
=================== ========= =========== ====================================

4.2 Other units
---------------

The other units were synthesized from a copy of the committed tree at
commit f20fbfc with their default parameters. The results are given in
the following table.

=================== ========= =========== ====================================
Unit                Cells     WNS (ps)    Worst path
=================== ========= =========== ====================================
oc_fetch            16,075    +326        ``lc_all_kill_l`` input to the
                                          fetch request address
oc_icache           30,060    -2474       refill beat entry to the tag RAM
                                          write mask: one NOR2 drives 140
                                          macro mask pins (2.2 ns unbuffered)
oc_issue            109,352   -1194       I-buffer head through decode,
                                          the warp scheduler grant and its
                                          fan-out into the SIMT stack
oc_writeback        25,417    +425        ALU response input to the
                                          register-file write data
@OTHER_ROWS
=================== ========= =========== ====================================

5 Changes made for timing
=========================

The FMA used by the FP32, FP16 and FP64 lanes (oc_fma) was rebalanced
without changing its latency, so the ALU keeps exactly four cycles.

- The addend is aligned beside the multiplier in stage 1 instead of in its
  own stage. With a product tree (FP64) the shift waits for the first tree
  level, so the exponent difference and the 163-bit shift do not share a
  stage.
- The carry-save row, the plain sum and the sum plus one are formed in one
  stage. The +1 of an effective subtraction enters through the free low bit
  of the carry row, so both sums are computed side by side.
- The leading-zero count smears the leading one and encodes its position,
  which has logarithmic depth.
- The normalize stage also forms the denormal shift, the exponent field and
  the overflow flag, so the last stage holds only the rounding add.

The SFU coefficient table is generated as one constant per entry bit. Read
as a single case statement it became one 159,744-bit ROM, which the flow
refuses above 4,096 bits (``SYNTH_MEMORY_MAX_BITS``). Each bit column is a
1,792-bit ROM that the flow maps to logic.

On oc_alu_lane the worst slack went from +238 ps to +428 ps. The old
add-and-normalize stage had +615 ps and now the add stage has +1444 ps,
the normalize stage +1094 ps and the rounding stage +1022 ps.
@VAR_CHANGE

6 Layout
========

@PNR_TEXT

7 Not run
=========

@NOT_RUN
