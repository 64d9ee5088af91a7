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
Input delay                 maximum 500, minimum 50, every input except
                            ``clk``, from the clock pin of the unit's first
                            register (``-reference_pin``)
Output delay                maximum 500 from the ideal clock edge, minimum
                            -50 from the input delays' reference register,
                            every output
Input drive                 BUFx2_ASAP7_75t_R
Output load                 2 fF
Exception                   false path from ``rst_n`` when the top is oc_sm
=========================== ===================================================

Every input of a unit is driven by a flop of a neighbouring unit, and that
flop is clocked from the same clock tree, so the input cannot change before
the tree's insertion delay. The input delays are therefore given relative
to the clock pin of one register of the unit (the first that
``all_registers -clock_pins`` returns), which stands for the neighbour's
flop. Before clock-tree synthesis that pin has the ideal clock and the
delays are those of the ideal edge. After it, they follow the propagated
insertion delay of each corner. The maximum input delay moves with the
same latency, which tightens setup by the insertion delay and keeps the
budget of a fifth of a cycle after the neighbour's clock edge. A unit
without registers keeps the ideal edge.

A virtual clock with a source latency was tried first and dropped. After
clock-tree synthesis of oc_fetch the insertion delay was 116 to 140 ps at
the fast corner and 189 to 222 ps at the slow corner (placement parasitics,
``report_clock_latency``), so one latency cannot model both corners. A
latency of 60 ps left 2,540 endpoints failing hold after clock-tree
synthesis, and the hold repair stopped at the flow's buffer limit with
-45.6 ps. The first layout of oc_icache with that constraint ended the
same way at -261.6 ps after 3,739 buffers. With the original minimum
input delay of 50 ps from the ideal edge, the hold repair of oc_fetch
stopped at -75 ps after 3,974 buffers.

The skew between the reference register and the other registers of the
unit is not modelled. A neighbour's flop that is clocked earlier than the
reference register launches earlier than the constraint assumes, by at
most that skew (31 to 34 ps at the slow corner and 24 ps at the fast corner
on oc_fetch).

The raw ``rst_n`` port asserts asynchronously and is released through the
reset synchronizer inside oc_sm, so it has no cycle relation to ``clk``. A
unit synthesized alone receives the synchronized reset and keeps its input
delay. Recovery and removal checks are left out of the synthesis report,
because the reset nets are unbuffered before placement. The layout times
them.

3 Commands
==========

Synthesis followed by the slow-corner timing report is run from the
repository root. The commands are listed in the following table.

=============================================== ===============================
Command                                         Result
=============================================== ===============================
``make synth``                                  whole block, oc_sm, both
                                                builds, block by block
                                                (section 4.6)
``make -C syn synth-build VARIANT=inference``   whole block, one build
``make -C syn synth TOP=oc_alu``                one unit (any module name)
``make -C syn synth TOP=oc_variant``            variant unit, inference build
``VARIANT=inference``
``make -C syn synth TOP=oc_fma``                one module with parameters
``PARAMS="EXP_W 11 MAN_W 52 MUL_SLICES 8``
``NORM_STAGE 1"``
``make pnr``                                    every unit of the layout list
                                                (section 6) through layout,
                                                two at a time, then the result
                                                table
``make -C syn pnr-unit UNIT=fetch``             one unit of the list through
                                                layout and the routed timing
                                                report
``make -C syn pnr-synth UNIT=fetch``            synthesis of one unit of the
                                                list alone, for its cell count
``make -C syn pnr-report UNIT=fetch``           result table of one unit
=============================================== ===============================

``FILES`` narrows the source lists that slang reads (default: the build's
top-level list and the macro port lists). For the execution units
``FILES="rtl/pkg/oc_pkg.f rtl/common/oc_common.f rtl/exec/oc_exec.f"`` is
enough. The report lands in
``build/syn/<top>-<build>/reports/asap7/ocotea/<top>-<build>/synth_timing_wc.rpt``
with the worst twenty endpoints, the worst path in full and the worst hold
endpoints. ``NUM_CORES`` defaults to 4.

A layout run writes under ``build/syn/pnr-<unit>/``. After the flow's
``finish`` step, ``syn/report_pnr.tcl`` loads the routed design with its
extracted parasitics and writes ``pnr_timing.rpt`` beside the flow's
reports. It holds the worst setup and hold slack of each corner over every
path group, the number of signal nets without routing and the clock
insertion delay at each corner. ``syn/report_pnr.py`` prints one row per
unit from this report, the synthesis statistics, the router's metrics and
the step logs of the flow. The runtime is the sum of the elapsed times of
the steps and the peak memory is the largest of theirs. It exits with an error when a file, a figure or a line is missing,
or when a unit has negative slack, a router violation or an unrouted net.

4 Results
=========

All figures are worst setup slack (WNS) at the WC corner, taken after
synthesis and before placement, with an ideal clock and no wire parasitics.
Each run gives two figures. The first is the netlist as synthesized. The
second follows ``repair_design -pre_placement``, which buffers the nets that
hierarchical synthesis leaves unbuffered across module boundaries (a single
gate can drive more than a hundred pins there). The second figure is the
one placement starts from. Layout will add wire delay, so a unit with less
than about 300 ps here is at risk. Hold slack before clock-tree synthesis is
a few picoseconds negative on input ports in every unit and is left to the
layout's hold repair.

4.1 Execution units
-------------------

The execution units were synthesized from the working tree after the first
round of fixes of section 5. The oc_alu row is from commit 071c63b, after the
third round. The oc_variant (compute) row is from commit 2741e01, in which
the unit is as after the second round (``make -C syn synth TOP=oc_variant``).
The execution units, the shared package and the common modules have not
changed since that commit, so the row stands for the current unit, and it
was not synthesized again.
The results are given in the following table.

=================== ========= ======= ======== =================================
Unit                Cells     WNS     WNS      Worst path (buffered)
                              (ps)    buffered
                                      (ps)
=================== ========= ======= ======== =================================
oc_alu              329,103   +463    +421     c-is-b select of lane 1 (one
                                               load at the port) through the
                                               FP32 operand select and the
                                               exponent arithmetic into the
                                               stage 1 addend alignment (raw:
                                               request modifier, fanout 200,
                                               into the INT32 stage 1 result)
oc_alu_lane         21,052    +428    +388     opcode to the stage 1 slice
                                               products
oc_variant          141,408   +450    +338     rounding stage of FP64 lane 1
(compute)                                      into a result queue entry
oc_variant          60,609    +921    +951     byte products of the
(inference)                                    dot-product lane, stage 1
oc_sfu              161,664   +565    +348     request register into the 24x33
                                               product of stage c (raw: the
                                               log2 product of stage e5)
oc_sfu_lane         37,387    +324    +182     24x33 product of the sine and
                                               cosine range reduction from the
                                               lane input, stage c
=================== ========= ======= ======== =================================

Before the second round of section 5, oc_variant (compute) had 133,590
cells, +112 ps and -72 ps buffered, on the request opcode through the DADD
operand swap into the 53x7 slice products of stage 1.

After the first round of section 5, oc_alu had 334,235 cells, +62 ps and
-37 ps buffered, on the request opcode (fanout 175 into 16 lanes) through the
FADD and FMUL operand select into the stage 1 alignment. After the second
round (commit e65df10) it had 329,604 cells, -22 ps and -289 ps buffered,
on the path that section 5 describes.

Before the request register of section 5, oc_sfu had 161,149 cells, +183 ps
and -36 ps buffered, on the 24x33 product of stage c fed from the request
port. The oc_sfu_lane row has no request register in front of it.

4.2 Other units
---------------

The other units were synthesized from a copy of the committed tree at
commit f20fbfc with their default parameters, except three rows. The second
oc_issue row is the two-stage issue of commit 5b832ed (``make -C syn synth
TOP=oc_issue``). Its +214 ps is below the 300 ps margin of section 4. The
third oc_issue row is from commit 2741e01, after the collector credits of
select and the stack spill and fill unit. It misses 400 MHz, on the path
described in section 5. The fourth oc_issue row is from commit 2e6afac,
which registers the picked warp's issue terms at select and writes a split
into the stack RAM one cycle late (section 5). The second oc_opcoll row is from commit c0c1deb, in
which an FP32/INT32 collector unit is reported freed in the cycle before
its first half (``make -C syn synth TOP=oc_opcoll``). Its worst slack is
that of the first row, and the early report has no endpoint among the 20
worst of either report. The issue unit was not changed by it and was not
synthesized again. The second oc_launch row is from commit cd4a30b, in
which the descriptor and APB ports open from a flop one cycle after reset
(``make -C syn synth TOP=oc_launch``). It has no false path on the reset.
In its netlist ``rst_n`` reaches only the asynchronous reset and set pins
of the flops, so no reset net reaches a data pin or an output. The first
oc_launch row is from before that change. The buffered timing of
oc_lsu had not finished when this page was written. A full-size run of
oc_lsu from commit 2e6afac, after the kill drop and the global-atomic
queue (``make -C syn synth TOP=oc_lsu``), was still in ABC technology
mapping after 55 minutes on the shared machine, so its row is from before
those changes. oc_writeback has changed
since (the first half of an FP32/INT32 result is held for the second, and
the rotation over the queued sources stops on a waiting source) and was not
synthesized again. The oc_launch_barrier row is from commit c175ddd, in
which the barrier arrivals of one cycle are taken one at a time
(``make -C syn synth TOP=oc_launch_barrier``). Its worst path runs from an
input port to an output port and so carries both port delays of 500 ps.
Inside oc_launch that output is registered by the containment unit as it
arrives. The worst path that ends at a flop of the unit (the ``count_q`` and
``sum_q`` table) has +139 ps after buffering. The second oc_launch_barrier
row is from commit 3b3eb46, in which the mismatch report leaves the unit
from a register (section 5). The third is from commit 22eba10, in which the
arrival order is formed from the valid bits, run on the unchanged unit at
commit 1d3999b. The fourth is from commit 3148eae, which looks up each
arrival's target at capture and drops a timeout when no warp is left
waiting. The fifth is from commit 7c9c444, which reads each arrival's table
entry at capture and picks the timeout record without the kill input
(section 5). The results are given in the following table.

=================== ========= ======= ======== =================================
Unit                Cells     WNS     WNS      Worst path (buffered)
                              (ps)    buffered
                                      (ps)
=================== ========= ======= ======== =================================
oc_launch           158,012   -32988  -32991   ``rst_n`` input, 11,938 loads and
                                               unbuffered, into data logic
                                               and the ``s_apb_pready`` output.
                                               Without paths from ``rst_n``:
                                               +574 and +410, barrier table sum
oc_launch           192,907   +580    +422     kill flag of the containment
(ports from a flop)                            unit into the barrier table sum
oc_launch_barrier   87,333    +7      -65      ``al_all_state_l`` input through
(one-cycle order)                              the arrival order to the
                                               ``bw_ct_mismatch_valid_l``
                                               output
oc_launch_barrier   90,153    +267    +153     ``al_all_state_l`` input through
(registered                                    the arrival order into the
mismatch report)                               ``sum_q`` table
oc_launch_barrier   95,300    +325    +180     ``al_all_threads_l`` input through
(order from the                                the target select and the
valid bits)                                    arrival order into the
                                               ``closed_q`` bits of the release
                                               stage
oc_launch_barrier   91,040    +315    +136     ``lc_all_kill_l`` input through
(target at capture,                            the release of the waiting
timeout drop)                                  warps and the timeout pick into
                                               the timeout record
oc_launch_barrier   96,469    +554    +366     ``cta_member_l`` input through
(entry at capture,                             the timeout pick into the
record without                                 timeout record
the kill)
oc_icache           30,060    -2474   +350     raw: one NOR2 drives 140 tag
                                               RAM mask pins. Buffered: lookup
                                               line through the miss unit to
                                               the line valid bits
oc_fetch            16,075    +326    +171     ``lc_all_kill_l`` input to the
                                               fetch request address
oc_issue            109,352   -1194   -1532    I-buffer head through decode,
(one stage)                                    the warp scheduler grant and
                                               its fan-out into the SIMT stack
                                               (about 4 ns of logic in one
                                               cycle)
oc_issue            124,005   +448    +214     picked I-buffer entry through
(select and issue)                             the head mux into the SIMT stack
                                               redirect PC
oc_issue            134,041   -122    -316     picked I-buffer entry through
(credits, spill)                               the head mux, the class check and
                                               the guard into the stack op
                                               valid, the stack RAM write port,
                                               the spill unit's done flag and
                                               the ``groups_q`` count
oc_issue            132,261   +468    +423     ``lc_all_kill_l`` input through
(terms registered                              the live term and the scheduler
at select)                                     grant into ``issue_class_q``
oc_opcoll           251,949   +878    +1108    bank arbiter to the ALU request
                                               through dispatch
oc_opcoll           252,375   +878    +1108    raw: bank arbiter pending bits
(early ALU report)                             to the register-file read
                                               address. Buffered: ALU request
                                               output
oc_writeback        25,417    +425    +262     ALU response input to the
                                               register-file write data
oc_l1               104,318   -4088   +448     raw: one OR3 drives 160 bank
                                               row selects. Buffered: request
                                               through the MSHR lookup to
                                               ``l1_lsu_req_ready_m1``
oc_lsu              372,313   +405    n/a      raw: coalescer abort lanes to
                                               the load table remaining count
=================== ========= ======= ======== =================================

4.3 Whole block
---------------

``make synth`` (oc_sm, compute build, four sub-cores of 16 warp slots and
the 128 KB array) does not finish on the project's machine. The latest
attempt ran from commit 0985092 under ``taskset -c 2-7`` on eight cores
shared with two other syntheses, the layouts and the test builds, and the
machine swapped for most of it. It was stopped after 2 hours 3 minutes,
before ABC mapping, and no netlist or timing report exists. Its progress
is given in the following table.

=========================== ===================================================
Figure                      Value
=========================== ===================================================
Read and elaboration        1 min 32 s, 1.05 GB peak (slang front end,
                            ``1_1_yosys_canonicalize``)
Synthesis reached           Yosys step 8, the optimization that follows the
                            generic synthesis script. ABC mapping (step 13),
                            the netlist and the timing report were not
                            reached
Synthesis time              2 h 1 min elapsed, 3,943 s user CPU (56% of one
                            core)
Synthesis memory            10.12 GB peak resident, 12.76 GB virtual
=========================== ===================================================

The reduced configuration of section 4.4 has one of the four sub-cores,
and its ABC mapping alone ran for more than two hours, so the whole block
would need several hours more than the time it had used when it was
stopped. The units of sections 4.1
and 4.2 stand in for the whole block. Each was synthesized alone with the
parameters it has at full size. Their cell counts, scaled by the number of
instances in oc_sm, are given in the following table.

