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
               CTA merged into.                             request completes (microarchitecture 7.3).   formal-l1 (MSHR proof, kill and merge)
DR7   medium   The error record follows detection time, not Per-warp sequence numbers; an older fault of test-launch (record replacement); top-
               program order.                               the recorded warp replaces the record; any   faults
                                                            warp's first fault is accepted.
DR8   medium   L1 set mapping fixed for the full array maps Sets, index and slice select derive from the test-l1 (all splits, both array sizes)
               fills into shared rows in the pnr array.     array size; tags keep every bit above the
                                                            low index bits.
DR9   medium   A global atomic against a slave without an   OKAY to the exclusive read faults the CTA;   test-lsu (no monitor, retries past the
               exclusive monitor retries for ever.          retries stop at a programmable limit.        limit); top-atomic_noexcl (K16)
DR10  high     One instruction per fetch and one tag lookup Two instructions per 32-byte sector, shared  test-icache (loop throughput with an
               per cycle feed only about 57% FP32 busy.     row reads, per-port tags, two decoders.      issue stand-in); top-fma_loop
DR11  high     Four targets per line reading a row each     Serve queue with a one-row buffer; MSHR      test-l1-rate (64 misses, four targets
               exceed the bank bandwidth on fills.          freed at the last beat; fills first; rready  per line, latency 256); top-vadd. The
                                                            drops only while the serve queue is full.    pnr array misses the figure in one
                                                                                                         split (known issue K5)
DR12  medium   A 32-lane same-address shared atomic after a A killed CTA's shared atomic passes are      test-lsu (atomic killed); test-launch
               kill, or a slow completion reader, holds     abandoned; only the CTA slot waits for the   (completion stream held, record queue
               execution resources.                         record and completion queues.                full); top-kill_held, top-kill_inflight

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
               an old kernel on old data.                   install nothing.                             invalidate); top-inval_relaunch
SR2   high     A load in flight at EXIT: the slot is        EXIT issues only when the warp's loads and   test-issue (EXIT waits for the
               reused, then a late DECERR kills the next    stores have completed, so a warp never       counters); top-exit_decerr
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
SR6   high     A store rejected by memory stays visible in  A write error invalidates the line in the    test-l1 (rejected write, then load);
               the L1 to the next CTA.                      L1, and a fill in flight for it installs     top-st_slverr_l1
                                                            nothing.
===== ======== ============================================ ============================================ ========================================

3 Two-stage issue and double line buffer
========================================

The issue stage was split into select and issue, and the L1 serve path was
given a second line buffer. Both changes were reviewed before their RTL was
written, with an event registered in one cycle taken to reach the ready flops
at the end of the next. The cases in the following table were found. The fix
column gives what was built, and the last column the test or run that covers
the case, or says that none does yet.

===== ======== ============================================ ============================================ ========================================
ID    Severity Failing case                                 Fix                                          Covered by
===== ======== ============================================ ============================================ ========================================
SR7   high     FMA R1 then FMA R2 = R1 in one warp. The     A warp picked in one cycle cannot be picked  test-issue (case 8: producer and
               second is held in the cycle after the first  in the next two, because its ready flop is   consumer at distances 1 to 8, register,
               pick and is picked one cycle later, before   cleared while it is in the issue stage.      predicate, SEL, branch, store then
               the allocation of R1 reaches its ready bit.  Every event of the pick is in the flops      overwrite, LD then EXIT, full
               ISETP P0 then @P0 BRA fails the same way, as before the next pick.                        scoreboard); a_pick_spacing; formal-
               do IADD R4 after a store of R4 whose reads                                                issue-scoreboard with its WAR assertion;
               are outstanding and EXIT after LDG.                                                       top-dep_pair
