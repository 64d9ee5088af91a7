==================================
Ocotea-SM Verification Plan
==================================

1 Approach
==========

The block has one transaction-level reference model, an instruction-level
SIMT simulator in C++ (``dv/model``), with an assembler for the instruction
set's assembly language (``dv/asm``). The model and the top-level tests are
written from the specification, without reading the RTL bodies. Where the
model and the design disagree, the specification decides which one is fixed.

A top-level test is a run file in ``dv/tests/cases`` with its kernels. The
model turns it into the testbench's inputs (memory image, descriptors, error
ranges, compared regions) and the expected completions, error records and
memory image. The testbench (``dv/tb``) drives the block with an AXI4 memory
model that has random latency per transaction, random backpressure on every
channel, read responses reordered and interleaved across IDs, an exclusive
monitor that can be switched off, SLVERR or DECERR by address range, and
exclusive writes failed on purpose (the first N to a given line are answered
OKAY). A descriptor driver inserts random gaps, the completion monitor drops
``tready`` at random or holds it low over a window, and a cycle watchdog fails
a test that hangs. Error records are read through APB while the test runs, at
a set pace, so a slow reader can keep the record queue full. A run file can
also place host actions between descriptors (wait for the earlier CTAs, write
memory, invalidate the caches), write KILL_TAG at a given cycle, and assert
``rst_n`` at a given cycle. At the end the testbench reads the remaining
records and the counters and dumps the compared regions, and
``dv/model/oc_compare.py`` checks them.

The hardest units have their own testbenches: the FP32/INT32 lanes, the
variant unit and the SFU against vectors from softfloatpy and NumPy, the
instruction cache and fetch, decode and scoreboard and SIMT stack, the
operand collector and write-back, the load-store unit, the L1, and the launch
unit. Every testbench runs on Verilator with assertions on, fixed seeds and
random initial state.

2 Make targets
==============

The targets that CI runs are listed in the following table.

=============== ================================================================
Target          Content
=============== ================================================================
lint            Verilator -Wall and slang on both builds, waivers in
                ``rtl/oc_lint.vlt`` with their reasons
elab            Yosys reads both builds and fails on a latch, a combinational
                loop, an undriven or a multiply driven net
test            every unit test (``test-*``) and every top-level case
                (``top-*``), with the tally of passed and failed tests
=============== ================================================================

``make mutants`` runs the 30 rows of ``dv/mutants/mutants.tsv``, each applied
to a copy and run against its unit test (doc/mutants.rst). ``make formal``
runs the SymbiYosys proofs, ``make long`` the mixed-tenant cases listed in
``dv/tests/long_cases.txt``, ``make rand`` random kernels beyond the committed
seeds, ``make model`` the Murphi models of the L1 protocol, and ``make
synth`` and ``make pnr`` the ASAP7 flow. These run outside CI.

The top-level testbench is built once per configuration (full compute, full
inference and pnr compute), beside the unit tests, and the top-level cases
start when the three binaries exist. Verilator's C++ goes through ccache, so
a mutant build compiles only the files that its one-line fault changes. The
random kernels of the ``rand_`` cases come from ``dv/model/oc_rand_kernel.py``
with the seed and options in their run files. CI runs three seeds per
configuration, one more with global atomics and one with deep divergence.

CI runs lint and elab beside make test. The times measured on this
project's 8-core machine are given in the following table. The machine was
also running a mutant run with three mutants at a time, so the figures are
upper bounds. The run on two cores has not been measured.

=============== ================================================================
Step            Wall time, 8 cores
=============== ================================================================
lint            384 s, in ``bash .ci/run`` on a fresh clone, beside make test
elab            919 s, in the same run
test            1,334 s for ``make test`` in the working tree with a cold
                testbench build (653 s of it for the three binaries), while
                the two mixed-tenant cases now in ``make long`` (about 650 s
                each) were still part of it. The fresh-clone run had not
                finished when this table was written.
mutants         1,351 s for ``make mutants`` with three mutants at a time and
                no baseline run, outside CI
=============== ================================================================

3 Fault causes at the top level
===============================