=================== ========= ========== ============ =========================
Unit                Instances Cells      Cells in     WNS buffered (ps)
                    in oc_sm  each       oc_sm
=================== ========= ========== ============ =========================
oc_fetch            4         16,075     64,300       +171
oc_issue            4         134,041    536,164      -316 (known issue K3)
oc_opcoll           4         252,375    1,009,500    +1108
oc_alu              4         329,103    1,316,412    +421
oc_sfu              4         161,664    646,656      +348
oc_variant          4         141,408    565,632      +338
(compute)
oc_writeback        4         25,417     101,668      +262
oc_launch           1         192,907    192,907      +422
oc_icache           1         30,060     30,060       +350
oc_lsu              1         372,313    372,313      not measured
oc_l1               1         104,318    104,318      +448
Total                                    4,939,930
=================== ========= ========== ============ =========================

The rows come from different commits (sections 4.1 and 4.2), so the total
is an estimate.

4.4 Reduced configuration
-------------------------

The reduced configuration (``make -C syn synth TOP=oc_sm RUN=pnr
PARAMS="NUM_SUBCORES 1 WARP_SLOTS 8 ARRAY_KB 64"``, about 1,000,000 cells)
ran from the same commit and on the same shared machine as the whole block,
started at 11:28. Where its time went is given in the following table,
from the step headings of the Yosys log sampled every two minutes.

=============================== ============= =================================
Stage                           Yosys steps   Time
=============================== ============= =================================
Read and elaboration (slang)    canonicalize  23 s, 0.40 GB peak
Coarse synthesis, choice of the 3 to 6        about 10 min
kept modules (1,000 gate
equivalents and more), second
coarse pass with flattening
Fine synthesis (generic gates)  7             about 15 min
Optimization and flop mapping   8 to 12       about 12 min
ABC mapping, one kept module    13            about 2 h 20 min (12:05 to
at a time, speed script                       14:24), 235 modules
=============================== ============= =================================

In ABC, the 52 copies of oc_fma (three in each of the 16 ALU lanes and one
in each FP64 lane) took about 40 minutes, the FP64 copies about 4 minutes
each. oc_lsu_atom alone took about 24 minutes and oc_l1_mshr about 5. The
slang front end gives every instance its own module, named after its
instance path, so identical lanes are mapped once per instance.

The netlist was written at 14:26, after 2 hours 58 minutes of Yosys
(10,686 s elapsed, 1,735 s user CPU of Yosys itself, 3.78 GB peak). Yosys
charges 5,884 s, 78% of its time, to the ABC pass. The netlist figures
(``synth_stat.txt``) are given in the following table.

=========================== ===================================================
Figure                      Value
=========================== ===================================================
Cells                       1,799,342
Area                        282,805 um2, 21.6% in sequential cells
Flops                       28,890 DFFASRHQNx1 (asynchronous reset), 137,118
                            DFFHQx4 (no reset)
RAM macros                  4 fakeram7_256x256, 64 fakeram7_256x32, 69
                            fakeregfile_128x64, 24 fakeregfile_64x64
=========================== ===================================================

The netlist has 1.8 times the cell count that was estimated for it before
(about 1,000,000 cells). Its slow-corner report (``syn/report_synth.tcl``)
gives -1,144 ps as synthesized and -1,480 ps after pre-placement buffering.
The 20 worst endpoints of both reports are flops of one load-return queue of
the load-store unit, all at the end of the same path of about 60 cells. It
starts at the read pointer of the write-tracking queue of the load-store
unit, which decides the response ready towards the L1
(``lsu_l1_rsp_ready_m4``, reached after 1,212 ps). In the L1 that ready
passes the response port select, the serve queue's buffer check and the bank
arbitration into the m3 grant and the m2 advance, and so reaches the request
ready (``l1_lsu_req_ready_m1``, 2,118 ps). In the load-store unit the
request ready then runs back through the request register, the coalescer,
the AGU and the arbiter into the return queue (3,921 ps). No unit run sees
this path, because each gives its ports a fifth of the cycle, while here the
two units make a combinational round trip through both handshakes. The
report lists no other path, because its 20 endpoints are all on this one.
Section 5 gives the change that cuts the loop, and section 4.5 the
synthesis of the two units together.