SR8   high     LDG R1 is alone in the I-buffer. Its         The ready flop is formed again every cycle   test-issue (case 8 with random fetch
               successor IADD R3 = R1 + R4 is written in    from the scoreboard, so an entry written     timing); formal-issue-scoreboard
               the cycle LDG issues, with a ready bit       during its producer's issue is checked
               formed from a scoreboard that does not yet   against that allocation before it can be
               hold R1, and is picked on it one cycle       picked.
               later.
SR9   high     One FP32 collector unit is free. Warp A is   Select keeps a credit per collector class,   test-issue (case 8, no pick refused;
               picked, and warp B is picked one cycle later taken at the pick and restored from the      case 3 with every unit taken);
               on the availability bit, which has not yet   collector's registered count of units freed. a_class_in_flight; test-collect; top-
               seen the grant. B reaches issue with no      A dropped pick returns its credit a cycle    fma_loop
               unit. A free and a grant of one class in the later.
               same cycle can also lose the free.
SR10  high     Every R beat writes 8 of the 32 banks with   The serve read takes every word group of its test-l1-rate (64 misses, four targets
               priority, so a one-cycle row read into a     line that the fill beat of the cycle leaves  per line, latency 256, acceptance
               line buffer waits until rready drops, and R  free. After a reader has lost two cycles in  counted; the pnr array misses the figure
               acceptance falls to about 80% against the    a row to fills, rready is held low for one   in one split, known issue K5); top-vadd
               stated figure of about 98%.                  cycle.
SR11  medium   Four targets per line at full R use the      Not built. Served targets and hits still     test-l1 (cost only: one hit per line
               single load return in every cycle. Each hit  share one return.                            beside 64 lines of four targets gives R
               takes a cycle from the serve, so one hit per                                              acceptance of 98.0% to 98.8%, known issue
               line lowers R acceptance to 80%.                                                          K14)
SR12  medium   A fifth load to a missing line finds four    Built with the park queue (section 4). The   top-hits_under_misses; test-l1 (hits
               targets and waits in m2, holding every later fifth load waits in the queue, and later     under misses: hits answered in 4 cycles
               request of every sub-core for up to about    requests to other lines and shared passes go at most beside a waiting fifth target)
               260 cycles.                                  on. An MSHR still takes four targets.
SR13  medium   A killed and a live CTA share an MSHR. The   Each MSHR target keeps its CTA. Once its     test-l1 (killed target answered 3 cycles
               line waits in the serve queue behind many    line has its last beat, a killed CTA's       after the last R beat behind 255 queued
               four-target lines, so the dead target        target is answered ahead of the serve order, targets, killed hit after 4 cycles);
               leaves, and the drain ends, long after the   without data and with the fill's error. A    formal-l1; top-l1_kill_queue
               last beat.                                   killed CTA's hits take the response port
                                                            ahead of served targets.
SR14  medium   In the pnr array with split 1, macro 0 of    Partly built. The yield of SR10 bounds the   test-l1 (hits and full shared passes
               each bank holds the shared rows and one L1   wait of m3 to two cycles lost in a row. Per- during a one-slice fill stream; a full
               slice. A stream of fills to that slice       quarter grants were not built.               shared read answered in 14 cycles at
               blocks a conflict-free LDS, and every                                                     most against 4 idle, known issue K14);
               request behind it, for the whole stream.                                                  the L1 checker's bound
SR15  high     Warps G and S both stream MUFU instructions, The starvation count restarts when a warp    test-issue (three older SFU warps that
               and G is older. When the SFU collector unit  issues, not when it is picked or loses its   all starve and a younger one);
               frees, G wins, S loses its ready bit with    ready bit. Starving warps take turns in      top-sfu_starve, three older warps and a
               the class availability, and a count of       round-robin order, and the warp holding the  younger one streaming SFU instructions
               cycles ready restarts, so S never reaches    turn is granted whenever it can issue,
               the starvation bound.                        because older warps that share the busy
                                                            class can all pass the bound between their
                                                            own issues.
===== ======== ============================================ ============================================ ========================================

4 Park queue and probe reads
============================

