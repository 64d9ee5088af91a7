==========================================
Ocotea-SM Microarchitecture
==========================================

1 Design
========

Ocotea-SM is one streaming multiprocessor for a multi-tenant compute GPU.
Thread blocks (CTAs) arrive as descriptors, run as warps of 32 threads on four
sub-cores, reach memory through one AXI4 master and leave one completion
record each. A CTA that faults is stopped alone with an error record, and the
CTAs beside it finish with their results unchanged.

The block runs on one clock with one active-low asynchronous reset, which is
synchronized inside the block (``oc_reset_sync``). There is no clock-domain
crossing.

The shipped configurations are listed in the following table. The pnr
configuration is the reduced one that the layout flow runs.

================= ============= ============= ==================================
Parameter         full          pnr           Meaning
================= ============= ============= ==================================
NUM_SUBCORES      4             1             sub-cores
WARP_SLOTS        16            8             warp slots per sub-core
ARRAY_KB          128           64            shared memory and L1 array
VARIANT           compute or    compute       variant unit build
                  inference
CTA slots         16            16            resident CTAs
================= ============= ============= ==================================

The compute and inference builds come from one source. The file lists
``rtl/oc_sm_compute.f`` and ``rtl/oc_sm_inference.f`` differ only in the
define that selects the variant unit and its opcodes.

2 Units
=======

The units and their modules are listed in the following table.

======================= ============= =================================================
Unit                    Top module    Instances and job
======================= ============= =================================================
launch and containment  oc_launch     1: descriptor intake, admission, allocation,
                                      zeroing, warp setup, named barriers, watchdog,
                                      kill and drain, error records, completions, APB
instruction cache       oc_icache     1: 32 KB, 4-way, 128-byte lines, four fetch ports
fetch                   oc_fetch      per sub-core: warp selection, fetch PC, replay
decode to issue         oc_issue      per sub-core: two decoders, I-buffer, scoreboard,
                                      SIMT stack, predicates, warp scheduler
operand collector       oc_opcoll     per sub-core: eight collector units, four-bank
                                      register file
FP32/INT32 lanes        oc_alu        per sub-core: 16 lanes, FMA in four stages
SFU                     oc_sfu        per sub-core: 4 lanes, table and quadratic
variant unit            oc_variant    per sub-core: 4 FP64 FMA lanes or 16 INT8
                                      dot-product lanes
write-back              oc_writeback  per sub-core: bank write ports, predicates,
                                      scoreboard release
load-store              oc_lsu        1: four ports, checks, coalescing, shared passes
shared memory and L1    oc_l1         1: 32-bank array, L1 tags, 64 MSHRs, AXI master
======================= ============= =================================================

Shared types (descriptor, decoded instruction, identifiers and every request
and response between units) are defined in ``oc_pkg``. Every array above
4,096 bits sits behind a RAM wrapper (``oc_ram_1rw`` over ``fakeram7`` macros,
``oc_ram_1r1w`` over ``fakeregfile`` macros).

3 Sub-core pipeline
===================

3.1 Stages
----------

A sub-core issues at most one warp instruction per cycle. The stages are
listed in the following table.

============= ======== ===============================================================
Stage         Cycles   Work
============= ======== ===============================================================
fetch         2        warp selection, tag lookup, one 32-byte sector read
decode        1        two decoders, encoding and register-range checks, I-buffer write
issue         2        select from the ready flops and the picked warp's guarded
                       mask, then control instructions and the collector request
collect       2 or     collector unit allocation, bank arbitration, register read
              more
dispatch      2        lanes 0 to 15, then 16 to 31 (8 chunks of 4 for SFU and FP64)
execute       4        FMA; the SFU and FP64 lanes take more stages
write-back    2 to 3   bank grant, scoreboard release, write register, bank write
============= ======== ===============================================================

3.2 Fetch
---------

A warp has at most one fetch in flight from selection to decode. A fetch reads
one 32-byte sector and returns up to two sequential instructions, and it never
returns an instruction past a control instruction (BRA, EXIT, BAR, FENCE) or
past one whose next PC equals the reconvergence PC of the warp's top stack
entry. After such an instruction the warp waits for the issue stage to give
its next PC. No fetched instruction is ever discarded, so there is no flush
path. A fetch is made only for a warp with a free I-buffer entry.

The instruction cache has four fetch ports, one per sub-core. A request
accepted in cycle t is answered in cycle t + 2 with a hit and its sector or
with a miss. Each port has
its own copy of the tags, written together on a refill, so four lookups
proceed every cycle. The data sits in four sector banks of ``fakeram7_256x256``
(bank s holds sector s of every line), and ports that read the same row of a
bank in one cycle share the read. A miss allocates a miss entry, a second miss
to the same line merges into it, and hits to other lines go on. A refill
reads the line through the L1's AXI master with bit 7 of the read ID set. A
refill error fills nothing, and the warps waiting on the line receive a
fetch with cause SLVERR or DECERR. A PC at or beyond the end of the code
window is not fetched, and the warp receives a fetch with cause PC_RANGE.

3.3 Decode and issue
--------------------

Decode checks every encoding rule of the instruction set and the register
range against the CTA's registers per thread. Decode never faults by itself.
It writes the cause into the I-buffer entry, and the fault is raised when that
entry reaches issue, so the record carries the exact PC and active mask. Each
warp has two I-buffer entries with valid and ready bits.

Issue takes two stages, select and issue. Select picks one warp from
registered bits only. At the end of select the picked warp's head entry,
its execution mask and three terms of it (a fault cause, a stack overflow
and the need for a collector unit) are registered. Issue resolves control
instructions from these registers and the SIMT stack top and hands the
instruction to a collector unit in the following cycle. The registered
terms equal those of the issue cycle, because the head entry, predicates
and stack of a picked warp change before its issue only by a flush, and the
issue stage drops a flushed pick.

Each warp has a ready flop for its head entry, written every cycle. The ready
bit is set when all of the following hold for the head entry:

- the entry is valid and the warp is live and not stopped
- its sources, guard, select predicate and destination hit no pending write
  of the warp, including the allocation made at issue in the cycle before
- the warp has a free scoreboard entry if the instruction writes
- no older instruction of the warp still has operand reads outstanding
- the warp waits for no barrier, stack redirect or stack pop, and an EXIT,
  BAR or FENCE finds the memory counters that the instruction set requires
  at zero
- the warp is not in the issue stage

A head entry that carries a fault cause is ready without the hazard terms. A
branch that would overflow the stack is ready once its guard has no pending
write, so the overflow is judged on the final predicate. Beside the ready
flop, each warp has a flop that says whether the head needs a collector unit
and one that holds its unit class.

A warp picked in cycle t is in issue in t + 1 and its ready flop is cleared
at the end of t + 1, so it cannot be picked in t + 1 or t + 2. Its scoreboard
allocation, outstanding reads, memory counters and stack state are all in
flops by t + 2, when its ready bit is formed again. This covers an entry that
decode writes in the cycle of the producer's issue. The outstanding-read rule
already keeps a warp that used a collector from issuing again before t + 3.

Select keeps a credit count per collector class, which starts from the
units that the collector reports freed after reset (four ALU, one SFU, one
variant and two load-store units). A pick that needs a collector unit takes a
credit of its class in the cycle of the pick, and select can take the units
reported in a cycle in that same cycle. The pick reaches the collector two
cycles after the report, and the collector reports a unit only when it is
free by then (section 4). A pick therefore always finds a unit at the
collector. A pick that the issue stage drops returns its credit a cycle
later. The starvation count restarts when a warp issues, not when it is
picked, so a dropped pick does not reset it.

The issue stage drops a pick whose warp was killed, freed or restarted since
select. The execution mask is the guard predicate applied to the mask of
the top stack entry. An instruction whose guard is false on every active lane
advances the PC without a collector unit. Control instructions are resolved
at issue and never reach a collector. S2R becomes an ALU operation whose
immediate holds the value, with the lane index added for TID and LANEID. The
issue stage also computes the physical bank and row of every register operand
from the warp's granule map. Each issued instruction takes the warp's next
sequence number, which travels with it to the collector, the load-store unit
and the fault port.

A kill drops the I-buffer entries of every warp of the CTA, together with a
pick in the issue stage, and the warps issue nothing more. None of these
entries is older than the recorded fault. A cause that decode writes into an
entry is raised only when that entry is the warp's head, after every older
instruction of the warp has issued, and a fault found later in the pipeline
belongs to an instruction that has issued already. A head entry with a cause
issues without waiting for the operand reads of older instructions, so an
older load of the warp can still be in its collector unit when the kill
arrives (section 4).

3.4 Scoreboard
--------------

Each warp has six pending-write entries, each naming a register, a register
pair or a predicate. An entry is allocated at issue and released by
write-back after the instruction's last write. Each warp also has three memory
counters: instructions that have not yet entered the memory pipeline, loads
(and atomics) whose data has not fully returned, and stores whose write
responses have not all returned.

3.5 SIMT stack
--------------

Each warp has a stack of entries holding target PC, reconvergence PC and
active mask. A diverging branch turns the top entry into the
reconvergence entry and pushes the not-taken and then the taken entry, with
the two exceptions of the instruction set's branch rules: an entry that would
start at its own reconvergence PC is left out, and a top entry that already
reconverges at the branch's reconvergence PC is replaced. The pushed masks
are disjoint and their union is the parent mask. When a warp's next
PC equals the top entry's reconvergence PC, the entry is popped. EXIT removes
its lanes from the live mask, which is applied to each entry as it reaches the
top, and the warp retires when its live mask is empty. EXIT issues only when
the warp's load and store counters are zero, so a warp never retires with a
memory access in flight.