A second run of the reduced configuration tried a faster route, with
``ABC_AREA=1`` (the flow's area script in ABC) and
``SYNTH_MINIMUM_KEEP_SIZE=0`` (every module kept, so ABC maps each module
alone). It started 14 minutes after the first run. It reached ABC after
64 minutes, against 37 minutes for the flow's settings, and then mapped 22
of its 484 modules in 16 minutes. It was stopped after 77 minutes (26
minutes of CPU, 3.70 GB peak) to give its memory back, so it gave no
netlist and was not compared with the first. The flow's settings were the
faster of the two.


4.5 Load-store unit and L1 together
-----------------------------------

The loop of section 4.4 crosses the boundary between oc_lsu and oc_l1, so
it is measured on the two units synthesized together, with the parameters
of the reduced configuration (NUM_SUBCORES=1, ARRAY_KB=64). A small wrapper
instantiates both and connects their request, response, write-response and
atomic-response ports as oc_sm does. Every other port of the two units is a
port of the wrapper, with the budgets of section 2, and the L1's kill and
atomic-retry inputs share the load-store unit's inputs. The wrapper is a
measurement and not part of the design, so it is kept outside the
repository. The run was started from commit 0ef9525 with
``make -C syn synth TOP=<wrapper> PARAMS="NUM_SUBCORES 1 ARRAY_KB 64"`` and
``FILES`` naming the package, common, load-store and L1 lists, the wrapper
and the macro port lists.

Synthesis took about 1 hour 40 minutes on a machine at a load average of
about 27, of which the load-store unit's atomic sequencer (oc_lsu_atom)
took about 27 minutes of ABC mapping. The netlist has 727,752 cells. As
synthesized it has -617 ps at WC. The 20 worst endpoints are again flops of
the load-return queue, but the worst path no longer passes the L1. It
starts at the recorded-sequence input (``lc_all_rec_seq_l``, 500 ps of
input delay), passes the coalescer's check of a killed CTA's recorded warp
(1,295 ps), the return unit, and then the load-store unit's own ready chain
through the request register (1,541 ps), the coalescer, the AGU and the
arbiter into the return queue (3,048 ps). The path lies inside oc_lsu, so a
synthesis of oc_lsu alone would show it too. The buffered figure had not
been reported when this page was written, and the reduced configuration was
not synthesized again.

The load-store unit now registers the kill and record inputs and loads the
coalescer's and port register's kill flags a cycle ahead, so that path is
cut. oc_lsu alone at full size (``make -C syn synth TOP=oc_lsu``, commit
7ecbbc8) then has 729,794 cells, -831 ps as synthesized and -1,038 ps after
pre-placement buffering at WC. Its worst path starts at the line hazard of
the global-atomic sequencer (oc_lsu_atom) and runs through the port ready
chain, the arbiter and the drop unit into the return FIFOs.

The port register now takes that hazard from a flop, loaded a cycle ahead
from a test of the line that enters the register next. oc_lsu at full size
(``make -C syn synth-unit TOP=oc_lsu``, commit b69017a) then has 742,719
cells, -616 ps as synthesized and -859 ps after pre-placement buffering at
WC. Its worst path runs from the kept engine's window check through the drop
unit, the return unit and the port register's retirement into the choice of
the line that the sequencer compares, and the return order FIFOs follow at
-591 ps. A second attempt, which chose that line from flops only, let a line
pass a global atomic in make test-lsu and was not kept. oc_l1 and oc_lsu
were not synthesized together after these changes.

4.6 Whole block, bottom-up
--------------------------

``make synth`` times the whole block (oc_sm at full size, compute and
inference builds) block by block, as a flat run of oc_sm does not finish on
the project's machine (section 4.3). One elaboration of oc_sm with the
build's defines (``synth-cut``) writes a checkpoint for every block. Each
block is then synthesized alone with the settings of section 1, with its
child blocks as black boxes (``synth-blocks``), and the netlists are timed
from the children up (``synth-timing``). The steps of one build can be run
alone with ``make -C syn synth-cut``, ``synth-blocks`` and ``synth-timing``
and ``VARIANT=compute`` or ``VARIANT=inference``.

A block is named in ``syn/Makefile`` by a glob of its instance paths below
oc_sm. The first instance stands for all the instances of its glob, so one
netlist serves, for example, the 64 FP32 lanes. The issue unit, the warp
setup of the launch unit and the sub-core carry the sub-core number as a
parameter, so each sub-core has its own block of each. A module without a
block of its own is synthesized inside its parent block, for example the
MSHR file inside l1_fill and the L1 request port and park queue inside l1.
The blocks are listed in the following table.

=================== ===========================================================
Level               Blocks
=================== ===========================================================
oc_sm               sm
Units               launch, icache, subcore0 to subcore3, lsu, l1
Sub-core            fetch, issue0 to issue3, opcoll, alu, sfu, variant,
                    writeback
Below a unit        decode, ibuffer, scoreboard, pred_file, simt_stack,
                    warp_sched, bank_arb, rf_bank, unit_wide, unit_narrow,
                    dispatch, alu_lane, sfu_lane, variant_lane, the seven
                    launch parts with launch_warps0 to launch_warps3, the
                    twelve load-store parts and the seven L1 parts
=================== ===========================================================

The checkpoint of a block holds its elaborated logic without source line
numbers and the port lists of its child blocks. The hash of the checkpoint,
``syn/constraint.sdc`` and the part of ``syn/config.mk`` ahead of its
floorplan section names the block's run folder
(``build/syn/blocks/<block>-<hash>``), and a stamp in that folder marks a
finished netlist. A block whose hash is unchanged keeps its netlist, and a
change of a layout setting keeps every netlist. Note that the checkpoint
also holds the names that Yosys numbers over the whole elaboration
(``$procmux$<n>`` and the like) and the order of its modules, so a change
elsewhere in the design can change the checkpoint of a block whose logic
is the same. The inference build kept none of the 63 netlists of the
compute build, although fetch and sfu_lane have the same logic in both.
Commit ad561f2 changed only the control part of the load-store request
port from commit 23e6857, and its run kept the 21 sub-core blocks that the
run of 23e6857 had finished. Any change of ``syn/constraint.sdc``
synthesizes every block again. Every Yosys run can be taken through a lock
file (``SYNTH_LOCK``), one block at a time, so the flow can share a machine
with other synthesis runs.

4.6.1 Timing over child models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flat link of the netlists was not attempted. OpenSTA needed about 3.5 KB
per cell, which gives about 17 GB for the 4.9 million cells of section 4.3.
Each block is therefore timed in OpenROAD at WC with the constraints of
section 2, over the timing models of its children (``write_timing_model``,
read as a Liberty cell, with an empty master of the same pins). The block's
ports are buffered (``buffer_ports``) and its nets repaired
(``repair_design -pre_placement``) before it is timed, as in the buffered
figures of sections 4.1 and 4.2, because synthesis leaves the nets between
kept modules and child blocks unbuffered. The model is written from the
buffered netlist. Below oc_sm the port budgets stand in for the neighbours
only while the model is written. They are then removed, and the block
reports the paths that start and end inside it. A path that crosses a block
boundary is timed in the first parent that holds both ends, through the
models of the blocks it crosses, and oc_sm times the paths between the
units.

The time to write a model grows with the block's input bits, so a block's
model is written only when its parent has a netlist. The model of dispatch
(57,274 cells, 26,495 input bits after port buffering) took 37 minutes,
that of lsu_arb (56,631 cells) 24 minutes and that of launch_barrier
(95,849 cells) 14 minutes. With ``ALLOW_MISSING=1`` a child without a
netlist or model is a black box that has the ports of its checkpoint and no
timing arcs, so no path through it is timed.
``syn/report_blocks.py`` merges the reports, lists each black box and
prints the twenty worst distinct paths with the blocks each crosses. The
bits of one bus and the four sub-core copies of one path are listed once.

4.6.2 Runs
~~~~~~~~~~

The runs of this release were made with ``make -C syn synth BUILDS=<build>
NUM_CORES=1 SYNTH_LOCK=<lock>`` on commits c720a5a, 23e6857 and ad561f2, on
the machine shared with three layout runs, test builds and a CI run. The
lock held one Yosys run at a time, so the blocks of one build waited while
a block of another ran. The first build folder was empty. The inference
build and the run of commit 23e6857 kept no earlier netlist, and the run of
commit ad561f2 kept the 21 netlists of commit 23e6857. At commit c720a5a
``synth-cut`` stopped after 34 s with ``block lsu_drop: no instance at u_lsu.u_drop``, because oc_lsu_drop had
moved into oc_lsu_retire. The runs of that commit were therefore made with
``BLOCK_PATH_lsu_drop=u_lsu.u_retire.u_drop`` on the command line, and the
later commits have that path in ``syn/Makefile``. The steps are given in the
following table. Wall time is that of the step and peak memory that of its
largest process. Steps marked going had not ended when this page was
written.

========= ========= ================ ========= ========= ======================
Commit    Build     Target           Wall time Peak      Result
                                               memory
========= ========= ================ ========= ========= ======================
c720a5a   compute   ``synth-cut``    348 s     1.04 GB   63 checkpoints
c720a5a   compute   ``synth-blocks`` 58 min    0.50 GB   63 blocks synthesized,
                                                         none failed
c720a5a   compute   ``synth-timing`` going     3.13 GB   48 of 63 blocks timed
                                     from                (section 4.6.3),
                                     06:34               timing lsu_atom
c720a5a   inference ``synth-cut``    596 s     1.02 GB   63 checkpoints
c720a5a   inference ``synth-blocks`` 72 min    0.51 GB   63 blocks synthesized,
                                                         none failed, none kept
                                                         from the compute build
c720a5a   inference ``synth-timing`` stopped   0.59 GB   15 of 63 blocks timed,
                                     after               stopped in the model
                                     17 min              of dispatch, because
                                                         ad561f2 superseded the
                                                         RTL
23e6857   compute   ``synth-cut``    478 s     1.04 GB   63 checkpoints
23e6857   compute   ``synth-blocks`` stopped   0.40 GB   21 of 63 blocks
                                     after               synthesized, stopped
                                     29 min              when ad561f2
                                                         superseded the RTL
ad561f2   compute   ``synth-cut``    439 s     1.04 GB   63 checkpoints
ad561f2   compute   ``synth-blocks`` going               21 blocks kept, the
                                     from                others in progress
                                     08:12
ad561f2   inference all              not                 waits for the
                                     started             compute blocks
========= ========= ================ ========= ========= ======================

The Yosys runs of the compute blocks at commit c720a5a took 3,443 s in all.
The longest were lsu_atom (209,362 cells, 460 s, 0.50 GB), launch_contain
(33,637 cells, 344 s) and launch_barrier (95,849 cells, 316 s). The 63
netlists hold 1,850,594 cells, one netlist for each block however many
instances it has. The inference blocks took 3,382 s and hold 1,810,346
cells.

4.6.3 Timing of the compute build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing of the compute build at commit c720a5a is given in the following
table for the 48 blocks that were timed when this page was written. No block
was a black box. The cells are those of the netlist before buffering, and
the time and memory are those of the OpenROAD run of each block. "No path"
marks a block without a path that starts and ends inside it.

=================== ========= ========== ========== =========
Block               Cells     WNS (ps)   Time (s)   Peak (GB)
=================== ========= ========== ========== =========
fetch               16,241    +544.3     40         0.29
decode              359       no path    2          0.20
ibuffer             19,722    +1873.6    27         0.41
scoreboard          22,750    +1719.7    34         0.34
pred_file           13,309    +1816.4    13         0.28
simt_stack          31,482    +1044.6    72         0.38
warp_sched          4,135     +1246.2    8          0.22
issue0 to issue3    37,551 to +142.5     59 to 72   0.59
                    37,552
bank_arb            8,562     +1547.2    7          0.24
rf_bank             16        no path    6          0.22
unit_wide           42,653    +2028.8    65         0.50
unit_narrow         21,810    +2028.8    33         0.37
dispatch            57,274    +1932.1    2,226      1.10
opcoll              407       +1374.8    59         1.75
alu_lane            20,980    +938.2     22         0.28
alu                 751       +2182.7    4          0.22
sfu_lane            36,861    +598.3     22         0.36
sfu                 11,888    +564.1     6          0.25
variant_lane        29,793    +595.6     22         0.32
variant             27,304    +555.8     13         0.33
writeback           40,715    +787.8     35         0.45
subcore0 to         7,556     -216.6     30 to 34   0.76
subcore3
launch_intake       5,298     +1638.4    4          0.22
launch_alloc        7,669     +1745.5    17         0.26
launch_warps0 to    9,582 to  +1379.6    6          0.25
launch_warps3       9,747
launch_smem         1,606     +1707.4    4          0.20
launch_barrier      95,849    +622.6     812        0.70
launch_contain      33,637    +1140.9    75         0.39
launch_done         11,708    +1140.2    19         0.26
launch_apb          3,200     +1727.6    5          0.21
launch              1,612     +575.3     5          0.30
icache              30,777    +300.8     19         0.35
lsu_arb             56,631    +1270.5    1,416      0.66
lsu_cfg             34,725    +2243.1    19         0.35
lsu_agu             53,599    +386.1     542        3.13
lsu_kept            25,356    +907.3     13         0.33
lsu_drop            1,396     no path    2          0.21
lsu_coalesce        82,325    +168.8     74         0.65
lsu_l1req           54,252    +1257.6    50         0.58
=================== ========= ========== ========== =========

The twenty worst distinct paths (``syn/report_blocks.py``) are given in the
following table.

==== ======== ============== ============================== ===================
No.  Slack    Block          Start and end                  Blocks crossed
     (ps)
==== ======== ============== ============================== ===================
1    -216.6   subcore0 to 3  ALU request ``co_alu_req_c``   opcoll, alu
                             of the operand collector into
                             the ALU
2    +142.5   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``issue_class_q``              issue
3    +168.8   lsu_coalesce   ``co_ret_abort_lanes_m3`` to   control part,
                             ``co_at_m3`` of the control    slices, control
                             part                           part
4    +170.8   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``issue_held_q``               issue
5    +177.4   lsu_coalesce   ``co_ret_abort_lanes_m3`` to   control part,
                             ``co_ret_abort_lanes_m3``      slices, control
                                                            part
6    +300.8   icache         ``lk_line_f1_q`` to            icache, miss unit,
                             ``line_valid_q``               icache
7    +316.2   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``issue_slot``                 issue
8    +344.0   issue0 to 3    ``issue_slot`` to ``credit_q`` issue, warp_sched,
                                                            issue
9    +349.6   icache         ``lk_line_f1_q`` to            icache, miss unit,
                             ``line_pend_q``                icache
10   +351.4   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``ss_wslot_q``                 issue
11   +384.3   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``issue_slot``                 issue
12   +386.1   lsu_agu        ``agu_dr_m2`` to ``acc_m2_q``  lsu_agu
13   +406.7   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``pick_exec``                  issue
14   +409.5   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``pick_ovf_q``                 issue
15   +430.3   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``pick_fault_q``               issue
16   +433.9   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``pick_instr``                 issue
17   +434.0   issue0 to 3    ``issue_slot`` to ``issue_d``  issue, warp_sched,
                                                            issue
18   +454.9   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``pick_exec``                  issue
19   +473.4   issue0 to 3    ``issue_slot`` to              issue, warp_sched,
                             ``pick_coll_q``                issue
20   +544.3   fetch          ``warp_cta_q`` to ``req_q``    fetch
==== ======== ============== ============================== ===================

Path 1 fails in every sub-core, with a total negative slack of -73.7 ns in
each. The ALU request leaves the operand collector's model 1,173 ps after
the clock edge, from the dispatch stage, and the ALU's model needs it
1,493 ps ahead of the next edge. Each of the two units meets the port
budgets of section 2 alone, but together they need 2,717 ps with the
clock uncertainty. In the earlier run of commit a20418a dispatch was a
black box in the timing, so the path was not timed. It has to be cut
in the RTL and has not been. The issue paths leave the picked slot register
of the issue unit, pass the warp scheduler's grant and end in the issue
registers. The icache paths run from the lookup line register through the
miss unit into the line state. The coalescer paths start at the abort lanes
of its control part and cross its slices twice.

4.6.4 Not run
~~~~~~~~~~~~~

The timing of the compute build at commit c720a5a had timed seven of the
twelve load-store blocks and none of the L1 blocks, lsu, l1 and sm when this
page was written, so no path inside the others or between the units of
oc_sm was timed, and the load-store unit and L1 round trip of section 4.4
does not appear. The
timing of the inference build at commit c720a5a was stopped after its first
15 blocks. No run of commit ad561f2 had reached its timing, so no figure of
this section is of the final RTL. The runs of the final RTL were still
going and have to end before the block can be signed off.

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

The SFU request is registered once before the lanes, so the 24x33
product of stage c starts from a flop and not from the collector's dispatch
logic. The unit has ready/valid ports and a result queue, so the extra cycle
is covered by one more credit (queue depth 11).

On oc_alu_lane the worst slack went from +238 ps to +428 ps. The old
add-and-normalize stage had +615 ps and now the add stage has +1444 ps,
the normalize stage +1094 ps and the rounding stage +1022 ps, so stage 1
holds all the remaining risk. On oc_variant the late alignment moved the
worst buffered path from the addend shift (-129 ps) to the slice products
(-72 ps).

After the first round the ALU and the FP64 variant still missed after
buffering, both on stage 1 fed from the request port. A second round made
the changes below.

- oc_alu, latency still four cycles: the opcode is decoded once in oc_alu.
  Each lane receives one valid per function (FP32, FP16x2, INT32 and the
  other FP32 operations) and three operand selects (b is 1.0, c is b, c is
  -0), so the 175-pin opcode fan-out no longer reaches the multiplier and
  alignment inputs. The opcode still reaches the INT32 and other FP32
  units, which do not feed the multiplier.
- oc_variant, compute build: the request is registered once before the
  FP64 lanes, after the DADD and DMUL operand swap, so the stage 1 slice
  products start from a flop. The result queue has one more entry (depth
  9), which covers the extra cycle with one more credit. The collector's
  dispatch is unchanged, because the credits are counted inside the unit.

The synthesis runs of oc_alu and of oc_variant (compute) after the second
round were first started from commit 5ccfabf and were stopped during
technology mapping, after 78 and 66 minutes, without a timing report.
oc_variant (compute) was synthesized again from commit 2741e01, in which it
is unchanged since the second round. It has 141,408 cells, +450 ps and
+338 ps buffered, which is above the 300 ps margin of section 4. The slice
products of stage 1 now start from the request register and no longer
appear among the 20 worst endpoints. The worst path runs from the rounding
stage of an FP64 lane through the rounding add into an entry of the result
queue. The inference build of oc_variant is not changed by the second round
and was not synthesized again.

oc_alu was synthesized again from commit e65df10, in which it is unchanged
since the second round. It has 329,604 cells, -22 ps and -289 ps buffered,
so the second round made the buffered figure worse than the -37 ps of the
first. The worst buffered path starts at an opcode bit of the request
(500 ps input delay, 160 loads, 356 ps on the port net). It passes through
the central decode (a NOR2 and an AND5, 262 ps) and a buffer tree of about
250 ps to lane 1, and then through the FP32 operand select and the
exponent arithmetic into the stage 1 addend alignment. The central decode
adds its own depth to the fan-out of the port instead of replacing it.

oc_alu_lane alone was synthesized from commit 5ccfabf with the new select
ports. It has 20,879 cells, +576 ps and +523 ps buffered (+428 ps and
+388 ps before), and its worst path runs from the b-is-1.0 select input into
the stage 1 addend alignment. This run does not contain the fan-out of the
selects over sixteen lanes, which only the oc_alu run measures.

One FP64 lane (oc_fma with the parameters of section 3) was synthesized
from commit 5ccfabf as well. It has 29,937 cells, +159 ps and +48 ps buffered. Its
inputs are ports with the 500 ps input delay of section 2, whereas in
oc_variant they now come from the request register, so this is not the
unit's figure.

A third round took the decode out of oc_alu, with the latency still four
cycles. The collector decodes the opcode of each FP32/INT32 collector unit
from that unit's instruction register, beside the oldest-ready pick, and the
selected decode goes out with the request. The request carries one copy of
the selects per lane (``oc_alu_sel_t``, four function valids and the three
operand selects), so a select bit of the request drives only the operand
multiplexers of one lane. oc_alu itself decodes nothing. The opcode still
reaches the INT32 and other FP32 units, which do not feed the multiplier
or the alignment. The checker requires every copy to equal the decode of
the opcode. Note that the sixteen copies leave the collector from one
multiplexer output, so in a synthesis of the whole sub-core their fan-out
is buffered by the flow and not by the RTL.

oc_alu after the third round (commit 071c63b, ``make -C syn synth
TOP=oc_alu``) has 329,103 cells, +463 ps and +421 ps buffered, which is
above the 300 ps margin of section 4. The worst buffered path now starts
at one lane's own select, which reaches the FP32 operand select of that
lane 159 ps after the input delay (830 ps from the opcode bit in the
second round). The worst path before buffering runs from the request
modifier (200 loads) into the INT32 unit. The FP64 lanes and oc_fma are
not changed by this round.

oc_issue was synthesized again from commit 2741e01 (``make -C syn synth
TOP=oc_issue``). It has 134,041 cells, -122 ps and -316 ps buffered, and
the 20 worst endpoints are the ``groups_q``, ``live_q`` and ``redir_pc_q``
flops of the SIMT stack. The worst buffered path starts at an I-buffer head
flop, whose buffer tree over the sixteen warps takes about 350 ps before the
pick multiplexer. The picked entry then passes the class check against the
credit taken at select and the reduction of the guarded lane mask, which
form the stack operation's valid. In the stack that valid enables the RAM
write of a split, which the spill and fill unit sees as its write port
busy, and the unit's done flag decides the ``groups_q`` update of the warp.

From commit 2e6afac the issue stage starts from flops. The changes are
listed below, and none of them adds a cycle to a latency.

- At the end of select the granted warp's head entry, its guarded lane mask
  and its fault, overflow and collector terms are registered, ORed over the
  one-hot grant. The issue stage itself checks only that the picked warp is
  live, not flushed and still has its head entry, and it reads these terms
  through a one-hot copy of the pick. A checker assertion requires the
  registered terms to equal those of the issue cycle.
- The SIMT stack receives its own copy of the issue slot. The copy is
  registered without an enable, so synthesis does not merge it with the
  slot that selects the issue payload.
- The stack writes the entries of a split into its RAM in the cycle after
  the operation, so the spill and fill unit sees its write port busy from a
  flop. No read meets the late write, because a pop of the warp follows only
  an operation that writes nothing and a spill reads its group two cycles
  after the split at the earliest. Checker assertions cover both rules.

With the first change alone (the working tree before commit 2e6afac) the
unit had 131,806 cells, +266 ps and +106 ps buffered. Its worst path then
ran from the issue slot flop through about 860 ps of buffer tree into the
stack operation, and on through the spill unit's done flag into
``groups_q``. With all three changes (commit 2e6afac, ``make -C syn synth
TOP=oc_issue``) the unit has 132,261 cells, +468 ps and +423 ps buffered,
which is above the 300 ps margin of section 4. No SIMT stack endpoint is
among the 20 worst. The worst path starts at the ``lc_all_kill_l`` input
with its 500 ps input delay and runs through the warp's live term and the
scheduler grant into the class register of the issue stage.

The barrier-count mismatch report of oc_launch_barrier left the unit
straight from the arrival order, so in a run of the unit alone it was a
port-to-port path that carried both port delays (-65 ps buffered, section
4.2). The report is now registered in the unit, and the containment unit
receives it one cycle later (Microarchitecture Specification, section 7.2).
The barrier table, the releases and the watchdog are not changed.
From commit 3b3eb46 the unit has 90,153 cells, +267 ps and +153 ps
buffered, and no mismatch output is among the 20 worst endpoints. Its worst
path now runs from the CTA-state input through the arrival order into the
barrier table (``active_q``, ``count_q`` and ``sum_q``), so the unit meets
400 MHz but stays below the 300 ps margin of section 4. That path starts
at a port with 500 ps of input delay. Inside oc_launch the CTA state comes
from the state flops of oc_launch_alloc, and oc_launch was not synthesized
again.

From commit 22eba10 the arrival order is formed from the valid bits of the
arrivals, and the liveness of the CTA (its state and kill inputs) gates only
the results of the order, which are the table write, the release and the
mismatch report. Arrivals that the order compares share a CTA and so its
liveness, so the results are unchanged. This takes both inputs off the order
chain. A first full-size synthesis of the unit at this commit was stopped
in ABC mapping after 30 minutes, so that the synthesis of section 4.5 could
run in its place. A second one (``make -C syn synth TOP=oc_launch_barrier``
on the unchanged unit at commit 1d3999b) gives 95,300 cells, +325 ps and
+180 ps buffered, still below the 300 ps margin of section 4. Its worst
path starts at the ``al_all_threads_l`` input, whose 500 ps input delay and
the select of the arriving CTA's thread count reach the order about 1 ns
into the cycle. The path then runs through the choice of the phase start
into the closed bits of the release stage and the ``active_q`` and
``count_q`` table.

From commit 3148eae each arrival's target (its count, or the CTA's thread
count for a count of 0) is looked up in the capture cycle and registered
beside the arrival. A CTA's thread count does not change while its warps
run, so the target is the same as before. The same commit drops a watchdog
timeout when every waiting warp of the CTA is released in the pick cycle
(Microarchitecture Specification, section 7.2), and the first version of
that drop picked the record among the warps left waiting. The unit then has
91,040 cells, +315 ps and +136 ps buffered. No path of the order is among
the 20 worst endpoints, which are all bits of the timeout record. Their
worst path starts at the ``lc_all_kill_l`` input and runs through the
release of the waiting warps, the lowest-warp search over the sub-cores
and the read of the warp's BAR PC into the record.

