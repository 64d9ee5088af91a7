# Ocotea-SM

Ocotea-SM is a SIMT streaming multiprocessor for a multi-tenant data-center
GPU, written in SystemVerilog. Thread blocks (CTAs) arrive as descriptors on
an AXI4-Stream port and run as warps of 32 threads on four sub-cores. A CTA
that faults stops alone with a precise error record while the CTAs beside it
finish.

```
             s_axis_cta            m_axis_done        s_apb / irq
                 |                      ^                  |
            +----v----------------------+------------------v----+
            |          launch and containment (oc_launch)         |
            +---+--------------+--------------+--------------+---+
                |              |              |              |
          +-----v----+   +-----v----+   +-----v----+   +-----v----+
          | sub-core |   | sub-core |   | sub-core |   | sub-core |
          | fetch    |   |   ...    |   |   ...    |   |   ...    |
          | decode   |<--+ instruction cache, 4 ports (oc_icache) +-->
          | issue    |   +----------+   +----------+   +----------+
          | collect  |         |              |              |
          | ALU/SFU/ |         |              |              |
          | variant  |         |              |              |
          | write-bk |         |              |              |
          +-----+----+         |              |              |
                |              |              |              |
            +---v--------------v--------------v--------------v---+
            |      load-store unit (oc_lsu): checks, coalescing,  |
            |      shared-memory passes                           |
            +--------------------------+--------------------------+
                                       |
            +--------------------------v--------------------------+
            |  shared memory and L1 (oc_l1): 32 banks, 64 MSHRs    |
            +--------------------------+--------------------------+
                                       |
                                  m_axi (AXI4, 256-bit)
```

## Features

- Four sub-cores of 16 warp slots, each with two decoders, a two-entry
  I-buffer per warp, a six-entry scoreboard per warp, an eight-entry SIMT
  stack per warp that spills to and fills from local memory, and a
  greedy-then-oldest two-level scheduler that selects from registered ready
  bits one stage ahead of issue.
- 64 KB register file per sub-core in four banks of `fakeregfile_128x64`
  macros, behind eight operand collector units.
- 16 FP32/INT32 lanes per sub-core with a four-stage fused multiply-add,
  FP16x2, and INT32 operations; 4 SFU lanes; 4 FP64 FMA lanes (compute build)
  or 16 INT8 dot-product lanes (inference build).
- 32 KB 4-way instruction cache with four fetch ports.
- 128 KB array split per launch into 32, 64 or 96 KB of shared memory and a
  4-way write-through L1 with 64 MSHRs and a 256-bit AXI4 master. A request
  that must wait for an MSHR, a fill, a serve, a write or an exclusive
  sequence waits in an eight-entry park queue, and later requests to other
  lines go on.
- Shared and global atomics, the global ones as AXI exclusive read and write
  sequences with a retry limit. A third waiting global atomic holds later
  instructions (known issue K19).
- Load returns per sub-core, through a return buffer with return credits, so
  a sub-core that holds its returns stalls only its own loads.
- Per-CTA windows, alignment and permission checks, named barriers with a
  watchdog, kill and drain, and a 16-entry error-record queue read through
  APB4. An older instruction of the faulting warp still runs, because its
  fault can replace the record, and a failed address check drops the warp's
  later memory instructions before they reach the L1. A kill during
  admission cuts the CTA's zeroing short. The load lines and shared passes
  of a killed CTA pass held live requests in the load-store unit, the L1
  takes its requests on readies of their own, ahead of parked live requests,
  and they take return credits, load-table entries and store credits kept
  for killed work. A kept load that misses sends a probe read instead of
  taking an MSHR, and kept stores and atomics keep their warp's program
  order on a line. Global stores and kept atomics of a killed CTA can still
  wait behind live work, but each such wait ends in an AXI access of the CTA
  itself, from whose response the 64-cycle release bound counts. A killed
  CTA's request can still wait for the probe reads or write responses of
  another killed CTA (known issues K49 and K50).
- A VERSION register reads 1.0. The design is not released as 1.0, because
  containment (known issues K49 and K50) and sign-off (known issues K3 and K4) are
  not complete.

The instruction set, ports, registers and microarchitecture are specified in
`doc/` (reStructuredText). The register header is `sw/oc_sm_regs.h`.

## Build and test

The flow needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, eqy, g++,
ccache and Python 3 with `softfloatpy`, `numpy` and `docutils`. CI runs
`bash .ci/run`, which installs the missing packages, sends Verilator's C++
through ccache and runs the tests beside lint, elab and the proofs, then
coverage after the tests and the mutants once the unit tests are done:

```
make lint      # Verilator -Wall and slang on both builds
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make formal    # SymbiYosys proofs: scoreboard, SIMT stack, operand delivery, MSHRs
make test      # unit tests and top-level cases, ends with "N passed, N failed"
make coverage  # line, branch and cover-property figures from make test's runs
make mutants   # 30 one-line RTL faults, each against its unit test
make mutants-equiv  # eqy proof that the waived mutant is equivalent
```

Every top-level case of make test and make long starts from random initial
state (`+verilator+rand+reset+2`), with a Verilator seed of its own that
follows from the case name, so each run of a case starts from the same
values. make coverage fails, and CI with it, when the line or branch
coverage of the shipped RTL is below 90% or a cover property of the checkers
was never hit. A listed known failure that stops on an assertion writes no
coverage file, and the figures are those of the other tests.

Other targets: `make long` (the mixed-tenant cases that simulate for more
than ten minutes, and random kernels on 70 seeds in each of the three
configurations with faults of every cause, timed kills and stressed AXI
timing), `make rand SEEDS="..."`
(random kernels beyond the committed seeds), `make model` (Murphi models of
the L1 protocol, needs `rumur`), `make synth` and `make pnr` (ASAP7 through
the OpenROAD flow), and `make gls` (outside CI, needs `FLOW_HOME` for the
cell models). `make gls` runs one top-level case on the synthesized netlist
of the reduced configuration in Verilator (`make gls-top`), with the netlist
split into pieces that are verilated one at a time, and checks in Icarus
that the same netlist leaves reset from unknown values with every control
output known (`make gls-reset`). On the netlist of the reduced
configuration gls-top passes, and gls-reset needs more memory than the
project's machine has free (known issue K4). The file
lists are `rtl/oc_sm_compute.f` and
`rtl/oc_sm_inference.f`, with the macro simulation models in
`rtl/oc_sim_models.f` and the bound checkers in `rtl/oc_sm_chk.f`.

## Measured results

The results in the following table were measured by the make target named
beside each. `doc/known_issues.rst` lists what does not work yet, and
`dv/known_failures.txt` the tests that fail because of it.