The top entry's mask and reconvergence PC are kept in flops, and its PC is the
fetch PC. The entries below it are kept in two 1R1W RAM banks with eight
levels per warp. Between instructions a warp uses at most seven levels, eight
entries with the top, and the eighth level takes the second child of a branch
until the spill has read the oldest group. On-chip
entry i of a warp, counted from the oldest, is placed at level (i + 4g)
modulo 8, where g is the number of groups of four entries that the warp has
spilled. Level L is in bank L[0] at row {warp, L[2:1]}, so a split writes
its two entries into different banks. A pop reads one level and applies the
entry in the next cycle.

A warp spills and fills groups of four entries through its stack region in
local memory. The layout of the region and the rules that decide when a
group moves are those of the interface specification (stack region), which
the reference model follows. The events are summarized in the following table.

=================================== ==========================================
Event                               Action
=================================== ==========================================
a split leaves eight or more        the four oldest on-chip entries are read
entries on chip and the region      from the RAM and written to the region as
has room for another group          one local-memory request of eight words
a pop needs an entry and no entry   the most recently spilled group is read
is left on chip                     from the region, written into the RAM,
                                    and the pop then reads its top entry
a split would leave more than       STACK_OVF at issue, with the branch PC and
eight entries on chip and the       the lanes active at the branch
region is full
=================================== ==========================================

One engine per sub-core forms the requests, one at a time, on the sub-core's
local-memory port of the load-store unit (op SPILL or FILL, space LOCAL).
The load-store unit applies the stack window, alignment and bus-error checks
as for data, and a bus error faults the CTA through the load-store unit. A
spill takes two RAM read cycles, which go ahead of pops, and the warp waits
until its request is accepted, so no later branch of the warp can overwrite a
level before it is read. One fill is in flight per sub-core. Its data returns
through write-back with the fill flag, is checked against the warp slot and
epoch, and is written into the RAM in cycles in which no split writes that
bank. A fill answered with a bus error writes nothing and leaves the warp
waiting for its kill. Other warps keep issuing during every spill and fill.

A kill drops a request that has not been accepted and marks a fill in flight
as dead. The dead fill's response is still consumed, and nothing is written.
Every spill and fill accepted by the load-store unit is counted in the warp's
memory counters like a store or a load, so EXIT, BAR, FENCE and the drain
wait for its response.

3.6 Warp scheduler
------------------

Each sub-core schedules in two levels. An active set holds at most eight
warps. Warps leave it when they wait for memory data, a barrier, a stack fill
or an instruction refill, and ready pending warps refill it oldest first.
Inside the set the policy is greedy-then-oldest: the last issued warp keeps
priority while it is ready, otherwise the oldest ready warp issues. A warp that
has been ready but not issued for the starvation bound (STARVE_BOUND, 64
cycles after reset) is starving. Starving warps take turns in round-robin
order of warp slot, and the warp that holds the turn takes priority whenever
it can issue. The turn passes when that warp is granted, so at most 15 other
warps hold the turn before a starving warp gets it. Age order among starving
warps would not do, because warps that share a busy unit class can all pass
the bound between their own issues, and the youngest would then never issue.
The bound also applies to ready warps outside the active set, which then
replace a member of the set, so warps that never wait cannot lock other
warps out.

4 Register file and operand collector
=====================================

Each sub-core has 64 KB of registers in four banks. A bank row holds one warp
register (32 lanes of 32 bits) and each bank has 128 rows, built from sixteen
``fakeregfile_128x64`` macros with one read and one masked write per cycle.
Register r of warp slot w is in bank (r + w) mod 4. Registers are allocated
in granules of 8 per thread, two rows in every bank, and each warp slot has a
map of 8 granule indices. The row of register r is twice the granule index of
r / 8, plus bit 2 of r.

Eight collector units serve each sub-core: four for the FP32/INT32 lanes, two
for load-store, one for the SFU and one for the variant unit. A unit holds one
instruction and its operands. Each bank has a round-robin arbiter over the
units' pending reads, so every operand is read exactly once within a bound.
The two load-store units dispatch in issue order, so a warp's memory
instructions reach the load-store unit in program order. The one exception is
a killed CTA's instruction in the younger unit while the older one belongs to
a live CTA. It is offered first as soon as its operands are in, so it never
waits for a live instruction that the load-store unit holds (section 6.1).
Two instructions of one warp belong to one CTA and never pass each other.

A kill leaves the collector units as they are. A unit whose reads have not
started goes on like any other, and every instruction is dispatched with the
CTA, warp slot and sequence number it had at issue. The load-store unit then
drops the killed CTA's instructions that are not kept and runs the kept ones,
the recorded warp's instructions older than the recorded fault, through their
checks (section 6.1). A kept instruction waits in the collector only for its
own operand reads and, in the load-store units, for an older instruction of
its own CTA, never for a live CTA's instruction. For the same reason the
sub-core's load-store port, which the stack engine shares with the
collector, takes a killed CTA's instruction ahead of a live CTA's spill or
fill, although stack requests otherwise go first.

A unit is allocated in the cycle in which the issue stage presents its
instruction. Its reads are granted from the next cycle, the data lands in
the cycle after each grant, and the unit is ready in the cycle after its
last operand lands. The FP32/INT32 lanes take the oldest ready unit, lanes 0
to 15 in one cycle and 16 to 31 in the next, and the unit is released after
its second half once its reads-done report has gone out. The pick is made a
cycle ahead, from the ready set and the allocation ages that the next cycle
will hold, and kept in the select register, so the request to the lanes
starts at flops and leaves in the same cycle as a pick made in its own
cycle would. The collector
reports the units freed per class to select, one cycle after the event that
frees them.

The SFU, variant and load-store units are reported in the cycle after their
release. An FP32/INT32 unit is reported before its release, because the
lanes take a first half whenever a unit is ready and no second half is due.
When no first half leaves in cycle t, the unit that leaves in t + 1 is the
oldest one that is ready in t or whose last operand lands in t (a unit
allocated in t without reads is younger). That unit is counted as freed in
t and reported in t + 1 if its reads-done report is out by the end of t,
and it is released in t + 2. A pick made on the report reaches the
collector in t + 3, the first cycle in which the unit is free. A unit whose
reads-done report is still waiting in t is reported after its release.
Without bank conflicts an FP32/INT32 unit is therefore held five cycles per
instruction instead of seven, and the four units can feed the lanes more
than one instruction every two cycles.

The collector is built from the modules in the following table, and
``oc_opcoll`` holds only their instances and the nets between them. The
dispatch datapath is cut by source slot, so that each part is small enough to
be laid out alone.

======================= =====================================================
Module                  Contents
======================= =====================================================
``oc_collect_alloc``    class of the presented instruction, lowest free unit,
                        operand slots with their banks and rows
``oc_bank_arb``         per-bank round-robin arbiters over the pending reads
``oc_rf_bank``          one register bank (×4)
``oc_collector_unit``   instruction and operand registers of one unit (×8)
``oc_dispatch_ctrl``    picks of the FP32/INT32 lanes and the load-store
                        units, SFU and variant chunk counts, request fields
``oc_dispatch_slice``   unit and chunk selection of one source slot for the
                        FP32/INT32 lanes, the load-store unit and the variant
                        unit (×3, slots A, B and C with their high words)
``oc_collect_release``  reads-done reports, unit release, units freed per class
======================= =====================================================

``oc_dispatch`` connects the control part and the three slices. The sub-core
(``oc_subcore``) likewise holds only instances, and the sharing of its
load-store port between the stack engine and the collector is placed in
``oc_subcore_port``.

5 Execution and write-back
==========================

The FP32/INT32 lanes take a half warp per cycle, two cycles per warp
instruction, with a fixed latency of four cycles. Each lane has a fused
multiply-add in four stages (multiplier tree, alignment and compression,
addition and normalization, rounding), which also performs FP16x2 as two
binary16 operations and the INT32 operations.

The adder window of the FMA holds the aligned addend above the full product
and three guard bits below it. Addend bits shifted out of the window are
folded into the lowest guard bit (the jam bit), so the window stays exact
except for that bit. The third guard bit is needed when a subnormal
multiplicand leaves the product only one precision wide and the
subtraction of a jammed addend cancels one more bit, because the round bit
must then still sit above the jam bit. The FP64 lanes use the same module.

The SFU has four lanes and takes eight cycles per warp instruction. The
variant unit has four FP64 FMA lanes (eight cycles per warp instruction) in
the compute build, or sixteen INT8 dot-product lanes (two cycles) in the
inference build.

The FP32/INT32 unit, the SFU and the variant unit hold only their lanes and
one control module each, so every piece of their logic sits in a module that
is synthesized and laid out alone. The control modules are listed in the
following table.

====================== ================ =========================================
Control module         Parent           Contents
====================== ================ =========================================
oc_alu_ctrl            oc_alu           lane valids per function, lane index,
                                        four-stage control pipeline, response
oc_sfu_ctrl            oc_sfu           request register, lane inputs,
                                        eight-stage control pipeline,
                                        eleven-entry result queue and its credits
oc_variant_fp64_ctrl   oc_variant       DADD and DMUL operand swap, request
                       (compute build)  register, six-stage control pipeline,
                                        nine-entry result queue and its credits
oc_variant_dp4a_ctrl   oc_variant       lane valids, two-stage control pipeline,
                       (inference       four-entry result queue and its credits
                       build)
====================== ================ =========================================

The control pipeline, result queue and credits of the last three are one
parameterized module, oc_result_queue. Its control pipeline carries the
response fields beside the lanes, and its queue takes the lanes' results
with them. A request is accepted only while the queue has room for every
result in flight, so the queue never refuses a result and the lanes never
stall. The SFU and FP64 units register the request before their lanes and
count that register as in flight. The dot-product unit starts its pipeline
at the accepted request, which the count cannot include without a loop
through the request ready.