Every cause of the interface specification's cause table has a top-level
case, listed in the following table. In each case the faulting CTA runs
beside a clean CTA whose memory image is compared, and its record must match
the model. The specification does not define the warp, PC and lanes of a
KILLED record, so only its tag and cause are compared.

============= ============================================================
Cause         Cases
============= ============================================================
ILLEGAL       cause_decode, faults, tenant_mix_1 to 3
REG_RANGE     cause_decode, faults, tenant_mix_1 to 3
PC_RANGE      cause_decode, faults, tenant_mix_1 to 3
ADDR_RANGE    cause_access, faults, tenant_mix_1 to 3; global atomic:
              gatom_access
MISALIGNED    cause_access, faults, tenant_mix_1 to 3; global atomic:
              gatom_access
PERMISSION    cause_access, faults, tenant_mix_1 to 3; global atomic to a
              read-only, a write-only and a closed window: gatom_access
SLVERR        data read, write: cause_bus_data, bus_ld_lines, bus_st_lines;
              refill: cause_bus_refill; store to a line valid in the L1:
              st_slverr_l1; exclusive read and exclusive write of a global
              atomic: gatom_buserr; all three: tenant_mix_1 to 3
DECERR        data read, write: cause_bus_data, bus_ld_lines; refill:
              cause_bus_refill; load in flight at EXIT: exit_decerr;
              exclusive read and exclusive write of a global atomic:
              gatom_buserr; all three: tenant_mix_1 to 3
BAR_MISMATCH  cause_barrier, bar_rules, faults, tenant_mix_1 to 3
BAR_TIMEOUT   cause_barrier, bar_timeout, bar_rules, tenant_mix_1 to 3
STACK_OVF     stack_ovf, faults, tenant_mix_3
KILLED        cause_kill, kill_inflight, kill_held, kill_barrier, reset_kill,
              tenant_mix_1 to 3
ATOMIC        no exclusive monitor: atomic_noexcl, tenant_mix_3; exclusive
              writes failed once more than ATOM_RETRY allows:
              gatom_retry_limit
REJ_LENGTH    cause_reject, desc_reject, tenant_mix_1 to 3
REJ_FIELD     cause_reject, desc_reject, tenant_mix_1 to 3
REJ_CAPACITY  cause_reject, desc_reject, tenant_mix_1 to 3
============= ============================================================

The mixed-tenant cases come from ``gen_random_mix.py --tenants`` on fixed
seeds and are committed with their kernels. Each sends clean random-mix CTAs
and faulting CTAs of every cause back to back in random order, all with the
same array split, under random AXI latency, reordering and backpressure, with
the completion stream held over a window and one record read every 1,500
cycles. tenant_mix_3 adds STACK_OVF and ATOMIC, which fault differently once
stack spill and global atomics are built.

4 Drain after a kill
====================

The launch unit's drain checker prints ``drain max N cycles`` at the end of a
simulation, the longest time from a killed CTA's last outstanding AXI
response to the release of its warps, registers and shared memory.
``oc_run_case.py`` prints the figure and fails a case whose drain exceeds 64
cycles, or that kills a CTA (any FAULT completion) and prints no figure.

The checker follows every L1 request of a CTA until its answer. A load is
pending from its acceptance by the L1 until the L1 returns its data, and a
store line until its B on ID 0, in store order. The exclusive read and write
of a global atomic are kept apart, because they use ID 64 and are answered on
the L1's atomic response ports. Each is pending until that answer, and its
RLAST or B counts as a response of the atomic's CTA. The count starts again
at the kill and at every counted response. At the release the checker
asserts that nothing of the CTA is pending and that the drain is within 64
cycles. It also asserts that no exclusive response arrives without an
exclusive access pending. A failure message names the event that started the
count, what was still pending, and the cycles of the CTA's last L1 request,
last L1 answer, last memory event to the scoreboard, last load data to the
write-back, last memory instruction into the load-store unit, last barrier
arrival and release, last busy warp and first warp release.

The slow cases are the following:

* kill_inflight, kills that land on loads, stores, instruction refills and
  32-lane shared atomics in flight, at four times;
