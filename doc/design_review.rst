==============================
Ocotea-SM Design Review
==============================

1 Findings
==========

The plan was reviewed by reviewers who had no part in it, working concrete
cases through it. Each finding in the following table was checked against
the plan and the plan was fixed. The last column names the test or run that
covers the case, or says that none exists yet.

===== ======== ============================================ ============================================ ========================================
ID    Severity Failing case                                 Fix                                          Covered by
===== ======== ============================================ ============================================ ========================================
DR1   high     Ready bits set only at I-buffer write: a     Ready holds the scoreboard term only,        test-issue (scoreboard random sequence);
               dependent pair of one warp issues back to    recomputed every cycle; the issuing entry's  formal-issue; top test dep_pair
               back and reads the old value; a warp that    destination is checked against the other
               waited for a collector or a barrier never    entry in the same cycle; barrier, fence and
               becomes ready.                               collector terms are separate.
DR2   high     A load's collector dispatches before an      Load-store collectors dispatch in issue      test-collect (dispatch order); top tests
               older store's, or a barrier releases while   order; the memory pipeline is entered in     st_ld_same_warp and st_bar_ld
               a store waits in its collector.              order; barrier arrival and fence wait for
                                                            entry of earlier memory instructions.
DR3   high     A store to a line with a pending fill        The store waits until the fill is done,      dv/protocol models; test-l1
               misses the reserved way; the fill later      then updates the line.                       (store behind a pending fill); top test
               installs old data.                                                                        ld_st_ld_line
DR4   high     Two-cycle fetch runs past a branch and the   One fetch in flight per warp; no             test-icache fetch checks; top test
               wrong-path instruction issues.               instruction is returned past a control       branch_empty_ibuf
                                                            instruction or a reconvergence point.
DR5   medium   Write-after-read through the collectors: a   No issue while an older instruction of the   test-issue; top test store_overwrite
               younger instruction overwrites a store's     warp has operand reads outstanding.
               data register before the store reads it.
DR6   high     A kill cancels an unsent fill that a live    No MSHR is cancelled by a kill: every        test-l1 (kill with merged targets);
               CTA merged into.                             issued request completes (section 7.3 of     MSHR proof not written yet
                                                            the microarchitecture).
DR7   medium   The error record follows detection time,     Per-warp sequence numbers; an older fault    test-launch (record replacement); top
               not program order.                           of the recorded warp replaces the record;    test fault_order
                                                            any warp's first fault is accepted.
DR8   medium   L1 set mapping fixed for the full array      Sets, index and slice select derive from     test-l1 (all splits, both sizes)
               maps fills into shared rows in the pnr       the array size; tags keep every bit above
               array.                                       the low index bits.
DR9   medium   A global atomic against a slave without an   OKAY to the exclusive read faults the CTA;   no test: global atomics not built
               exclusive monitor retries for ever.          retries stop at a programmable limit.
DR10  high     One instruction per fetch and one tag        Two instructions per 32-byte sector, shared  top test fma_occupancy
               lookup per cycle feed only about 57% FP32    row reads, per-port tags, two decoders.
               busy.
DR11  high     Four targets per line reading a row each     Serve queue with a one-row buffer; MSHR      test-l1 (64 misses, four targets per
               exceed the bank bandwidth on fills.          freed at the last beat; fills first;         line); top test vector_add
                                                            rready drops only while the serve queue
                                                            is full.
DR12  medium   A 32-lane same-address shared atomic after   A killed CTA's shared atomic passes are      no test: shared atomics and kill not
               a kill, or a slow completion reader, holds   abandoned; only the CTA slot waits for the   yet covered
               execution resources.                         record and completion queues.
===== ======== ============================================ ============================================ ========================================

2 Second review
===============

A second reading of the plan found the cases in the following table. Each is
entered with the rule that now holds and the test that shows it.

===== ======== ============================================ ============================================ ========================================
ID    Severity Failing case                                 Fix                                          Covered by
===== ======== ============================================ ============================================ ========================================
SR1   high     Neither cache is invalidated when memory     CTRL.INVALIDATE invalidates both caches      test-icache (invalidate); top test
               changes between launches, so a new CTA       before the next admission; fills in flight   invalidate_relaunch
               runs an old kernel on old data.              install nothing.
SR2   high     A load in flight at EXIT: the slot is        EXIT issues only when the warp's load and    top test exit_load_in_flight
               reused, then a late DECERR kills the next    store counters are zero, so a warp never
               tenant, or the fault is lost.                retires with memory in flight.
SR3   high     Eight compute-only warps fill the active     The starvation bound also applies to ready   test-issue (scheduler starvation)
               set and lock another CTA out for ever.       pending warps, which then replace a member
                                                            of the active set.
SR4   high     A store waiting for a failed or cancelled    The wait ends when the line's MSHR and serve dv/protocol models; test-l1 (failed
               fill blocks all memory traffic.              entry are gone, whatever the outcome; the    fill with a store waiting)
                                                            tag is then looked up again.
SR5   medium   The kill drops an older instruction whose    A kill stops fetch and issue only; issued    top test fault_order
               fault should be recorded.                    instructions finish their checks and AXI
                                                            accesses.
SR6   high     A store rejected by memory stays visible in  A write error invalidates the line in the    test-l1 (write error); top test
               the L1 to the next CTA.                      L1, and a fill in flight for it installs     store_slverr_then_load
                                                            nothing.
===== ======== ============================================ ============================================ ========================================