Write-back takes results from the FP32/INT32 lanes, the SFU, the variant unit,
the load-store unit and the launch unit's zeroing. Each bank takes one write
per cycle. The two halves of an FP32/INT32 instruction arrive in consecutive
cycles, lanes 0 to 15 first. The first half is held for one cycle and both
take their bank together in the cycle of the second half, which is also the
cycle in which the scoreboard entry is released. The lanes therefore take a
bank in at most one of any two consecutive cycles, and in that cycle they
have priority. Holding the first half was chosen over an ALU result queue
with a credit, because it needs no backpressure on the fixed-latency lanes
and leaves the issue-to-dependent-issue latency unchanged, so the FP32
throughput of the dependent-FMA kernel is kept.

The SFU, variant and load results each wait in a two-entry queue with
backpressure, and a zeroing row waits at its port. These four sources are
ranked by a rotating pointer, which stays on the first-ranked source while
it waits for its bank. That source can be blocked only by the lanes, for at
most one cycle, so the pointer passes each source in at most two cycles. An
FP64 result writes two banks in one cycle. Results whose warp slot was freed
or whose epoch is stale are dropped without a write. A killed CTA's results
that arrive before its warp slots are freed are still written, into registers
that only that CTA reads and that admission zeroes before they are reused.

Every bank write leaves write-back through a write register, so the bank
write ports are driven from flops, and a result reaches its bank one cycle
after it takes the bank. The scoreboard release is not delayed with it. A
dependant cannot read the register before the write, because its operand
read follows the release by the scoreboard update, selection, issue and bank
arbitration. The register costs no throughput, and the latency from an issue
to the issue of its dependant is unchanged.

Every write-back source is served within the bounds in the following table.
A wait is a cycle in which a result is presented and not taken. The bank
write follows one cycle after the bank is taken.

=============================== ===============================================
Source                          Bound
=============================== ===============================================
FP32/INT32 lanes                bank taken in the cycle of the second half
SFU, variant and load return    at most 8 cycles of waiting at the port, and
                                bank taken at most 23 cycles after the result
                                is first presented
Register zeroing                at most 7 cycles of waiting at the port
Head of a result queue          at most 7 cycles of waiting
=============================== ===============================================

The dependent-FMA chain at eight warps per sub-core keeps the lanes 90% busy
when the latency from an issue to the issue of its dependant is at most 16
cycles. No bypass network is needed.

6 Memory
========

6.1 Load-store unit
-------------------

The load-store unit takes one warp instruction per cycle from a round-robin
arbiter over the four sub-core ports. It computes each lane's offset (register
plus signed immediate) and checks alignment, the window or shared size and
the permission. A failing instruction performs no access and reports a fault
with the failing lanes. The instruction still produces its completion events,
so the scoreboard and the counters drain.

The fault reaches the containment unit, and its kill comes back, only
several cycles after the check (m2), when the warp's next memory instruction
may already be in the coalescer. The AGU therefore notes the failure for the
warp where it finds it, one note per warp slot holding the CTA and the oldest
failed sequence number. A later instruction of that warp that reaches the AGU
register is dropped there as a killed one is, and one that the kept register
hands to the kept engine enters it without lanes, so the engine retires it
without access. A failure found by the kept engine's own check is noted in
the same way. A note ends when the kill of its CTA ends at the release, or
when the CTA slot is admitted again. ``oc_lsu_kill_chk`` asserts that no
request of a later instruction reaches the L1 once an instruction of its warp
has failed its check.

Global accesses are coalesced into one request per 128-byte line, one line per
cycle, with the window base added once per line. A load table holds every load
in flight with its lanes' word offsets, and each load's data returns to the
sub-core's write-back once, with a lane mask (section 6.1.1). A store becomes
one AXI write per line with byte strobes, and a write tracker holds the warp,
PC and lanes of every line until its response returns.

Shared memory maps word offset a to bank a[6:2] and to row a[N:7] plus the
CTA's base row. Each pass serves at most one row per bank, and lanes reading
one word share a pass, so a conflict-free instruction takes one pass and a
stride-2 instruction exactly two.

Instructions enter the L1 and shared-memory pipeline in the order the unit
accepted them. A warp's barrier arrival or fence counts only after all its
earlier memory instructions have entered this pipeline.

The L1 has two readies, both driven from flops in the L1. The live ready
(``l1_lsu_req_ready_m1``) takes any request. The kept ready
(``l1_lsu_kept_ready_m1``) is asserted in every cycle in which the live ready
is, and it can be asserted alone when the L1 can take a killed CTA's request
but no live one. Every request is offered only in a cycle in which the L1
takes it, so a request never waits on the port. The exclusive sequencer's
request goes first and a line of the kept engine next. The stream follows,
with a killed CTA's requests oldest first: the port register (m5), the side
register and the stage before the port register (m4), and then a live
request in the port register. A request of a CTA whose registered kill level
is set goes on either ready, and any other request only on the live ready. A
candidate whose ready is low does not hold a later one, so a kept line or a
killed CTA's request in the port register passes a live exclusive request
that the live ready holds. Live requests keep their order.

A killed CTA's request that makes no AXI access of its own never waits in
the stream for a request ahead of it. While the port register holds a
request that does not leave, a kept load line or a shared atomic pass of a
killed CTA in m4 goes to the port on the kept ready and sends its events
from there. While the port register holds a global line or a live shared
pass that is not withdrawn, a dead load line, a shared pass other than an
atomic pass, or a beat without access of a killed CTA retires in m4 as it
would be withdrawn from the port register (see below), so it waits neither
for live work nor for another killed CTA's line. The port register is not
offered in that cycle, so it leaves m4 the event, lane-abort, fault and
empty-return ports, and no earlier pass of a killed shared store can still
be in the port register when the store's done event is sent. A kept load
line that m4 cannot take goes from the coalescer to a one-entry side
register beside m4, unless m4 holds a line that passes the port register
itself. The side register offers it to the port on the kept ready and can
take the next line in the cycle in which its line leaves. The entered event
of its first line goes ahead of an instruction without access in the port
register. Kept load lines carry no data and push nothing into the write
tracker, whose order must follow the L1's write responses, so they may pass
the stream. A global atomic's marker and the global store lines of a killed
CTA keep their place, because the sequencer starts only after the marker
leaves and a store counts the drain from its own write response.

The kill level and the record of every CTA slot are registered at the unit's
inputs, so the stream's stall chain never starts at those inputs, and every
step described below sees a kill one cycle after it arrives. The coalescer
and the request port's register instead load a kill flag for their
instruction from the inputs as the instruction arrives and in every cycle
after, which gives the same delay without a record lookup on the stall
chain.

A killed CTA's instruction leaves the stream before the L1 wherever it waits.
The arbiter's main and skid registers and the AGU register each drop a
killed instruction that does not move on in that cycle, and while the skid
is full a one-entry drop register takes a killed instruction from a
sub-core port, so the collector unit that holds it is freed. A drop unit
(``oc_lsu_drop``) retires one dropped instruction per cycle, oldest register
first. It sends the entered event unless a beat of the instruction has
already entered, a done event for a store and an empty last return for a
load, on the same ports as an instruction without access, in a cycle in
which the stream does not use them. A killed instruction that moves into the
coalescer becomes an instruction without access. A kept instruction without
access in the coalescer (a check fault or an empty mask of the recorded
warp) leaves in the same way, and its check fault goes to the fault port
with the retirement, so the fault never waits for live work at the L1 port.

The instruction in the coalescer, if it has started, drops the remaining
lanes of a load or shared atomic through the load table as an aborted atomic
does, and a shared store ends with one beat without access. An unstarted
load, shared atomic or global atomic first sends one beat without access for
its entered event. Each of these beats without access, and the single beat
of an unstarted shared store or of a killed instruction without access, is
offered to the stream and, while the next stage does not take it, to the
drop unit as its oldest source, so it leaves by whichever path is free
first. A beat that leaves through the drop unit ends the instruction at the
clock edge, so the AGU ready never depends on the drop unit. The last beat
of a started shared store stays in the stream, because its done event must
follow its passes into the array. Otherwise the drain could end and the
CTA's rows be given to another CTA while a pass still waits at the L1 port.

With the stream held at the L1 port, a killed instruction therefore leaves
the coalescer and m4 in a few cycles, unless it is a global store or a kept
global atomic. A global store keeps sending its lines, each of which has an
AXI response, because its store credit is returned only by the write
tracker.

A load line or shared pass of a dropped instruction that waits in the port
register is withdrawn from the L1 port. It retires there as a beat without
access, with its entered event if it is the first beat and the done event if
it is the last pass of a shared store, and the lanes of a load are dropped
through the load table, ahead of the coalescer's abort. The L1 ready depends
only on the L1's own state, so a withdrawn request leaves the L1 unchanged.
Atomic passes and global store lines are never withdrawn.

