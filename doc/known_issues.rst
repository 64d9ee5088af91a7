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
K3    Units miss 400 MHz after synthesis or    Worst slack at 2.5 ns, slow corner, before placement and after pre-
      have no figure since their last change,  placement buffering (make -C syn synth-unit TOP=unit). oc_lsu at full
      and the whole block is not timed.        size (742,719 cells, load-store branch commit b69017a, the last of its
                                               RTL changes before the merge that were timed) has -616 ps before and
                                               -859 ps after buffering, against -1,038 ps at commit 7ecbbc8. The
                                               atomic line hazard is now registered a cycle ahead, and the worst path
                                               runs from the kept engine's window check through the drop unit, the
                                               return unit and the m5 retirement into the choice of the line that the
                                               atomic sequencer compares. A second attempt, which chose that line
                                               from flops only, failed make test-lsu (a line passed a global atomic)
                                               and was not kept. The return order FIFOs follow at -591 ps.
                                               oc_lsu_return_ctrl, the return path's control part, has -45 ps after
                                               buffering at the layout configuration's parameters (NUM_SUBCORES=1,
                                               make -C syn pnr-synth), on the return buffer address that now leaves
                                               it for the slices' macros, and +247 ps at full size. oc_writeback has
                                               +443.3 ps after buffering at full size (commit 0305432) and oc_opcoll
                                               +661.6 ps (commit c0f4cd1), because the register-file write ports of
                                               write-back now start at flops. oc_launch_barrier has +366 ps buffered
                                               at commit 7c9c444 (two attempts), above the 300 ps margin. oc_issue
                                               has +423 ps (commit 2e6afac), oc_variant (compute) +338 ps and oc_alu
                                               +421 ps from their last runs, before their own logic moved into child
                                               modules. The bottom-up make synth of section 4.6 of Ocotea-SM
                                               Synthesis and Timing synthesized all 63 blocks of the compute and the
                                               inference build at commit c720a5a, with the drop unit's block path
                                               given on the command line (since corrected in syn/Makefile). Its
                                               timing of the compute build had timed 48 of the 63 blocks, with no
                                               black box, when this entry was written, and its worst path is the ALU
                                               request from the operand collector's dispatch stage into the ALU of
                                               every sub-core at -216.6 ps, because the request leaves dispatch 1,173
                                               ps after the clock edge and the ALU needs it 1,493 ps before the next.
                                               The path was not timed before, because dispatch was a black box.
                                               Dispatch now picks the FP32/INT32 unit a cycle ahead, so the request
                                               starts at flops (section 5 of the same document). That gains about
                                               190 ps in unit runs of dispatch's parts, which leaves the path near
                                               zero slack, and the bottom-up timing was not run again on that
                                               change. The issue paths follow at
                                               +142.5 ps, the coalescer at +168.8 ps and the instruction cache at
                                               +300.8 ps. Five of the load-store blocks, the L1 blocks, lsu, l1,
                                               oc_sm and the paths between its units, among them the load-store unit
                                               and L1 round trip, were not timed, and no run of the current RTL
                                               (commit ad561f2) had reached its timing. The netlist of the reduced
                                               configuration (make -C syn synth TOP=oc_sm RUN=pnr, commit 0985092)
                                               had -1,480 ps after pre-placement buffering, on a round trip through
                                               the load-store unit's and the L1's handshakes that has since been cut
                                               in the L1, and was not synthesized again.