Commit 7c9c444 moves both paths to flops. The timeout record is picked among
the warps that wait in the pick cycle, as at commit 22eba10, and the kill
input reaches only the drop decision, a reduction of the warps left waiting
into the timeout's valid flop. Each arrival's table entry is read in the
capture cycle, with the admission clears and the stage's own table writes
forwarded, so the stage starts from the registered entry instead of the
read multiplexer of the 128-entry table. A checker assertion requires the
registered entry to equal the table in the arrival stage. Path reports
that were run by hand on the buffered netlists of the two runs above (the
flow's ``run`` step with a ``report_checks`` script after the same
``repair_design``, not a make target of the project) give the following
figures. At commit 3148eae the worst path of the order has
+278 ps into ``sum_q`` and spends about 1.05 ns on the arrival's key, its
buffer tree, the table read and the lane sum before its compare. At commit
1d3999b the worst path into the timeout record has +339 ps.

At commit 7c9c444 (``make -C syn synth TOP=oc_launch_barrier``) the unit has
96,469 cells, +554 ps and +366 ps buffered, which is above the 300 ps margin
of section 4. The 20 worst endpoints are bits of the timeout record, and no
path of the order or of the table is among them. The worst path starts at
the ``cta_member_l`` input with its 500 ps input delay and runs through the
selection of the timed-out CTA's warps, the lowest-warp search and the read
of the warp's BAR PC. Inside oc_launch that input is decoded from the warp
slot flops by oc_launch_member, and oc_launch was not synthesized again.

The path of the reduced configuration (section 4.4) is cut in the L1 in two
places, and neither adds a cycle to a hit or a miss.

- The request ready of the L1 is a flop. It is low only while a one-entry
  hold register in front of m2 is full, and a request taken while m2 waits
  is held there until m2 moves (Microarchitecture Specification, section
  6.2). The load-store unit's request stream therefore starts its cycle
  from a flop, and the m2 decision, the MSHR lookup and the bank arbitration
  no longer reach it. A killed CTA's load line or shared pass in the hold
  register changes place with the request in m2, so the hold register does
  not make it wait behind a live CTA's request.
- The serve queue reads a line into a buffer only from the cycle after the
  buffer's last response was taken, not already in the cycle in which it is
  taken. The response ready of the load-store unit then ends at the serve
  queue, the MSHR release and the response queue, and does not reach the
  bank arbitration.

The R acceptance of ``make test-l1-rate`` with these changes is 98.4% to
99.2% on the 128 KB array and 97.7% to 100.0% on the 64 KB array (seeds 1
and 2, splits 1 to 3). The tree before them gave 98.0% to 99.6% and 97.7% to
99.2% in the same run, so the lowest figure is unchanged (known issue K5).

The ALU request of section 4.6.3 (path 1) left the collector's dispatch
stage after the ready set of the four FP32/INT32 collector units, the pick
of the oldest of them and the unit select of more than 1,600 request bits.
Dispatch now makes the pick a cycle ahead, from the next cycle's ready set
(the release logic's and bank arbitration's next state) and the next
cycle's allocation ages, and keeps it in the select register. The request
then starts at the select flops and passes only the unit and half-warp
multiplexers. The unit that leaves and its cycle are unchanged, so the
lanes keep two cycles per warp instruction, the FMA its four stages and the
issue-to-dependent-issue latency its length. A checker assertion requires
the registered ready set to equal the collector's ready set in every cycle.
make top-fma_loop gives the same FP32 lane occupancy before and after the
change (93.6%, 37,440 half-warp cycles over 10,000 cycles and four
sub-cores). The bottom-up make synth was not run again.

The parts of dispatch were synthesized alone before and after the change
(``make -C syn synth TOP=oc_dispatch_ctrl`` and ``TOP=oc_dispatch_slice``)
and their ALU request paths were reported by hand on the buffered
netlists, with 100 ps input delays in place of the neighbours' flops. In
oc_dispatch_ctrl the unit select now leaves at 305 ps instead of 495 ps and
the request's control fields arrive at 565 ps instead of 739 ps. A slice
adds 357 ps from the unit select to its operand words. The change
therefore gains about 190 ps on a path that missed by 216.6 ps, so the path
is expected to stay near zero slack. It remains open under K3 until the
bottom-up timing is run again, and the remaining delay is the fan-out of the
unit select into the three slices.

6 Layout
========

6.1 Units
---------

The layout configuration is oc_sm with NUM_SUBCORES=1, WARP_SLOTS=8 and
ARRAY_KB=64, which holds one sub-core with 8 warp slots, a 64 KB array of
shared memory and L1, and the launch, fetch and L1 units. Its netlist has
1,799,342 cells (section 4.4), about 45 times the 40,000 cells that the
flow places and routes in reasonable time and memory on one machine, so
``make pnr`` lays the configuration out unit by unit. Every unit uses
``syn/config.mk`` and ``syn/constraint.sdc`` with the parameters it has
inside the layout configuration. A unit past about 40,000 cells is laid out
as one of its lanes, as its parts or with fewer slots or entries. The list
in ``syn/Makefile`` runs from the smallest cell count to the largest and is
given in the following table. The cells were counted after synthesis by
``make -C syn pnr-synth UNIT=<unit>`` on the RTL of commit 543594f.

================ ================= ================================== =======
Unit             Top module        Parameters                         Cells
================ ================= ================================== =======
rf_bank          oc_rf_bank        one of the 4 register-file banks   macros
lsu_event        oc_lsu_event      NUM_SUBCORES=1                     76
l1_lookup        oc_l1_lookup      TAG_W=36                           244
launch_smem      oc_launch_smem    ARRAY_KB=64                        1,045
lsu_drop         oc_lsu_drop       SOURCES=5                          1,295
dp4a_lane        oc_dp4a_lane      one lane of oc_variant (inference  3,027
                                   build)
launch_apb       oc_launch_apb     NUM_SUBCORES=1, WARP_SLOTS=8,      3,143
                                   ARRAY_KB=64, RECORD_CNT_W=5
l1_excl          oc_l1_excl        none                               3,845
launch_intake    oc_launch_intake  NUM_SUBCORES=1, WARP_SLOTS=8,      4,934
                                   ARRAY_KB=64
launch_warps     oc_launch_warps   SC_ID=0, NUM_SUBCORES=1,           5,506
                                   WARP_SLOTS=8
launch_alloc     oc_launch_alloc   NUM_SUBCORES=1, WARP_SLOTS=8,      6,219
                                   ARRAY_KB=64
bank_arb         oc_bank_arb       defaults of oc_opcoll              8,562
l1_tags          oc_l1_tags        SET_W=7, TAG_W=36                  11,030
launch_done      oc_launch_done    RECORD_DEPTH=16                    11,708
l1_bank          oc_l1_bank        ROWS=512, with oc_smem_array       11,851
fetch            oc_fetch          WARP_SLOTS=8                       12,213
l1_serve         oc_l1_serve       SET_W=7, TARGETS=4                 13,230
launch_contain   oc_launch_contain NUM_SUBCORES=1, WARP_SLOTS=8,      13,786
                                   NUM_SOURCES=4
icache           oc_icache         NUM_PORTS=1                        14,034
l1_rsp           oc_l1_rsp         none                               14,467
l1_wr            oc_l1_wr          SET_W=7                            17,148
alu_lane         oc_alu_lane       one of the 16 lanes of oc_alu      20,879
collector_unit   oc_collector_unit SLOTS=3, one of the 7 narrow units 21,810
l1_mshr          oc_l1_mshr        SET_W=7, TARGETS=4, ENTRIES=32     23,004
lsu_wrtrack      oc_lsu_wrtrack    NUM_SUBCORES=1                     23,072
launch_barrier   oc_launch_barrier NUM_SUBCORES=1, WARP_SLOTS=8       23,920
lsu_agu          oc_lsu_agu        ARRAY_KB=64                        26,607
issue            oc_issue          SC_ID=0, WARP_SLOTS=2              29,814
fp64_lane        oc_fma            EXP_W=11, MAN_W=52, MUL_SLICES=8,  29,937
                                   NORM_STAGE=1, one FP64 lane of
                                   oc_variant (compute build)
lsu_arb          oc_lsu_arb        NUM_SUBCORES=1                     30,392
writeback        oc_writeback      WARP_SLOTS=8                       30,602
lsu_cfg          oc_lsu_cfg        none                               34,725
sfu_lane         oc_sfu_lane       one of the 4 lanes of oc_sfu       37,387
================ ================= ================================== =======

The L1 parameters follow from ARRAY_KB=64 (512 rows of 32 banks, 7 set
bits and a 36-bit tag).

Three units are laid out smaller than in the layout configuration.
oc_issue has 73,633 cells with 8 warp slots and 44,317 with 4 (commit
93dc6bb), so it is laid out whole with 2 warp slots, which keeps its
select, guard and stack paths. The collector unit of the variant unit has
42,653 cells with SLOTS=6 (commit 93dc6bb), and the module is laid out
with the 3 slots of the other seven units. oc_l1_mshr has 43,134 cells with
its 64 entries and is laid out with 32.

Six units exceed 40,000 cells and have neither a size parameter nor parts
that could stand for them, so they have no layout run (known issue K4).
Their cell counts after synthesis are given in the following table.

================ ================= ================================== =======
Unit             Top module        Parameters                         Cells
================ ================= ================================== =======
lsu_ldtable      oc_lsu_ldtable    NUM_SUBCORES=1                     41,306
dispatch         oc_dispatch       none                               48,086
lsu_l1req        oc_lsu_l1req      none                               63,272
lsu_coalesce     oc_lsu_coalesce   none                               77,368
lsu_return       oc_lsu_return     NUM_SUBCORES=1                     109,835
lsu_atom         oc_lsu_atom       none                               188,935
================ ================= ================================== =======

The oc_dispatch count is from commit 93dc6bb, and 22 of its cells are
flops. Most of the cells of oc_lsu_return (86,000 of 109,835) are in its
own logic rather than in its FIFOs and arbiters.

The logic that oc_launch, oc_alu and oc_variant held themselves has moved
into parts of their own, and oc_dispatch and the operand collector have
been split into parts as well. These parts stand at the end of the layout
list. Their cell counts are those of their layout runs on the RTL of commit
e618446, and those of dispatch_ctrl and dispatch_slice are
from ``make -C syn pnr-synth``. They are given in the following table.

================ ==================== ================================ =======
Unit             Top module           Parameters                       Cells
================ ==================== ================================ =======
launch_member    oc_launch_member     NUM_WARPS=8, combinational       200
launch_sources   oc_launch_sources    NUM_SUBCORES=1, combinational    297
alu_ctrl         oc_alu_ctrl          none                             1,343
fp64_ctrl        oc_variant_fp64_ctrl none (compute build)             21,381
dp4a_ctrl        oc_variant_dp4a_ctrl none (inference build)           12,177
dispatch_ctrl    oc_dispatch_ctrl     none                             10,074
dispatch_slice   oc_dispatch_slice    none                             15,719
collect_alloc    oc_collect_alloc     none                             113
collect_release  oc_collect_release   none                             338
subcore_port     oc_subcore_port      none, combinational              7,549
================ ==================== ================================ =======

oc_dispatch, one of the six units past 40,000 cells above, is laid out as
its two parts dispatch_ctrl and dispatch_slice.

oc_sfu, oc_lsu, oc_lsu_l1req and oc_l1 now hold only instances, and the
logic they held is in the parts of the following table. oc_lsu_l1req,
another of the six units past 40,000 cells, is laid out as its control part
and one of its four word slices. The cell counts are those of the parts'
layout runs (section 6.2, commits 23dc827 and later), and n/r marks a part
that was not synthesized alone.

================ ==================== ================================ =======
Unit             Top module           Parameters                       Cells
================ ==================== ================================ =======
sfu_ctrl         oc_sfu_ctrl          none                             11,864
lsu_kill         oc_lsu_kill          none                             545
lsu_gate         oc_lsu_gate          NUM_SUBCORES=1                   44
lsu_retire       oc_lsu_retire        none, with oc_lsu_drop inside    1,695
lsu_ldtport      oc_lsu_ldtport       none                             705
lsu_fault        oc_lsu_fault         none                             889
lsu_l1req_ctrl   oc_lsu_l1req_ctrl    none                             n/r
lsu_l1req_slice  oc_lsu_l1req_slice   FIRST_WORD=0, WORDS=8            n/r
l1_port          oc_l1_port           SET_W=7, PARK_ENTRIES=8          n/r
l1_ctl           oc_l1_ctl            SET_W=7                          705
l1_ar            oc_l1_ar             none                             n/r
l1_access        oc_l1_access         SET_W=7                          n/r
================ ==================== ================================ =======

The logic of the other parent modules themselves (oc_sm, oc_subcore and
oc_opcoll) is not in any unit.

The L1 park queue (l1_park, oc_l1_park with SET_W=7 and ENTRIES=8), the
probe FIFO (l1_probe, oc_l1_probe with DEPTH=8) and the load-store kept
engine (lsu_kept, oc_lsu_kept with ARRAY_KB=64) were children of parents
that hold only instances without a unit of their own, and joined the list
at commit fe42648. l1_park synthesizes to 65,588 cells and l1_probe to
4,651 (commit 50fda77), and lsu_kept was not synthesized alone. l1_park is
laid out with 4 entries (26,116 cells, 40,582 with 6). l1_port has 46,602
cells, 8,060 of its 8,163 flops hold five copies of its request, and its
only size parameter sets the width of a count (47,234 cells with 4 park
entries), so it needs a split.

Every unit starts from a core utilization of 40% and a square core.
Before the floorplan, ``syn/die_size.tcl`` (``PRE_FLOORPLAN_TCL``) changes
the core of the units that need more edge or macro room. The rules are given
in the following table.

=========================== ===================================================
Unit                        Core
=========================== ===================================================
More ports than the edge    Square, with one pin place for every port at two
holds                       tracks on M4 and M6 (left and right) and M5 and M7
                            (top and bottom), and a quarter of the places
                            to spare