The rule is stated in ``oc_lsu_kill_chk``. Every drop source that is held
leaves within 12 cycles in which the load return path has room for an empty
return, and a sub-core port that offers a dropped instruction is taken
within 24 such cycles. The return path is excluded because a sub-core that
holds its load-return ready stalls every return. A killed CTA's load line,
shared pass or beat without access (not a global atomic's marker) leaves each
of the coalescer (a kept load line), m4, the side register and the port
register within 4 cycles in which the kept ready, the lane-abort port, the
empty return and the fault port are free and neither the sequencer nor the
kept engine takes the port. ``oc_opcoll_chk`` states the collector's part: a
ready killed instruction behind a live one is offered at once, and nothing
else leaves out of issue order.

The recorded warp, its sequence number and the mode in which the record can
be replaced come from the containment unit with the kill level. An
instruction of the recorded warp that is older than the recorded fault is
not dropped, because its check fault or a bus error on its global lines can
replace the record. A kept shared access or global load or fill is checked
off the stream, on a path that no live instruction uses.

* A one-entry kept register in the arbiter takes it from the main or skid
  register while that register is held, or else from its sub-core port. A
  port request that is kept never enters the stream, and it is accepted only
  in a cycle in which no other port request is.
* The kept register borrows the AGU's m1 stage in a cycle in which the kept
  engine (``oc_lsu_kept``) is free, and the main register then waits one
  cycle. A kept instruction in the AGU register moves to the engine instead
  of the coalescer, ahead of the kept register. A later instruction of the
  same warp waits in the AGU register while an older one is in the kept
  register or the engine, until that one's check is done and noted.
* The engine checks it with a second copy of the window checks
  (``oc_lsu_check``). A check fault goes to the fault port, where it has the
  lowest priority, together with the instruction's retirement through the
  drop unit. An instruction without access (a shared access, a check fault
  or an empty mask) retires through the drop unit in one step, with the
  drop unit's highest priority. A shared access needs no pass, because its
  data is discarded and no fault follows its check.
* A global load or fill sends its entered event through the drop unit and
  takes a load-table entry from the coalescer's allocation port, in the same
  cycle when both are free. It then cuts its lanes into lines as the
  coalescer does and offers one line a cycle to the L1 request port on the
  kept ready. Only an exclusive request taken in the same cycle goes first,
  and the kept line goes ahead of every stream request, so it passes a live
  request that the L1 holds off. It ignores the atomic line hazard, because
  its data is discarded. Its responses return through the load table like
  any killed CTA's load.

A kept load, fill or atomic takes a return credit from those kept for
killed work, as a dropped instruction does (section 6.1.1). A kept global
load, fill or atomic also needs a load-table entry. Above the 64 entries of
live loads, each sub-core has LSU_LDT_KEPT_SC (4) kept entries, one per
credit kept for killed work, at indices 64 to 79 of the seven-bit load-table
index. The L1 carries the index unchanged from request to response, and a
kept load never merges into an MSHR. A kept instruction takes the lowest
free kept entry of its sub-core, and a free entry of its slice only when all
four are busy. Live loads never take a kept entry and hold at most the live
credits, so the sub-core always has an entry for every credit, the kept
engine finds one in the cycle in which it wants one, and all 64 entries
remain for the 64 misses in flight of the vadd case (make top-vadd). A kept
entry has no row in the return buffer, because its CTA is killed and its
return carries no data.

With the L1 taking requests and the load-return path with room, a kept
instruction is therefore bounded as follows, in cycles.

============================== ====== ======================================
Step                           Cycles Condition
============================== ====== ======================================
port, main or skid to kept     1      kept register empty
register
kept register or AGU register  1      kept engine free
to the engine
retirement without access      1      fault port, event port free
entered event and load-table   1      event port free
entry
each load line                 1      kept ready set, no exclusive request
                                      taken
============================== ====== ======================================

Kept instructions come from one warp per killed CTA. A kept instruction
with L lines (at most 32) thus leaves the engine at most 2 + L cycles after
it enters, and it enters within 3 cycles of the engine finishing the kept
instructions ahead of it. A load that misses then counts the drain from its
own AXI response, and one that hits is answered ahead of live loads (section
6.2). ``oc_lsu_kept_chk`` states the bound. A kept instruction may wait at a
port, in the main or kept register or in the AGU register for at most 6
cycles in which the kept engine is empty, counted at a port only while the
instruction has its credit, and each step of the engine follows the last
within 6 cycles, counting only the cycles in which the L1's kept ready is set
and the load-return path has room. The checker also asserts that the engine takes a
load-table entry in the cycle in which it wants one, and that no kept
instruction enters the coalescer.

The unit test (make test-lsu) holds the L1 port with two live loads while a
load of the recorded warp that is older than the recorded fault waits in the
coalescer, and then kills the CTA with a younger record. An out-of-window load
reports its fault while the port is still held, and a load in its window
sends its line once the port opens and reports the DECERR of its answer
(seeds 1 to 3). On the design before this change the out-of-window load's
fault waited behind the live loads (seed 1).

The unit test's L1 stand-in also sets the kept ready alone, in 40% of the
cycles of its backpressure phase and in a directed case, and it fails when a
live CTA's request is offered on the kept ready alone or when no request is
taken on it. The directed case holds the live ready low while a global store
of the recorded warp that is older than the recorded fault waits in the port
register ahead of a live load. It kills the CTA, issues a kept global load
over four lines and then sets the kept ready alone. The store and the four
lines are taken within 8 cycles, both instructions complete, and the live
load still waits. A second directed case kills the CTA while a kept global
load over four lines waits in the coalescer behind a live load that the L1
holds in the port register. Its four lines pass the live load within 5
cycles of the kept ready and the load completes (make test-lsu, seeds 1 to 3
in both configurations).

Six further directed cases hold the live ready low with one live load in the
port register, or with two in m4 and the port register, kill a CTA while
its instruction waits behind them and then set the kept ready alone. The
results are listed in the following table (make test-lsu, seeds 1 to 3, the
first and fifth case in both configurations). Every live load still waits
at the end of each case. On the design before the m4 retirement and the
side register, the first five cases failed (seed 1).

================================== ======== ==================================
Killed instruction                 Waits in Result, cycles after the kill
================================== ======== ==================================
dropped global load, 32 lines      m4       complete in 9, no line at the L1
dropped shared load, 32 passes     m4       complete in 9, no pass at the L1
dropped shared store, 32 passes    m4       complete in 4, no pass at the L1
dropped shared atomic, first pass  m4       pass pair taken, complete in 13
kept global load, 8 lines          m3       lines taken in 10
kept global load, 8 lines          m4       lines taken in 9
================================== ======== ==================================

The following kept instructions still keep their place or wait for live
work: a global store, spill or atomic, whose writes or exclusive sequence must
follow the stream. A global store or spill also needs a store
credit, which the write tracker returns after the store's last write
response. A live store takes one of the LSU_STORE_CREDITS (16) of its
sub-core, and a kept one may also take one of LSU_STORE_KILL_CREDITS (4)
further credits, which live stores never hold, so it never waits at the
coalescer for the write responses of live stores. In the unit test (make
test-lsu), 16 live stores hold every live store credit of one port with
write responses 400 cycles late, and a store of the recorded warp that is
older than the recorded fault then reaches the L1 7 cycles after the kill,
before any live write response (seeds 1 to 3, both configurations). A kept global atomic waits
in order behind the global atomics ahead of it in the exclusive sequencer,
which can belong to live CTAs (section 6.1.2). A global store or atomic counts the drain from its
own AXI responses once it reaches the L1. A killed CTA's request in the port
register goes on the kept ready. A global store line of a killed CTA also
waits at the port register for an atomic line hazard, which can belong to a
live CTA's atomic, and the killed CTA's loads and shared passes behind it
leave by m4 and the side register. In the collector a kept instruction
passes a live one as every killed CTA's instruction does.

The L1 answers the lines of a killed CTA as follows, and the load table takes
each answer like any other line. A kept line is never parked. A kept load
that misses is answered with the response code of a probe read only, with
zero data and ``err`` and ``decerr`` set as for a fill, so a bus error still
faults the instruction and can replace the record. A killed CTA's parked load
that is not kept is answered without data. A kept store goes to AXI at once,
and its write response returns through the write tracker in order.

The unit's top module (``oc_lsu``) holds only instances and their
connections. Its modules are listed in the following table.

====================== ===========================================================
Module                 Job
====================== ===========================================================
``oc_lsu_kill``        kill level and records registered at the inputs
``oc_lsu_gate``        return-credit gate at the sub-core ports
``oc_lsu_arb``         sub-core arbiter, skid, drop and kept registers (m0, m1)
``oc_lsu_cfg``         CTA windows
``oc_lsu_agu``         offsets and checks (m1, m2)
``oc_lsu_check``       window, alignment and permission checks
``oc_lsu_kept``        kept engine
``oc_lsu_retire``      drop sources, merged event and empty-return ports
``oc_lsu_drop``        drop unit
``oc_lsu_coalesce``    coalescer and shared passes (m3)
``oc_lsu_l1req``       L1 request port (m4, m5): its control and four word slices
``oc_lsu_l1req_ctrl``  line addresses, stage and side registers, port order and
                       retirement
``oc_lsu_l1req_slice`` store words and byte enables of 8 words of a line
``oc_lsu_atom``        global-atomic sequencer
``oc_lsu_ldtport``     load-table allocation and lane-abort ports
``oc_lsu_ldtable``     load table
``oc_lsu_return``      load returns and return credits
``oc_lsu_wrtrack``     write tracker
``oc_lsu_event``       completion events
``oc_lsu_fault``       fault port
====================== ===========================================================

6.1.1 Load returns
~~~~~~~~~~~~~~~~~~

Each load, fill or atomic returns to its sub-core exactly once, with the last
flag set. The data of its lines and passes is written by lane into the
return-buffer row of its load-table entry. After its last line the entry is
marked complete, and the row later goes to the sub-core with the mask of the
lanes that received data. A line with a bus error and the lanes of an aborted
or failed atomic write no lane. An instruction that performs no access returns
once without data through the empty-return queue of its sub-core.
The checker ``oc_lsu_ldt_chk`` asserts that every line, pass, abort and
atomic result names only lanes that its load-table entry still waits for, and
that an entry is freed only after its last lane, so no lane is answered twice.

A load, fill or atomic is accepted at its sub-core port only while that
sub-core holds a free return credit. It takes the credit when the port
accepts it and gives it back when the sub-core takes its return. The load
table is split into one slice per sub-core, at least as large as the
sub-core's live credits, so a load that reaches the coalescer always finds a
free entry and every L1 response has a row to go to. A sub-core that holds its return ready
low therefore stops only its own returns and, once its credits are in use,
its own loads, which wait at its port. Its stores and the other sub-cores'
loads and stores go on at full rate. The L1 response port is never held for a
sub-core. It waits only while an aborted shared atomic or a global atomic
result takes the return stage, or in a cycle in which a load fault meets a
write-response fault.

A load, fill or atomic of a killed CTA may take one of LSU_KILL_CREDITS
further credits at its port, which live instructions never use, so it never
waits for a credit that a live load holds. One that the unit will drop
(every one except an older instruction of the recorded warp, section 6.1)
makes no access and needs no load-table entry, and a kept one that needs an
entry takes a kept entry (section 6.1). A load whose CTA is killed by the time its
return is picked returns without data, because write-back would drop the
data, and it does not read the buffer.

The return storage and credits have the sizes in the following table.

=============================== ================================================
Item                            Size
=============================== ================================================
return credits per sub-core     64 divided by the sub-cores, at most 32 (16 in
                                the full configuration, 32 in the pnr
                                configuration)
killed-instruction credits      LSU_KILL_CREDITS, 4 per sub-core
kept load-table entries         LSU_LDT_KEPT_SC, 4 per sub-core, without a
                                buffer row
ready-order queue               one per sub-core, as deep as all its credits,
                                one group per cycle
return buffer                   64 rows of 32 lanes by 32 bits, one per
                                live load-table entry, behind the RAM wrapper
completion flags                one per load-table entry
empty-return queue              one per sub-core, as deep as all its credits
return queue                    one per sub-core, 2 entries
=============================== ================================================

Every sub-core with room in its return queue picks one return per cycle.
Completed loads of killed CTAs and empty returns are picked in the order in
which they became ready. A load becomes ready when it completes after its CTA
was killed, or at the kill if it completed before, and an empty return when
it is queued. Every cycle in which any of them became ready pushes one group
into the sub-core's ready-order queue, holding the group's loads and whether
an empty return was queued. The head group's loads are picked lowest entry
first and its empty return last, and the group then leaves. A completed load
of a live CTA is picked only while the ready-order queue is empty, and only
this kind reads the buffer. The single read port serves the sub-cores that want it
by round robin, and each sub-core takes its completed loads by round robin
over its slice, so a live load is read within one round per other completed
load of its sub-core. At most one line enters the buffer per cycle, so one
read per cycle keeps up. Returns of one sub-core are not in the order of their
last lines. With one port held for 20,000 cycles, the other three ports took
19,997 to 19,999 returns of single-line loads in that time with seeds 1 to 3
of make test-lsu, which requires at least 95%.

The return path's share of the drain bound of the interface specification
(section 5.2) runs from the later of the kill and the L1 answer of a load's
last line, or its last atomic result, to its return at the sub-core port. A
killed CTA's return never waits for the read port, so the round robin adds no
cycle to a drain, and the return checker asserts that a sub-core with room
and a queued return of a killed CTA picks a return of the ready-order queue
in that cycle. While the sub-core takes a return every cycle, the share is
five cycles (one of them in the ready-order queue) plus one cycle for each
return of the same sub-core picked ahead of it. Those can only be returns
that became ready before it or in the same cycle, and the two returns already
in the return queue. A return that becomes ready later, including one of a
CTA killed while it waits, and a live load waiting for the read port are
never among them. Every one of them holds a credit of the sub-core, so at
most 19 are ahead in the full configuration and the share is at most 24
cycles. Live credits are capped at 32 per sub-core, below the pnr
configuration's slice of 64 entries, so that one sub-core there holds at
most 36 credits and the share is at most 40 cycles.

The return checker asserts the count for every completed load of a killed CTA
and for every empty return. It counts only the cycles in which the sub-core's
return queue is empty or hands a return on, starts when the return becomes
ready (for a load, two cycles after the L1 answer of its last line),
and allows the sub-core's credits plus two cycles (22 cycles in the full
configuration, 38 in the pnr configuration).