* kill_held, a kill while the completion stream is held and the record queue
  holds 16 records;
* kill_barrier, kills that land on warps waiting at a barrier, one beside a
  spinning warp and one with every warp waiting and the watchdog off.

5 Reset in traffic
==================

A reset case asserts ``rst_n`` at a set cycle. The testbench resets its AXI
memory with the block, checks that no port transfers while the block is in
reset and for the two edges that the synchronizer takes, then sends a
descriptor beat and an APB read of ID in the first cycle after the internal
reset ends. The CTAs before the reset are not compared. A line that one of
them may have stored to is not defined after the reset, so it is left out of
the compare, and so is every value loaded from it. The CTAs after the reset
must match the model, and their inputs are written by the host after the
reset where the case checks that no cache line survived it. The cases are
reset_loads, reset_stores, reset_refill, reset_kill (a reset six cycles after
a kill, while the killed CTA drains) and reset_apb (a reset in the access
phase of an APB read).

The launch unit test test-launch-reset asserts the reset inside a descriptor
and inside an APB write, in its setup or its access phase, while a CTA runs.
Both ports offer transfers through the reset. In the cycle in which the reset
ends the stream offers its next beat and an APB access starts its setup phase.
The test checks that nothing is taken during the reset, that the beat is taken
in the second cycle and the access completes without a wait state, and that
the cut write has no effect. The stream either starts a whole descriptor,
which must complete, or sends the rest of the cut one, which must be rejected
with REJ_LENGTH under the tag of its first beat.

6 Cover points
==============

The cover points are listed in the following table with the test that hits
each. A point without a test says so.

==================================================== ==============================
Cover point                                          Test
==================================================== ==============================
every opcode of both builds                          test-issue, int_ops, fp32_ops,
                                                     fp16x2, fp64, idp4a, sfu
every illegal-encoding class of isa 2.4              test-issue, faults
every fault cause                                    faults, bar_rules, bar_timeout,
                                                     stack_ovf, atomic_noexcl,
                                                     bus_ld_lines, bus_st_lines
every descriptor rejection                           desc_reject, desc_reject_pnr
divergence, nested, looped, EXIT inside divergence   branches, div_loop, div_paths,
                                                     exit_div
stack at eight entries and overflow                  div_paths, stack_ovf
barrier by a partial warp                            bar_partial
same-warp store then load, global and shared         st_ld_same
store, barrier, load by another warp                 bar_neighbour
write-after-read through the collectors              st_overwrite
back-to-back dependent pair, register and predicate  dep_pair
branch with an empty I-buffer                        bra_ibuf
load miss, store, load on one line                   ld_st_ld
64 reads in flight                                   vadd
conflict-free and stride-2 shared access             smem_stride
32 lanes atomic on one shared word                   atomics
32 lanes atomic on one global word                   atomics, gatom_retry
global atomic retried below and at ATOM_RETRY        gatom_retry
global atomic past ATOM_RETRY, one or two lines      gatom_retry_limit
launch that waits for registers                      regs_full
registers and shared memory zero at start            zero_init
reset in traffic, access in the first cycle after    reset_loads, reset_stores,
                                                     reset_refill, reset_kill,
                                                     reset_apb, test-launch-reset
kill while a spill is in flight                      not yet: spill not built
APB kill                                             cause_kill, kill_inflight,
                                                     kill_held, kill_barrier
cache invalidate between launches                    inval_relaunch
load in flight at EXIT, late DECERR, slot reused     exit_decerr
store rejected on a line valid in the L1             st_slverr_l1
ALU results flooding one register bank               bank_flood
mixed tenants under random AXI timing                tenant_mix_1 to 3
all L1 splits in both configurations                 test-l1
FP32/INT32 results for one bank in every cycle       test-writeback
while SFU, variant, load and zeroing writes wait
==================================================== ==============================

7 Targets measured
==================

The figures that tests measure are listed in the following table.