Macros and no standard      Two macro columns back to back, with a channel of
cell (oc_rf_bank)           ``OC_MACRO_CHANNEL`` (5 um) and the halo between
                            each pin edge and the side of the core
Macros and standard cells   Square, the smallest that holds the macros in
                            columns from the left with a channel of
                            ``OC_MACRO_CHANNEL`` beside each pin edge, and at
                            most 40% utilization
=========================== ===================================================

``syn/macro_rows.tcl`` (``MACRO_PLACEMENT_TCL``) places the macros of every
block, and the flow's macro placer then finds none left. Every pin of the
ASAP7 RAM macros is on their left edge. In a block without standard cells
the left column stands as drawn and the right column is mirrored, so each
pin faces the nearest side of the die (the flow's macro placer stops on an
assertion for such a block). In a block with standard cells every column
has its channel on the left, where the cells that drive and load the macro
pins are placed. The halo of 2 um around a macro keeps cells out, and the
flow's macro placer had packed the macros of oc_l1_bank with nothing but
their halos between them (section 6.3).

6.2 Results
-----------

The units were laid out small units first, up to three at a time with two
threads each (``NUM_CORES=2``), or three at commits 9ef017d, 505b529 and
d05f948, on a machine whose eight cores were shared
with test and synthesis runs (load average 9 to 15), so the runtimes are
long for the cell counts. A unit was started only while the machine's free
memory held its expected peak and 4 GB more. Each row of the following
table was produced by ``make -C syn pnr-unit UNIT=<unit>`` at
the commit in the row and read by ``syn/report_pnr.py``, which takes the
commit from ``commit.txt`` beside the run. Slacks are in picoseconds. Area
is the cell area after synthesis, with the RAM macros. Minutes is the sum
of the elapsed times of the flow steps, and Peak GB is the largest resident
memory of a step.

Commit c720a5a has the constraints and flow configuration of sections 2 and
6.1 without three changes, which the next commits add. Commit c320185 takes
the clock uncertainty out of the hold check of a unit without registers and
gives such a unit the common hold margin (section 6.4), commit 08985a6
starts the hold repair again when it stops at its buffer limit, and commit
3ecaeb7 starts the core of launch_alloc from 25% utilization (section 6.3).
A unit with registers whose hold repair stays below the limit is laid out
in the same way at each of them. Commit 50fda77 merges the containment
mends of the load-store unit and the L1 with the flow of commit 3ecaeb7.
Commit 9ef017d has the RTL of commit ad561f2 and the flow of commit 3ecaeb7,
commit 505b529 starts the core of lsu_kill from 20% utilization (section
6.3), and commit d05f948 changes the RTL of bank_arb and collect_release,
whose dispatch pick is registered a cycle ahead (section 5).

Rows of earlier commits are kept for the units that have no finished run at
these commits, and their Result reads pass (earlier). Each of them except
the rows of commit 9014e48 was laid out with a minimum output delay of 0 ps
from the ideal clock edge, which does not hold the unit's outputs to what
the receiving unit assumes (section 6.4), and reads (out 0 ps) as well.
Commit 9014e48 has the minimum output delay of section 6.4 and a single
pass of the hold repair, and its row is of a unit with registers. oc_fetch
and oc_icache were laid out with three threads, started at commit ce4a404
and continued from placement at commit 7faa66b, whose RTL of both units,
configuration and constraints are those of commit 0985092. From commit
7fa1134 on, the pins keep two tracks apart and a core is sized for its
ports and macros (sections 6.1 and 6.3), and the hold margin is 15 ps from
commit 0f33d64. Commit 2cbfae0 adds the hold repair limit of
``syn/repair_hold.tcl`` (section 6.3). A unit whose RTL changed on another
branch was laid out from a merge of that branch with the flow, and the row
gives the merge. Commit 23dc827 merges the load-store unit at commit
92e35b5 with the flow at commit 609f261, and commit 74b10f3 merges the
execution branch at commit adc23dd with the flow at commit f1c5c6c. These
two merges are not in the history. The RTL of l1_excl, l1_rsp, alu_lane,
fp64_lane and dp4a_ctrl has changed since their rows.

=============== ======== ========================================================= ====== ======== ======== ======= ======== ======= === ======== ======= ======= ======================== =======
Unit            Target   Parameters                                                Cells  Area um2 Setup WC Hold WC Setup BC Hold BC DRC Unrouted Minutes Peak GB Result                   Commit
=============== ======== ========================================================= ====== ======== ======== ======= ======== ======= === ======== ======= ======= ======================== =======
rf_bank         pnr-unit one of the 4 register-file banks                          16     4,403    +1365.2  +33.0   +1594.5  +5.4    0   0        15      3.3     pass                     c720a5a
lsu_gate        pnr-unit NUM_SUBCORES=1                                            44     4        +1028.1  +74.5   +1251.7  +6.6    0   0        2       1.0     pass                     c720a5a
lsu_event       pnr-unit NUM_SUBCORES=1                                            76     10       +1184.6  +42.9   +1326.1  +12.6   0   0        1       1.0     pass                     c720a5a
collect_alloc   pnr-unit none                                                      113    10       +1164.6  +56.2   +1317.8  +1.7    0   0        1       1.0     pass                     c720a5a
launch_member   pnr-unit NUM_WARPS=8                                               200    23       +1265.2  +95.8   +1363.8  +43.8   0   0        2       1.0     pass                     c320185
l1_lookup       pnr-unit TAG_W=36                                                  321    40       +931.6   +87.8   +1216.8  +40.8   0   0        2       1.1     pass                     50fda77
collect_release pnr-unit none                                                      343    46       +1100.8  +30.5   +1287.7  +7.9    0   0        6       1.6     pass                     d05f948
lsu_kill        pnr-unit none                                                      545    123      +1459.4  +43.8   +1731.6  +10.8   0   0        7       1.7     pass                     505b529
lsu_ldtport     pnr-unit none                                                      705    61       +859.1   +70.1   +1138.4  +33.3   0   0        7       1.6     pass                     c320185
l1_ctl          pnr-unit SET_W=7                                                   705    63       +653.1   +48.6   +1079.9  +14.4   0   0        4       1.2     pass                     50fda77
lsu_fault       pnr-unit none                                                      889    104      +1200.6  +49.1   +1337.4  +10.1   0   0        4       1.3     pass                     c720a5a
launch_smem     pnr-unit ARRAY_KB=64                                               1,041  127      +1423.3  +29.1   +1712.2  +11.1   0   0        4       1.4     pass                     c720a5a
alu_ctrl        pnr-unit none                                                      1,343  173      +1068.8  +41.1   +1251.9  +4.4    0   0        14      2.3     pass                     08985a6
lsu_drop        pnr-unit SOURCES=6                                                 1,396  111      +867.2   +87.1   +1180.8  +42.4   0   0        3       1.1     pass                     c320185
lsu_retire      pnr-unit none, with oc_lsu_drop inside                             1,695  150      +767.8   +80.3   +1158.7  +39.4   0   0        9       1.4     pass                     c320185
launch_apb      pnr-unit NUM_SUBCORES=1, WARP_SLOTS=8, ARRAY_KB=64, RECORD_CNT_W=5 3,018  423      +691.1   +33.3   +1093.6  +10.4   0   0        15      2.9     pass                     c720a5a
dp4a_lane       pnr-unit inference build                                           3,027  374      +919.9   +41.8   +1478.5  +14.2   0   0        7       1.7     pass                     c720a5a
l1_excl         pnr-unit none                                                      3,859  653      +1070.8  +34.8   +1275.6  +9.2    0   0        11      9.6     pass                     9ef017d
l1_probe        pnr-unit DEPTH=8                                                   4,651  580      +973.8   +29.2   +1510.1  +7.8    0   0        11      2.1     pass                     50fda77
launch_intake   pnr-unit NUM_SUBCORES=1, WARP_SLOTS=8, ARRAY_KB=64                 4,934  635      +1333.7  +40.7   +1674.5  +7.9    0   0        22      2.5     pass                     c720a5a
launch_warps    pnr-unit SC_ID=0, NUM_SUBCORES=1, WARP_SLOTS=8                     5,757  735      +854.0   +36.7   +1182.2  +8.6    0   0        26      2.6     pass                     c720a5a
launch_alloc    pnr-unit NUM_SUBCORES=1, WARP_SLOTS=8, ARRAY_KB=64                 5,907  764      +1088.8  +30.0   +1285.5  +3.8    0   0        29      4.8     pass                     9ef017d
subcore_port    pnr-unit none, combinational                                       7,549  689      +306.1   +81.1   +812.5   +39.3   0   0        24      7.5     pass                     9ef017d
bank_arb        pnr-unit defaults of oc_opcoll                                     8,154  1,004    +782.5   +21.4   +1183.7  +9.8    0   0        24      4.1     pass                     d05f948
l1_tags         pnr-unit SET_W=7, TAG_W=36                                         11,030 2,208    +307.6   +56.8   +866.2   +9.9    0   0        54      4.7     pass                     c720a5a
launch_done     pnr-unit RECORD_DEPTH=16                                           11,708 1,590    +442.7   +40.0   +1078.4  +7.8    0   0        50      4.8     pass                     c720a5a
sfu_ctrl        pnr-unit none                                                      11,864 1,743    +867.2   +40.3   +1441.1  +10.0   0   0        19      4.9     pass                     9ef017d
dp4a_ctrl       pnr-unit none (inference build)                                    12,177 1,729    +903.4   +29.3   +1281.8  +8.5    0   0        17      5.0     pass                     9ef017d
fetch           pnr-unit WARP_SLOTS=8                                              12,213 1,701    +76.6    +39.8   +1089.0  +9.1    0   0        19      5.3     pass                     9ef017d
l1_serve        pnr-unit SET_W=7, TARGETS=4                                        13,257 1,833    +1087.7  +44.4   +1284.1  +5.0    0   0        31      5.8     pass                     9ef017d
launch_contain  pnr-unit NUM_SUBCORES=1, WARP_SLOTS=8, NUM_SOURCES=4               13,786 1,816    +491.0   +29.7   +1227.9  +9.8    0   0        45      6.3     pass                     9ef017d
icache          pnr-unit NUM_PORTS=1                                               14,034 13,498   +630.7   +36.0   +1064.9  +0.8    0   0        124     8.4     pass (earlier, out 0 ps) 7faa66b
l1_rsp          pnr-unit none                                                      16,725 2,460    +412.4   +50.4   +571.2   +7.1    0   0        191     7.5     pass (earlier)           9014e48
l1_wr           pnr-unit SET_W=7                                                   19,034 2,668    +730.0   +43.0   +1114.3  +11.1   0   0        61      6.8     pass                     50fda77
alu_lane        pnr-unit one of the 16 lanes of oc_alu                             20,940 2,497    +389.1   +46.7   +1233.4  +8.1    0   0        31      6.5     pass                     9ef017d
fp64_lane       pnr-unit EXP_W=11, MAN_W=52, MUL_SLICES=8, NORM_STAGE=1            29,937 3,685    +41.4    +55.3   +1027.9  +11.0   0   0        52      8.2     pass (earlier, out 0 ps) 0f33d64
=============== ======== ========================================================= ====== ======== ======== ======= ======== ======= === ======== ======= ======= ======================== =======

33 of the 66 units of the list pass under the current constraints at the
commits of the table. The rows of icache, l1_rsp and fp64_lane are earlier
passes, and the RTL of l1_rsp and fp64_lane has changed since. The other
units have no routed result at these commits, for the reasons in the
following table.

=================== ==========================================================
Units               State
=================== ==========================================================
launch_sources      stopped twice in clock-tree synthesis at the hold repair's
                    buffer limit (a miss after two attempts), and passed at
                    commit 2cbfae0 under the earlier output rule
lsu_kept            stopped twice on a segmentation fault of OpenROAD in the
                    floorplan (a miss after two attempts, section 6.3)
l1_park             laid out with 4 entries (26,116 cells) from commit
                    256adbc, not yet run
l1_port             46,602 cells with no size parameter that reduces it, so it
                    needs a split into a control part and data slices
l1_bank             stopped by the out-of-memory handler in detailed routing
                    at 12.9 GB (commit 9ef017d, first attempt)
l1_ar               stopped in detailed placement, DPL-0036 (commit d05f948,
                    first attempt)
lsu_l1req_ctrl      stopped by the out-of-memory handler in detailed routing
                    at 19.1 GB (commit ad561f2)
lsu_coalesce_ctrl,  still in detailed routing when stopped (commit ad561f2)
lsu_l1req_slice
l1_access           still in detailed routing when stopped (commit d05f948)
fp64_ctrl,          not started
collector_unit,
l1_mshr,
lsu_wrtrack,
launch_barrier,
lsu_agu, issue,
lsu_arb, writeback,
lsu_cfg, sfu_lane,
dispatch_ctrl,
dispatch_slice,
lsu_atom_ctrl,
lsu_atom_slice,
lsu_return_ctrl,
lsu_return_slice,
lsu_coalesce_slice,
lsu_ldtable_ctrl,
lsu_ldtable_slice
=================== ==========================================================

6.3 Failed attempts and run time
--------------------------------

The attempts of this release that did not pass are given in the following
table, with the step in which each stopped and its cause. The earlier
attempts follow it.

=============== ======= ============= ============================================= ==============
Unit            Commit  Stopped in    Cause                                         Next attempt
=============== ======= ============= ============================================= ==============
launch_member   c720a5a routed        -2.4 ps of hold slack at the fast corner on   passed at
                                      an input to output path, after a repair to    c320185
                                      zero slack
lsu_drop        c720a5a routed        -2.9 ps of hold slack at the fast corner, as  passed at
                                      launch_member                                 c320185
lsu_ldtport     c720a5a routed        -2.1 ps of hold slack at the fast corner, as  passed at
                                      launch_member                                 c320185
lsu_retire      c720a5a routed        -4.1 ps of hold slack at the fast corner, as  passed at
                                      launch_member                                 c320185
launch_sources  c720a5a clock-tree    292 outputs that are wires from its inputs at c320185
                        synthesis     -46.9 ps, hold repair stopped at the
                                      resizer's buffer limit (RSZ-0060) after 101
                                      buffers
launch_sources  c320185 clock-tree    every output at +3.1 ps against the 15 ps     none, two
                        synthesis     margin, one buffer each needed, and a unit of attempts
                                      4 instances gets at most 100 buffers
                                      (RSZ-0060)
alu_ctrl        c720a5a clock-tree    wires from lane_ctrl_result_e4 to             93c7ac2
                        synthesis     alu_wb_rsp_e4 at -46.9 ps, hold repair
                                      stopped at the limit of 100% after 1,485
                                      buffers at -33.7 ps (RSZ-0060)
alu_ctrl        93c7ac2 clock-tree    a buffer limit of 400% is refused by the      passed at
                        synthesis     resizer (STA-0576), so no repair ran          08985a6
