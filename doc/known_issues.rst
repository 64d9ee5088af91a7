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
K3    Two units miss 400 MHz after synthesis   Worst slack at 2.5 ns, slow corner, before placement and after pre-
      or have no figure since their last       placement buffering (make -C syn synth TOP=unit). oc_variant (compute)
      change.                                  -72 ps buffered is the figure from before its second round of changes
                                               (FP64 request register), and the run after that round was stopped
                                               during technology mapping, so no later figure exists.
                                               oc_launch_barrier alone has -65 ps buffered on the path from its CTA-
                                               state input to its mismatch output, which carries the 500 ps delay of
                                               both ports, and oc_launch, where a register takes that output, was not
                                               synthesized again after the change. oc_issue in two stages has +214
                                               ps, below the datasheet's 300 ps margin. oc_alu has +421 ps buffered
                                               since its lane selects are decoded in the collector. oc_lsu was not
                                               synthesized after the kill drop and the global-atomic queue, which add
                                               logic behind the L1 request ready. doc/timing.rst has every unit.
K4    make pnr has not been run on the reduced The reduced configuration synthesizes to about 1,000,000 cells, 25
      configuration, and make synth has not    times the size that the flow routes. A unit-by-unit plan is in
      completed on the whole block.            doc/timing.rst. make synth on oc_sm reached the generic synthesis pass
                                               after 100 minutes and was stopped. make -C syn pnr-unit TOP=oc_fetch
                                               stops in the hold repair after clock-tree synthesis at its buffer
                                               limit (worst hold slack -75 ps), because the unit inputs' minimum
                                               delay is below the clock insertion delay. No gate-level simulation
                                               exists.
K5    The L1 accepts 97.7% of R beats on the   test-l1-rate (64 lines, four targets each, latency 256) gives 98.0% to
      64 KB array in one split.                99.6% on the 128 KB array and 98.8%, 97.7% and 98.4% for splits 1 to 3
                                               on the 64 KB array with seed 1, against the architecture's figure of
                                               about 98%. The misses are the cycles in which rready is held low so
                                               that a serve read refused by fills can proceed. The 64 KB array has
                                               two quarters per macro, so more serve reads are refused.
K6    Admission is serial.                     Register granules are allocated and zeroed one at a time per sub-core,
                                               so a 1,024-thread CTA with 64 registers takes about 600 cycles to
                                               start.
K8    One sub-core that holds its load-return  The load-store unit has one return stage for all four sub-cores, and a
      ready low stalls the load returns of     full return queue of one sub-core holds it and the L1 response port. A
      every sub-core.                          return buffer per load-table entry with 16 return credits per sub-core
                                               was built and passes its unit test with one port held for 20,000
                                               cycles. Together with the kill drop it makes top-gatom_kill_queued
                                               drain in 119 cycles, because the killed CTA's atomic waits at its sub-
                                               core port for a return credit that the live CTA's loads hold through
                                               their 400-cycle misses. A killed instruction needs a way past the
                                               credit gate, and the load table then needs an entry for it, so the
                                               return buffer was taken out again. Its read round robin over the sub-
                                               cores could also add up to 67 cycles to a drain in the worst case.
K9    CI misses its time aims.                 A clean-clone bash .ci/run pinned to six cores (taskset -c 0-5) took
                                               2,066 s in all on the merged tree: lint 155 s, elab 727 s and formal
                                               1,143 s in one lane, make test 2,061 s beside them, the mutants done
                                               at 1,580 s and make coverage 5 s after the tests. The aims are ten
                                               minutes for lint, elab and test and half an hour for the whole run. On
                                               two cores (taskset -c 0,1) the steps without the top-level part took
                                               3,418 s, and a whole run of a tree with the load-return buffer
                                               finished lint at 273 s, elab at 1,992 s and formal at 3,271 s, with 76
                                               of 97 tests done after about 64 minutes. The machine was shared during
                                               both runs, so the times are upper bounds. Most of the time is the C++
                                               compile of the three top-level testbenches and the unit testbenches
                                               (doc/verification_plan.rst).
K14   Two L1 review findings are not built.    SR11 (served targets and hits share one load return) and SR12 (a fifth
                                               target to a missing line waits in m2 and holds the pipeline) of
                                               doc/design_review.rst. SR11 needs a second L1 response port and a load
                                               return that takes two responses a cycle.
