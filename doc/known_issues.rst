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
K4    make pnr has not finished for any unit,  The layout configuration synthesizes to about 1,000,000 cells, 25
      and make synth has not completed on the  times the size that the flow routes, so make pnr runs it unit by unit
      whole block.                             (Ocotea-SM Synthesis and Timing, section 6). make -C syn pnr-unit
                                               UNIT=fetch and UNIT=icache passed clock-tree synthesis and global
                                               routing (hold +5.4 and +5.1 ps, setup +21.7 and +593.8 ps, worst over
                                               both corners before detailed routing) and were still in detailed
                                               routing. Their first attempts, with the inputs' minimum delay against
                                               a virtual clock of one fixed latency, stopped in the hold repair at
                                               the resizer's buffer limit. The input delays now start at the clock
                                               pin of a register of the unit, and the skew between that register and
                                               the others is not modelled. The other units were not started. make
                                               synth on oc_sm reached the generic synthesis pass after 100 minutes
                                               and was stopped. No gate-level simulation exists.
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
===== ======================================== ======================================================================