====================================== ============ ==================================
Figure                                 Target       Measured by
====================================== ============ ==================================
FP32 lane occupancy, dependent FMA,    >= 90%       top-fma_loop, counter FP32_BUSY
8 warps per sub-core                                over the issue window
AXI reads in flight                    64           top-vadd, AXI memory model
shared access passes                   1 and 2      test-lsu
drain after kill                       64 cycles    every case that kills a CTA, from
                                                    the drain checker's figure
====================================== ============ ==================================

8 Proofs
========

8.1 SIMT stack
--------------

``make formal-issue-simt`` checks the SIMT stack with SymbiYosys at a reduced
size, with groups of two entries instead of four. The stack keeps two groups
on chip, so four entries are on chip, and the local-memory layout, the spill
and fill rules and the overflow rule are those of the interface
specification (stack region) at that size. The sizes are listed in the
following table.

=========================== =====
Size                        Proof
=========================== =====
entries per group           2
on-chip entries, top incl.  4
stack region per warp       1 group (16 bytes)
entries per warp in all     6
warp slots                  2
PC bits that can be set     2
=========================== =====

The harness drives the stack as issue does: an operation only for a live warp
that is not busy, EXIT only for active lanes, and no split that would exceed
the stack, which issue faults with STACK_OVF. Kills, barrier releases and new
warps in free slots come at any time. A local-memory model accepts each
request after any delay, keeps the words that a spill wrote, and answers a
fill after any delay with those words or with a bus error. The harness keeps a
reference stack of the mask, PC, reconvergence PC and parent of every stack
position. The proof reads a model of the register-file macro that keeps the
four rows that this size addresses and fails on any other row.

The properties are the following, checked in every cycle of the bound:

* the children of a split are disjoint and their union is the parent;
* a split stores the old top and the not-taken child with the masks of the
  branch rules, and the kept child that runs first becomes the top;
* every stored position lies inside its parent and apart from its siblings,
  and the top lies inside the live lanes, inside its parent and apart from
  its siblings;
* the on-chip entries plus the spilled entries equal the reference depth;
* a pop returns the entry of the reference position, less the exited lanes,
  also when the entry came back from the region;
* a fill writes back exactly the entries of the reference positions that
  were spilled;
* no pop reads a level that is out in the region or before its fill has been
  written;
* every spill and fill is one group inside its own warp's region;
* the overflow output is asserted for a diverging branch exactly when the
  branch would exceed the stack;
* after a fill answered with a bus error the warp writes nothing, pops
  nothing and stays busy until it is killed.

The properties that need no reference stack are also written as concurrent
SVA in the SIMT stack checker, which runs in the unit test and at the top
level at the shipped size: the split masks and stored entries, pops only
from on-chip levels, a spill or fill inside its region, a fill that returns
what was spilled, the overflow rule and the hold after a fill error. The
reference-stack properties are written only in the harness, and in
simulation the unit test compares the active mask and the next PC with its
own stack model instead.

The tasks of the target are listed in the following table, with the warps
that the harness sets up and the lanes that can be active. The times were
taken with ``make formal-issue-simt``, which runs the four tasks two at a
time, on the project's 8-core machine while it carried other runs.

========== ===== ===== ===== ===== ================================= =========
Task       Warps Lanes Mode  Depth Result                            Wall time
========== ===== ===== ===== ===== ================================= =========
deep       1     3     BMC   21    no assertion fails in steps 0     80 s
                                   to 20
reach      1     3     cover 21    spill, fill, pop of the filled    32 s
                                   entry and fill bus error reached
pair       2     4     BMC   14    no assertion fails in steps 0     39 s
                                   to 13
pair_reach 2     4     cover 14    spill and overflow reached        7 s
========== ===== ===== ===== ===== ================================= =========

A cover run fails unless every one of its cover points is reached. The pop of
a filled entry is first reached in step 20, after the spill in step 8 and the
fill in step 18, so the deep task holds every step of that path. An overflow
needs three nested splits and so four lanes, which only the pair size has. The
pair task checks two warps that share the spill engine and the single fill
buffer, to a depth that holds a spill and the pops after it but not a fill.
The whole target took 82 s. In an earlier run of the deep and reach sizes,
with a load average above 30 on the machine, the deep check reached step 20
after 230 s and the reach run reached the pop of the filled entry after 403 s.