| Result | Figure | Measured by |
|---|---|---|
| Tests that pass | 214 of 221 unit and top-level tests in the clean-clone CI run of commit d05f948 (1,483 s for the whole run on eight cores beside layout and synthesis runs), every top-level case from random initial state with its own seed; the seven cases of known issue K49 (kill_behind_probe_fifo_hit, kill_behind_probe_fifo_hit_3cta and kill_behind_park_probe, the last two in the three configurations) fail on the drain bound and are listed as known failures | `make test` |
| Random kernels on many seeds | 420 seeds (1071 to 1210 in each configuration, commit a20418a): all passed, largest drain 47 cycles. Earlier: 210 seeds (1001 to 1070), 208 passed, and the two failures are kept as cases and now pass (known issues K30 and K42) | `make long` |
| Long mixed-tenant cases | tenant_mix_1 and tenant_mix_2 pass on the merged tree with the park queue | `make long` |
| Proofs | scoreboard, SIMT stack (depth 21 at a reduced size), operand delivery and MSHRs (depth 10) pass | `make formal` |
| Mutants | 29 killed, M06 survived and is waived (proved equivalent), in the same CI run; M35 replaced M30, whose line changed | `make mutants` |
| Waived mutant M06 | proved equivalent to the original by eqy (992 partitions) | `make mutants-equiv` |
| Coverage over make test | lines 99.6%, branches 98.7% of the points in procedural code (goal 90%), 95 of 95 cover properties hit, over the files of the same CI run with the seven listed known failures left out; make coverage fails below the goal | `make coverage` |
| FP32, FP16x2 and FP64 results bit-exact with softfloatpy | 0 mismatches | `make test-alu test-variant` |
| SFU error, worst case | rcp 0.52, rsqrt 0.53, sqrt 0.51, log2 0.51, exp2 1.13 ulp; sin and cos 2^-23.2 | `make test-sfu` |
| Shared access passes | 1 conflict-free, 2 at stride 2 | `make test-lsu` |
| L1 R acceptance, 64 misses of four targets, latency 256 | 98.4% to 99.6% on both arrays in every split (target 98%); 100.0% with 96 lines of four targets, more than the MSHRs | `make test-l1-rate`, `make test-l1` |
| Misses in flight, whole block | 64 reads outstanding on the AXI port | `make top-vadd` |
| FP32 lane occupancy, dependent FMA, 8 warps per sub-core | 93.6% (target 90%), in the same CI run | `make top-fma_loop` |
| Drain after kill, every passing top-level case of make test | at most 62 cycles after the later of the kill and the last AXI response (bound 64, checked by `oc_drain_chk`, rand_long_inference_4016), in the same CI run; kill_port_live_hold drains in 10 cycles and kill_behind_port_atomic in 12; kill_behind_probe_fifo_hit drains in 1,642 cycles, kill_behind_probe_fifo_hit_3cta in 5,687 and kill_behind_park_probe in 1,042 (full compute, known issue K49) | `make test` |
| Hits of a live CTA beside another CTA's misses that hold every MSHR at 600 cycles, with a fifth target waiting | answered in 4.0 cycles on average and 4 at most; a chain of 100 dependent hits takes 115.4 cycles per hit, against 63.0 alone | `make test-l1`, `make top-hits_under_misses` |
| Load returns with one sub-core's return port held for 20,000 cycles | the other three sub-cores take 19,998 to 19,999 returns over seeds 1 to 3 | `make test-lsu` |
| Clean CTAs' load rate beside a register-bank flood on sub-core 0 | 6.97 bytes per cycle, against 7.11 without the flood | `make top-ret_flood` |
| Write-back grant bound | SFU, variant and load results written within 23 cycles under an ALU flood | `make test-writeback` |
| Operand delivery | every operand once, within 24 cycles (proof at 4 units x 3 slots x 4 banks) | `make formal-collect` |
| MSHR responses | none lost or duplicated, a killed CTA's target answered ahead of the serve order, bounded proof at depth 10 (2 MSHRs, 2 targets, 2 beats) | `make formal-l1` |
| Park queue | no parked request lost, duplicated or reordered within its line, a killed CTA's entries leave first, bounded proof at depth 14 (2 entries) | `make formal-l1` |
| L1 protocol models | message model 1,950,161 states in 62 s, pipeline model with the park queue, the two-entry kept register, kept atomics, the exclusive read wait register and killed stores parked for write room 3,723,167 states in 243 s, no error (reduced sizes, known issue K41) | `make model` |
| Worst slack at 2.5 ns, slow corner, before placement, buffered | oc_launch_barrier +366 ps, oc_writeback +443 ps, oc_opcoll +662 ps, oc_alu +421 ps, oc_variant (compute) +338 ps, oc_issue +423 ps; oc_lsu -859 ps (known issue K3); each at the commit that the synthesis and timing document gives | `make -C syn synth-unit TOP=...` |
| Whole block, bottom-up | commit 9ef017d (the RTL of ad561f2): all 63 blocks of the compute build synthesized (1,866,411 cells, 50 min), timing stopped after 35 of 63 blocks, worst -216.6 ps on the operand collector's ALU request into the ALU of every sub-core (known issue K3), the later launch, instruction-cache, load-store and L1 blocks and the paths between units not timed, the inference build not synthesized; commit d05f948 registers that request's pick a cycle ahead and was not timed bottom-up. Earlier, commit c720a5a: all 63 blocks of both builds synthesized | `make synth` |
| Gate-level netlist test | reset from unknown values checked in Icarus on the netlists of the layout units: the 11 units laid out from commit 9ef017d in this release (l1_excl, launch_alloc, l1_bank, fetch, l1_serve, launch_contain, dp4a_ctrl, subcore_port, sfu_ctrl, lsu_kill and alu_lane) and the 4 from commit d05f948 (bank_arb, collect_release, l1_ar and l1_access) pass; on the RTL of commit ad561f2, 25 of 27 pass and rf_bank and launch_member have neither a control output nor a reset flop; gls-top and gls-reset not run on the current RTL (known issue K4), gls-top last passed on the netlist of commit 0985092 | `make gls-reset-units`, `make gls-top` |