K17   Some killed memory instructions still    A killed CTA's memory instruction in a load-store collector unit waits
      wait behind other work.                  behind an older live instruction of the same sub-core, because the two
                                               units dispatch in issue order. An unstarted killed load in the
                                               coalescer waits for the next stage to take its beat without access,
                                               which an L1 hold delays. A killed global store that has reached the
                                               coalescer still sends its lines, because only the write tracker
                                               returns its store credit, and each line then has its AXI response. An
                                               instruction of the recorded warp that is older than the recorded fault
                                               is not dropped and keeps its place in the stream, because its fault
                                               can still replace the record. No case of make test shows a drain over
                                               64 cycles from these.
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
K25   The SIMT stack proof runs at a reduced   make formal-issue-simt proves at groups of two entries (four on chip),
      size.                                    one region group per warp, three lanes (four with two warps) and 2-bit
                                               PCs, to depth 21 with one warp and depth 14 with two. The two-warp
                                               depth holds a spill but no fill. The shipped groups of four are
                                               checked in simulation only, and the proof's reference-stack properties
                                               (nesting, depth, pop data) are not written as concurrent SVA.
K26   A random kernel's MUFU.RCP returns       rand_long_inference_1001 (seed 1001 of make long, full inference) runs
      the reciprocal of a younger result.      MUFU.RCP R18, R12 and, two instructions later, IMIN.U R12, R26, R25.
                                               Thread 61 of CTA 0xA3E92 stores 0x7FC00000 for R18, the reciprocal of
                                               the new R12 (0x7FC06EF8, a NaN), where the model gives +inf from the
                                               old R12. The SFU appears to read its operand after a younger write to
                                               the same register. The case was not reduced.
K27   Random kernels with global atomics       rand_long_inference_1010, rand_long_compute_1016 and
      fail the L1 order checker.               rand_long_compute_1043 (seeds of make long) stop on the assertion
                                               a_miss_after_write of the L1 order checker, at cycles 19,959, 5,537
                                               and 14,935. All three run global atomics, so exclusive writes on ID 64
                                               and ordinary writes on ID 0 are outstanding together, and in all three
                                               the AXI memory returns write responses of different IDs out of order
                                               (+b_reorder), which AXI allows. The last two also kill a CTA.
                                               rand_long_compute_1016 passes without +b_reorder, which also changes
                                               the rest of its random timing, so the response order is the likely
                                               but not a confirmed cause. The cases were not reduced.
K28   A lane of a partial warp ends with       rand_long_inference_1025 (seed 1025 of make long, full inference, deep
      wrong registers.                         divergence with spills, no kill) stores six wrong registers and one
                                               wrong scratch word for thread 195 of CTA 0xA4014 (200 threads, so lane
                                               3 of the eight-lane warp 6). Every other word of the 11,990 compared
                                               matches. The case was not reduced.
K29   Global atomic words of a live CTA        rand_long_inference_1026 and rand_long_pnr_1046 (seeds of make long)
      differ beside a killed CTA.              end with three wrong atomic words of a live CTA (0xA4024 and 0xA4161),
                                               while another CTA is killed and write responses are reordered across
                                               IDs. The cases were not reduced.
K30   Some kills drain in more than 64         rand_long_inference_1032, rand_long_compute_1039,
      cycles.                                  rand_long_inference_1043 and rand_long_inference_1057 (seeds of make
                                               long) stop on the drain checker's bound, with drains of 183, 179, 65
                                               and 868 cycles after the kill and no response outstanding. In 1032 the
                                               CTA is killed at a barrier while warp 0 waits for a slow load, and the
                                               checker reports an L1 load request of the CTA 172 cycles after the
                                               kill. In 1039 and 1043 the KILL_TAG write meets the CTA's stack
                                               spills. In 1057 the CTA in slot 0 still has a memory instruction
                                               entering the memory pipeline 859 cycles after its kill. The cases were
                                               not reduced.
K31   Output words of a live CTA are wrong     rand_long_inference_1042 and rand_long_inference_1044 (seeds of make
      beside a killed CTA.                     long) leave 50 and 15 words of a live CTA's output (CTAs 0xA4121 and
                                               0xA4142) at zero where the model expects stored values, while another
                                               CTA is killed during its global atomics (1042) or its spills (1044),
                                               with write responses in order. rand_long_inference_1064 ends with 12
                                               wrong output words of the live CTA 0xA4281 (for example 0x1A at
                                               0x1090408, where the model has 0 there and 0x1B in the next word)
                                               while CTA 0xA4282 is killed at a barrier. The cases were not reduced.
===== ======================================== ======================================================================
