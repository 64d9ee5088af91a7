==============================
Ocotea-SM Known Issues
==============================

1 Open issues
=============

The issues known in the current design are listed in the following table,
each with its reason. Tests that fail because of an issue are named in
``dv/known_failures.txt`` and reported by ``make test`` as known failures, so
they do not fail CI. Numbers of issues that were closed are not reused.

===== ======================================== ======================================================================
No.   Issue                                    Reason
===== ======================================== ======================================================================
K3    Units miss 400 MHz after synthesis       Worst slack at 2.5 ns, slow corner, before placement and after pre-
      or have no figure since their last       placement buffering (make -C syn synth TOP=unit). oc_issue at commit
      change.                                  2e6afac has +423 ps buffered (-316 ps at commit 2741e01), after its
                                               picked warp's terms were registered at select and the stack's split
                                               write was delayed a cycle. oc_launch_barrier has +153 ps buffered
                                               with its mismatch report registered (-65 ps before), below the 300
                                               ps margin. Its arrival order was taken off the CTA state and kill
                                               inputs at commit 22eba10, which has not been synthesized. oc_lsu has
                                               no figure since the kill drop and the global-atomic queue, because
                                               its full-size run was still in technology mapping.
                                               oc_variant (compute) has +338 ps buffered after its request
                                               register, and oc_alu +421 ps. doc/timing.rst has every unit. The
                                               netlist of the reduced configuration (make -C syn synth TOP=oc_sm
                                               RUN=pnr, commit 0985092) has -1,144 ps before and -1,480 ps after
                                               pre-placement buffering at WC. Its worst path, about 3.57 ns, runs
                                               from the read pointer of the load-store unit's write-tracking queue
                                               through the L1's response, serve and bank logic and back through the
                                               load-store unit's request, coalescer, AGU and arbiter into its return
                                               queue, so it crosses unit boundaries that the per-unit runs do not
                                               see. It was read from the timing report and not analyzed further.
K4    make pnr has finished for six units      The layout configuration synthesizes to 1,799,342 cells, 45 times the
      only, make synth does not finish on the  size that the flow routes, so make pnr runs it unit by unit (Ocotea-SM
      whole block, and the netlist of the      Synthesis and Timing, section 6). make -C syn pnr-unit passes for
      reduced configuration has not been       lsu_event, launch_smem, launch_intake, l1_excl, fetch and icache:
      simulated.                               routed, no router violation, no negative setup or hold slack at WC and
                                               BC (worst hold +0.8 ps at BC, icache). The second attempt of rf_bank
                                               was stopped in global routing with overflow left, and the second
                                               attempt of launch_alloc and the other 28 units of the list were not
                                               started. oc_dispatch has 48,086 cells and neither a size parameter nor
                                               a submodule, so it has no layout run. The input delays start at the
                                               clock pin of a register of the unit, and the skew between that
                                               register and the others is not modelled. The minimum output delay of 0
                                               ps from the ideal edge does not check the 50 ps after the clock that
                                               the receiving unit's minimum input delay assumes. make synth on oc_sm
                                               (compute) does not finish on the project's machine. The latest attempt
                                               was stopped before ABC mapping after 2 h 3 min, at 10.12 GB peak
                                               resident and 12.76 GB virtual memory, so the units' own synthesis
                                               figures stand for the whole block (about 4.9 million cells, Ocotea-SM
                                               Synthesis and Timing, section 4.3). The reduced configuration
                                               synthesizes in 2 h 58 min (3.78 GB peak, 2 h 20 min of it in ABC) to
                                               1,799,342 cells and 282,805 um2. Its slow-corner timing report had not
                                               finished. make gls has passed on unit netlists only: gls-top with the
                                               oc_fetch netlist inside the RTL (rand_pnr_1 matches the model) and
                                               gls-reset of oc_variant. On the reduced configuration's netlist
                                               gls-top was not run, because its Verilator build needs about 26 GB and
                                               830 MB of C++ at the rate measured per cell, and gls-reset on it was
                                               stopped in its Icarus compile after 5.5 min at 13.2 GB, with less than
                                               1 GB of the machine left (about 23 GB expected).