launch_alloc    c720a5a global        456 overflows after 7,112 hold buffers (59%   passed at
                        routing       more cell area) at 43% utilization (GRT-0116) 9ef017d, from
                                                                                    25%
lsu_kept        50fda77 floorplan     OpenROAD stopped on a segmentation fault in   second
                                      the timing engine, while seeding an input     attempt below
                                      delay, after removing 8,775 unused instances.
                                      The reference register of the input delays
                                      (the first register, acc_q[1000]) is among
                                      the removed instances, so the delays point at
                                      a deleted pin
lsu_kept        50fda77 floorplan     the same segmentation fault at the same step  none, two
                                                                                    attempts
lsu_l1req_ctrl  ad561f2 detailed      stopped by the machine's out-of-memory        not started
                        routing       handler at 19.1 GB, 20% of the way through
                                      its first iteration with no violation
lsu_kill        9ef017d detailed      1,907 hold buffers (74% more cell area) in a  passed at
                        placement     core sized at 40% for 545 cells, no site for  505b529, from
                        after clock-  337 instances (DPL-0036)                      20%
                        tree
                        synthesis
l1_bank         9ef017d detailed      stopped by the machine's out-of-memory        not started
                        routing       handler at 12.9 GB, 20% of the way through
                                      its first iteration, beside two other layouts
l1_ar           d05f948 detailed      no site for its output buffers in a core      not started
                        placement     sized for its ports (DPL-0036)
=============== ======= ============= ============================================= ==============

The second attempt of launch_sources shows the limit of the hold margin
on a unit that holds only wires. Its paths start at +3.1 ps, so each of
its 292 outputs needs one buffer to reach the margin of 15 ps, and the
resizer allows a unit of four instances 100 buffers in a pass. The repeated
passes of commit 08985a6 would give it three such passes, and it was not
laid out a third time. The attempt of alu_ctrl at commit 93c7ac2 asked for
a buffer limit of 400% of the instance count, which the resizer refuses (it
takes 0 to 100), so the run stopped at the start of the hold repair.

The small units took far longer than their cell counts suggest in earlier
runs (launch_smem, 1,045 cells, 52 minutes at commit 93dc6bb, and l1_excl,
3,845 cells, 156 minutes). Their step logs were no longer on the machine,
so launch_smem was laid out again with the configuration of that time, at
commit 1d3999b. Every step up to global routing took 2.3 minutes in all.
The detailed router was down to 2 violations after its third iteration and
kept both through its seventeenth, when the run was stopped, and each of
its stubborn-tile iterations took about 70 seconds. The router runs up to
64 iterations, so the step alone would have taken close to an hour. Both
violations were metal spacing on M5 at the top edge of the die, between
the ``clk`` pin and the output pins on the tracks on either side of it
(``lc_l1_zero_row_l[9]`` and ``[11]``). The pin placer had put them 48 nm
apart, because ``PLACE_PINS_ARGS`` allowed a pin on every track, which had
been set for the port count of oc_launch_alloc. Pins on adjacent tracks
break the spacing rule for pins of their length, and the router cannot
move a pin, so it repeats its iterations to the limit. Of the 188 pins of
alu_lane, started with the same setting, 109 stand next to another on an
adjacent track.

The pins now keep two tracks apart on two layers a side (M4 and M6 on the
left and right, M5 and M7 at the top and bottom). A unit whose ports do not
fit its die at that spacing, with a quarter of the places to spare, gets a
lower core utilization before the floorplan (``syn/die_size.tcl``,
``PRE_FLOORPLAN_TCL``). With this configuration (commit 7fa1134)
launch_smem passed in 8 minutes, of which detailed routing took 5.8, and
the router had no violation left after its fifth iteration. The step that
took the 52 minutes of the run at commit 93dc6bb is not known, because that
run predates the pin setting and its logs are gone. No sign-off criterion
was changed.

The first attempt of oc_rf_bank stopped in the macro placer on an
assertion, after its warning that the design has no standard cells. The
second attempt, with the macro rows of section 6.1, left overflow after the
30 extra iterations of global routing (about an hour), and the router had
begun a second round of 30 when the run was stopped, so no routed figure
exists. The rows had left each macro's pin edge a channel of 4 um (two
halos) against the next macro. The third attempt (commit 5ad06d5), with the
two columns of section 6.1, routed every net without a router violation in
14 minutes, but ended with -6.1 ps of hold slack at the fast corner, on an
input port that drives a macro's write data. The hold repair had left no
hold violation above its margin of 5 ps after global routing, and the
flow does not repair after detailed routing, so routing took 11.1 ps of
that path's slack. The hold margin is now 15 ps (``HOLD_SLACK_MARGIN``).
The clock runs 300 um along the macro columns, and its insertion delay at
the fast corner spread over 149 to 245 ps. The fourth attempt (commit
89ea51e), with that margin and the macro clock leaves of section 6.3 below,
stopped in clock-tree synthesis at the resizer's buffer limit after 1,388
hold buffers, at -13.6 ps against the 15 ps margin (750 endpoints, -37.0 ps
at first). The fifth attempt (commit 2cbfae0) had the raised buffer limit
of ``syn/repair_hold.tcl`` (below). The hold repair after clock-tree
synthesis found the same 750 endpoints, inserted 1,856 buffers and ended at
+15.6 ps. After routing the unit passed with +5.4 ps of hold slack at the
fast corner and +33.0 ps at the slow corner (section 6.2).

oc_l1_bank (commit 0f33d64 and later, RTL of commit 1d3999b) was laid out
to clock-tree synthesis to trace its hold failure. Its 64
``fakeram7_256x32`` macros take their write data from input ports through
one multiplexer level, so the minimum input delay of 50 ps, counted from the
clock pin of the reference register, has to cover the clock uncertainty of
50 ps, the macro's hold time of 50 ps and the lateness of the macro's clock
behind the reference register. The tree gives the macros a subtree of their
own, and the flow's macro placer had packed them with only their halos
between them, so the subtree's leaf buffers stood outside the array and
each drove up to four macros within 84 um. At the fast corner the macro
clock pins arrived 312 to 663 ps after the clock edge and the reference
register 319 ps after it, and 2,153 endpoints failed hold by up to 265 ps.
The hold repair inserted about 24,800 buffers, which reached +15 ps, and
the detailed placement then found no site for 81 of them, so the step
stopped. That is the failure seen before (-170.5 ps, 89 buffers not
placed). Two changes were tried, each to the end of clock-tree synthesis.
With leaf buffers of at most two macros within 20 um (``CTS_ARGS``) the
macro clock spread over 241 to 607 ps, and the repair stopped at the
resizer's buffer limit at -186.6 ps. With the macros in columns with a
5 um cell channel at each pin edge as well (section 6.1, commit 4552287),
every hold buffer was placed, and the repair ended at -119.4 ps (1,810
endpoints at first, 1,427 buffers), with the macro clock at 254 to 523 ps.
The last branch of the macro subtree runs up to 133 um without a buffer to
its leaf, and a buffer distance of 40 um did not change it.

The clock tree of oc_l1_bank was then built again from the placement of
that last attempt, with clock-tree synthesis alone and without repair, for
several settings of ``clock_tree_synthesis``. The latest macro clock pin
sets the worst hold slack, because the register that the input delays are
timed from (``bank_mshr_r_hold_a``) arrives at about 300 ps at the fast
corner in every setting. The results are given in the following table
(fast corner, placement parasitics, hold before repair).

========================================== ============= ========= ==========
Setting                                    Macro clock   Worst     Failing
                                           (ps)          hold (ps) endpoints
========================================== ============= ========= ==========
Macros in pairs within 20 um, buffers      262 to 506    -186.5    1,703
every 40 um (last attempt)
Pairs within 20 um, buffers every 20 um    273 to 460    -113.1    1,311
Pairs within 20 um, buffers every 40 um,   254 to 491    -147.7    1,664
tree not routed around the macros
Pairs within 20 um, two clustering levels  259 to 518    -185.4    1,605
or balanced levels
Pairs within 20 um, one static layer       215 to 547    -215.4    1,559
Default clustering                         222 to 398    -116.3    1,631
Fours within 35 um                         198 to 467    -147.9    1,563
Fours within 50 um                         210 to 401    -94.9     1,455
Fours within 50 um, buffers every 20 um    243 to 406    -95.7     1,328
Eights within 100 um                       214 to 425    -103.5    1,469
========================================== ============= ========= ==========

In the last attempt the latest macro clock pin was reached through a leaf
buffer whose input came over a long unbuffered branch from its parent,
which drove ten leaf buffers across about 130 um. No setting brought the
macro clock within 100 ps of the reference register. Fours within 50 um
(``CTS_ARGS``, commit 349a211) halved the worst slack, and the same
placement had run out of the resizer's buffer limit at 7,858 buffers with
its total negative hold slack falling steadily (from -119,434 ps to
-30,884 ps), so the raised limit of ``syn/repair_hold.tcl`` lets the repair
go on. The settings do not change oc_rf_bank, whose sixteen macros kept
256 to 362 ps and -36.2 ps in each of them.

The layout of oc_l1_bank at commit 349a211, with both changes, passed
clock-tree synthesis. Its hold repair found 2,011 endpoints, inserted 4,058
buffers (2.7% more area) and ended at +15.0 ps, and the detailed placement
found a site for every buffer. It was not routed in this release. Its die
of 249 um on a side is the largest of the list, and it was left at the end
of the queue behind the units that fit the machine's free memory.

The first attempt of oc_collector_unit (commit 6ab903b) stopped in the pin
placement, because its 7,638 ports exceed the 7,536 places that its die
offers even with a pin on every track. The second attempt (commit
9e205d1), with the core sized for its ports (section 6.1, 127 um on a side
at 19.1% utilization), placed its pins and reached detailed routing after
19 minutes. There the machine's out-of-memory handler stopped it at 9.9 GB
in the router's first iteration, at about 00:00, while issue had begun routing
beside it.

sfu_lane (commit 935f87b, hold margin 10 ps) took 24 minutes up to global
routing, of which global placement took 5.9 and global routing 10.6. The
detailed router's first iteration took 31.5 minutes at 11.3 GB and left
22,202 violations, against 4,720 after 9.3 minutes on alu_lane. At that
rate its routing would have ended after the landing, and it held the
memory that the other layouts needed, so the run was stopped during the
router's second iteration. No routed figure exists.

writeback (commit 6389842) has 8,021 ports, so its core was sized for
them at 127.8 um on a side and 23.7% utilization. After clock-tree
synthesis 4,258 endpoints failed setup at the slow corner, by up to
393.6 ps, all of them output ports of the register-file write
(``wb_rf_wr_row_w``, ``wb_rf_wr_data_w``). The setup repair had brought
the worst to -91.3 ps after 2,190 iterations when the run was stopped, at
23:32, because its routing could not have ended before the landing.
The worst path of that placement (placement parasitics, slow corner, ideal
clock) runs from input port to output port. It starts at a tag bit of the
ALU response (``alu_wb_rsp_e4``, 500 ps of input delay), passes the
liveness check of the tag, the ALU's bank choice and the rotating
arbitration over the five sources, and then the bank select, which is
buffered to about 1,000 multiplexer loads (280 ps), into
``wb_rf_wr_row_w`` (500 ps of output delay). Its 1,516 ps of logic exceed
the 1,450 ps that the two budgets and the uncertainty leave (-66.3 ps).
After clock-tree synthesis the input delay moves by the insertion delay of
the reference register, about 200 to 300 ps, which gave the -393.6 ps
before repair. The paths from the unit's own registers to the same outputs
have +35.7 ps with the ideal clock. The path is combinational from the
ALU's response register to the register-file write, so it is cut in the
RTL and not in the flow. It is the same multiplexer select that the
bottom-up timing of section 4.6 reports at -993.7 ps
(``wb_rf_wr_mask_w``). The execution branch now registers the four bank
write ports (commit c0f4cd1) and takes the ALU's bank claim from the held
first half alone (commit 0305432), which removes this path. The layout of
oc_writeback from that branch was queued but not started (section 6.2).

The first attempt of fp64_lane (commit 6ab903b) was stopped by the
machine's out-of-memory handler in detailed routing at 6.8 GB, while
alu_lane was routing beside it. It was started again at commit 0f33d64,
and its detailed routing was held (stopped with a signal) from 22:24 to
23:01 while sfu_lane routed, so that two routers of 6 to 12 GB never ran
together. Its routing time in section 6.2 is given without that interval.

The first attempt of oc_launch_alloc stopped in the pin placement, because
its 2,282 ports exceed the 1,976 places that its die offers at the pin
placer's default spacing of two tracks. The configuration then let pins sit
on every track (``PLACE_PINS_ARGS``), and the second attempt, at commit
543594f, passed under the earlier output rule. That setting has since
been replaced by the core sized for the ports (above).

The first attempts of oc_fetch and oc_icache used a virtual clock for the
minimum input delay and stopped in the hold repair after clock-tree
synthesis (section 2). The second attempt of oc_fetch, with the reference
register, had every hold endpoint above zero (+4.2 ps) but stopped at the
resizer's buffer limit after 3,014 buffers, because the hold repair aimed
at 20 ps. The hold margin was then set to 5 ps (``HOLD_SLACK_MARGIN``,
now 15 ps), and both runs went on from their placement at commit 7faa66b.

The first attempts of alu_ctrl, launch_sources and fp64_ctrl (commit
e618446) stopped in clock-tree synthesis with the resizer's error that its
buffer count was reached (RSZ-0060). The hold repair stops once it has
inserted as many buffers as a fifth of the instance count, and at least
100. Every endpoint of the three units was already above zero but below the
hold margin of 15 ps, as given in the following table.

=============== ======= =============== ============= ===================
Unit            Cells   Hold endpoints  Hold buffers  Worst hold at stop
=============== ======= =============== ============= ===================
alu_ctrl        1,343   210             297           +2.4 ps
launch_sources  297     292             101           +3.1 ps
fp64_ctrl       21,381  3,613           4,599         +2.8 ps
=============== ======= =============== ============= ===================

The clock uncertainty of 50 ps applies to hold as well, so a direct path
from one register to the next (the control pipeline of oc_alu_ctrl, the
result queue of oc_variant_fp64_ctrl) needs two to three buffers at the
fast corner to reach the margin. A unit that consists mostly of such
registers reaches the limit first. launch_sources has no register at all,
and its paths run from input ports (50 ps after the ideal edge) to output
ports (0 ps), so each needs 15 ps of its own delay for the margin.

