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

3 Two-stage issue and double line buffer
========================================

The issue stage was split into select and issue, and the L1 serve path was
given a second line buffer. Both changes were reviewed in the same way, with
an event registered in one cycle taken to reach the ready flops at the end of
the next. The cases in the following table were found. The last column names
the test or run that must cover each case. Whether those tests already contain
the case was not checked.

===== ======== ============================================ ============================================ ========================================
ID    Severity Failing case                                 Fix                                          Covered by
===== ======== ============================================ ============================================ ========================================
SR7   high     FMA R1 then FMA R2 = R1 in one warp. The     A warp picked in one cycle is not picked in  test-issue (pairs picked one and two
               second is held in the cycle after the first  the next two, so every event of the pick is  cycles apart, register and predicate,
               pick and is picked one cycle later, before   in its ready flops first. No rate is lost,   store then overwrite, LDG then EXIT);
               the allocation of R1 reaches its ready bit.  because the operand reads of the first pick  formal-issue; top-dep_pair
               ISETP P0 then @P0 BRA fails the same way.    keep the warp waiting longer.
               The exception also lets IADD R4 follow a
               store of R4 whose reads are outstanding, and
               EXIT follow LDG on counters that still read
               zero.
SR8   high     LDG R1 is alone in the I-buffer. Its         The events applied in a cycle also update an test-issue (I-buffer write in the issue
               successor IADD R3 = R1 + R4 is written in    entry written at the end of the cycle        cycle of a producer); formal-issue
               the cycle LDG issues, with a ready bit       before, so with the SR7 hold the entry is
               formed from a scoreboard that does not yet   correct before it can be picked.
               hold R1, and is picked on it one cycle
               later.
SR9   high     One FP32 collector unit is free. Warp A is   Select keeps a free count per class, lowered test-issue (last unit of a class raced,
               picked, and warp B is picked one cycle later by its own pick in the cycle of the pick and free and pick in one cycle);
               on the availability bit, which has not yet   raised by the registered free. A free and a  formal-issue
               seen the grant. B reaches issue with no      pick in one cycle leave it unchanged.
               unit. A free and a grant of one class in the
               same cycle can also lose the free.
SR10  high     Every R beat writes 8 of the 32 banks with   The row is read by quarters, each in a cycle test-l1 (64 misses, four targets per
               priority, so the one-cycle row read into a   when no beat writes it, in two cycles per    line, latency 256, interleaved R,
               line buffer waits until rready drops. Four   line. A quarter deferred twice takes         acceptance counted); top-vadd
               beat cycles and one read cycle per line give priority and the beat waits one cycle in a
               about 80% R acceptance against the stated    beat register.
               figure of about 98%.
SR11  medium   Four targets per line at full R use the      Served targets and hits have separate        test-l1 (full R with one hit per line,
               single load return in every cycle. Each hit  returns into the load table, and the load    acceptance counted)
               takes a cycle from the serve, so one hit per queue of each sub-core takes two entries a
               line lowers R acceptance to 80%.             cycle.
SR12  medium   A fifth load to a missing line finds four    Targets are chained through the load table,  test-l1 (five and eight targets on one
               targets and waits in m2, holding every later so an MSHR takes any number of them. A line  line, then requests to other lines)
               request of every sub-core for up to about    is served in one cycle per target.
               260 cycles.
SR13  medium   A killed and a live CTA share an MSHR. The   A kill marks its targets dead in the MSHRs,  test-l1 (kill with a full serve queue);
               line waits in the serve queue behind 20      the serve queue and the line buffers, and    test-launch (drain with dead targets
               four-target lines, so the dead target        clears its load counters. A dead target      queued); the drain bound is not measured
               leaves, and the drain ends, about 80 cycles  keeps its load-table entry until it is       yet
               after the last beat.                         served, and the epoch drops its data. A
                                                            split change also waits for an empty serve
                                                            queue.
SR14  medium   In the pnr array with split 1, macro 0 of    Bank access is granted per quarter of banks, test-l1 (pnr array, splits 1 and 3, LDS
               each bank holds the shared rows and one L1   and a pass or hit replays the quarters it    and hit during a fill stream);
               slice. A stream of 32 lines of that slice    missed like a bank conflict. A pass deferred top-smem_stride under fill traffic in
               writes it in every cycle for 128 cycles, and twice takes its banks and the beat waits one the pnr configuration
               a conflict-free LDS waits throughout with    cycle in a beat register.
               every request behind it. A 32-bank hit to
               the slice being filled waits the same way in
               both arrays.
SR15  high     Warps G and S both stream independent MUFU   The starvation count runs while the head     test-issue (two warps streaming SFU
               instructions, and G is older. When the SFU   entry waits only for the scheduler, the SR7  instructions, the younger issues within
               collector unit frees, both become ready in   hold or a collector unit, and is cleared     the bound)
               the same cycle and G wins. S then loses its  only when the warp issues.
               ready bit with the class availability, so a
               count of cycles ready restarts and S never
               reaches the starvation bound.
===== ======== ============================================ ============================================ ========================================