K5    The L1 accepts 97.7% of R beats on the   test-l1-rate (64 lines, four targets each, latency 256) gives 98.0% to
      64 KB array in one split.                99.6% on the 128 KB array and 98.8%, 97.7% and 98.4% for splits 1 to 3
                                               on the 64 KB array with seed 1, against the architecture's figure of
                                               about 98%. The misses are the cycles in which rready is held low so
                                               that a serve read refused by fills can proceed. The 64 KB array has
                                               two quarters per macro, so more serve reads are refused.
                                               Hits beside the fill stream cost up to 0.8 points more (known issue
                                               K14).
K6    Admission is serial.                     Register granules are allocated and zeroed one at a time per sub-core,
                                               so a 1,024-thread CTA with 64 registers takes about 600 cycles to
                                               start.
K8    In the pnr configuration the load-       Each sub-core has its own return credits and return queue, and a killed
      return path's share of a drain has no    CTA's return never waits for the buffer read port (microarchitecture
      bound below 64 cycles.                   specification, section 6.1.1). Such a return waits only for returns of
                                               its own sub-core that are picked ahead of it, and each of those holds
                                               one of the sub-core's credits. This gives at most 23 cycles in the full
                                               configuration, with 16 live and 4 killed-instruction credits per sub-
                                               core. In the pnr configuration the one sub-core holds all 64 live
                                               credits, and the same count gives 71 cycles. The count needs a backlog
                                               of completed loads that only a held return port builds, and no test
                                               has shown it. Found by reasoning.
K9    The cold two-core CI run misses the      A cold clean-clone bash .ci/run on two cores (taskset -c 0,1, empty
      half-hour aim, and the eight-core        compiler cache) of commit 0985092 ended every step in 4,454 s (74
      figures are not in this document.        minutes) and passed, inside the 120-minute limit, on a machine at load
                                               averages of 28 to 42 that was paging. A warm run on two cores of
                                               commit 75354c4 passed in 1,941 s (32 minutes), inside the 90-minute
                                               target. The half-hour aim is met there but not in the cold run, which
                                               took 7,950 s of CPU time, 4,967 s of it in make test. The cold
                                               eight-core run of commit d16929d was stopped in make test after 3,019
                                               s, when mutant M27 had failed to apply, so it has no whole figure and
                                               misses the half-hour aim. The warm eight-core figure is left to the
                                               integration run. Five make test runs at eight jobs from empty build
                                               folders and one on two cores passed with no failure outside the known
                                               list (Verification Plan, sections 2.4 and 2.5).
K14   Three L1 review findings are not built,  SR11 (served targets and hits share one load return), SR12 (a fifth
      or only in part.                         target to a missing line waits in m2 and holds the pipeline) and the
                                               per-quarter bank grants of SR14 (Design Review, section 3). SR11 needs
                                               a second L1 response port and a load return that takes two responses a
                                               cycle. Their costs were measured by test-l1 in split 1 with seeds 1
                                               and 2. With one hit to a resident line for each of 64 filled lines of
                                               four targets at 256 cycles of latency, R acceptance is 98.8% and 98.4%
                                               on the 128 KB array and 98.0% on the 64 KB array, against 98.8% to
                                               99.2% and 98.0% to 98.8% in the same run without hits. The hits cost
                                               at most 0.8 points here, because the serve queue has an entry for
                                               every MSHR and never refuses a last beat, so the hits delay served
                                               targets rather than R beats. A request behind a fifth load to a missing line is
                                               held 259 cycles at 256 cycles of latency. On the 64 KB array a full
                                               shared read during a fill stream into the slice that shares macro 0
                                               with the shared rows is answered in 7.3 to 7.4 cycles on average and
                                               in 14 at most, against 4 cycles when idle. On the 128 KB array, where
                                               that slice has a macro of its own, it takes 5 cycles at most.