K4    make pnr has passed for 33 of the 66     The layout configuration synthesizes to 1,799,342 cells, 45 times the
      units of its list under the current      size that the flow routes, so make pnr runs it unit by unit (Ocotea-SM
      constraints, l1_port exceeds the list's  Synthesis and Timing, section 6). Every output's minimum delay is the
      cell limit, make synth has not completed negative of the receiver's 50 ps minimum input delay, from the same
      bottom-up on the current RTL, and gls-   reference register, and a unit without registers is checked for hold
      top and gls-reset have not run on the    without the clock uncertainty, which the sending unit's own check
      current RTL.                             already holds (section 6.4). Under these constraints 33 units pass
                                               make -C syn pnr-unit at the commits of section 6.2: routed, no router
                                               violation, no negative setup or hold slack at WC and BC.
                                               launch_sources stopped twice at the hold repair's buffer limit and
                                               lsu_kept twice on a segmentation fault of OpenROAD in the floorplan,
                                               whose reference register for the input delays is removed as unused
                                               logic in that step (misses after two attempts). l1_bank and
                                               lsu_l1req_ctrl were stopped by the machine's out-of-memory handler in
                                               detailed routing (12.9 and 19.1 GB), and l1_ar stopped in detailed
                                               placement. l1_park is laid out with 4 entries and has not run at that
                                               size. l1_port has 46,602 cells and no size parameter that reduces it,
                                               so it needs a split into a control part and data slices, which was not
                                               made. icache, l1_rsp and fp64_lane have only earlier passes, and 23
                                               units have no routed result at the current commits (section 6.2).
                                               Routing takes about 0.3 GB per 1,000 placed cells, hold buffers
                                               included, and more where the core is sized for its ports. The input
                                               delays start at the clock pin of a register of the unit, and the skew
                                               between that register and the others is not modelled. A flat make
                                               synth of oc_sm (compute) does not finish on the project's machine
                                               (stopped before ABC mapping after 2 h 3 min at 10.12 GB), so make
                                               synth cuts oc_sm into 63 blocks and synthesizes and times them bottom-
                                               up (K3, section 4.6). At commit 9ef017d (the RTL of ad561f2) make
                                               synth synthesized all 63 blocks of the compute build (1,866,411 cells
                                               in 50 minutes) and its timing reached 35 of the 63 blocks when it was
                                               stopped, with the same -216.6 ps on the ALU request as at commit
                                               c720a5a, so the later launch, instruction-cache, load-store and L1
                                               blocks and the paths between units were not timed, and the inference
                                               build was not synthesized. make gls-top and gls-reset were not run on
                                               the current RTL, because the netlist of the reduced configuration
                                               (about 3 hours of Yosys) was not synthesized. make gls-top passed on
                                               the netlist of commit 0985092 (section 7.5). make gls-reset-units
                                               passes on the 15 layout units laid out at commits 9ef017d and d05f948
                                               and on 25 of the 27 of commit ad561f2, whose other two, rf_bank and
                                               launch_member, have neither a control output nor a reset flop. gls-
                                               reset on the reduced configuration's netlist needs about 18.5 GB for
                                               the Icarus compile, which cannot be split.
K6    Admission is serial.                     Register granules are allocated and zeroed one at a time per sub-core,
                                               so a 1,024-thread CTA with 64 registers takes about 600 cycles to
                                               start.
K9    The cold two-core CI run and the cold    A cold clean-clone bash .ci/run on two cores (taskset -c 0,1, empty
      eight-core run miss the half-hour aim.   compiler cache) of commit 0985092 ended every step in 4,454 s (74
                                               minutes) and passed, inside the 120-minute limit, on a machine at load
                                               averages of 28 to 42 that was paging. A warm run on two cores of
                                               commit 75354c4 passed in 1,941 s (32 minutes), inside the 90-minute
                                               target. The half-hour aim is met there but not in the cold run, which
                                               took 7,950 s of CPU time, 4,967 s of it in make test. The cold
                                               eight-core run of commit d16929d was stopped in make test after 3,019
                                               s, when mutant M27 had failed to apply, so it has no whole figure and
                                               misses the half-hour aim. A warm eight-core run of commit 052f259
                                               passed in 1,194 s (20 minutes), inside the half-hour aim. Five make
                                               test runs at eight jobs from empty build folders and one on two cores
                                               passed with no failure outside the known list (Verification Plan,
                                               sections 2.4 and 2.5).
K14   Two L1 review findings are built only in SR11 (served targets and hits share one load return) and the
      part.                                    per-quarter bank grants of SR14 (Design Review, section 3) are not
                                               built. SR11 needs a second L1 response port and a load return that
                                               takes two responses a cycle. Its cost was measured by test-l1 in split
                                               1 with seeds 1 and 2. With one hit to a resident line for each of 64
                                               filled lines of four targets at 256 cycles of latency, R acceptance is
                                               98.8% and 98.4% on the 128 KB array and 98.0% on the 64 KB array,
                                               against 98.8% to 99.2% and 98.0% to 98.8% in the same run without
                                               hits. The hits cost at most 0.8 points here, because the serve queue
                                               has an entry for every MSHR and never refuses a last beat, so the hits
                                               delay served targets rather than R beats. SR12 is built with the park
                                               queue. In make test-l1, hits of a live CTA beside another CTA's misses
                                               that hold every MSHR at 600 cycles, with a fifth target to one line
                                               waiting, are answered in 4.0 cycles on average and 4 at most. In make
                                               top-hits_under_misses a chain of 100 dependent hits takes 115.4 cycles
                                               per hit beside such misses, against 63.0 alone, because the hits share
                                               the load-store unit and the return path with the misses' traffic. On
                                               the 64 KB array a full shared read during a fill stream into the slice
                                               that shares macro 0 with the shared rows is answered in 7.3 to 7.4
                                               cycles on average and in 14 at most, against 4 cycles when idle. On
                                               the 128 KB array, where that slice has a macro of its own, it takes 5
                                               cycles at most.
K17   Killed CTAs' global stores and kept      A killed CTA's load lines, shared passes and instructions without
      atomics can still wait behind live work. access leave the collector and the load-store unit without waiting for
                                               live work. In the stage before the port register they pass a held
                                               request on the L1's kept ready or retire there, as does the marker of
                                               a dropped global atomic, and a kept load line that this stage cannot
                                               take waits in a side register beside it and goes on the kept ready
                                               from there. The L1 takes these requests into a two-entry kept
                                               register, ahead of the hold and pass registers and of parked live
                                               re-entries (interface specification, sections 5.2 and 5.2.1). A killed
                                               CTA's global store line keeps its place in the stream, waits in the
                                               port register for the live ready or the kept store ready and for a
                                               global atomic of its line, and can then wait in the park queue behind
                                               an older live store or for write room. The marker of a kept global
                                               atomic keeps its place behind the port register's request, and its
                                               sequence waits behind the global atomics ahead of it in the exclusive
                                               sequencer, which can be live. Each of these waits ends in an AXI
                                               access of the CTA itself, from whose response the release bound
                                               counts. make test-lsu has directed cases of killed and kept beats
                                               behind held live loads, and oc_lsu_kill_chk bounds the stream stages
                                               for a killed CTA's load lines, shared passes and beats without access.
                                               kill_behind_store_line_kept and kill_behind_kept_store_line have a
                                               killed CTA's load behind a kept store line that waits, and both pass.
K19   A third waiting global atomic holds the  Two global atomics wait in a queue in front of the exclusive
      stream.                                  sequencer, so a third waits in the coalescer and holds the later
                                               instructions of live warps behind it until the sequencer takes one. A
                                               killed CTA's loads and shared accesses, dropped or kept, do not wait
                                               for it (kill_behind_sequencer and its hit, shared and pnr cases).
                                               Where a kept global atomic of a killed CTA waits for the sequencer,
                                               the wait ends in its own exclusive accesses (K17).
K20   Some records and images are compared     The model compares only the tag and cause of a KILLED record. The
      only in part.                            spilled image of a stack region is not compared, and the model refuses
                                               a case that checks one. gatom_kill_wait and gatom_kill_queued check
                                               that at most one exclusive access reaches AXI after the kill, because
                                               at the AXI port an access that the L1 accepted before the kill cannot
                                               be told from one sent after it. The rule that none is sent after the
                                               kill is asserted in the load-store unit's checker and tested in
                                               test-lsu. rand_long_compute_1003, rand_long_compute_1039 and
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
K41   The L1 pipeline's Murphi model runs at a make model checks the pipeline model at one set, one way, two park
      reduced size.                            queue entries, one probe entry, a kept register of one entry (two in
                                               the RTL) and a kept atomic of the killed CTA (3,723,167 states in 243
                                               s), and leaves out shared passes, a second atomic, the hold and pass
                                               registers, record replacement and a second killed CTA (L1 protocol
                                               models). It does not measure bounds in cycles.
K43   The model and the design pop a warp's    The reference model pops the SIMT stack entry of a BAR when the warp
      stack at different points around a       arrives, and the design pops it at the barrier's release. The two
      barrier.                                 differ only when a fill raises a bus error for a warp waiting at a
                                               barrier that then times out, and no test has that case. Found by
                                               reading the design and the model.
K49   A killed CTA's request can wait for      Kept loads that miss take the eight probe entries, and while one waits
      another killed CTA's probe reads.        for an entry it holds a place that other killed CTAs' requests need.
                                               In kill_behind_probe_fifo_hit a kept hit waits in the load-store
                                               unit's kept engine behind another faulting CTA's 32-line kept load,
                                               whose lines wait in the L1 for probe entries, and its CTA is released
                                               1,642 cycles after its fault with no AXI access of its own.
                                               kill_behind_probe_fifo_hit_3cta puts two such loads ahead of the hit
                                               (5,687 cycles). In kill_behind_park_probe a kept load that leaves the
                                               park queue at the kill waits in m2 for a probe entry, which it gives
                                               to no other request, and a third CTA's kept hit waits behind it (1,042
                                               cycles). Each case fails in the full compute, full inference and pnr
                                               configurations. Read in the design but shown by no test: the requests
                                               of a killed CTA behind a waiting kept load in the load-store unit's
                                               port and AGU kept registers wait in the same way, a live request in
                                               the L1's hold register waits as well while m2 is held, and a killed
                                               CTA's load, dropped or kept, that needs one of its sub-core's return
                                               credits kept for killed work waits for them while other killed CTAs'
                                               kept loads hold them. No wait is for live work, but the release bound
                                               counts only the CTA's own responses (interface specification, section
                                               5.2.1). A mend needs room for every kept load line that can wait for
                                               its probe read (up to 80 load-table entries of 32 lines) outside the
                                               shared request path, which is a change of the architecture and was not
                                               made.
