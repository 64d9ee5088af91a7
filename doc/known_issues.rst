==============================
Ocotea-SM Known Issues
==============================

1 Open issues
=============

The issues known in the current design are listed in the following table,
each with its reason. Tests that fail because of an issue are named in
``dv/known_failures.txt`` and reported by ``make test`` as known failures, so
they do not fail CI.

===== ======================================== ======================================================================
No.   Issue                                    Reason
===== ======================================== ======================================================================
K1    Global atomics are not built.            The load-store unit performs no access for a global ATOM, raises no
                                               fault and returns no value, so a kernel that uses one gets a wrong
                                               result. Shared atomics are built. DR9 has no passing test for the same
                                               reason.
K2    SIMT stack spill and fill are not built. A push beyond eight entries raises STACK_OVF instead of spilling to
                                               the warp's stack region.
K3    Several units miss 400 MHz after         Worst slack at 2.5 ns, slow corner, before placement and after pre-
      synthesis.                               placement buffering (make -C syn synth TOP=unit): oc_alu -37 ps,
                                               oc_variant (compute) -72 ps, oc_issue -1,532 ps (warp grant, decode
                                               and SIMT stack in one cycle), and oc_launch uses the reset as data
                                               (-32,991 ps through the unbuffered reset). Two attempts were made on
                                               oc_alu and oc_variant. doc/timing.rst has every unit.
K4    make pnr has not been run on the reduced The reduced configuration synthesizes to about 1,000,000 cells, 25
      configuration.                           times the size that the flow routes. A unit-by-unit plan is in
                                               doc/timing.rst. One trial unit (oc_icache) reached global routing
                                               only.
K5    The L1 accepts about 57% of R beats with The architecture states about 98% at 256 cycles of latency. The serve
      four targets per line.                   path returns one target per cycle and captures one line per cycle.
                                               Measured by test-l1 (64 lines, four targets each, latency 256).
K6    Admission is serial.                     Register granules are allocated and zeroed one at a time per sub-core,
                                               so a 1,024-thread CTA with 64 registers takes about 600 cycles to
                                               start.
K7    A stream of ALU results to one bank can  The ALU result always wins its bank. No bound is stated for the queued
      delay other write-back sources without   SFU, variant, load and zeroing writes.
      bound.
K8    One sub-core that holds its load-return  The load-store unit has one return stage for all four sub-cores.
      ready low stalls the load returns of
      every sub-core.
K9    CI runs no coverage, formal or mutant    make formal (operand-collector, scoreboard and SIMT proofs) and make
      target yet.                              mutants (30 mutants, last run 29 killed and 1 waived, doc/mutants.rst)
                                               run outside CI, because a full mutant run took 27 minutes on this
                                               machine and was not yet tried on a clean clone. Coverage is not
                                               collected.
K10   top-desc_reject_pnr has not been rerun   Its last run failed because the testbench's APB driver left psel low
      since a testbench fix.                   in the access phase of a read that followed another transfer, so that
                                               read returned 0. The driver now leaves an idle cycle between
                                               transfers; top-bar_rules, which failed the same way, passes since. The
                                               pnr-configuration binary was not rebuilt in the session.
K11   The SIMT stack overflows at a different  In top-stack_ovf the CTA that the model runs with exactly eight
      depth from the model.                    entries also faults with STACK_OVF. The overflow count of the issue
                                               unit and the model's count differ by one in this case.
K12   The block stops completing CTAs in two   top-desc_reject (21 descriptors, most rejected) and top-faults (many
      long fault and rejection runs.           faulting CTAs beside clean ones) end at the testbench's cycle
                                               watchdog. Shorter fault cases (top-bus_ld_lines, top-bus_st_lines,
                                               top-bar_timeout) pass. The cause has not been found.
K13   FP32 lane occupancy of the dependent-FMA Measured by top-fma_loop from the FP32_BUSY counter over the window in
      kernel is 81.8%, below the 90% target.   which the counter changes (37,440 half-warp cycles in 11,444 cycles on
                                               four sub-cores). The window includes the ramp at start and end of the
                                               kernel; the steady-state figure has not been separated.
===== ======================================== ======================================================================