``syn/repair_hold.tcl`` is sourced before clock-tree synthesis and before
global routing (``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``). It lets each
repair pass insert as many buffers as the unit has instances
(``OC_HOLD_BUFFER_PERCENT``, 100, the resizer's highest value), and it
starts the repair again when a pass stops at that limit, up to three passes
(``OC_HOLD_REPAIR_PASSES``). A second pass counts its buffers from zero
against the instance count that the first pass left. The sign-off check is
unchanged (no negative slack after routing at WC and BC), and a unit that
never reaches the limit is repaired exactly as with one pass. At commit
2cbfae0 alu_ctrl passed with 333 hold buffers and launch_sources with none,
under the earlier minimum output delay of 0 ps.

Up to commit c720a5a a unit without registers was repaired to zero hold
slack instead of the margin, because a path between ports of the ideal
clock was taken to gain delay in routing. At commit c720a5a launch_member,
lsu_drop, lsu_ldtport and lsu_retire were routed with -2.4, -2.9, -2.1 and
-4.1 ps of hold slack at the fast corner, on paths from an input through an
input buffer, a gate and an output buffer to an output (for example
``l1q_ret_m5[901]`` to ``empty_ret_m5[901]`` in oc_lsu_retire). The repair
after global routing had left no path of the four units below zero. Such a
unit now has the margin of every other unit.

The memory of the detailed router rises through the first quarter or so of
its first iteration and then stays, and the first iteration holds the peak
of the whole step. The figures of the step logs of the earlier runs are
given in the following table (first iteration, two threads).

=============== ======= ============== ==============================
Unit            Cells   Die (um)       Peak of the first iteration
=============== ======= ============== ==============================
launch_contain  13,786  71 x 71        5.3 GB
alu_lane        20,879  83 x 83        5.8 GB
fp64_lane       29,937  100 x 100      8.1 GB
issue           29,814  110 x 110      9.6 GB
sfu_lane        37,387  106 x 106      11.3 GB
collector_unit  21,810  131 x 131      more than 9.9 GB (stopped)
subcore_port    7,549   167 x 167      more than 5.5 GB (stopped at 20%)
=============== ======= ============== ==============================

Where the die follows the cell count at 40% utilization, the peak is about
0.3 GB for every 1,000 cells. The two units whose die was sized for their
ports (collector_unit, subcore_port) need far more than their cell count
suggests, so the peak follows the die area there. The thread count is not
the cause. The first iteration of launch_apb (commit e618446, started from
its global route) took 1.37 GB with one thread and 1.64 GB with two, and
took longer with two (709 s against 563 s) on the loaded machine.

The core shape was tried next on the units sized for their ports. Commit
abbda83 kept such a core at the area of 40% utilization and made it taller,
up to eight times its width, so that its edge still held a place for every
port. The first attempt of subcore_port (9,668 ports, commit e618446) had a
square core of 162 um and had routed globally without overflow (18.6% of
the routing resources used), and its detailed router was stopped by the
machine's out-of-memory handler at 5.5 GB, 20% into its first iteration.
With the taller core (40 by 293 um, commit abbda83) its global routing
left 10,396 overflows on the vertical layers M3, M5 and M7 after the 30
extra iterations (56.7% used), and the flow stopped there. The nets of the
unit run from the pins on the long edges to the multiplexers and back, so
a narrow core crowds them on the vertical layers. lsu_drop (1,389 ports)
and lsu_gate (3,494 ports, 621 cells) passed with cores 3.5 and 8 times as
tall as wide. The taller core was taken
back (commit f1c5c6c), so the router's memory for collector_unit,
sfu_lane, issue and subcore_port was not brought down in this release, and
these units were not routed.

The first attempt of l1_serve at commit 9014e48 was stopped by the
machine's out-of-memory handler 30% into the first iteration of detailed
routing, at 4.3 GB and after 61 minutes. The machine as a whole had run
out of memory, and the router was its largest process. Every step before
had passed. The hold repair after clock-tree synthesis had inserted 6,399
buffers and reached +15.0 ps, and the repair after global routing one
more. No flow setting was changed for the second attempt, which continues
from the global route.

dispatch_ctrl (commit 9014e48) has 15,817 ports, so its core was sized
for them at 275 um on a side and 1.1% utilization. Global placement took
86 minutes and the resizer step 47 minutes on the loaded machine. After
clock-tree synthesis 3,785 endpoints were below the hold margin, by up to
-46.9 ps, nearly all of them outputs to the execution units
(``co_alu_req_c``, ``co_var_req_c``, ``co_lsu_req_c``). The hold repair
inserted 15,237 buffers (87% more area), the resizer's limit of as many
buffers as the unit has instances (``OC_HOLD_BUFFER_PERCENT``), and
stopped (RSZ-0060) with every endpoint above zero at +7.5 ps but below
the margin of 15 ps. It was not attempted again.

6.4 Port budgets and insertion delay
------------------------------------

Every output has a minimum delay of -50 ps, taken from the clock pin of the
same reference register as the minimum input delay of 50 ps (section 2). A
receiving unit repairs its hold paths for inputs that change no earlier
than 50 ps after its reference register is clocked. The minimum output
delay holds the sending unit to the same time, so an output may change no
earlier than 50 ps plus the clock uncertainty of 50 ps after the sender's
own reference register is clocked. The skew between the reference
registers of the two units is not modelled, and the uncertainty in the
sender's check covers up to 50 ps of it. The maximum budgets are not
affected.

A unit without registers (among those laid out, launch_member,
launch_sources, lsu_drop, lsu_gate, lsu_ldtport, lsu_retire, collect_alloc
and l1_lookup) takes both delays from the ideal clock edge, and every one of its paths runs
from an input to an output, between a flop of the sending neighbour and a
flop of the receiving one. The sending neighbour's own output check keeps
its outputs from changing until the clock uncertainty after the 50 ps that
the receiver assumes, so the skew between the two is covered there, and a
path through the unit between them only adds its own delay. The hold check
of such a unit is therefore made without the clock uncertainty
(``set_clock_uncertainty -hold 0`` when the unit has no register), so an
output must change no earlier than 50 ps after the edge, given inputs that
change no earlier than 50 ps after it. With the uncertainty counted a
second time each feed-through needed 50 ps of delay of its own, and the 292
outputs of oc_launch_sources, which are wires from its inputs, failed hold
by 46.9 ps. Setup keeps the uncertainty, and a unit with registers keeps it
on every path, including the paths that it passes straight from an input
to an output. The check of a unit without registers now requires the same
arrival as the earlier rule of a 0 ps minimum output delay with the
uncertainty, and launch_member gave the same routed slacks under both
(+43.8 ps at the fast corner, at commit e618446 and at commit c320185 of
section 6.2).

The rule adds hold buffers on the paths to the outputs. Six small units
were laid out with the earlier minimum output delay of 0 ps from the ideal
clock edge (commit c626107, which differs from commit 9014e48 only in the
constraints), and those that the layout queue reached were laid out with
the current rule as well (``make -C syn pnr-unit UNIT=<unit>``). The hold
repair after clock-tree synthesis, the routed cells and the routed hold
slack at the fast corner are given in the following table. Endpoints is
the number of endpoints below the hold margin (15 ps, or 0 ps in a unit
without registers) when the repair started, Worst the worst hold slack
then, and Buffers the hold buffers inserted. Cells routed counts the
standard cells of the routed unit without fill cells. The repair after global routing found at most one endpoint in
every run.

=============== ========= ======= ========= ======== ======= ======= =======
Unit            Output    Commit  Endpoints Worst    Buffers Cells   Hold BC
                minimum                     (ps)             routed  (ps)
=============== ========= ======= ========= ======== ======= ======= =======
lsu_event       0 ps      c626107 12        -2.6     8       153     +12.2
lsu_event       -50 ps    9014e48 22        -35.1    41      186     +12.6
collect_alloc   0 ps      c626107 0         none     0       157     +6.0
collect_release 0 ps      c626107 60        -9.2     64      816     +11.6
launch_member   0 ps      c626107 0         none     0       398     +43.8
launch_smem     0 ps      c626107 65        -11.4    104     1,363   +12.0
alu_ctrl        0 ps      c626107 210       -9.7     333     1,816   +10.3
=============== ========= ======= ========= ======== ======= ======= =======

The placement after clock-tree synthesis of each run with the earlier
rule was also timed again with the current constraints (OpenROAD with the
flow's parasitics, both corners) and repaired with the flow's hold repair
(``repair_timing`` with the same margin and buffer limit, not saved). This
gives the buffers that the rule adds to a unit whose placement is
otherwise the same. The results are given in the following table.

=============== ======= ========= ======== =======
Unit            Outputs Endpoints Worst    Buffers
                                  (ps)     added
=============== ======= ========= ======== =======
lsu_event       10      11        -35.5    20
collect_alloc   72      60        -44.0    33
collect_release 37      31        -40.3    55
launch_member   128     16        -3.8     16
launch_smem     22      17        -28.0    23
alu_ctrl        725     661       -46.9    1,066
=============== ======= ========= ======== =======

collect_alloc and launch_member have no registers and are repaired to
zero slack. In alu_ctrl, which drives most of its 725 outputs straight
from its flops, nearly every output needs a buffer or two. l1_serve (1,119
outputs) and l1_rsp (1,071 outputs) have no layout with the earlier rule.
After clock-tree synthesis they inserted 6,399 and 9,344 hold buffers
(23% and 24% more area) for 3,562 and 4,281 endpoints, outputs and
register inputs together. l1_wr (commit 9014e48) inserted 5,245 hold buffers for
3,619 endpoints and passed with +5.9 ps at the fast corner.
dispatch_ctrl reached the buffer limit of the hold repair (section 6.3).

A registered unit that passes an input straight to an output needs about
50 ps of hold buffers on that path at the fast corner, four or five of
them. oc_alu_ctrl passes the lane results to the write-back unit in this way
(``lane_ctrl_result_e4`` to ``alu_wb_rsp_e4``), and launch_warps
(``al_wp_init_pc_l`` to ``lc_sc_warp_init_l``) and launch_alloc
(``in_al_desc_l`` to ``lc_all_cta_cfg_l``) have such wires too, at -46.9 ps
before the repair. The hold
repair after clock-tree synthesis in the runs of section 6.2 is given in the
following table. Placed is the instance count after detailed placement,
Endpoints the endpoints below the margin when the repair started, Worst the
worst hold slack then, and Buffers the hold buffers of every pass together.

=============== ======= ======= ========= ======== =======
Unit            Commit  Placed  Endpoints Worst    Buffers
                                          (ps)
=============== ======= ======= ========= ======== =======
lsu_gate        c720a5a 72      1         -2.5     1
lsu_event       c720a5a 107     22        -35.1    41
collect_alloc   c720a5a 121     60        -44.0    102
launch_member   c320185 344     0         none     0
collect_release c720a5a 478     91        -40.3    175
l1_lookup       50fda77 546     0         none     0
alu_ctrl        08985a6 1,013   871       -46.9    3,535
l1_ctl          50fda77 1,050   37        -41.7    121
launch_smem     c720a5a 1,105   106       -35.8    160
lsu_fault       c720a5a 1,391   117       -38.9    362
lsu_ldtport     c320185 1,573   0         none     0
lsu_drop        c320185 1,654   0         none     0
rf_bank         c720a5a 2,354   750       -37.0    1,856
dp4a_lane       c720a5a 3,026   118       -38.7    217
launch_apb      c720a5a 3,544   412       -36.1    676
lsu_retire      c320185 4,037   0         none     0
l1_probe        50fda77 4,621   757       -9.4     1,098
launch_intake   c720a5a 5,963   1,031     -35.8    2,374
launch_warps    c720a5a 6,315   792       -46.9    1,403
bank_arb        c720a5a 8,814   107       -44.9    327
l1_tags         c720a5a 11,121  1,540     -42.8    2,326
launch_done     c720a5a 12,708  1,953     -15.8    3,384
l1_wr           50fda77 19,466  3,695     -43.2    5,327
=============== ======= ======= ========= ======== =======

A unit without registers had no endpoint below the margin at commit
c320185, where at commit c720a5a the repair had inserted up to 942 buffers
(lsu_retire) and still ended near zero.

One port has its own maximum budgets. The load-store unit decides its
response ready to the L1 (``lsu_l1_rsp_ready_m4``) late in the cycle, at
1,212 ps in the buffered netlist of the reduced configuration (commit
0985092). The cycle is therefore split at 1,300 ps on that port: the L1
side takes a maximum input delay of 1,300 ps and the load-store side a
maximum output delay of 1,150 ps, which together fill the period less the
uncertainty. Both are tighter than the default of 500 ps, and the minimum
delays are unchanged. Of the layout units only l1_rsp has the port.

The insertion delay of oc_fetch after clock-tree synthesis, from
``report_clock_latency`` with placement parasitics on the placement of its
first attempt, is given in the following table. ``syn/report_pnr.tcl``
writes the routed figures of every unit into ``pnr_timing.rpt``.

=========================== ========================= =========================
Corner                      Rise, ps                  Fall, ps
=========================== ========================= =========================
WC                          189 to 222                203 to 234
BC                          116 to 140                121 to 147
=========================== ========================= =========================

7 Gate-level simulation
=======================

``make gls`` simulates the synthesized netlist of the reduced configuration,
which ``make -C syn synth TOP=oc_sm RUN=pnr PARAMS="NUM_SUBCORES 1
WARP_SLOTS 8 ARRAY_KB 64"`` writes (``GLS_NETLIST`` names another file). It
is not part of CI and needs ``$FLOW_HOME``. The cell models are read where
the flow keeps them and the RAM macros take the project's own models
(``rtl/macros``). The two targets it runs are listed in the following
table.

=============== ===============================================================
Target          Test
=============== ===============================================================
``gls-top``     Verilator, the top-level testbench on the netlist, flops
                started from random values (``+verilator+rand+reset+2``).
                Case ``rand_pnr_1`` (loads, stores, FP32 and FP64, CTA 0xa0011
                faults beside two clean CTAs) must match the reference model
                with no testbench or AXI protocol error.
``gls-reset``   Icarus, every flop and macro output started unknown. Reset is
                held for 16 cycles with every input idle, and then every
                control output must be known in each of the next 64 cycles.
=============== ===============================================================

``make gls-reset-units`` runs the check of ``gls-reset`` on the synthesized
netlist of every layout unit (section 7.6).

7.1 Cell models
---------------

Icarus reads the netlist with the PDK's Verilog cell models
(``verilog/stdcell``, the ``*RVT*`` files and ``empty.v``). Verilator does
not simulate those models correctly. It updates the output of a flop table
at once, so a flop can take the value that another flop stored on the same
clock edge. Two DFFASRHQNx1 cells in series held the same value in every
cycle in Verilator and were one cycle apart in Icarus, and the oc_fetch
netlist in the top-level testbench stopped on the watchdog. For
``gls-top`` Yosys therefore reads the slow-corner Liberty files that
synthesis mapped to, flattens the netlist against their cell functions and
drops the internal net names. The drain figure of the top-level cases is
not checked, because the drain checker is bound to the RTL.

7.2 Netlist pieces
------------------

Yosys and Verilator each need 12 to 18 KB of memory per cell of the
netlist (section 7.3), so neither can take the 1,799,342 cells of the
reduced configuration in one process on the project's machine. ``gls-top``
therefore splits the netlist along its kept modules
(``dv/gls/oc_gls_pieces.py``, target ``gls-pieces``). Every subtree of at
most ``GLS_LIMIT`` cells (200,000) and at least ``GLS_MINIMUM`` cells
(3,000) is a piece. Each piece is flattened by Yosys alone and verilated
alone into a library with its own wrapper (``verilator --lib-create``,
``dv/gls/oc_gls_piece.sh``). What is left is flattened into one top module
that holds the pieces' wrappers, and the testbench is built on it. The
reduced configuration gives 63 pieces of 1,656,450 cells and a top of
142,892 cells. The largest pieces are oc_lsu_atom (187,968 cells),
oc_variant (141,689) and oc_l1 (123,701). A netlist below ``GLS_LIMIT``,
such as a unit's, is not split.

A piece's library is evaluated at every change of its clock or reset and
whenever one of its other inputs changes, as in Verilator's hierarchical
mode. Each piece is built with ``--x-initial unique``. Whether its flops
take their initial values from the testbench's seed was not checked.

7.3 Memory
----------

The memory of each tool was measured on slices of the netlist of section
4.4, with the flags of the make targets, on the shared machine at load
averages of 24 to 31. The results are given in the following table (peak
resident memory).

=============================== ========= ====================== ==========
Run                             Cells     Time                   Peak
=============================== ========= ====================== ==========
Yosys, read only                26,435    9 s                    0.26 GB
Yosys, flatten (oc_lsu_agu)     26,435    8 s                    0.35 GB
Yosys, flatten (oc_lsu_return)  109,673   67 s                   1.50 GB
Yosys, flatten (oc_lsu_atom)    187,968   111 s                  2.50 GB
Yosys, flatten (oc_variant)     141,689   227 s                  2.58 GB
Yosys, flatten (oc_alu)         334,111   stopped at 390 s       5.87 GB
Verilator, oc_lsu_agu           26,435    41 s                   0.37 GB
Same, ``-fno-dfg``              26,435    39 s                   0.33 GB
Same, ``-O0``                   26,435    46 s                   0.43 GB
Same, ``-fno-dfg -fno-gate``    26,435    55 s                   0.44 GB
Verilator, oc_lsu_return        109,673   308 s (122 s CPU)      1.58 GB
Same, Liberty cells as modules  109,673   442 s (229 s CPU)      2.22 GB
Icarus compile, PDK models      109,673   31 s                   1.13 GB
Same, elaboration only          109,673   14 s                   1.11 GB
Same, Liberty cells as modules  109,673   43 s                   1.21 GB
Same, flattened by Yosys        109,673   582 s                  0.95 GB
Icarus run (vvp), PDK models    109,673   16 s                   0.41 GB
=============================== ========= ====================== ==========

Reading the netlist is the largest part in both tools. Yosys holds 6.6 KB
per cell after reading, before any flattening, and Verilator holds 0.21 GB
of its 0.37 GB peak on oc_lsu_agu after parsing. Of the Verilator options,
``-fno-dfg`` saves about 10% and is used for the pieces. Verilator's own
hierarchical mode (``--hierarchical``) does not help, because every block's
run parses every source file. Its run for a 16-cell arbiter inside
oc_lsu_return took 0.71 GB, about as much as the whole slice.

Icarus needs 8.6 to 11 KB per cell to compile, depending on the form of
the cells, and 3.7 KB per cell to run. The flattened netlist needs the
least memory, but its compile time grows faster than the cell count (21 s
for 26,435 cells and 582 s for 109,673). Icarus cannot link separately
compiled parts, so the netlist cannot be split for it. The reduced
configuration needs about 18.5 GB to compile and 6.7 GB to run.

7.4 Control outputs
-------------------

The control outputs that ``gls-reset`` checks are listed in the following
table. They are every valid, ready, response and interrupt output of
oc_sm.

=========================== ===================================================
Kind                        Outputs
=========================== ===================================================
Valid                       ``m_axis_done_tvalid``, ``m_axi_awvalid``,
                            ``m_axi_wvalid``, ``m_axi_arvalid``
Ready                       ``s_axis_cta_tready``, ``m_axi_bready``,
                            ``m_axi_rready``
Response                    ``s_apb_pready``, ``s_apb_pslverr``
Interrupt                   ``irq``
=========================== ===================================================

With ``GLS_UNIT=<module>`` the netlist is that of one unit. ``gls-top`` then
simulates it inside the RTL of the rest of the block, and ``gls-reset``
checks it alone with the unit's own reset testbench (``oc_variant`` has one).

The top-level testbench drives ``rst_n`` low at time zero from a high
initial value. When it started low, no asynchronous reset fired before the
first clock edge, so from random initial values a port was active in reset
at cycle 0. This was seen on the RTL as well (seeds 1 to 4 of
``rand_pnr_1``).

7.5 Runs
--------

The runs of earlier releases are given in the following table. The oc_fetch
netlist is that of ``make -C syn synth TOP=oc_fetch PARAMS="WARP_SLOTS 8"``
(12,213 cells, the parameters it has in the reduced configuration). The
oc_variant netlist is that of the run of section 4.1 (compute build,
commit 2741e01). The unit has no parameter that the reduced configuration
changes, so the same netlist serves both configurations. The two unit runs
were made before the netlist was split into pieces and were not repeated
since.

=========================================== ===================================
Command                                     Result
=========================================== ===================================
``make gls-top GLS_UNIT=oc_fetch``          pass. ``rand_pnr_1`` ends after
``GLS_NETLIST=<oc_fetch netlist>``          8,383 cycles as on the RTL, 3,658
                                            words match the model, no
                                            testbench or AXI protocol error.
                                            6 min 42 s in all (flattening,
                                            Verilator build and the case),
                                            0.69 GB peak, the case 2.8 s
``make gls-reset GLS_UNIT=oc_variant``      pass. After reset
``GLS_NETLIST=<oc_variant netlist>``        ``var_co_req_ready_c`` is 1 and
                                            ``var_wb_rsp_valid_e8`` is 0 in
                                            each of the 64 cycles checked
``make gls-top GLS_LIMIT=400000``           stopped. Pieces of up to 400,000
``GLS_OPT_FAST=-O0``                        cells, 32 of them. Yosys ran out
``GLS_NETLIST=<reduced configuration>``     of its 6 GB address space on the
                                            oc_alu piece (334,111 cells) after
                                            390 s at 5.87 GB resident
``make gls-top GLS_OPT_FAST=-O0``           pass. ``rand_pnr_1`` ends after
``GLS_NETLIST=<reduced configuration>``     5,683 cycles, 4,096 words match
                                            the model, no testbench or AXI
                                            protocol error, the case 221 s.
                                            The 63 pieces and the top were
                                            built in 1 h 44 min. The last
                                            step was then run twice more on
                                            the built pieces (``make -o
                                            gls-pieces gls-top``), after a
                                            line of more than 40,000 tokens
                                            and relative library paths had
                                            stopped it, and took 7 min 50 s
                                            and 2.51 GB the last time
``make gls-reset``                          not finished. Icarus compiled the
``GLS_NETLIST=<reduced configuration>``     netlist of section 4.4 for 5.5
                                            minutes and held 13.2 GB when it
                                            was stopped, because the machine
                                            had less than 1 GB left
=========================================== ===================================

Both runs on the netlist of the reduced configuration were made under
``prlimit --as=6442450944`` (6 GB of address space for each process) with
two pieces built at a time. The figures of the largest pieces of the
second run are given in the following table.

=================== ========= =============== ================ ================
Piece               Cells     Yosys           Verilator        C++ compile
=================== ========= =============== ================ ================
oc_lsu_atom         187,968   242 s, 2.53 GB  529 s, 2.49 GB   1,088 s, 0.59 GB
oc_variant          141,689   227 s, 2.58 GB  351 s, 1.77 GB   538 s, 0.54 GB
=================== ========= =============== ================ ================

The 63 pieces took 1,826 s of Yosys, 3,336 s of Verilator and 6,960 s of
C++ compile in all, with peaks of 2.58 GB, 2.49 GB and 0.61 GB. Yosys
flattened the top in 149 s at 4.99 GB, the largest process of the run.
The top's Verilator build took 272 s at 2.51 GB. The C++ compile was the
longest step of every large piece. Every step ran on the shared machine at
load averages of 25 to 31. The netlist was synthesized from commit
0985092, and the testbench and the model are those of the current tree.

``gls-reset`` was not run again on the netlist of the reduced
configuration, because Icarus needs about 18.5 GB to compile it (section
7.3), which the shared machine does not have beside the layouts. None of
the three forms of the cells measured there takes it below 10 GB.

Neither ``gls-top`` nor ``gls-reset`` was run on the netlist of the
reduced configuration in this release, so the gate-level test and the reset
check of the current RTL do not exist. That netlist took 2 hours 58 minutes
of Yosys at 3.78 GB when it was last made (section 4.4), and the pieces of
``gls-top`` took 1 hour 44 minutes more. The synthesis of this release ran
one Yosys process at a time through the lock of section 4.6, and the
bottom-up runs held it throughout, so the netlist was not synthesized
before this page was written.

7.6 Layout units
----------------

``make gls-reset-units`` takes the units of the layout list
(``make -C syn pnr-list``) and, for each unit whose layout run or
``pnr-synth`` has left a synthesized netlist
(``build/syn/pnr-<unit>/.../1_2_yosys.v``), writes a reset testbench from
the netlist's ports (``dv/gls/oc_gls_unit_reset.py``), compiles it with the
netlist, the PDK's cell models and the project's macro models in Icarus,
and runs it. Every input is held at zero, reset is held for 16 cycles, and
every output whose name holds a control word (valid, ready, grant, busy,
kill, pop, push, hold, free, found, settled, done, ok and the like) must be
known in each of the 64 cycles after it. A unit whose outputs are all data
(a lane, the register-file bank, the collector unit with its instruction
and operand registers) keeps its control state inside. For such a unit the
output pin of every flop with an asynchronous reset, in the top module and
in every module below it, must be known instead. A unit without a netlist
is listed as ``no-netlist`` and a unit with neither a control output nor a
reset flop as ``none``, and neither counts as a pass. The target fails when
a checked unit fails. With reset held high from the start, the launch_smem
netlist failed the check in every cycle, so the testbench detects an
unreset control output. In the same way the collector_unit netlist failed
on its reset flops (15,040 unknown values in 64 cycles), while the lanes
passed, because their valid flops load the zero inputs on the first clock
edge.

The target was run on the netlists of the layout runs of this release that
had ended when this page was written, with ``BUILD`` naming a folder of
copies of those netlists, one folder for each tree that runs were made
from. The result is given in the following table. Netlist gives the commit
of the layout run, and Layout whether that run reached the end of the
flow (finished), stopped on an error of the flow (failed) or was stopped
from outside (stopped). The RTL of every unit in the table is the same at
commit ad561f2. Where a unit was laid out from two trees with the same RTL,
both netlists gave the same result, and one row is given. Outputs is the number of control outputs
checked, and Flops the number of reset flops checked in a unit without a
control output.

=============== ======= ===== ======= ======== ============================================
Unit            Outputs Flops Netlist Layout   Result
=============== ======= ===== ======= ======== ============================================
rf_bank         0       0     c720a5a finished none, macros and port multiplexers only, no flop
lsu_event       3       0     c720a5a finished pass
l1_lookup       1       0     50fda77 finished pass
launch_smem     4       0     c720a5a finished pass
lsu_drop        1       0     c720a5a finished pass
dp4a_lane       0       1     c720a5a finished pass
launch_apb      5       0     c720a5a finished pass
launch_intake   3       0     c720a5a finished pass
launch_warps    6       0     c720a5a finished pass
launch_alloc    3       0     c720a5a failed   pass
bank_arb        2       0     c720a5a finished pass
l1_tags         2       0     c720a5a finished pass
launch_done     6       0     c720a5a finished pass
launch_member   0       0     c720a5a finished none, combinational, outputs are warp masks
launch_sources  1       0     c720a5a failed   pass
alu_ctrl        6       0     08985a6 finished pass
collect_alloc   1       0     c720a5a finished pass
collect_release 4       0     c720a5a finished pass
lsu_gate        1       0     c720a5a finished pass
lsu_retire      1       0     c720a5a finished pass
lsu_ldtport     3       0     c720a5a finished pass
lsu_fault       4       0     c720a5a finished pass
l1_port         5       0     50fda77 failed   pass
l1_ctl          6       0     50fda77 finished pass
l1_probe        4       0     50fda77 finished pass
l1_park         2       0     50fda77 stopped  pass
lsu_kept        4       0     50fda77 failed   pass
=============== ======= ===== ======= ======== ============================================

Of the 27 units, 25 pass and 2 have neither a control output nor a reset
flop. The other units of the layout list had no ended layout run and were
listed as ``no-netlist``, so they were not checked in this release. Among
them are the load-store request port's control part and slice, which
change at commit ad561f2. In an earlier run of the check, the payload bits
of ``m_axis_done_tdata`` of oc_launch_done were taken for a control output,
because the name holds the word done, and were unknown after reset as the
design allows. The control word is now taken from the last word of the
name before the stage suffix.

8 Not run
=========

The following were not run.

- ``make synth`` on the whole block to completion. The flat runs were
  stopped before ABC mapping (section 4.3). The bottom-up run of section
  4.6 has netlists of 43 of the 63 blocks of the compute build and timed
  37 of them with the others as black boxes, so no timing report of oc_sm
  exists, and the inference build was not run.
- ``make pnr`` to the end of the flow for the units of the layout list
  that have no row in section 6.2 (listed below its table). Their routed
  timing, router violations and unrouted nets do not exist. oc_l1_bank
  passes clock-tree synthesis but was not routed (section 6.3).
- ``make gls-reset-units`` on the units without a netlist (section 7.6).
- ``make -C syn synth-unit TOP=oc_lsu`` on the final load-store unit. Its
  last run is of commit b69017a, before the request port's split and the
  slices of the atomic sequencer, return path, coalescer and load table.
- The reduced configuration after the L1 change of section 5. Section 4.5
  gives the two units that the path crossed, synthesized together.
- ``gls-reset`` on the netlist of the reduced configuration. Icarus needs
  about 18.5 GB to compile it (section 7.3), so it must run alone on the
  machine, and it was not run in this release. An earlier attempt was
  stopped after 5.5 minutes at 13.2 GB.
- ``gls-top`` in this release. Its last runs are those of section 7.5.