`make pnr` lays out the reduced configuration (oc_sm with NUM_SUBCORES=1,
WARP_SLOTS=8, ARRAY_KB=64, 1,799,342 cells after synthesis) unit by
unit, because it is far beyond the 40,000 cells that the flow routes on one
machine. Every unit uses `syn/config.mk` and `syn/constraint.sdc` with the
parameters it has in that configuration, and a unit past about 40,000 cells
is laid out as one of its lanes, as its parts or with fewer slots or
entries. `syn/Makefile` holds the list of 66 units: fetch, icache,
writeback, one ALU, SFU, FP64 and dot-product lane, the launch parts,
issue (with 2 warp slots, because it passes 40,000 cells with 4), one
collector unit, the control parts and slices of the dispatch stage and of
the load-store unit's request port, atomic sequencer, return path, coalescer
and load table, a register-file bank, the bank arbiter, the other LSU and L1
parts (the MSHR file with 32 of its 64 entries), the L1 park queue and probe
FIFO, the load-store kept engine and the child modules that hold the logic
of the parent modules, which hold only instances. l1_park is laid out
with 4 of its 8 entries, and l1_port (46,602 cells) has no size parameter
that reduces it and needs a split (known issue K4).
`make -C syn pnr-unit UNIT=<name>` runs one unit, and `syn/report_pnr.py`
prints the table. Section 6 of the synthesis and timing document gives each
unit with its parameters and cell count. The constraints give every output a
minimum delay of -50 ps from the register that the input delays are taken
from, so each unit is held to the 50 ps that its receiver assumes, and a
unit without registers is checked for hold without the clock uncertainty,
which the sending unit's own check already holds. The following table gives
the units with a routed result (slacks in picoseconds, runtime as the sum of
the flow steps). 33 of the 66 units pass under the current constraints at
the commits in the table. The rows marked "earlier" are older passes of
units that have no run at these commits, and "out 0 ps" marks those laid
out with the earlier minimum output delay of 0 ps from the ideal edge.
launch_sources and lsu_kept missed twice, l1_bank and lsu_l1req_ctrl were
stopped by the out-of-memory handler in detailed routing, l1_ar stopped in
detailed placement, and the other units of the list have no routed result
(known issue K4). The repository holds no ECO or metal-change scripts, and
every unit is laid out from its RTL at the commit that its row gives.

