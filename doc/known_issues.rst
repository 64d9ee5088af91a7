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
K3    Several units miss 400 MHz after         Worst slack at 2.5 ns, slow corner, before placement and after pre-
      synthesis, or have no figure since their placement buffering (make -C syn synth TOP=unit). oc_alu -37 ps and
      last change.                             oc_variant (compute) -72 ps are the figures before their second round
                                               of changes (decoded lane selects, FP64 request register). The runs
                                               after that round were stopped during technology mapping without a
                                               report, so no figure exists for it. oc_issue in two stages has +214
                                               ps, below the datasheet's 300 ps margin. doc/timing.rst has every
                                               unit.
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
      every sub-core.                          return buffer per load-table entry with return credits per sub-core
                                               was built and passed its unit test with one port held for 20,000
                                               cycles, but it was taken out again because two killed CTAs then
                                               drained in 113 and 83 cycles (top-rand_pnr_1, top-gatom_kill), where
                                               they drain in 9 and 5 cycles without it. The cause of the longer
                                               drains was not found.
K9    CI collects no coverage, and its two-    CI runs lint, elab, the four proofs, the tests and the 30 mutants, but
      core time is above the aim.              collects no coverage. A clean-clone bash .ci/run pinned to two cores
                                               (taskset -c 0,1) on the loaded machine finished lint, elab, formal and
                                               test in 3,716 s, against the aim of ten minutes for lint, elab and
                                               test. Most of the time is the C++ compile of the three top-level
                                               testbenches and the unit testbenches (doc/verification_plan.rst). make
                                               long runs the two long mixed-tenant cases outside CI.
K13   FP32 lane occupancy of the dependent-FMA Measured by top-fma_loop from the FP32_BUSY counter (37,440 half-warp
      kernel is 71.7%, below the 90% target.   cycles in 13,062 cycles on four sub-cores), with the two-stage issue
                                               and the collector credits. The one-stage issue gave 81.8%. The credit
                                               loop from a unit's release through the report, select, issue and
                                               allocation holds each ALU collector unit about eight cycles per
                                               instruction, so four units give at most one instruction every two
                                               cycles. Reporting a unit free at its first dispatch or a fifth ALU
                                               collector unit are the next steps, and neither has been tried.
K14   Two L1 review findings are not built.    SR11 (served targets and hits share one load return) and SR12 (a fifth
                                               target to a missing line waits in m2 and holds the pipeline) of
                                               doc/design_review.rst. SR11 needs a second L1 response port and a load
                                               return that takes two responses a cycle.
K17   A killed CTA of a random kernel drains   a_drain_bound of oc_drain_chk fires in top-rand_compute_1 (257
      in more than 64 cycles.                  cycles), top-rand_compute_2 (82), top-rand_inference_3 (90) and top-
                                               rand_gatom_1 (208). Memory instructions that the CTA issued before its
                                               kill wait in the load-store collectors and in the load-store unit's
                                               in-order stream behind other CTAs' work, and then enter the L1 as hits
                                               or shared passes, which have no AXI response. The interface
                                               specification lets issued instructions run to completion, so a fix
                                               needs a rule that drops a killed CTA's accesses before they enter the
                                               L1 without changing which fault is recorded. Answering a killed CTA's
                                               L1 targets ahead of the serve order (SR13) did not change these
                                               figures. A CTA killed by the retry fault of its global atomic (top-
                                               gatom_retry_limit) drains in 85 cycles. Its atomic completes at the
                                               sub-core 81 cycles after the kill with no L1 access in between, while
                                               another CTA's exclusive sequence runs, and the cause is not known.
K19   A second global atomic waits for the     The exclusive sequencer holds one instruction, so a second global
      first.                                   atomic waits in the coalescer and holds the later instructions of
                                               every warp behind it until the first finishes.
K20   Some records and images are compared     The specification gives no warp, PC or lanes for a KILLED record, and
      only in part.                            the model compares only its tag and cause. A spill or fill bus error
                                               is compared on warp and cause, and the spilled image is compared only
                                               where every layout agrees. The retry limit of global atomics is tested
                                               at the top level only at ATOM_RETRY's reset value of 16, because the
                                               testbench does not write ATOM_RETRY.
K23   Barrier arrivals of one cycle fault as a Arrivals at one barrier in the same cycle are summed together, so two
      group.                                   full warps reaching BAR 1, 32 in one cycle fault with BAR_MISMATCH. In
                                               any serial order the first warp would close a phase and the second
                                               would open the next. A fix needs a phase record per warp in the
                                               release stage. No test has this case.
K24   A killed CTA's global atomic can still   oc_lsu_atom requests the L1 in its read and write states without
      send an exclusive access that waits for  checking the kill, so an exclusive read or write that waits for the L1
      the L1 port.                             port when the CTA is killed is still sent, where the interface
                                               specification sends none. The drain stays correct, because the
                                               sequencer waits for the response. This was found by reading the RTL,
                                               and no test has the case.
K25   The SIMT stack proof runs at a reduced   make formal-issue-simt proves at groups of two entries (four on chip),
      size.                                    one region group per warp, three lanes (four with two warps) and 2-bit
                                               PCs, to depth 21 with one warp and depth 14 with two. The two-warp
                                               depth holds a spill but no fill. The shipped groups of four are
                                               checked in simulation only, and the proof's reference-stack properties
                                               (nesting, depth, pop data) are not written as concurrent SVA.
===== ======================================== ======================================================================