K50   A killed CTA's request can wait for      A kept global store of a killed CTA that finds every store credit of
      another killed CTA's write responses at  its sub-core held waits at the input of the load-store unit's
      the store credits.                       coalescer, and the requests behind it wait there too. When live stores
                                               hold their 16 credits and another killed CTA's kept stores hold the 4
                                               credits kept for killed work, those credits return only with that
                                               CTA's write responses, which follow live writes on ID 0. A request of
                                               a third killed CTA without an AXI access of its own, behind the
                                               waiting store, then waits for them. Found by reading the design and
                                               shown by no test.
===== ======================================== ======================================================================

2 Closed issues
===============

The issues in the following table were closed in this release. Their cases
were kept under the same names, drawn again from the same seeds and options,
and pass.

===== ======================================== ======================================================================
No.   Issue                                    Reason
===== ======================================== ======================================================================
K8    In the pnr configuration the load-return Live return credits are now capped at 32 per sub-core, so a killed
      path's share of a drain had no bound     CTA's return waits behind at most 35 others and reaches its port
      below 64 cycles.                         within 39 cycles, which the return checker asserts and make test-lsu
                                               shows in the pnr configuration behind a held return port
                                               (microarchitecture specification, section 6.1.1).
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
      global atomics on paths that             ended with three wrong atomic words of a live CTA (0xA4024 and
      special-function results chose.          0xA4161) beside a killed CTA, for the reason of K26. Neither the kill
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
                                               warps now take turns in round-robin order, and the warp that holds the
                                               turn is granted whenever it can issue (finding SR15 of the Design
                                               Review). The younger CTA completes at cycle 1,147 against 16,042
                                               before (make top-sfu_starve), and make test-issue-top has the case.