K17   Some killed memory instructions still    A killed CTA's instruction that has made no access leaves the
      wait behind other work.                  collector and the load-store unit without waiting for live work, and a
                                               load line or shared pass of it at the L1 port is withdrawn (make
                                               test-collect, kill run; make test-lsu, the "held" and "at the port"
                                               cases; assertions in oc_lsu_kill_chk and oc_opcoll_chk). Three cases
                                               keep their place and can still wait, which is known by reasoning and
                                               not by a test. An instruction of the recorded warp that is older than
                                               the recorded fault goes on in stream order, because its fault can
                                               still replace the record, so a shared access or a global hit of it can
                                               wait behind a live request that the L1 holds. A load line or shared
                                               pass in the stage before the L1 port waits while the port register
                                               holds a live request that the L1 does not take, up to about 260 cycles
                                               behind a fifth load to a missing line (SR12 of the design review). A
                                               shared atomic that has sent its read pass waits for its data and sends
                                               its write pass. A killed global store sends its lines, each with its
                                               write response, which the bound allows. top-kill_m2_fifth and top-
                                               kill_coalesce_hold now drain in 8 and 10 cycles (212 and 214 before),
                                               and top-kill_lsu_held and top-kill_store_coalesce pass. K30 lists
                                               random kernels that still drain past the bound.
K19   A third waiting global atomic holds the  Two global atomics wait in a queue in front of the exclusive
      stream.                                  sequencer, so a third waits in the coalescer and holds the later
                                               instructions of every warp behind it until the sequencer takes one. A
                                               killed CTA's queued atomic whose marker waits behind a stream request
                                               blocked on another atomic's line still waits for that atomic's
                                               sequence.
K20   Some records and images are compared     The specification gives no warp, PC or lanes for a KILLED record, and
      only in part.                            the model compares only its tag and cause. The spilled image of a
                                               stack region is not compared, and the model refuses a case that checks
                                               one. gatom_kill_wait and gatom_kill_queued check that at most one
                                               exclusive access reaches AXI after the kill, because at the AXI port
                                               an access that the L1 accepted before the kill cannot be told from one
                                               sent after it. The rule that none is sent after the kill is asserted
                                               in the load-store unit's checker and tested in test-lsu.
                                               rand_long_compute_1003, rand_long_compute_1039 and
                                               rand_long_inference_1006 keep kernels in which special-function
                                               results steer lanes (K26), because they fail on an assertion or the
                                               drain bound. They run under set steered_lanes exclude, so the model
                                               leaves out every word that a steered lane writes (120, 0 and 229
                                               checked words) and still compares words that such a lane writes only
                                               in the design.
K25   The SIMT stack proof runs at a reduced   make formal-issue-simt proves at groups of two entries (four on chip),
      size.                                    one region group per warp, three lanes (four with two warps) and 2-bit
                                               PCs, to depth 21 with one warp and depth 14 with two. The two-warp
                                               depth holds a spill but no fill. The shipped groups of four are
                                               checked in simulation only, and the proof's reference-stack properties
                                               (nesting, depth, pop data) are not written as concurrent SVA.
K27   Random kernels with global atomics       rand_long_inference_1010, rand_long_compute_1016 and
      failed the L1 order checker.             rand_long_compute_1043 (seeds of make long) stopped on the assertion
                                               a_miss_after_write of the L1 order checker when they were drawn, with
                                               exclusive writes on ID 64 and ordinary writes on ID 0 outstanding
                                               together and write responses of different IDs returned out of order
                                               (+b_reorder), which AXI allows. A fault of the checker, found by
                                               reading it, explains this. It kept both kinds of write in one queue
                                               and removed the oldest entry at every write response, so a response of
                                               ID 0 that passed the exclusive write's response removed the exclusive
                                               entry and left the completed ordinary write's line marked as
                                               outstanding. A later miss to that line, which the L1 correctly lets
                                               go, then failed the assertion. The L1 keeps its ordinary writes in
                                               order of ID 0 responses and the single exclusive write apart, and a
                                               miss waits for either, so its write tracking shows no ordering fault.
                                               The checker now tracks the exclusive write apart as well. With it,
                                               rand_long_compute_1016, rand_long_compute_1043 (as first drawn),
                                               atomics, atomic_noexcl, rand_gatom_1, gatom_kill, gatom_kill_wait,
                                               gatom_kill_queued and gatom_retry pass, and rand_long_inference_1010
                                               was not run. The three cases had already passed before that change
                                               with other timing, so the original failure was not seen again and the
                                               explanation is not shown by a run. rand_long_compute_1043 was later
                                               drawn again for the model rule of K26 and passes.