The unit test (make test-lsu) measures a killed atomic and a killed load that
arrive at a port whose credits are all held by live loads in 300-cycle misses.
Each is taken within two cycles of the kill and returns eight cycles after it
is taken. A global load of the recorded warp that is older than the recorded
fault then arrives at the same port. It takes a credit kept for killed work
and a kept entry, so it is taken 3 cycles after the kill, with its line in
the L1 before any live load is answered, in the full configuration and in
the pnr configuration, which runs the same case with 32 live loads (seeds 1
to 3). In the kill order case, a load of a killed CTA
completes behind a held port, and a load of a second CTA, accepted after the
first kill into a lower load-table row, completes before the second CTA is
killed. When the port opens, the first CTA's load returns first (seeds 1 to
3). On the design before the ready-order queue, the same testbench returned
the second load first (seed 1). Its pnr configuration holds the return port while 32 loads of one
CTA take every live credit and complete, kills the CTA, adds four loads that
the kill drops, and then opens the port. All 36 returns reached the port
within 36 cycles of its opening with seeds 1 to 3. On a copy with the return
path from before the cap (seed 1), 64 loads took the credits, the last of the
68 returns came 68 cycles after the port opened, and 30 of them waited longer
than the checker allows (67 counted cycles at most, against 37).

6.1.2 Global atomics
~~~~~~~~~~~~~~~~~~~~

A global atomic leaves the coalescer as one request without access, which
marks its place in the request stream and sends its entered event, and the
instruction passes to an exclusive sequencer beside the stream. The
sequencer works on one instruction, and up to two more wait in order in a
queue in front of it, so the stream behind them goes on. A global atomic that
finds the queue full waits in the coalescer and holds the instructions behind
it. The sequencer starts an instruction only after its marker has left the
request port, so every earlier request is already in the L1 pipeline. Markers
leave the port in the order of the queue, so each marker that leaves belongs
to the oldest instruction of the sequencer and the queue that has not yet
entered.

The lanes are served one line at a time, lowest remaining lane first. For
each line the sequencer sends an exclusive read (OC_L1_ATOM_READ) through
the L1 request port, applies the lanes to the returned words, and sends an
exclusive write (OC_L1_ATOM_WRITE) with strobes on the words it changed.
Lanes on one word are applied one per cycle in lane order, every word of the
line in parallel, and each lane keeps the word it saw. A line whose write is
answered OKAY is read again and recomputed, up to ATOM_RETRY retries. After
a line's EXOKAY the lanes' old words go into the return buffer, and the
instruction returns after its last line.

While the sequencer or the queue holds an instruction whose marker has
entered, a later global load or store whose line is the line of one of its
lanes without a result waits at the request port, with the stream behind it.
It would otherwise either pass the exclusive write or refill the L1 with the
word from before it. Requests to other lines pass. A killed CTA's load line
does not wait, because its data is discarded. The sequencer's own requests
take the port ahead of the stream.

The sequencer checks the line that the port register will hold in the next
cycle against its present state, and the port registers the result, so the
port's ready chain never starts at the line compare. A hazard that clears is
seen one cycle late, which holds a line one cycle more. A new hazard for a
line already in the port register can appear only when an atomic's marker
leaves the port register, so the line after a marker always waits one cycle
and is then checked against the entered atomic.

The sequencer faults the instruction before its last lane result. An OKAY
answer to an exclusive read, or an exclusive write answered OKAY after
ATOM_RETRY retries, stops the sequence and faults with ATOMIC and every active
lane. SLVERR or DECERR on either access fails that line only, and the fault
follows the last line with the lanes of every failed line, as for loads.

In the L1, an exclusive read waits like a store for a fill, serve or write of
its line, invalidates the line if it is held, and is sent on the read channel
with ID 64 and ``arlock`` set. Its four beats are gathered into one line and
returned on a port of their own. The exclusive write goes through the store
buffer with ID 64 and ``awlock`` set, and its response returns on its own
port, because it may pass the responses of ordinary writes. At m2 it
invalidates its line if it is held and marks a pending fill of the line not
to install, as a killed CTA's store does. A killed CTA's sequence stops
holding the line once its exclusive read is answered, so a live load can fill
the line from before the write in between. The exclusive
read takes the read channel ahead of the MSHRs unless a miss read is already
waiting on it.

6.2 Shared memory and L1
------------------------

The 32-bank array holds shared memory in its lowest rows and L1 lines in the
rest. A launch chooses 1, 2 or 3 quarters of the array for shared memory. A
quarter holds S four-way sets, where S is the rows per bank divided by 16 (64
in the full configuration, 32 in the pnr configuration), and the L1 has one
slice of S sets per free quarter. The set index is the low log2(S) bits of
the line address and a slice select. The slice select is empty for one slice,
the next line-address bit for two slices, and the line address above the low
log2(S) bits modulo 3 for three slices. Tags hold every line-address bit above
the low log2(S) bits.

The L1 is 4-way and write-through with no write allocate, 128-byte lines and
pseudo-LRU replacement. A load miss allocates one of 64 MSHRs (one per line)
and reserves the victim way, which is neither hit nor evicted until its
targets are served. A later miss to the same line merges as another target.
Fill beats are written as they arrive, the MSHR stops matching at the last
beat, and its index passes to a serve queue that reads the line once into
one of two 1024-bit line buffers and serves every target from it, one a
cycle. The next line is read into the other buffer while the current line's
targets leave, so a line with up to four targets is served in four cycles.
A buffer is read into again only from the cycle after its last response was
taken, so the ready of the response port never reaches the bank arbitration.
The serve queue has an entry for every MSHR, so it never refuses a last beat.

Fills have priority at the banks. The serve read takes, in each cycle, every
word group of its line (the eight banks of one beat) that the fill beat of
that cycle leaves free, so a line is read in one or two cycles while R
streams. A reader can still lose a whole fill stream to the macro it needs,
so after m3 or a serve read that the targets wait for has lost banks to a
fill in two cycles in a row, ``rready`` is held low for one cycle. This is
the only time ``rready`` drops.