K33   A killed instruction held at the port    rand_long_compute_1003, rand_long_compute_1005 and
      drop register of the load-store unit     rand_long_inference_1006 (seeds of make long, each with a kill)
      outlasted the checker's bound.           stopped on the assertion a_drop_bound of oc_lsu_kill_chk for the port
                                               drop register. The arbiter went on accepting port requests while that
                                               register held a killed instruction, so the instruction waited behind
                                               requests accepted after it. The arbiter now accepts no port request
                                               while the drop register holds, so everything in the stream is older
                                               than the held instruction. make test-lsu has a case with a stream
                                               beside a held drop, and the three cases pass (make
                                               top-rand_long_compute_1003, top-rand_long_compute_1005 and
                                               top-rand_long_inference_1006).
K34   A global atomic older than a recorded    gatom_retry_last: one warp executes ATOM.G3.ADD on a line whose first
      fault was dropped, so its own fault was  17 exclusive writes are answered OKAY and write nothing, as the last
      lost.                                    instruction of its code window. The model records ATOMIC at PC 0, and
                                               the design recorded PC_RANGE at PC 0x8 and made no exclusive access (0
                                               of the 17 forced failures used). The coalescer dropped a killed CTA's
                                               global atomic on the kill alone, and the exclusive sequencer and its
                                               queue stopped or returned it the same way, without the exception for
                                               the recorded warp's older instructions that the arbiter and the AGU
                                               make. Both now drop only a global atomic whose fault can no longer
                                               replace the record, so an older atomic of the recorded warp runs its
                                               exclusive sequence after the kill. make test-lsu has cases for the
                                               coalescer, the queue and the sequencer, which fail with the old
                                               coalescer or the old sequencer. The case passes with all 17 forced
                                               failures used and a drain of 11 cycles (make top-gatom_retry_last),
                                               and fault_drain_global_atomic, with two such atomics behind a live
                                               CTA's sequences, passes with all 22 forced failures used and a drain
                                               of 12 cycles.