K30   Some kills drain in more than 64         rand_long_inference_1032 and rand_long_compute_1039 (seeds of make
      cycles, because an older instruction of  long) stopped on the drain checker's bound, 106 and 115 cycles after
      the recorded warp keeps its place behind the kill with no response outstanding, when they were traced. In
      live work.                               both, the instruction that holds the drain is an older instruction
                                               of the recorded warp, which the
                                               load-store unit does not drop because its fault could still replace
                                               the record (Ocotea-SM Interface Specification, section 5.2). It
                                               therefore waits at its sub-core port, in the arbiter and behind the
                                               coalescer as a live CTA's instruction would, and it makes no AXI
                                               access whose response could restart the count. In 1032, CTA 0xA4082 is
                                               recorded with the fault of its warp 0 (warp slot 2 of sub-core 0,
                                               sequence 0x4F, PC_RANGE in the model). Its LD.G2 at PC 0x1E9 (sequence
                                               0x4C) waits 50 cycles at the port of sub-core 0 and 43 cycles in the
                                               request stream behind live loads of other CTAs, and then hits in the
                                               L1. In 1039, CTA 0xA40F1 is recorded with the fault of its warp 0
                                               (warp slot 1 of sub-core 0, sequence 0x2C, the ILLEGAL word at PC
                                               0x1B2). Its ATOM.G3.OR at PC 0x1B1 (sequence 0x2B) waits 39 cycles at
                                               the port and about 65 cycles in the arbiter and the AGU while the
                                               coalescer serves two instructions of CTA 0xA40F2 (PC 0x2C8 and the
                                               shared atomic at PC 0x2EB), and is then aborted in the coalescer
                                               without an exclusive access. rand_long_inference_1057, drawn again
                                               from its seed with the generator that keeps special-function results
                                               out of control flow, has the same cause with a far longer wait. Its
                                               CTA is recorded with the fault of warp slot 0 of sub-core 1 (sequence
                                               0x41), and the LD.G2 of that warp at PC 0x3E reaches the L1 about
                                               1,840 cycles after the kill. For 1,450 of them the coalescer holds a
                                               global store of CTA 0xA4211 at PC 0x11C whose lines wait for write
                                               responses, and for another 290 a live shared atomic waits for the data
                                               of its read pass. The specification lets such an instruction keep its
                                               place and counts the bound from its AXI responses, which covers a miss
                                               but not a hit, a shared access or an aborted atomic. A bound by
                                               construction needs a path on which such an instruction passes live
                                               work, because its order against other CTAs is free and its results are
                                               discarded. In the planned design, the arbiter grants a kept
                                               instruction ahead of live ones and, while the skid is full, takes it
                                               into a one-entry register beside the drop register. The AGU checks it
                                               in a cycle in which its output register holds a live instruction that
                                               the coalescer has not taken, and writes the result into a second
                                               output register. A check fault goes to the fault port, and an
                                               instruction that needs no access (a shared access, a global atomic of
                                               a killed CTA or an empty mask) retires through the drop unit. A global
                                               load or store is cut into lines by a small line engine and sent to the
                                               L1 request port ahead of the stream, offered only in a cycle in which
                                               the L1 takes it, as the exclusive sequencer's requests are. A kept
                                               store still needs store credits, which live stores can hold until
                                               their own write responses, so the plan also reserves one credit per
                                               sub-core for killed CTAs. The checker would bound the cycles from a
                                               kept instruction's port offer to its retirement or its last line's
                                               acceptance by the L1. No change was made. The three cases were traced
                                               with a scratch monitor build, 1057 on its new case files.
                                               rand_long_inference_1043, which drained in 65 cycles when it was
                                               drawn, passes on the current tree.
                                               Two seeds of the run on new seeds (Verification Plan, section 3.2)
                                               also stop on the bound with nothing outstanding and were not traced.
                                               rand_long_inference_2008, killed at a barrier as in 1032, is released
                                               1,359 cycles after the kill, and its last memory instruction entered
                                               the load-store unit 615 cycles after the kill.
                                               rand_long_inference_2011, killed at its first stack spill write, is
                                               released 200 cycles after the kill, and its last memory instruction
                                               entered 137 cycles after it. 1057 was cut down to
                                               fault_drain_scratch_load, four CTAs of 1 to 21 instructions, in which
                                               CTA 0xA4210 faults with ILLEGAL after one scratch load. Its last
                                               memory instruction entered the load-store unit at cycle 876, the fault
                                               was taken at cycle 877, its L1 load request went out at cycle 960, and
                                               it was released at cycle 972, 67 cycles after the count started at a
                                               read answer at cycle 905. The other cases were not reduced. In the
                                               make test run of commit 20a0fc1, which holds the arbiter change of K33
                                               and the scheduler change of K32, 1032 drains in 811 cycles, 1039 in
                                               118 and fault_drain_scratch_load in 67. 1057, 2008 and 2011 pass
                                               there, with drains of 6, 16 and 36 cycles, because their timing
                                               changed, so they left the known-failures list. Their cause is not
                                               removed.
