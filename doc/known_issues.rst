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
                                               ps, below the datasheet's 300 ps margin. oc_launch has no figure since
                                               its ports were opened by a flop. doc/timing.rst has every unit.
K4    make pnr has not been run on the reduced The reduced configuration synthesizes to about 1,000,000 cells, 25
      configuration, and make synth has not    times the size that the flow routes. A unit-by-unit plan is in
      completed on the whole block.            doc/timing.rst. make synth on oc_sm reached the generic synthesis pass
                                               after 100 minutes and was stopped. No gate-level simulation exists.
K5    The L1 accepts 97.7% of R beats on the   test-l1-rate (64 lines, four targets each, latency 256) gives 98.0% to
      64 KB array in one split.                99.6% on the 128 KB array and 98.8%, 97.7% and 98.4% for splits 1 to 3
                                               on the 64 KB array with seed 1, against the architecture's figure of
                                               about 98%. The misses are the cycles in which rready is held low so
                                               that a serve read refused by fills can proceed. The 64 KB array has
                                               two quarters per macro, so more serve reads are refused.
K6    Admission is serial.                     Register granules are allocated and zeroed one at a time per sub-core,
                                               so a 1,024-thread CTA with 64 registers takes about 600 cycles to
                                               start.
K8    One sub-core that holds its load-return  The load-store unit has one return stage for all four sub-cores. A fix
      ready low stalls the load returns of     needs return storage or credits per sub-core sized for the misses in
      every sub-core.                          flight.
K9    CI runs no coverage, formal or mutant    make formal (scoreboard, SIMT stack, operand-collector and MSHR
      target, and its two-core time is not     proofs) and make mutants run outside CI. The SIMT stack proof at depth
      measured.                                14 took 28 minutes on a loaded machine, and a mutant run takes about
                                               25 minutes with three mutants at a time, so together with make test
                                               they would take CI well past half an hour on two cores. make long runs
                                               the two long mixed-tenant cases outside CI. Coverage is not collected.
                                               CI was timed on eight cores only (doc/verification_plan.rst).
K13   FP32 lane occupancy of the dependent-FMA Measured by top-fma_loop from the FP32_BUSY counter (37,440 half-warp
      kernel is 72.0%, below the 90% target.   cycles in 13,002 cycles on four sub-cores), with the two-stage issue
                                               and the collector credits. The one-stage issue gave 81.8%. The credit
                                               loop from a unit's release through the report, select, issue and
                                               allocation holds each ALU collector unit about eight cycles per
                                               instruction, so four units give at most one instruction every two
                                               cycles. Reporting a unit free at its first dispatch or a fifth ALU
                                               collector unit are the next steps, and neither has been tried.
K14   Three L1 review findings are not built.  SR11 (served targets and hits share one load return), SR12 (a fifth
                                               target to a missing line waits in m2 and holds the pipeline) and SR13
                                               (a killed CTA's target waits its turn in the serve queue, so its drain
                                               can exceed the bound when the queue is full) of doc/design_review.rst.
K15   test-launch-barrier-kill fails.          After an APB kill, a warp waiting at a barrier is not seen released
                                               within four cycles, and the same barrier of the next CTA in the slot
                                               does not release (full configuration, seed 1). Whether the fault is in
                                               the test or in oc_launch_barrier is not known. test-launch runs
                                               without this case.
K16   The drain checker fails on kills around  oc_drain_chk matches write responses to stores in order on one AXI ID,
      global atomics.                          but the exclusive write of a global atomic uses ID 64 and answers on
                                               its own port, so a_release_after_responses fires in top-atomic_noexcl,
                                               top-gatom_kill and top-tenant_mix_3. Whether a real outstanding
                                               response is also involved is not known.
K17   A killed CTA of a random kernel drains   a_drain_bound of oc_drain_chk fires in top-rand_compute_1, top-
      in more than 64 cycles.                  rand_compute_2, top-rand_inference_3 and top-rand_gatom_1. The cause
                                               is not known. Every directed kill case (top-faults, top-kill_inflight,
                                               top-kill_held, top-kill_barrier, the cause cases) passes with its
                                               drain figure.
K18   The first descriptor after a reset that  In top-reset_loads the reset falls inside a descriptor with 64 reads
      cut a descriptor short is lost.          outstanding. After the reset the block answers with a REJ_LENGTH
                                               completion of tag 0 and no completion for the resent descriptor.
K19   A second global atomic waits for the     The exclusive sequencer holds one instruction, so a second global
      first.                                   atomic waits in the coalescer and holds the later instructions of
                                               every warp behind it until the first finishes.
K20   Some records and images are compared     The specification gives no warp, PC or lanes for a KILLED record, and
      only in part.                            the model compares only its tag and cause. A spill or fill bus error
                                               is compared on warp and cause, and the spilled image is compared only
                                               where every layout agrees. The retry limit of global atomics is tested
                                               only in the load-store unit test, because the testbench memory cannot
                                               fail exclusive writes on purpose.
K21   The SIMT stack proof does not reach a    make formal-issue-simt is bounded at depth 14, and a spill followed by
      fill.                                    a fill and its pop needs about 36 steps. The round trip is checked in
                                               simulation by a_fill_returns_spill of the SIMT stack checker.
K22   A barrier-count mismatch of one mixed-   In top-tenant_mix_2 (make long, 956,765 cycles) CTA 0x20116 completes
      tenant case is recorded as a barrier     with BAR_TIMEOUT and a record of warp 0 at PC 0x1a8, where the model
      timeout.                                 expects BAR_MISMATCH from warp 0 at PC 0x1a8 or warp 1 at PC 0x1b0.
                                               The cause is not known. top-tenant_mix_1 passes, and top-cause_barrier
                                               and top-bar_rules, which have mismatches of their own, pass.
===== ======================================== ======================================================================
