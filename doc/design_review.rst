==============================
Ocotea-SM Design Review
==============================

1 Findings
==========

The plan was reviewed by reviewers who had no part in it, working concrete
cases through it. Each finding in the following table was checked against
the plan and the plan was fixed. The last column names the test or run that
covers the case, or says that none exists yet. A top-level test named here
may still be a known failure (see the known-issues list).

===== ======== ============================================ ============================================ ========================================
ID    Severity Failing case                                 Fix                                          Covered by
===== ======== ============================================ ============================================ ========================================
DR1   high     Ready bits set only at I-buffer write: a     Ready holds the scoreboard term only,        test-issue (dependent pairs, all
               dependent pair of one warp issues back to    recomputed every cycle; the issuing entry's  collectors busy); formal-issue; top-
               back and reads the old value; a warp that    destination is checked against the other     dep_pair
               waited for a collector or a barrier never    entry in the same cycle; barrier, fence and
               becomes ready.                               collector terms are separate.
DR2   high     A load's collector dispatches before an      Load-store collectors dispatch in issue      test-collect (dispatch order); test-lsu
               older store's, or a barrier releases while a order; the memory pipeline is entered in     (in-order entry); top-st_ld_same and
               store waits in its collector.                order; barrier arrival and fence wait for    top-bar_neighbour
                                                            entry of earlier memory instructions.
DR3   high     A store to a line with a pending fill misses The store waits until the fill is done, then make model (both Murphi models); test-l1
               the reserved way; the fill later installs    looks the tag up again and updates the line. (store behind a pending fill); top-
               old data.                                                                                 ld_st_ld
DR4   high     Two-cycle fetch runs past a branch and the   One fetch in flight per warp; no instruction test-icache (fetch checks and checker);
               wrong-path instruction issues.               is returned past a control instruction or a  top-bra_ibuf
                                                            reconvergence point.
DR5   medium   Write-after-read through the collectors: a   No issue while an older instruction of the   test-issue (store then overwrite); top-
               younger instruction overwrites a store's     warp has operand reads outstanding.          st_overwrite
               data register before the store reads it.
DR6   high     A kill cancels an unsent fill that a live    No MSHR is cancelled by a kill: every issued make model (kill in the message model);
               CTA merged into.                             request completes (microarchitecture 7.3).   MSHR proof does not exist yet
DR7   medium   The error record follows detection time, not Per-warp sequence numbers; an older fault of test-launch (record replacement); top-
               program order.                               the recorded warp replaces the record; any   faults
                                                            warp's first fault is accepted.
DR8   medium   L1 set mapping fixed for the full array maps Sets, index and slice select derive from the test-l1 (all splits, both array sizes)
               fills into shared rows in the pnr array.     array size; tags keep every bit above the
                                                            low index bits.
DR9   medium   A global atomic against a slave without an   OKAY to the exclusive read faults the CTA;   top-atomic_noexcl; fails while global
               exclusive monitor retries for ever.          retries stop at a programmable limit.        atomics are not built (known issue K1)
DR10  high     One instruction per fetch and one tag lookup Two instructions per 32-byte sector, shared  test-icache (loop throughput with an
               per cycle feed only about 57% FP32 busy.     row reads, per-port tags, two decoders.      issue stand-in); top-fma_loop
DR11  high     Four targets per line reading a row each     Serve queue with a one-row buffer; MSHR      test-l1 (64 misses, four targets per
               exceed the bank bandwidth on fills.          freed at the last beat; fills first; rready  line); top-vadd. The acceptance rate
                                                            drops only while the serve queue is full.    misses the stated figure (known issue
                                                                                                         K5)
DR12  medium   A 32-lane same-address shared atomic after a A killed CTA's shared atomic passes are      test-lsu (atomic killed); test-launch
               kill, or a slow completion reader, holds     abandoned; only the CTA slot waits for the   (completion stream held, record queue
               execution resources.                         record and completion queues.                full); the drain bound is not measured
                                                                                                         yet
===== ======== ============================================ ============================================ ========================================

2 Second review
===============

A second reading of the plan found the cases in the following table. Each is
entered with the rule that now holds and the test that shows it.

===== ======== ============================================ ============================================ ========================================
ID    Severity Failing case                                 Fix                                          Covered by
===== ======== ============================================ ============================================ ========================================
SR1   high     Neither cache is invalidated when memory     CTRL.INVALIDATE invalidates both caches      test-icache (invalidate in traffic);
               changes between launches, so a new CTA runs  before the next admission; fills in flight   test-l1 (invalidate); test-launch (CTRL
               an old kernel on old data.                   install nothing.                             invalidate); no top-level test yet
SR2   high     A load in flight at EXIT: the slot is        EXIT issues only when the warp's loads and   test-issue (EXIT waits for the
               reused, then a late DECERR kills the next    stores have completed, so a warp never       counters); no top-level test yet
               tenant, or the fault is lost.                retires with memory in flight.
SR3   high     Eight compute-only warps fill the active set The starvation bound also applies to ready   test-issue (eight looping warps and a
               and lock another CTA out for ever.           pending warps, which then replace a member   ninth)
                                                            of the active set.
SR4   high     A store waiting for a failed or cancelled    The wait ends when the line's MSHR and serve make model; test-l1 (failed fill with a
               fill blocks all memory traffic.              entry are gone, whatever the outcome; the    store and a load waiting)
                                                            tag is then looked up again.
SR5   medium   The kill drops an older instruction whose    A kill stops fetch and issue only; issued    top-faults (early DECERR before a later
               fault should be recorded.                    instructions finish their checks and AXI     illegal encoding)
                                                            accesses.
SR6   high     A store rejected by memory stays visible in  A write error invalidates the line in the    test-l1 (rejected write, then load); no
               the L1 to the next CTA.                      L1, and a fill in flight for it installs     top-level test yet
                                                            nothing.
===== ======== ============================================ ============================================ ========================================