K34   A global atomic older than a recorded    gatom_retry_last: one warp executes ATOM.G3.ADD on a line whose first
      fault is dropped, so its own fault is    17 exclusive writes are answered OKAY and write nothing, as the last
      lost.                                    instruction of its code window. The model records ATOMIC at PC 0,
                                               because the atomic is the first fault in program order. The design
                                               records PC_RANGE at PC 0x8 and makes none of the atomic's exclusive
                                               writes (0 of the 17 forced failures used), although an instruction of
                                               the recorded warp that is older than the recorded fault must make its
                                               accesses so that its fault can replace the record (Ocotea-SM Interface
                                               Specification, section 5.2). Found while cutting down seed 1057 of
                                               make long, where the same atomic stood alone in its CTA. The cause,
                                               found by reading the RTL, is that the exclusive sequencer
                                               (oc_lsu_atom) stops its sequence and returns its queue's entered
                                               entries for every instruction of a killed CTA, without the exception
                                               for the recorded warp's older instructions that the arbiter, the AGU
                                               and the coalescer make. A change that gives the sequencer and its
                                               queue that exception, with the same exception in the checker's rule
                                               that a killed CTA starts no exclusive access, passes make lint but
                                               was not run against any test, so the design does not hold it.
K35   A load-return valid may be set in the    With random initial values, seed 3 of rand_pnr_1 stops on the
      first cycle of reset from a random       assertion a_no_return_in_reset of the load-store unit's checker at
      initial value.                           time 1, when the testbench's reset falls at time zero, so a
                                               load-return valid may come from a register that reset has not yet
                                               reached. It was seen in a gate-level preparation run and not traced.
                                               make test runs every case with its fixed seed, which does not show it.
===== ======================================== ======================================================================

2 Closed issues
===============

The issues in the following table were closed in this release. Their cases
were kept under the same names, drawn again from the same seeds and options,
and pass.

===== ======================================== ======================================================================
No.   Issue                                    Reason
===== ======================================== ======================================================================
K26   Random kernels compared results on paths rand_long_inference_1001 (seed 1001 of make long, full inference)
      that special-function results chose.     stored 0x7FC00000 for R18 of thread 61 of CTA 0xA3E92 (warp 1, lane
                                               29) where the model gave +inf, and the design stayed within the
                                               specification. MUFU.COS R24, R16 at PC 566 returned 0x3F7C46EA, one
                                               ulp from the model's 0x3F7C46E9. ISUB R15, R24, R23 (PC 599) and AND
                                               R8, R15, R7 (PC 625) turned that ulp into two passes of the loop at PC
                                               627 where the model made one, and the second pass set R24 to
                                               0xFFFFFFFF (F2I.U of a NaN), which SEL R12 at PC 663 copied. The
                                               model's predicates carried no value kind, so it compared the lane's
                                               later results as exact. The model now refuses a kernel in which a
                                               special-function result, or a value computed from one, reaches a
                                               guard, a SEL predicate or an address, and the random kernel generator
                                               keeps such values out of compares and loop counts (Reference Model and
                                               Test Cases, section 1). The model refuses the old kernel, and the case
                                               drawn again passes (make top-rand_long_inference_1001).
