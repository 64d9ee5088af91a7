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
``tready`` at random, and a cycle watchdog fails a test that hangs. At the end
the testbench reads the error records and counters through APB and dumps the
compared regions, and ``dv/model/oc_compare.py`` checks them.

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

``make formal`` runs the SymbiYosys proofs, ``make model`` the Murphi models of
the L1 protocol, and ``make synth`` and ``make pnr`` the ASAP7 flow. None of
these run in CI yet.

3 Cover points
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
reset in traffic, access in the first cycle after    not yet: no reset case
kill while a spill is in flight                      not yet: spill not built
APB kill                                             not yet
cache invalidate between launches                    not yet at top level
all L1 splits in both configurations                 test-l1
FP32/INT32 results for one bank in every cycle       test-writeback
while SFU, variant, load and zeroing writes wait
==================================================== ==============================

4 Targets measured
==================

The figures that tests measure are listed in the following table.

====================================== ============ ==================================
Figure                                 Target       Measured by
====================================== ============ ==================================
FP32 lane occupancy, dependent FMA,    >= 90%       top-fma_loop, counter FP32_BUSY
8 warps per sub-core                                over the issue window
AXI reads in flight                    64           top-vadd, AXI memory model
shared access passes                   1 and 2      test-lsu
drain after kill                       64 cycles    not measured yet
====================================== ============ ==================================
