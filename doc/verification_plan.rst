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
monitor that can be switched off, and SLVERR or DECERR by address range. A
descriptor driver inserts random gaps, the completion monitor drops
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
ADDR_RANGE    cause_access, faults, tenant_mix_1 to 3
MISALIGNED    cause_access, faults, tenant_mix_1 to 3
PERMISSION    cause_access, faults, tenant_mix_1 to 3
SLVERR        data read, write: cause_bus_data, bus_ld_lines, bus_st_lines;
              refill: cause_bus_refill; store to a line valid in the L1:
              st_slverr_l1; all three: tenant_mix_1 to 3
DECERR        data read, write: cause_bus_data, bus_ld_lines; refill:
              cause_bus_refill; load in flight at EXIT: exit_decerr; all
              three: tenant_mix_1 to 3
BAR_MISMATCH  cause_barrier, bar_rules, faults, tenant_mix_1 to 3
BAR_TIMEOUT   cause_barrier, bar_timeout, bar_rules, tenant_mix_1 to 3
STACK_OVF     stack_ovf, faults, tenant_mix_3
KILLED        cause_kill, kill_inflight, kill_held, kill_barrier, reset_kill,
              tenant_mix_1 to 3
ATOMIC        atomic_noexcl, tenant_mix_3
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
cycles, or that kills a CTA (any FAULT completion) and prints no figure. The
slow cases are the following:

* kill_inflight, kills that land on loads, stores, instruction refills and
  32-lane shared atomics in flight, at four times;
* kill_held, a kill while the completion stream is held and the record queue
  holds 16 records;
* kill_barrier, kills that land on warps waiting at a barrier, one beside a
  spinning warp and one with every warp waiting and the watchdog off;
* l1_kill_queue, a CTA that faults while its loads are merged as fourth
  targets into a live CTA's 64 line misses, at 400 to 500 cycles of latency.

The L1 unit test times the L1's share alone: a killed CTA's target in the
last slot of the last of 64 four-target lines in the serve queue, and a
killed CTA's hit behind them (microarchitecture specification, section 6.2).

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
launch that waits for registers                      regs_full
registers and shared memory zero at start            zero_init
reset in traffic, access in the first cycle after    reset_loads, reset_stores,
                                                     reset_refill, reset_kill,
                                                     reset_apb
kill while a spill is in flight                      not yet: spill not built
APB kill                                             cause_kill, kill_inflight,
                                                     kill_held, kill_barrier
cache invalidate between launches                    inval_relaunch
load in flight at EXIT, late DECERR, slot reused     exit_decerr
store rejected on a line valid in the L1             st_slverr_l1
ALU results flooding one register bank               bank_flood
mixed tenants under random AXI timing                tenant_mix_1 to 3
all L1 splits in both configurations                 test-l1
killed target behind a full serve queue, killed hit  test-l1, l1_kill_queue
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