The L1 is built from the modules in the following table. The top module
``oc_l1`` holds only their instances and the nets between them.

=================  ============================================================
Module             Job
=================  ============================================================
oc_l1_port         request port, hold, pass and kept registers, set mapping,
                   admission into m2, the m2 request register and the
                   exclusive read wait register
oc_l1_ctl          m2 go and park, the pushes into the miss, write, probe and
                   exclusive units, tag updates and the status outputs
oc_l1_tags         tag, valid and reserved bits and pseudo-LRU state of every set
oc_l1_lookup       m2 tag compare and the decision for each request kind
oc_l1_fill         MSHRs (``oc_l1_mshr``) and serve queue (``oc_l1_serve``)
oc_l1_wr           store buffer, write tracker and AXI write channels
oc_l1_excl         exclusive line read and sequence of a global atomic
oc_l1_park         park queue of global requests that m2 cannot complete
oc_l1_probe        probe reads of kept loads
oc_l1_bank         bank arbitration, fill yield and the array (``oc_smem_array``)
oc_l1_rsp          three-entry response queue and response port select
oc_l1_ar           read address arbiter and read data routing by ID
oc_l1_access       m3 and m4 registers and the row mapping of every array access
=================  ============================================================

The L1 pipeline has four stages: request and tag read (m1), lookup and
decision (m2), array access (m3) and response (m4). A request that waits reads
its tags again every cycle. The decisions for a load are, in order: a hit is
read; a line with an MSHR takes the load as another target (up to four, and
never in the cycle of that MSHR's last beat); a line with a reserved way or
an outstanding write, a set with every way reserved, or a full MSHR file
parks the load; any other load allocates an MSHR and reserves the pseudo-LRU
victim, or the lowest unreserved way when the victim is reserved.
A line becomes valid when the serve queue has read its last word group, and a
failed or invalidated fill releases its way invalid. An MSHR stops matching at
its last beat, and its index is reused after the serve queue has read its last
target.
Every line write sends all four W beats, with zero strobes on unused words.
Read addresses alternate between MSHRs and instruction refills.

The request ready is a flop. It is low while a one-entry hold register in
front of m2 is full. A request taken while m2 cannot take it goes into the hold register and enters
m2 when m2 moves, so the ready never depends on the m2 decision or on the
bank arbitration of the same cycle. While the held request waits for a park
slot (section 6.2.1), the ready rises once more and one further request is
taken into a pass register. If that request never parks (a shared pass, a
killed CTA's load, or a killed CTA's store while no store is parked, in m2 or
held and the store buffer and write tracker have room), it enters m2 ahead
of the held one. Any other request waits there in
order, and the ready stays low until the held request
has entered m2. When the hold register has a load line or
shared pass of a killed CTA and m2 waits with any other request that is not a
parked one, the two change places, so that the killed CTA's request waits
behind a live CTA's request for at most one cycle. A killed CTA's kept load
that waits in m2 for a probe slot changes places in the same way with a
killed CTA's request at the head of the kept register or in the hold
register, because only other killed CTAs' probe reads free the slot.

A second ready, the kept ready, is also a flop. It is set with the request
ready and while the two-entry kept register has a free entry, and the
load-store unit offers a request on it alone only for a killed CTA. Such a
request goes into the kept register, whose entries enter m2 in order. Two
entries let kept lines offered back to back enter m2 one a cycle, although
the ready cannot see the entry that leaves in the same cycle. A load line,
shared pass or exclusive access at the head enters m2 ahead of parked
re-entries and of the hold and pass registers, so a full park queue, a full
write tracker, live requests held in both registers or live entries woken in
the park queue never delay it.

A store must stay behind the live stores held in the hold and pass
registers, so a killed CTA's store is offered on the kept path only while a
third flop ready, the kept store ready, is set. It is set while both
entries of the kept register are empty, no store waits in the hold or pass
register, and either two park slots are free or no store is parked or in m2
and the store buffer and write tracker have room. A store taken on it
enters m2 at the next m2 move, passing the live loads held in front of it,
and holds the request ready low until then, so that no younger store passes
it and the write responses keep the order of the port. A killed CTA's store
that finds the kept store ready low waits before the port, never in the
kept register, so the kept register is never held for live work.

A load that misses while a write to its line is outstanding parks until the
write response. A store to a line with an MSHR or a pending serve parks until
the fill is done, and then updates the line if the fill installed it. A fill
answered with SLVERR or DECERR installs nothing and returns the error to
every target. A write answered with an error faults the storing CTA and
invalidates the line.

Stores reach AXI in the order of the request port. A store that must wait
parks, and every later store, of any line, parks behind the oldest parked
store (section 6.2.1). Ordinary writes share one AXI ID, so their B responses
return in port order too, and each is passed to the load-store unit in the
cycle after its B beat, as the in-order write tracker of the load-store unit
expects. Loads and shared passes still pass parked stores of other lines.

A killed CTA's loads are answered ahead of the serve order, so that a full
serve queue cannot hold its drain. The MSHRs keep the CTA of every target in
flops beside the target RAM, together with a bit per target that is set when
the target is read. A target whose CTA is killed and whose line has had its
last beat becomes a candidate, registered, in the next cycle. In the cycle
after that the lowest candidate takes the target RAM's read port from the
serve queue and is answered without data (zero words) and with the fill's
error, if any, so that an older bus error can still replace the record.
Killed targets leave one a cycle in this way, and the first is on the port
at most three cycles after the later of its kill and its last beat when the
port is free. The head of
the serve queue skips targets already read, and a line whose targets were
all answered in this way is read, installed and released as usual without a
response. A live target of the same line keeps its data and its place in the
serve order, and the install follows the rules above.

Responses of the pipeline (hits, shared passes and errors) normally yield to
served targets. When a killed CTA's access is in m3 or m4 or in the three-entry
response queue, the queue takes the port ahead of served targets until that
access has left, together with the responses queued before it. A served
response that was offered and refused keeps the port for one more cycle
first. A killed CTA's hit therefore leaves within a few cycles of m3 however
many lines wait to be served. A killed CTA's load never parks, and its store
parks only behind an older parked store or for write room (section 6.2.2).

The L1 unit test (test-l1) fills the serve queue with 64 lines of four
targets while the response port is held, with the target of a killed CTA in
the last slot of the last line. The port opens at the last R beat, and a hit
of another killed CTA enters behind the queue. The killed target must be
answered within four cycles of the last R beat and the hit within eight
cycles of its acceptance. These bounds are the L1's share of the drain bound
of the interface specification (section 5.2).

The MSHRs and the serve queue lose and duplicate no response. The L1 checker
asserts this in every simulation, and ``make formal-l1`` proves it with
SymbiYosys at the sizes in the following table, where targets come from two
CTAs, either of which can be killed at any cycle, and AXI timing, errors,
invalidates and the response port are free. The proof is a bounded model
check to depth 10, which holds one miss from allocation through a merge, a
kill before its read address and both beats to its last response. A cover
run reaches each case of the proof within the same depth, a killed target
answered without data and a line released with no target left among them.

=========================  =====
size                       proof
=========================  =====
MSHRs                      2
targets per line           2
beats per line             2
serve queue entries        2
line buffers               2
=========================  =====

The properties are the following: a miss takes a free MSHR and a merge an
open one with room; each MSHR sends one read address for its own line; every
R beat is taken once and written to its own way in order; a line is read whole
after its last beat and installed only when every beat was good and no
invalidate came between the miss and the install; each target is read once,
after its line or, for a killed CTA, after its last beat; a killed CTA's
target that was a candidate in the previous cycle is read, ahead of every
live target, in each cycle in which the response register is free; an MSHR
is released once its line and every target were read; every response
carries its target with the line's data or the fill's error, and with zero
data for a killed target; and a target that is owed waits in its MSHR or is
offered on the port.

6.2.1 Park queue
~~~~~~~~~~~~~~~~

A global request that m2 cannot complete does not hold m2. It moves into the
park queue, eight entries in flops, each holding the request, its set and the
condition it waits for, shown in the following table.
Shared passes never park, and the kinds that wait for a resource that frees
without other requests (m3, the exclusive reader, room in the store buffer of
an exclusive write) still wait in m2.

=========  ==============================================  =====================
Wait       Condition                                       Wake
=========  ==============================================  =====================
order      an older parked request of the same line, or    that request leaves
           for a store, any older parked store
line       four targets on the line's MSHR, a reserved     last beat, serve read
           way or pending serve on the line, every way of  or write response of
           the set reserved, an outstanding write to the   the entry's set, or
           line, a store to a line being filled, an        end of any exclusive
           exclusive sequence in progress on the line      sequence
MSHR       no free MSHR, or older misses wait for one      an MSHR is free and
                                                           the entry is the
                                                           oldest such miss
write      a store with the store buffer full or fewer     any write response or
           than two write tracker entries free (a killed   store buffer pop
           CTA's store: no entry free)
=========  ==============================================  =====================

Events are registered and compared with the set of each line-waiting entry, so
a request that parks in the cycle of an event is woken by it a cycle later.
The exclusive sequence of a global atomic holds its line from the exclusive
read to an EXOKAY or failed write response, a failed exclusive read, the
retry limit (``lc_l1_atom_retry_l``, counted as the load-store unit counts
it), or a kill of its CTA while neither its read nor its write is on AXI. A
retried exclusive read of the sequence and its exclusive write pass the
requests parked on the line. No load merges into an exclusive read.

A new request whose line has a parked entry parks behind it, and the entry
remembers every older entry of its line, so one line's entries re-enter in
order while other lines and shared passes go on. Woken entries re-enter m2
ahead of the hold register and the request port, the oldest first. Only a
killed CTA's request in the exclusive read wait register (section 6.2.2) or
in the kept, hold or pass register that m2 admits goes ahead of them, together with a live held request in front of a killed one
in the pass register, so live wake events never delay a killed CTA. The pick
is made both as if the entry in m2 stays and as if it completes, and the
outcome of m2 selects between the two, so the next entry of a line follows
its predecessor into m2 in the next cycle. A re-entering entry keeps its slot
until it completes, and parks again in that slot with its new condition, so
it never needs a free slot and never falls behind a younger entry of its
line.

A store entry also remembers every older parked store, of any line, and
re-enters only after they have left, so the parked stores re-enter in the
order they parked. A new store parks behind any parked store even when it
could complete, so the writes leave the L1 in port order.

While an MSHR is free and misses wait for one, only the oldest of them is
picked, and no other request allocates an MSHR until it has taken one. A
freed MSHR therefore goes to the oldest parked miss, which enters m2 in the
cycle after the MSHR frees and allocates it there.

A new global request enters m2 only while a slot is sure to be free for it,
counting the request already in m2. While the queue is full, new requests
wait in the hold register and the request port, never in m2, so parked
entries can always re-enter. Shared passes and a killed CTA's loads and
exclusive reads enter regardless. A killed CTA's store enters without a slot
only while no store is parked or in m2 and the store buffer and write
tracker have room, which only m2 takes, because it would otherwise park.

6.2.2 Kill, probe reads and kept stores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The L1 applies the kill rule of the containment section with
``lc_l1_kill_l``, ``lc_l1_rec_l`` and ``oc_rec_kept`` on the request's
sub-core, warp slot and sequence. A killed CTA's load or exclusive access
never parks. Its store parks when it comes from the port while an older
store is parked, and then waits for that store like a live one, or when no
write tracker entry or store buffer room is free, so that m2 stays free for
other killed CTAs. At the kill its parked loads and exclusive reads, and its
parked stores with no older store parked, leave the queue through m2, ahead
of every live entry and in age order, and no new request enters m2 until
they have left. A parked store that waits for write room leaves only once a
tracker entry is free or a write response or buffer pop has woken it. Each
then takes the path of the following table.

===============  =============================================================
Request          Path at m2
===============  =============================================================
kept load, hit   read and answered, its write-back suppressed upstream
kept load, miss  probe read, answered with zero data and the read's error code
other load       answered at once without data and without error, so the
                 load-store unit releases its load-table entry
store            a hit updates the line, any other store is written to AXI
                 without updating the L1, and a pending fill of its line
                 installs nothing. With no tracker entry or buffer room it
                 parks for one
exclusive read   behind a store of its own CTA to the line, deferred to the
                 wait register; otherwise sent once the exclusive reader is
                 free, past other CTAs' fills, writes and parked requests of
                 its line. A hit invalidates the line, and a pending fill of
                 the line installs nothing
===============  =============================================================

A probe read is one AXI line read on ``OC_AXI_ID_PROBE``. Its beats are
accepted and discarded, and only the response code (SLVERR or DECERR as for a
fill) returns to the load's target, so the kept load never waits for an MSHR
that live misses hold. Probe reads share the ID and return in order, tracked
by an eight-entry FIFO in flops. A kept load waits in m2 while the FIFO is
full, which only probe responses end, and gives m2 to any other killed CTA's
request in the kept or hold register meanwhile (section 6.2). The read address arbiter
serves the exclusive read first, then probe reads, then misses. Probe answers
take the response port ahead of served targets and the response queue.

The last free entry of the 16-entry write tracker is kept for a killed CTA's
store, so with no older store parked it is written at once and never waits
for a live store's write response. Once killed CTAs' stores hold that entry
too, a further killed store parks for write room instead of holding m2.

A killed CTA's store behind an older parked store of a live CTA waits for
that store, because the load-store unit matches write responses to its
stores in port order. In the worst case the older store waits for a fill of
its line, so the killed store is written only after that fill's read
latency, the serve of the line's targets, and the older store's own
re-entry and write. An older store that parked for room in the write
tracker holds the killed store until the oldest outstanding write response.
Later stores of the killed CTA wait behind it in the same way, and its
write responses return after those of the older stores. This wait ends in
the killed store's own write, and it is the only place where a killed CTA
still waits on live work in the L1.

A killed CTA's store or exclusive read, or any exclusive write, sent past a
fill marks every busy MSHR of its line not to install, and a serve read of
its set in the same cycle installs nothing, because the mark lands a cycle
later. The killed CTA's write may then be seen by a live CTA's earlier load
of the line, which the interface leaves free across CTAs.

A killed CTA's kept atomic must read the words of its own CTA's older stores
to the line, because it writes them back. Its exclusive read is therefore
deferred in m2 while a store of its CTA to the line is in the hold, pass or
kept register, is parked, or has its write outstanding. The write tracker
holds the CTA of every write for this. A deferred exclusive read moves into
a one-entry wait register beside m2, so m2 goes on with other requests, and
re-enters m2 ahead of every other request after the next write response of
its CTA to the line, or after any write response in the cycle of the
deferral, which m2 decided without. It waits only for its own CTA's writes,
and it still passes other CTAs' requests of the line. One register is
enough, because the load-store unit sends the next exclusive read only after
the answer to the last. A store of the killed CTA that is younger than the
atomic waits in the load-store unit until the atomic's lanes have their
results, so the exclusive write lands first. The killed CTA's loads are not
ordered against its own stores and atomics, because their data are
discarded at write-back and a bus error on them is recorded by sequence
number, so their order changes nothing that can be seen.

``oc_l1_park_chk`` asserts the following in every simulation: no parked
request is lost or duplicated, a slot fills only when free and only while
the queue is not full, a re-entering request is the one that parked and
keeps its slot, a live entry re-enters only with no older entry of its line
and a leaving entry only with no older leaving entry of its line, a store
re-enters only with no older parked store, a killed CTA's load or exclusive
access never parks and its store parks only from the port behind a parked
store or for write room, a probe is
sent only for a kept load, every probe read returns exactly one response to
its own target after its last beat with the read's error and zero data, and
a killed CTA's parked loads and exclusive reads, and its parked stores with
no older store parked, leave within 24 cycles in which m2 moves. ``oc_l1_order_chk``
asserts that every store taken by the port is written to AXI, answered by B
and answered to the load-store unit in port order. ``make formal-l1``
proves the park queue's properties with a two-entry queue, four lines over
two sets, two CTAs, free m2 outcomes (a live request waits in m2 at most one
cycle at a time, and a new store behind a parked store parks), free wake
events and kills at any cycle, to depth 14, with a
leave bound of six cycles, and a cover run reaches a full
queue, an entry parking behind its line, a re-park and a leaving entry within
the same depth. The MSHR proof includes stores written past a fill.

The unit test cases of the following table cover the park queue and the kill
rule. Their figures are printed by test-l1 in split 1 of the 128 KB array.

============================  ==================================================  ==========================
Case                          Stimulus                                            Figure
============================  ==================================================  ==========================
same line behind a full       ST1, LD and ST2 to one line, seven loads to other   no hang, queue full for
queue (PR3)                   lines, every MSHR held at 600 cycles                555 to 584 cycles
five lines of one set (PR5)   five loads to one set, nothing else in flight       drained in about 150
                                                                                  cycles
more misses than MSHRs (PR6)  96 lines of four targets at 256 cycles              R acceptance 100%, R busy
                                                                                  96.7% from first to last
                                                                                  beat
hits under misses (SR12)      a hit every four cycles while another CTA holds     hits answered in 4 cycles
                              every MSHR and a fifth target waits                 on average and at most
kill with a full queue        a kept and a dropped load wait behind eight         dropped load answered 5
                              parked live misses when their CTA is killed         cycles after the kill,
                                                                                  kept load 1 cycle after
                                                                                  its probe's last beat
kept load and store past a    kept load and store to a line that a live CTA       kept load answered 1
fill (PR2)                    fills, every MSHR held at 600 cycles                cycle after its probe's
                                                                                  last beat, kept store's
                                                                                  response 29 cycles after
                                                                                  the kill
kept store beside a full      15 live stores, the live share of the write         kept store written 3
write tracker                 tracker, wait 1,000 cycles for their write          cycles after the kill
                              responses when another CTA is killed
kept store behind a parked    as above with a 16th live store, which parks for    kept store written 4
store                         tracker room                                        cycles after the parked
                                                                                  store, 950 after the kill
killed loads beside           seven loads park on a set whose ways four live      answered at most 5 cycles
re-entries                    fills reserve, and re-enter at each write response  after acceptance, beside
                              of a live CTA's stores to the set, while killed     371 re-entries
                              loads come between the stores
kept store past held loads    every MSHR held at 600 cycles, the park queue full  kept store written 10
                              and live loads in the hold and pass registers,      cycles after the kill
                              when a killed CTA sends kept loads and a kept
                              store
kept exclusive read past a    every MSHR held at 600 cycles, one on line X with   answered 28 cycles after
fill                          four targets and a fifth load of X parked, when a   the kill, with the fill
                              killed CTA sends a kept exclusive read of X         still out
exclusive write after a live  a live load of line X between an atomic's           the later load returns the
load                          exclusive read and its exclusive write, which is    written words in all
                              answered EXOKAY, then a live load of X. Run for a   three
                              live atomic, for a kept atomic of a killed CTA
                              with the load's fill installed before the write,
                              and with the fill still out
kept atomic after its own     a killed CTA's kept store to X, then its kept       exclusive read sent 3
store                         exclusive read of X, writes answered after 400      cycles after the store's
                              cycles; again with every MSHR held, a live store    write response in both,
                              parked on a fill and the park queue full, so the    returning the stored
                              kept store waits in the pass register               words
killed store beside a full    15 live and one killed store hold all 16 tracker    kept hit answered 4
tracker                       entries at 1,000 cycles, a second killed CTA's      cycles after acceptance
                              store, a live store and a third killed CTA's kept
                              hit follow
kept hit beside a waiting     every MSHR held at 600 cycles, the park queue full  kept hit answered 6
killed store                  and two live stores in the hold and pass            cycles after it was
                              registers, when one killed CTA's store and another  offered, the killed
                              killed CTA's kept hit are offered                   store still waiting
kept lines back to back       as above with live misses in the hold and pass      taken in 16 cycles
                              registers, then 16 kept hits of a killed CTA
kept hit beside a probe wait  as above, a killed CTA's nine kept misses fill the  kept hit answered 6
                              probe FIFO at 600 cycles and the ninth waits in     cycles after it was
                              m2, then another killed CTA's kept hit              offered
============================  ==================================================  ==========================

7 Launch and containment
========================

7.1 Admission and start
-----------------------

The launch unit parses each descriptor, applies the admission checks of the
interface specification, and allocates a CTA slot, warp slots, register
granules and a shared-memory range. It writes zeros into every register row
and shared-memory row of the new CTA, broadcasts the CTA's configuration to
the units that keep per-CTA state, and then starts each warp with its PC, live
mask, granule map and epoch.

Each sub-core has a setup engine that takes a warp slot, then the slot's
granules one at a time, and writes the eight rows of each granule through the
write-back port. The shared-memory range is zeroed through the L1 zero port
at the same time. Admission waits for both before it broadcasts the
configuration. A CTA that takes all 64 granules of a sub-core therefore
spends at least 512 cycles in setup.

The CTA is in SETUP, and can be killed, from the cycle after it takes its
CTA slot until its last warp has started. From the cycle after its kill
level rises in SETUP, each setup engine stops before its next slot or
granule, or once the row at its port has been accepted, the shared-memory
zeroing stops in the same way, and no further warp starts. Each warp slot
counts the granules it holds, so the release returns exactly those. The
configuration is still broadcast, which clears the CTA's barriers, and the
CTA then enters RUN and drains as in section 7.3.

A row whose zeroing was cut short still holds an earlier CTA's data. The
killed CTA never reads it, because zeroing is cut short only when none of
its warps has started, and then none starts. The next CTA that is given the
row zeroes it in its own setup, because every admission zeroes all the rows
it allocates and starts no warp before that is done.

The top module of the unit (``oc_launch``) holds only its parts and their
connections. Beside the parts named in this section, ``oc_launch_member``
decodes which warp slots each CTA slot owns, and ``oc_launch_sources``
gathers the fault sources for the containment unit in their fixed order
(sub-cores, load-store unit, barrier mismatches, barrier timeout).

7.2 Barriers
------------

Each CTA slot has eight named barriers in ``oc_launch_barrier``. A barrier
holds an open bit, the encoded count of its phase and the sum of the lanes
that have arrived. Arrivals from the sub-cores are registered, and the
arrivals of one cycle are taken one at a time, lowest sub-core first, in the
order that the interface specification gives (section 8). When the sum
reaches the count (the CTA's thread count for a count of 0), the phase closes
and the next arrival at the barrier opens a new phase with its own count.
An arrival whose count differs from the open phase, or that takes the sum
above the count, is a barrier-count mismatch. Its record names that
arrival's warp, the barrier keeps the state that the arrivals before it left,
and the later arrivals at the barrier in the same cycle are ignored, because
the CTA is being killed.
The mismatch report is registered in the barrier unit and reaches the
containment unit one cycle after the arrival stage.

The order is resolved within the arrival stage. For each arrival, the lane
sums from every earlier arrival of the cycle at the same barrier, and from
the phase open in the table, are formed in parallel and compared with the
arrival's count. Only the choice of the phase start then runs through the
arrivals, as a short chain of selects on those compare results. The serial
order therefore lengthens the path of the stage by that chain and by no
adder. The last arrival at a barrier that is taken writes the table.

The stage starts from flops. In the capture cycle each arrival's target (its
count, or the CTA's thread count for a count of 0) is looked up, and its
barrier's table entry is read with the admission clears and the table writes
of the arrival stage in that cycle forwarded. The stage then compares
against these registered copies instead of the table.

The release stage keeps two bits per warp beside its waiting bit, set from
the arrivals of the previous cycle. The first marks a warp that arrived in
that cycle, and the second marks one whose phase closed in that cycle. A
phase that was open before the cycle in which it closes releases every
waiting warp of its barrier that did not arrive in that cycle. A warp that
did arrive then is released only by its own closed bit. Every release takes
effect in the cycle after the close. A warp that arrives in the same cycle
as a phase closes is therefore released with that phase when it comes
before the closing arrival in the order, and otherwise waits in the next
phase.

Warps of a CTA start over several cycles, and the CTA enters RUN only after
the last one has started. Arrivals and waiting warps therefore count from the
start of setup, so a warp that reaches BAR before its last sibling has
started is never lost. Admission clears every barrier of the CTA slot before
the first warp starts, so a CTA never inherits the arrival counts of the CTA
that held the slot before it, even when that one was killed with warps
waiting.

A kill releases every waiting warp of the CTA in the cycle in which the CTA's
kill level rises, and later arrivals of the CTA are ignored. The released
warps issue nothing more, because fetch and issue have stopped for them.

The watchdog keeps an idle count per CTA. It counts while a warp of the CTA
waits and is cleared by every arrival of the CTA. When it reaches the
BAR_WATCHDOG limit, the CTA faults with BAR_TIMEOUT, naming the lowest waiting
warp with the PC and lanes of its arrival.

The arrival stage is the cycle after an arrival is presented on the port, and
the arriving warp waits from the cycle after that. The count is cleared in
each arrival stage that holds an arrival of the CTA, so the CTA expires
BAR_WATCHDOG + 2 cycles after its last arrival was presented. In the cycle
after the expiry the lowest waiting warp of the CTA is picked for the record,
and the timeout is dropped when every waiting warp of the CTA is released in
that cycle. When another warp still waits, the record names the lowest warp
that waited in that cycle, even if its own barrier has just closed. The arrival that closes the barrier in the expiry cycle
(presented BAR_WATCHDOG + 1 cycles after the previous arrival of the CTA)
therefore wins, and the CTA goes on. A later arrival loses, and an arrival in
the expiry cycle that leaves a warp waiting does not stop the timeout. A kill
that lands by the pick cycle drops the timeout as well, and a kill that reaches
the containment unit before the timeout keeps its own record.

7.3 Kill and drain
------------------

The first fault of a CTA kills it. Fetch and issue stop for its warps at once,
and their I-buffer entries are dropped, none of which is older than the
recorded fault (section 3.3). The collector units are not cleared, so every
instruction that already issued is dispatched, including one of the recorded
warp that is older than the recorded fault and whose own check can still
replace the record (section 4). An instruction that already issued and is
not a memory instruction runs to completion. A memory instruction
that the L1 has not accepted is dropped in the load-store unit (section 6.1),
so it does not wait there behind other CTAs' accesses. A global atomic stops
before its next exclusive read or write, and a request that the L1 has not
taken is withdrawn. An exclusive access already sent is answered and its
response taken, and the remaining lanes then return without data, also on a
line whose write was answered EXOKAY. A killed CTA's global atomic that waits
for the sequencer does not wait for another CTA's exclusive sequence. In the
queue it returns its lanes without data as soon as its marker has entered.
In the coalescer its marker enters the stream alone, and its lanes are then
aborted like those of a killed load. A global atomic of the recorded warp
that is older than the recorded fault is the exception. The sequencer and
its queue test it against the record as the arbiter, the AGU and the
coalescer do, and it keeps its place and runs its exclusive sequence to the
end, because a bus error or an ATOMIC fault of it replaces the record. Only
its lane results are returned without data. No
MSHR is cancelled and no response is dropped, so a live CTA that shares an
MSHR with a killed one is served as usual. The L1 answers the killed CTA's
loads and hits ahead of other responses (section 6.2), so the lines that
wait in the serve queue do not lengthen its drain. A fault of the recorded warp that is older in program order,
by the per-warp sequence number, replaces the record until the drain ends.

The drain ends when none of the CTA's warps has a pending write, an
outstanding operand read or a memory counter above zero. The warps, registers
and shared memory are then freed. The CTA slot waits until its record has
been queued and its completion accepted into the completion queue, so a slow
reader holds slots and never execution resources. Every warp slot carries an
epoch that increments when the slot is freed, and write-back drops results
with a stale epoch.

The release engine takes one finished CTA at a time. It returns the
shared-memory range when it starts, and then frees one warp slot per cycle in
every sub-core, each with its register granules. A CTA whose fullest sub-core
holds n of its warps is therefore released n + 2 cycles after its drain ends,
unless other finished CTAs are ahead of it. The drain bound of the interface
specification (section 5.2) is checked at the top level by ``oc_drain_chk``,
which times each killed CTA from its last AXI response to the free of its
last warp slot. It counts a CTA's warp slots from their allocation, so the
slots of a CTA killed in admission are counted although their warps never
started. The launch unit test times the launch unit's share, from the
last cycle in which a warp of the CTA is busy.

7.4 Cache maintenance
---------------------

Software can invalidate both caches through CTRL.INVALIDATE. Admission stops
until both caches report that every line is invalid and that no fill started
before the request can install a line. Fills in flight still serve the loads
waiting for them.

8 Reset
=======

Reset clears every valid bit, counter, queue pointer and state machine. RAM
contents are not cleared, because registers and shared memory are zeroed at
admission and cache lines are invalid after reset. No port transfers while
the block is in reset. The descriptor and APB ports and the AXI
``rready`` and ``bready`` outputs are opened by flops one cycle after the
internal reset ends, so the reset net drives flop reset pins only and never
a ready output.