The L1 gained a park queue for global requests that the lookup cannot
complete, and the kept loads of a killed CTA gained probe reads. The change
was reviewed before its RTL was written by a reviewer who had no part in it
and who read only the requirements and the plan. The cases in the following
table were found, and the plan was fixed. The last column names the test or
run that covers each case, or says that none does yet.

===== ======== ============================================ ============================================ ========================================
ID    Severity Failing case                                 Fix                                          Covered by
===== ======== ============================================ ============================================ ========================================
PR1   high     Warp 0 of CTA K has an out-of-window LD      Every kill step drops only the other warps   top-kept_older_load
               waiting in a collector unit, and the next    and the recorded warp's instructions younger
               instruction has an illegal encoding and      than the recorded fault. Kept instructions
               kills K. The kill drops the LD before its    go on with their write-back suppressed.
               check, so the record names the illegal
               encoding, not the older load of the model.
PR2   high     A kept LD parks while a live CTA holds all   A killed CTA's loads and stores never park,  top-kept_line_fill; make model (pipeline
               64 MSHRs with 1,000-cycle latency, and K is  and its parked entries leave the queue at    model, the kill rules); test-l1 (kept
               killed with nothing on AXI. The LD leaves    the kill. A kept load that misses sends a    load and kept store to a line that a live
               only when the live misses end. A kept store  probe read on ID 65. A store is written at   CTA fills, every MSHR held)
               parks behind a live fill of its line in the  once and marks a pending fill of its line
               same way.                                    not to install.
PR3   high     ST1 [X], LD [X], ST2 [X] with seven other    While the queue is full, new requests wait   make model (pipeline model fails its
               lines parked on a full MSHR file. The LD     in front of m2, never in it. A re-entering   slot property when a new request enters
               fills the queue, ST2 waits behind it in m2,  entry keeps its slot until it completes.     m2 without a slot); top-kill_park_full;
               and the LD can never re-enter. The SM hangs.                                              test-l1 (same-line request behind a full
                                                                                                         park queue)
PR4   high     ATOM.ADD [X] then ST [X],7. The store parks  An exclusive sequence on the line, from the  top-atom_st_ld; make model (pipeline
               on the exclusive read, wakes at its last     exclusive read to the final EXOKAY or fault, model fails when a store does not wait
               beat and writes before the exclusive write,  is a wait condition and its end a wake       for the exclusive sequence)
               so X ends as 6 or 8. A later load merges     event. No load merges into an exclusive
               into the exclusive read and returns the old  read.
               value.
PR5   high     Lines A to D reserve all four ways of set s  The serve of a line, which releases its      make model (pipeline model fails its
               and a load of line E parks. The MSHRs free   reserved way, wakes the entries that wait in progress property when a miss waiting
               first and E parks again, and the ways are    its set.                                     for a way wakes at the last beat);
               released when their lines are served, which                                               test-l1 (five lines of one set, nothing
               is not one of E's wake events. E never                                                    else in flight)
               wakes.
PR6   medium   Wake and re-entry add about two cycles       A released MSHR goes to the oldest waiting   test-l1 (more line misses than MSHRs, R
               between a last beat and the next read        miss, which allocates it in the cycle after  acceptance printed); test-l1-rate (R
               address, so 64 misses at 256 cycles of       the release.                                 acceptance, known issue K5)
               latency reach about 97% of the read
               bandwidth instead of about 98%.
===== ======== ============================================ ============================================ ========================================

5 Containment behind other work
===============================

The cases in the following table were found by top-level cases, directed and
random, and by reading the design, after the park queue and the kept
register were built. Each is a killed CTA that waited for work not its
own, or a kept access that left its warp's program order. The fix column
gives what was built, and the last column the tests that cover the case. A
top-level test named here may still be a known failure.

===== ======== ============================================ ============================================ ========================================
ID    Severity Failing case                                 Fix                                          Covered by
===== ======== ============================================ ============================================ ========================================
CR1   high     CTA K loops on a hit of one line. A live     A killed CTA's load line, shared pass or     top-kill_port_live_hold and its
               CTA's 75 misses at 2,000 cycles take every   beat without access in the stage before the  inference and pnr cases; the
               MSHR and fill the park queue and the hold    port register goes on the kept ready past a  top-kill_behind_port and
               and pass registers, and its last line waits  held port register or retires there, and a   top-kill_behind_store_line cases;
               in the load-store unit's port register. K is kept line that this stage cannot take waits  test-lsu (killed and kept beats behind
               killed through KILL_TAG, and its next load   in a side register beside it.                held live loads); the stream bound of
               line waits one stage before the port for the                                              oc_lsu_kill_chk
               live ready. K is released 1,692 cycles after
               the kill. Shared passes wait in the same
               place, and behind a live store line that
               waits for another CTA's atomic.
