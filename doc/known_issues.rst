==============================
Ocotea-SM Known Issues
==============================

1 Open issues
=============

The issues known in the current design are listed in the following table,
each with its reason. Tests that fail because of an issue are named in
``dv/known_failures.txt`` and reported by ``make test`` as known failures.

===== ===================================================== ==========================================================
No.   Issue                                                 Reason
===== ===================================================== ==========================================================
K1    Global atomics are not built.                         The load-store unit performs no access for a global ATOM,
                                                            raises no fault and returns no value, so a kernel that
                                                            uses one gets a wrong result. Shared atomics are built.
K2    SIMT stack spill and fill are not built.              A push beyond eight entries raises STACK_OVF instead of
                                                            spilling to the warp's stack region.
K3    No unit has met 400 MHz in synthesis yet.             See doc/timing.rst for what was synthesized and the worst
                                                            slack of each unit.
K4    make pnr has not completed.                           The reduced configuration is far above the cell count
                                                            that the flow routes within a session.
K5    The L1 accepts about 57% of R beats with four         The serve path returns one target per cycle and captures
      targets per line, short of the 98% that the           one line per cycle. Measured by test-l1 (64 lines, four
      architecture states at 256 cycles of latency.         targets each, latency 256).
K6    Admission is serial.                                  Register granules are allocated and zeroed one at a time
                                                            per sub-core, so a 1,024-thread CTA with 64 registers
                                                            takes about 600 cycles to start.
K7    A stream of ALU results to one bank can delay other   The ALU result always wins its bank. No bound is stated
      write-back sources without bound.                     for the queued SFU, variant, load and zeroing writes.
K8    One sub-core that holds its load-return ready low     The load-store unit has one return stage for all four
      stalls the load returns of every sub-core.            sub-cores.
K9    Coverage, formal proofs other than the operand        Not yet run in CI; see doc/verification_plan.rst.
      collector's, and the mutant table do not exist yet.
===== ===================================================== ==========================================================