K35   Reset checks fired at the first clock    With random initial values (+verilator+rand+reset+2, the values chosen
      edge of a run with random initial        by +verilator+seed), the reset synchronizer can start with its output
      values.                                  low. The internal reset then has no falling edge at time zero, so the
                                               simulator clears the asynchronous-reset flops only at the first clock
                                               edge, and a check that samples that edge sees random values. Over
                                               +verilator+seed 1 to 10 of rand_pnr_1 this happened for seeds 3 and 5
                                               and for no other. Seed 3 stopped on a_no_return_in_reset of the
                                               load-store unit's checker and then failed the testbench's own check
                                               that no port is active in reset, and seed 5 stopped on a_reset_quiet
                                               of the launch unit's checker. It was not a design fault. Every
                                               register behind the load-store unit's return and event valids has an
                                               asynchronous reset, and where the reset falls at time zero (seed 2) a
                                               return valid that started at 1 is cleared before the first clock edge.
                                               The reset rules of both checkers now skip the first edge of a reset
                                               that starts low, and the testbench's check skips the first edge of the
                                               run. Verilator draws each initial value from the seed and the
                                               variable's own scope and name, so the two seeds keep this start when
                                               other RTL changes. make test runs them as rand_pnr_1_init3 and
                                               rand_pnr_1_init5, which pass.
K36   A killed CTA's return can wait longer    Completed loads of killed CTAs and empty returns now leave each
      than the return path's share when        sub-core's return path in the order in which they became ready,
      another CTA of its sub-core is killed    through a ready-order queue, and the return checker asserts 22 counted
      while it waits.                          cycles (38 in the pnr configuration). make test-lsu has a "kill order"
                                               case that fails on the old return path.