CR2   high     72 misses at 2,000 cycles take every MSHR    A killed CTA's store is offered on the kept  top-kill_behind_kept_store and its
               and fill the park queue, and two live stores path only on a third flop ready, the kept    shared, line and pnr cases; test-l1
               wait in the hold and pass registers for a    store ready, which is set only while the     (kept hit beside a waiting killed store,
               park slot. A killed CTA's store in the       store can enter m2 at once, and otherwise    killed store beside a full tracker)
               one-entry kept register waits for them, and  waits in the port register for its own
               another killed CTA's kept hit waits for the  write. A killed store without write room
               kept register. That CTA is released 1,448    parks instead of holding m2.
               cycles after its fault.
CR3   high     A killed CTA's kept load of 32 lines misses. A kept load that waits in m2 for a probe     test-l1 (kept hit beside a probe wait);
               Its first eight probe reads, answered after  entry changes places with a killed CTA's     top-kill_behind_probe_fifo_hit, a known
               2,000 cycles, fill the probe FIFO, and its   request at the head of the kept register or  failure
               ninth line waits in m2. Another killed CTA's in the hold register. The hit of the case
               kept hit behind it waits for those probe     still waits in the load-store unit's kept
               reads, which are not its own, and that CTA   engine behind the first CTA's kept lines
               is released 1,642 cycles after its fault.    (known issue K49).
CR4   medium   Two kept loads of 20 hit lines each are      The kept register has two entries, and the   test-l1 (16 kept hits back to back,
               offered one line a cycle while the live      kept ready is set while the second is free,  taken in 16 cycles);
               ready is low. The one-entry kept register,   so kept lines enter m2 one a cycle.          top-rand_long_inference_4016 (62 cycles)
               whose ready is a flop, takes a line every
               other cycle, and the CTA drains in 65 cycles
               (rand_long_inference_4016).
CR5   high     A warp stores to its own words, runs         A killed CTA's exclusive read waits in a     top-atom_after_store and its inference
               ATOM.ADD on them and then faults on an       register beside m2 while a store of its CTA  and pnr cases; test-l1 (kept atomic
               illegal word, with writes answered after 8   to the line is in the L1 or unanswered, and  after its own store); make model
               to 400 cycles. The kept exclusive read is    re-enters m2 after that CTA's write response (pipeline model, kept atomic)
               sent before the store's write response, the  of the line. It still passes other CTAs'
               store's write lands after the exclusive      requests of the line.
               write, and the atomic's update is lost.
CR6   high     A one-warp CTA runs ATOM.G0.ADD in a loop    The marker of a dropped global atomic in the top-kill_behind_port_atomic (12 cycles)
               beside the held live line of CR1 and is      stage before the port register retires there
               killed through KILL_TAG while its next       while the port register holds a request that
               marker waits in the stage before the port    waits, and enters its queue entry, which
               register. The dropped atomic's queue entry   then returns the lanes without an access. A
               returns its lanes only after the marker has  kept atomic's marker keeps its place.
               left, and the CTA is released 1,667 cycles
               after the kill.
===== ======== ============================================ ============================================ ========================================