| Unit | Parameters | Cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Minutes | Peak GB | Result | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| rf_bank | one of the 4 register-file banks | 16 | +1365.2 | +33.0 | +1594.5 | +5.4 | 0 | 15 | 3.3 | pass | c720a5a |
| lsu_gate | NUM_SUBCORES=1 | 44 | +1028.1 | +74.5 | +1251.7 | +6.6 | 0 | 2 | 1.0 | pass | c720a5a |
| lsu_event | NUM_SUBCORES=1 | 76 | +1184.6 | +42.9 | +1326.1 | +12.6 | 0 | 1 | 1.0 | pass | c720a5a |
| collect_alloc | none | 113 | +1164.6 | +56.2 | +1317.8 | +1.7 | 0 | 1 | 1.0 | pass | c720a5a |
| launch_member | NUM_WARPS=8 | 200 | +1265.2 | +95.8 | +1363.8 | +43.8 | 0 | 2 | 1.0 | pass | c320185 |
| l1_lookup | TAG_W=36 | 321 | +931.6 | +87.8 | +1216.8 | +40.8 | 0 | 2 | 1.1 | pass | 50fda77 |
| collect_release | none | 343 | +1100.8 | +30.5 | +1287.7 | +7.9 | 0 | 6 | 1.6 | pass | d05f948 |
| lsu_kill | none | 545 | +1459.4 | +43.8 | +1731.6 | +10.8 | 0 | 7 | 1.7 | pass | 505b529 |
| lsu_ldtport | none | 705 | +859.1 | +70.1 | +1138.4 | +33.3 | 0 | 7 | 1.6 | pass | c320185 |
| l1_ctl | SET_W=7 | 705 | +653.1 | +48.6 | +1079.9 | +14.4 | 0 | 4 | 1.2 | pass | 50fda77 |
| lsu_fault | none | 889 | +1200.6 | +49.1 | +1337.4 | +10.1 | 0 | 4 | 1.3 | pass | c720a5a |
| launch_smem | ARRAY_KB=64 | 1,041 | +1423.3 | +29.1 | +1712.2 | +11.1 | 0 | 4 | 1.4 | pass | c720a5a |
| alu_ctrl | none | 1,343 | +1068.8 | +41.1 | +1251.9 | +4.4 | 0 | 14 | 2.3 | pass | 08985a6 |
| lsu_drop | SOURCES=6 | 1,396 | +867.2 | +87.1 | +1180.8 | +42.4 | 0 | 3 | 1.1 | pass | c320185 |
| lsu_retire | none, with oc_lsu_drop inside | 1,695 | +767.8 | +80.3 | +1158.7 | +39.4 | 0 | 9 | 1.4 | pass | c320185 |
| launch_apb | NUM_SUBCORES=1, WARP_SLOTS=8, ARRAY_KB=64, RECORD_CNT_W=5 | 3,018 | +691.1 | +33.3 | +1093.6 | +10.4 | 0 | 15 | 2.9 | pass | c720a5a |
| dp4a_lane | inference build | 3,027 | +919.9 | +41.8 | +1478.5 | +14.2 | 0 | 7 | 1.7 | pass | c720a5a |
| l1_excl | none | 3,859 | +1070.8 | +34.8 | +1275.6 | +9.2 | 0 | 11 | 9.6 | pass | 9ef017d |
| l1_probe | DEPTH=8 | 4,651 | +973.8 | +29.2 | +1510.1 | +7.8 | 0 | 11 | 2.1 | pass | 50fda77 |
| launch_intake | NUM_SUBCORES=1, WARP_SLOTS=8, ARRAY_KB=64 | 4,934 | +1333.7 | +40.7 | +1674.5 | +7.9 | 0 | 22 | 2.5 | pass | c720a5a |
| launch_warps | SC_ID=0, NUM_SUBCORES=1, WARP_SLOTS=8 | 5,757 | +854.0 | +36.7 | +1182.2 | +8.6 | 0 | 26 | 2.6 | pass | c720a5a |
| launch_alloc | NUM_SUBCORES=1, WARP_SLOTS=8, ARRAY_KB=64 | 5,907 | +1088.8 | +30.0 | +1285.5 | +3.8 | 0 | 29 | 4.8 | pass | 9ef017d |
| subcore_port | none, combinational | 7,549 | +306.1 | +81.1 | +812.5 | +39.3 | 0 | 24 | 7.5 | pass | 9ef017d |
| bank_arb | defaults of oc_opcoll | 8,154 | +782.5 | +21.4 | +1183.7 | +9.8 | 0 | 24 | 4.1 | pass | d05f948 |
| l1_tags | SET_W=7, TAG_W=36 | 11,030 | +307.6 | +56.8 | +866.2 | +9.9 | 0 | 54 | 4.7 | pass | c720a5a |
| launch_done | RECORD_DEPTH=16 | 11,708 | +442.7 | +40.0 | +1078.4 | +7.8 | 0 | 50 | 4.8 | pass | c720a5a |
| sfu_ctrl | none | 11,864 | +867.2 | +40.3 | +1441.1 | +10.0 | 0 | 19 | 4.9 | pass | 9ef017d |
| dp4a_ctrl | none (inference build) | 12,177 | +903.4 | +29.3 | +1281.8 | +8.5 | 0 | 17 | 5.0 | pass | 9ef017d |
| fetch | WARP_SLOTS=8 | 12,213 | +76.6 | +39.8 | +1089.0 | +9.1 | 0 | 19 | 5.3 | pass | 9ef017d |
| l1_serve | SET_W=7, TARGETS=4 | 13,257 | +1087.7 | +44.4 | +1284.1 | +5.0 | 0 | 31 | 5.8 | pass | 9ef017d |
| launch_contain | NUM_SUBCORES=1, WARP_SLOTS=8, NUM_SOURCES=4 | 13,786 | +491.0 | +29.7 | +1227.9 | +9.8 | 0 | 45 | 6.3 | pass | 9ef017d |
| icache | NUM_PORTS=1 | 14,034 | +630.7 | +36.0 | +1064.9 | +0.8 | 0 | 124 | 8.4 | pass (earlier, out 0 ps) | 7faa66b |
| l1_rsp | none | 16,725 | +412.4 | +50.4 | +571.2 | +7.1 | 0 | 191 | 7.5 | pass (earlier) | 9014e48 |
| l1_wr | SET_W=7 | 19,034 | +730.0 | +43.0 | +1114.3 | +11.1 | 0 | 61 | 6.8 | pass | 50fda77 |
| alu_lane | one of the 16 lanes of oc_alu | 20,940 | +389.1 | +46.7 | +1233.4 | +8.1 | 0 | 31 | 6.5 | pass | 9ef017d |
| fp64_lane | EXP_W=11, MAN_W=52, MUL_SLICES=8, NORM_STAGE=1 | 29,937 | +41.4 | +55.3 | +1027.9 | +11.0 | 0 | 52 | 8.2 | pass (earlier, out 0 ps) | 0f33d64 |