K37   The unit tests do not catch mutant M34.  A directed test-launch case sweeps the last barrier arrival, and a
                                               kill through APB, across the watchdog's expiry cycle, and make mutants
                                               now reports M34 killed by test-launch, so its waiver was removed
                                               (Ocotea-SM Mutant Testing). The sweep also showed that a barrier
                                               closed by an arrival in the expiry cycle was recorded as a barrier
                                               timeout. The closing arrival now wins (interface specification,
                                               section 8.2).
K5    The L1 accepts 97.7% of R beats on the   The L1 response queue now holds three entries instead of two, so m3 no
      64 KB array in one split.                longer stops every third cycle for a response credit. test-l1-rate
                                               gives 98.4% to 99.6% on both arrays in every split of the make test
                                               run of the merged tree, against the architecture's figure of about
                                               98%.
K38   oc_sfu's own control logic is in no      Every parent module now holds only instances and connections. oc_sfu's
      layout unit.                             own logic moved into oc_sfu_ctrl, whose control delay line, result
                                               queue and credits are one module, oc_result_queue, shared with
                                               oc_variant_fp64_ctrl and oc_variant_dp4a_ctrl. oc_lsu's logic moved
                                               into oc_lsu_kill, oc_lsu_gate, oc_lsu_retire, oc_lsu_ldtport and
                                               oc_lsu_fault, and oc_l1's into oc_l1_port, oc_l1_ctl, oc_l1_ar and
                                               oc_l1_access. oc_l1_fill held only its two instances already. The
                                               lines of mutants M21 and M28 moved unchanged and are followed in the
                                               mutant table (Ocotea-SM Mutant Testing). The new children are in the
                                               layout list, and which of them have a layout is given in K4.
K39   A killed CTA's results are written to    Not a fault. Instructions issued before the kill run to completion, as
      its own registers until its warp slots   the interface specification states, and their results land only in the
      are freed.                               killed CTA's own register granules. Write-back drops a result whose
                                               warp slot was freed or set up again, so no other CTA can read it.
K40   An unsent stack fill of a warp whose     The case cannot occur. A warp issues nothing while its stack has a
      record is a barrier fault is dropped at  pop, fill or spill pending, it arrives at a barrier only with an idle
      the kill.                                stack, and the pop after its BAR waits for the release, which a
                                               barrier fault prevents. The SIMT stack checker now asserts that a warp
                                               waiting at a barrier has no pop, fill or spill pending
                                               (a_bar_wait_stack_idle), and make test passes with it.
K42   One output word of a clean CTA differed  rand_long_compute_1033 was traced to the FMA. With a subnormal
      from the model in a random kernel.       multiplicand and an addend that cancels one bit, so that the result
                                               falls just below a power of two, the adder's lowest window bit held
                                               the jam bit of the shifted-out addend as the round bit, and the result
                                               was rounded up (0x04800000 where IEEE 754 gives 0x047FFFFF). The later
                                               HFMA2 carried it into the output word. The model was right. oc_fma now
                                               keeps three guard bits below the product in its FP32, FP16x2 and FP64
                                               instances. fma_denorm_round shows the fault alone (86 of 128 words
                                               wrong before the fix), test-alu and test-variant have vectors of that
                                               kind, and both cases pass.
K45   A CTA killed during admission was        A kill now cuts the CTA's register and shared-memory zeroing short and
      released after its admission ended.      starts no further warp, and the CTA drains at once. kill_admission,
                                               kill_admission_inference and kill_admission_pnr are released 10 cycles
                                               after the kill, and the launch checker bounds the release of a CTA
                                               killed in admission by 64 cycles (make test-launch, make test).
K44   A global store right behind a load that  The load-store unit now notes a failed check per warp slot when the
      failed its window check was written.     AGU finds it and drops the warp's later memory instructions in the
                                               AGU stage, before the kill arrives. check_store_misaligned,
                                               check_store_range and check_store_perm pass in all three
                                               configurations, make test-lsu has a directed case for the three causes
                                               and a kept variant, and the load-store checker asserts that no request
                                               of the warp reaches the L1 after the failed check.