K28   A lane of a partial warp took another    rand_long_inference_1025 (seed 1025 of make long, full inference)
      path than in the model.                  stored six wrong registers and one wrong scratch word for thread 195
                                               of CTA 0xA4014 (lane 3 of the eight-lane warp 6), for the reason of
                                               K26. MUFU.COS R19, R16 at PC 1181 took 0x4F0BD90C (about 2.3e9),
                                               outside [-pi, pi], where no bound is given, and returned 0xBE24B2B9
                                               where the model has 0x3BA944AE. FSETP.GE P0, R19, R14 at PC 1182 then
                                               cleared P0 in lane 3, so the lane executed @!P0 SRA R18 at PC 1186 and
                                               took other paths and loop counts after it. The case reduced to this
                                               CTA alone and 13 instructions (MUFU.COS, FSETP.GE and the guarded SRA)
                                               still failed, in thread 2. The model refuses the old kernel, and the
                                               case drawn again passes (make top-rand_long_inference_1025).
K29   Random kernels repeated or skipped       rand_long_inference_1026 and rand_long_pnr_1046 (seeds of make long)
      global atomics on paths that special-    ended with three wrong atomic words of a live CTA (0xA4024 and
      function results chose.                  0xA4161) beside a killed CTA, for the reason of K26. Neither the kill
                                               nor the reordered write responses took part. In 1026, MUFU.EX2 R20,
                                               R14 at PC 865 returned one ulp from the model in lanes 31, 19 and 24
                                               of warps 1, 3 and 4, and AND R8, R20, R7 at PC 868 changed their trip
                                               counts of the loop around ATOM.G3.ADD at PC 871. The case reduced to
                                               32 instructions of the live CTA, beside a killed CTA of one store,
                                               kept that loop and still failed on one atomic word. In 1046, MUFU.SIN
                                               R12, R12 at PC 236 took operands far outside [-pi, pi], and through
                                               DMUL R16, R12, R14 and ISETP.GE P3 at PC 288 five lanes skipped the
                                               ATOM.G3.MIN.U at PC 300 that the model executed. The model refuses
                                               both old kernels, and both cases drawn again pass (make
                                               top-rand_long_inference_1026 and make top-rand_long_pnr_1046).
K31   Output words of a live CTA were wrong    rand_long_inference_1042 and rand_long_inference_1044 (seeds of make
      beside a killed CTA.                     long) left 54 and 15 output words of a live CTA (0xA4121 and 0xA4142)
                                               at zero, and rand_long_inference_1064 ended with 12 wrong output words
                                               of the live CTA 0xA4281, each beside a killed CTA. Their kernels guard
                                               instructions with predicates computed from special-function results,
                                               as in K26. A copy of the model that marks every word written by such a
                                               lane as not compared, and every output word of such a thread, was run
                                               on the three cases and left no mismatch in the testbench outputs. The
                                               copy was not committed. The model refuses the old kernels, and the
                                               cases drawn again pass (make top-rand_long_inference_1042, 1044 and
                                               1064).
K32   The starvation bound did not let a       top-sfu_starve: three older one-warp CTAs on sub-core 0 issue 400 SFU
      younger warp issue beside older warps    instructions each back to back, and a younger one issues 16, with
      that stream SFU instructions.            STARVE_BOUND at 32. The SFU collector unit frees every 13 cycles, so
                                               the three older warps passed the bound again just as it freed, and
                                               oldest-first among starving warps always picked one of them. Starving
                                               warps now take turns in round-robin order, and the warp that holds
                                               the turn is granted whenever it can issue (finding SR15 of the Design
                                               Review). The younger CTA completes at cycle 1,147 against 16,042
                                               before (make top-sfu_starve), and make test-issue-top has the case.
K33   A killed instruction held at the         rand_long_compute_1003, rand_long_compute_1005 and
      port drop register of the load-store     rand_long_inference_1006 (seeds of make long, each with a kill)
      unit outlasted the checker's bound.      stopped on the assertion a_drop_bound of oc_lsu_kill_chk for the port
                                               drop register. The arbiter went on accepting port requests while that
                                               register held a killed instruction, so the instruction waited behind
                                               requests accepted after it. The arbiter now accepts no port request
                                               while the drop register holds, so everything in the stream is older
                                               than the held instruction. make test-lsu has a case with a stream
                                               beside a held drop, and the three cases pass (make
                                               top-rand_long_compute_1003, top-rand_long_compute_1005 and
                                               top-rand_long_inference_1006).
===== ======================================== ======================================================================