K47   kept_credit_wait and                     The case's wait_reads step sampled arvalid and arready at the falling
      kept_credit_wait_inference did not       edge, where the testbench memory moves arready, so it missed accepted
      complete under their own seed.           reads. The memory now counts the reads of an address window at the
                                               rising edge that accepts them, and both cases pass under their own
                                               seeds with a drain of 17 cycles.
K46   A killed CTA's drain took 65 cycles in   The killed CTA's last requests were two kept loads of the recorded
      rand_long_inference_4016.                warp with 20 lines each, all hits, which the load-store unit offered
                                               one a cycle on the kept ready. While the live ready was low the kept
                                               ready, a flop, was set only while the L1's one-entry kept register was
                                               empty, so the register took a kept line at most every other cycle, and
                                               40 such lines left no margin in the bound. The kept register now has
                                               two entries and the kept ready is set while the second is free, so
                                               kept lines enter m2 one a cycle. make test-l1 takes 16 kept hits
                                               offered back to back in 16 cycles while live misses hold the live
                                               ready low, where the earlier L1 took one every other cycle.
                                               rand_long_inference_4016 drains in 62 cycles under its own seed. Later
                                               runs of the earlier design drained in 63 cycles, so the case alone
                                               does not show the change.
K48   A killed CTA's kept global atomic could  The L1 sent a killed CTA's exclusive read as soon as the exclusive
      pass its own older store to the same     reader was free, past its own CTA's store of the line whose write was
      words.                                   still outstanding, so the store's write could reach memory after the
                                               atomic's exclusive write. m2 now defers such a read while a store of
                                               its CTA to the line is in the hold, pass or kept register, is parked
                                               or has its write outstanding. The read waits in a one-entry register
                                               beside m2 and re-enters ahead of every other request after its CTA's
                                               next write response of the line, and it still passes other CTAs'
                                               requests of the line (interface specification, section 5.2). make
                                               test-l1 has a kept atomic after its own store, written and held in the
                                               pass register, oc_l1_chk asserts the order, and the pipeline model of
                                               make model checks that a kept atomic never reads a value older than
                                               its CTA's last store of the line. atom_after_store and its inference
                                               and pnr cases end with every word of G0 at 0x5000 + 4 x lane + 1 (make
                                               test).
K30   A killed CTA's request could wait for    A killed CTA's load line or shared pass in the load-store unit's port
      live work past the 64-cycle bound.       register stage or earlier waited behind a live request that the L1's
                                               live ready held. A kept store in the L1's one-entry kept register
                                               waited there for the live stores in the hold and pass registers and
                                               held the register against other killed CTAs' requests. Killed CTAs'
                                               load lines and shared passes now pass a held port register from the
                                               stage before it or from a side register beside it, or retire there.
                                               The L1's kept register has two entries, and a killed CTA's store is
                                               offered on the kept path only on a third flop ready, the kept store
                                               ready, which is set only while the store can enter m2 at once.
                                               Otherwise the store waits in the port register and ends in its own
                                               write. The marker of a dropped global atomic in the stage before the
                                               port register retires there while the port register holds a request
                                               that waits. kill_port_live_hold and its inference and pnr cases, which
                                               drained in 1,692, 1,661 and 1,728 cycles, drain in 10 cycles each,
                                               kill_behind_port_atomic drains in 12 cycles against 1,667 before, and
                                               every kill_behind case that failed the drain bound passes except
                                               kill_behind_probe_fifo_hit, whose hit waits for another killed CTA's
                                               probe reads (K49). make test-lsu has directed cases for the stream
                                               stages and make test-l1 for the kept register, the kept store ready
                                               and the probe wait. The kept store ready's load-store side and the
                                               dropped marker are shown by the top-level cases only. The waits for
                                               live work that remain end in the CTA's own AXI access (interface
                                               specification, section 5.2.1).
===== ======================================== ======================================================================
