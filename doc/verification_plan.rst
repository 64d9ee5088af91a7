==================================
Ocotea-SM Verification Plan
==================================

1 Approach
==========

The block has one transaction-level reference model, an instruction-level
SIMT simulator in C++ (``dv/model``), with an assembler for the instruction
set's assembly language (``dv/asm``). The model and the top-level tests are
written from the specification, without reading the RTL bodies. Where the
model and the design disagree, the specification decides which one is fixed.

A top-level test is a run file in ``dv/tests/cases`` with its kernels. The
model turns it into the testbench's inputs (memory image, descriptors, error
ranges, compared regions) and the expected completions, error records and
memory image. The testbench (``dv/tb``) drives the block with an AXI4 memory
model that has random latency per transaction, a fixed latency for address
ranges that a run file names (``latency LO HI CYCLES``), random backpressure
on every channel, read responses reordered and interleaved across IDs, an exclusive
monitor that can be switched off, SLVERR or DECERR by address range, and
exclusive writes failed on purpose (the first N to a given line are answered
OKAY). A descriptor driver inserts random gaps, the completion monitor drops
``tready`` at random or holds it low over a window, and a cycle watchdog fails
a test that hangs. Every top-level case, the seeds of make long included,
starts from random initial state. ``dv/tb/oc_run_case.py`` runs the testbench
with ``+verilator+rand+reset+2``, so every flop without a reset and every RAM
row starts at a random value, and with a Verilator seed of its own
(``+verilator+seed``), the CRC-32 of the case name modulo 2^31-1, plus one.
The seed depends only on the name, so a case starts from the same values in
every run. A case file that sets either option keeps its own value. The
Verilator seed also seeds the random generator of the testbench's initial
process, which ``+seed`` does not reseed, so the random gaps of the
descriptor driver change with it as well. Error records are read through APB while the test runs, at
a set pace, so a slow reader can keep the record queue full. A run file can
also place host actions between descriptors (wait for the earlier CTAs, write
memory, invalidate the caches), write BAR_WATCHDOG, STARVE_BOUND and
ATOM_RETRY before the first descriptor, write KILL_TAG at a given cycle, and
assert ``rst_n`` at a given cycle. When a case names the lines of a killed
CTA's global atomics (``+excl_watch_lo`` and ``+excl_watch_hi``), the
testbench counts the exclusive reads and writes to them that start after the
KILL_TAG write and fails the case at the second, because only the access that
the atomic had already sent may follow the kill. The delay of that access is
printed and not bounded, because it can wait in the L1 behind another CTA's
miss. A case can name a range of lines (``+fill_watch_lo`` and
``+fill_watch_hi``) that a live CTA fills while a faulting CTA's kept load
and store reach them, and the testbench then fails it unless each line sees
a write and a second read start before the fill's last beat. A case can also
name a read-only register and its value (``+reg_offset`` and
``+reg_value``), which the testbench reads after reset, after a write to it
and at the end. At the end the testbench reads the remaining records and the
counters and dumps the compared regions, and ``dv/model/oc_compare.py``
checks them.

The hardest units have their own testbenches: the FP32/INT32 lanes, the
variant unit and the SFU against vectors from softfloatpy and NumPy, the
instruction cache and fetch, decode and scoreboard and SIMT stack, the
operand collector and write-back, the load-store unit, the L1, and the launch
unit. Every testbench runs on Verilator with assertions on, fixed seeds and
random initial state.

2 Make targets
==============

The targets that CI runs are listed in the following table.

=============== ================================================================
Target          Content
=============== ================================================================
lint            Verilator -Wall and slang on both builds, waivers in
                ``rtl/oc_lint.vlt`` with their reasons
elab            Yosys reads both builds and fails on a latch, a combinational
                loop, an undriven or a multiply driven net
test            every unit test (``test-*``) and every top-level case
                (``top-*``), with the tally of passed and failed tests
formal          the SymbiYosys proofs: scoreboard, SIMT stack, operand
                collector and MSHRs (section 8)
mutants         the rows of ``dv/mutants/mutants.tsv``, each applied to a copy
                and run against its unit test (Mutant Testing, section 3)
coverage        the line and branch coverage of the shipped RTL and the hit
                count of every cover property, from the files that make test
                leaves. It fails when a figure is below 90% or a cover
                property was never hit (section 9)
=============== ================================================================

``make long`` runs the mixed-tenant cases listed in
``dv/tests/long_cases.txt`` and at least 200 seeds of random kernels over the
three configurations (section 3.1). ``make rand`` runs random kernels on
chosen seeds, ``make model`` the Murphi models of the L1 protocol, and ``make
synth`` and ``make pnr`` the ASAP7 flow. These run outside CI.

2.1 CI run
----------

``.ci/run`` starts make test and, beside it, lint, elab and the proofs one
after the other. make test first builds the reference model, alone, because
test-model and every top-level case run it. It then builds the top-level
testbench once per configuration (full compute, full inference and pnr
compute) in one make beside the unit tests, and the top-level cases start
when these binaries exist. Among the
unit tests, and again among the top-level cases, the targets start in order
of their expected time in ``dv/tools/durations.txt``, longest first. A
target that the list does not hold starts ahead of the listed ones. The
random kernels of the ``rand_`` cases come from
``dv/model/oc_rand_kernel.py`` with the seed and options in their run files.
CI runs three seeds per configuration, one more with global atomics and one
with deep divergence.

The mutants start when the last unit test has ended, two at a time on up to
five cores, one per two cores above that and at most three at a time. They take the unmutated result and time
of each unit test from make test, so no unit test runs twice. A mutant is
killed only when its test fails, through a check, an assertion or the
testbench's cycle watchdog. A wall-clock time-out, a build error, a row that
no longer applies and a test that fails unmutated are not counted. CI fails
when a mutant is not counted, when a survivor has no waiver in
``dv/mutants/waivers.tsv``, when the table or the waivers fail the runner's
checks, and when any other target fails.

make coverage starts when make test has ended and runs beside the mutants.
It reads the coverage files that make test leaves, so no testbench is built
twice. The mutant copies are built without coverage, because the mutant
runner does not pass ``COVERAGE=1``. They therefore find no object of a
coverage build in the cache, apart from the Verilator runtime files whose
preprocessed text is the same in both.

Every output that more than one target reads has exactly one writer at a
time. The model and the top-level testbenches are built as above, and make
long builds them in one make before its cases start. test-launch and
test-launch-barrier-kill share a build folder, and so do test-l1 and
test-l1-rate, so each pair runs one after the other (``TEST_CHAINS``).
Every other target builds into a folder of its own and writes its own
coverage file, and the model links to a temporary name that is renamed
when it is complete. The mutants read the unit test results from a
table that make test writes once, when the last unit test has ended, and
make coverage reads the coverage files only after make test has ended.

Verilator's C++ and the model's objects go through ccache. The cache is kept
outside the clone at a fixed folder, so one run's objects serve the next,
and ``CI_CCACHE_DIR`` points a cold run at an empty folder. Paths are hashed
relative to the clone (``CCACHE_BASEDIR`` and ``CCACHE_NOHASHDIR``), so hits
cross clones and reach the mutant copies. Because ccache keys each object on
its preprocessed source and flags, it cannot return a stale one. A one-line change to
a module changes nearly every generated file of a testbench that contains
it, so a mutant copy finds in the cache only the Verilator runtime objects
and the testbenches of its unit test that do not contain the mutated module
(3 of 17 compiles for M20 on test-alu, and 3 of 24 with ungrouped files).

2.2 Time per step
-----------------

The following figures were taken on the project's 8-core machine while
seven other verification jobs, a synthesis run and a layout run shared it,
at load averages of 17 to 34, so they are upper bounds. The unit tests were
run cold, without ccache, two at a time with ``python3
dv/tools/run_tests.py --jobs 2``, each build with two threads. Their time is
nearly all C++ compilation, as the following table shows.

=========================== ======== ==================== ==========
Target                      Total    Builds               Runs
=========================== ======== ==================== ==========
test-icache                 1,290 s  1,203 s, 4 builds    87 s
test-l1                     1,111 s  1,096 s, 2 builds    15 s
test-l1-rate                917 s    905 s, 2 builds      12 s
test-issue                  801 s    792 s, 5 builds      9 s
test-launch                 563 s    557 s, 2 builds      6 s
test-collect                430 s    423 s, 2 builds      7 s
test-writeback              262 s    262 s, 2 builds      under 1 s
test-lsu                    245 s    202 s, 1 build       43 s
test-variant                191 s    178 s, 2 builds      13 s
test-alu                    180 s    170 s, 1 build       10 s
test-sfu                    136 s    125 s, 1 build       11 s
=========================== ======== ==================== ==========

Verilator itself takes 2 to 58 s of each unit build. test-launch and
test-launch-barrier-kill built the same testbench into one folder at the
same time. The test runner now runs them one after the other
(``TEST_CHAINS``), so the second uses the first one's build. The full-compute
testbench took 1,105 s with two threads (``make
build/tb/full-compute/Voc_tb_top TB_JOBS=2``), 108 s of it in Verilator and
997 s in the C++ compile of four grouped files at -O1. Six full-compute
cases took 4 to 27 s each with ``make top-<case>`` (vadd, fma_loop,
rand_compute_3, spill_loop, div_loop and bank_flood, the first including the
model's build). The top-level cases are therefore short, and make test at
eight jobs is bounded by the three testbench builds and the longest unit
test, which run side by side.

The optimization level of the generated code was compared on the
load-store unit testbench (Verilator, then ``make -j 2`` on its makefile,
then seed 1). The results are given in the following table.

===================================== ========== ========== ==========
C++ optimization                      Compile    Run, wall  Run, user
===================================== ========== ========== ==========
-Os (Verilator's default)             325 s      35 s       21 s
-O0                                   134 s      143 s      91 s
-O1                                   370 s      18 s       12 s
-O1, with the slow code at -O0        328 s      19 s       12 s
===================================== ========== ========== ==========

On the operand collector testbench the compile took 87 s of CPU time at
-Os and 43 s at -O0, and one 20,000-cycle run 0.4 s and 3.9 s. The unit
tests whose runs are a small part of their time (test-collect,
test-writeback, test-alu, test-variant, test-sfu, test-issue and
test-icache) are therefore compiled at -O0. At -O0 they passed in 57 s
(test-sfu) to 998 s (test-icache) at a load average near 32. test-l1 and
test-l1-rate passed at -O0 too, but mutant M27 makes test-l1 wait out its
drain time-out in every phase. At -O0 that mutant ran for over 20 minutes
in a loaded run, close to the mutant run's wall-clock limit, so the L1 tests
are compiled at -O1, which takes about half the time of the default -Os.
test-lsu, whose three runs take 35 s each at -Os and 143 s at -O0 in the
comparison above, keeps the default level, and test-launch is compiled at
-O0. A full-compute build with eight groups and the slow code at -O0 took
1,190 s with two threads, under a heavier load than the 1,105 s above.
Section 2.3 gives the later measurement with one thread on which the
testbench's slow code moved to -O0. The top-level cases stay at -O1, where
they run in seconds.

With the unit tests at -O0, ``make mutants MUTANT_IDS="M13 M15 M19 M21"``
with the -O0 unit results as its baseline killed all four, in 46 s (M21) to
294 s (M13) each and 297 s of wall time at three at a time.

The proofs took 55 s (``make formal-issue-scoreboard``), 82 s (``make
formal-issue-simt``), 112 s (``make formal-collect``) and 17 s (``make
formal-l1``) when each was run alone.

2.3 CI time
-----------

CI must stay well inside its 120-minute limit on a machine with two cores.
Nearly all of its time is the C++ compile of Verilator's output, and the
optimization level decides most of it. The compile of single generated
files, one core each, is given in the following table in seconds of CPU
time.

=============================== ======== ======== ======== ========
File                            Size     -O0      -O1      -Os
=============================== ======== ======== ======== ========
top-level testbench, fast code  3.3 MB   9        23       116
top-level testbench, slow code  3.6 MB   7        21       37
L1 testbench, fast code         1.8 MB   6        24       47
load-store testbench, fast code 3.8 MB   not run  115      104
=============================== ======== ======== ======== ========

Verilator writes 118 MB of C++ for the full-compute testbench, 77 MB of it
fast code and 43 MB slow code (the code that runs once at start-up), in 108
s. The launch unit testbench (full configuration) built in 184 s of CPU time
at -O1 and ran seed 1 in 0.5 s. At -O0 it built in 82 s and ran in 4.1 s.
``make lint-compute`` took 82 s, 80 s of it in Verilator. ``make
elab-compute`` took 316 s and 4.2 GB, 184 s of it in Yosys's check pass.

A one-line mutant renumbers Verilator's temporaries, so every file of a
testbench that contains the mutated module is compiled again. ccache still
serves the testbenches that do not contain it, and an unchanged copy under
``build/mutants`` found all 17 objects of test-sfu in the cache.

The following changes were made from these figures:

- The top-level testbench compiles its slow code at -O0 and its fast code
  at -O1, in 8 output groups. With one build job Verilator otherwise writes
  the whole testbench as one fast and one slow file.
- The launch unit tests compile at -O0, like most unit tests, and the L1
  tests at -O1 instead of -Os. test-lsu keeps -Os.
- test-launch, test-launch-reset and test-icache build and run one
  testbench after the other, so a killed mutant skips the builds that
  follow. ``make mutants MUTANT_IDS="M05 M03"`` killed each after one
  build, in 153 s and 73 s, two at a time on two cores.
- Lint, elab and the proofs run one after the other, beside make test.
  Below four cores the two builds are elaborated in turn, to keep Yosys's
  4.2 GB per build clear of the testbench compiles.
- Two mutants run at a time on two cores, so one verilates or runs its test
  while the other compiles.

Module inlining off (``-fno-inline``) cut the top-level testbench's C++ to
93 MB, but that build was neither compiled nor run, so it is not used.
Elab is unchanged. Checking each module alone would miss loops across
modules, and removing unused cells before the check can remove a loop that
drives nothing.

The compiler cache outside the clone is the largest change of this round.
Before it, every CI run compiled every testbench afresh. Lint, elab, the
proofs and the test runs are not cached, so they set the time of a warm
run.

2.4 CI runs
-----------

Every run below is a clean clone with an empty home folder, started with
the following command. For a cold run ``CI_CCACHE_DIR=<cache>`` names an
empty folder. A warm run leaves it out, so it uses the fixed cache folder
of ``.ci/run``, which the builds made earlier on the same machine filled.

::

   env -i PATH=$PATH HOME=$(mktemp -d) CI=true CI_CCACHE_DIR=<cache> \
     taskset -c <cores> bash .ci/run

An eight-core run leaves out taskset. The eight-core run of this round was
also started under ``prlimit --as=10737418240``, which limits each process
to 10 GB of address space, more than twice the 4.2 GB that elab takes, to
keep a runaway process from filling the shared machine's memory.

CI must end within 120 minutes with an empty cache on two cores, the target
for a warm run on two cores is 90 minutes, and the aim on eight cores is
half an hour. The runs of this round are given in the following table.

=========== ========= =========== ============ ====================================
Cache       Commit    Cores       Whole run    Result
=========== ========= =========== ============ ====================================
cold        0985092   0 and 1     4,454 s      passed
cold        9543daf   0 and 1     no figure    stopped after 25 minutes to free
                                               the cores for the warm run
warm        e2451f3   0 and 1     no figure    broken after 3,894 s by a full disk
                                               in make test, after lint, elab,
                                               formal, mutants and equiv had passed
warm        20a0fc1   2 to 7      2,540 s      every step passed, but make coverage
                                               failed, because the coverage line of
                                               the known failures had been lost
warm        fb64590   2 to 7      999 s        passed
warm        75354c4   0 and 1     1,941 s      passed
cold        d16929d   0 to 7      stopped at   stopped in make test, after mutant
                                  3,019 s      M27 had failed to apply
warm        052f259   0 to 7      1,194 s      passed (136 passed, 0 failed, 4 known
                                               failures; 28 mutants killed, M06
                                               and M34 waived)
new cache   4e7d546   0 to 7      1,055 s      passed (143 passed, 0 failed, 6 known
                                               failures; 29 mutants killed, M06
                                               waived); the compiler cache was
                                               new, with 61% of its look-ups
                                               missed; the machine also ran a
                                               layout and a synthesis
warm        eb3ae94   0 to 7      1,017 s      passed (161 passed, 0 failed, 1 known
                                               failure; 29 mutants killed, M06
                                               waived; coverage lines 99.5%,
                                               branches 98.6%, 90 of 90 cover
                                               properties); 30% of the compiler
                                               cache's look-ups missed; the
                                               machine also ran two layouts
=========== ========= =========== ============ ====================================

The run of commit fb64590 found every compile in the cache (1,199 of
1,199) and shared the machine only with a synthesis timing report. Its
steps ended at lint 164 s (119 s of CPU time), elab 605 s (327 s), formal
869 s (249 s), equiv 999 s (121 s), mutants 574 s (753 s, 29 killed, M06
survived and waived), make test 975 s (2,317 s, 119 passed, 0 failed, 5
known failures) and coverage 982 s. Commit 75354c4 has the design and
tests of commit fb64590 with documents only added. Its warm two-core run
found every compile in the cache and passed in 1,941 s, inside the
90-minute target, with make test at 1,935 s (2,239 s of CPU time, 119
passed, 0 failed, 5 known failures).

Cores 2 to 7 were shared with other verification jobs, three syntheses and
layout runs at load averages of 28 to 42. From about 40 minutes into the
cold run of commit 0985092 the machine was also paging, with up to 14 GB
of swap in use, so the runs on cores 0 and 1 shared memory bandwidth and
waited on the disk. The CPU time of each step, which ``.ci/run`` prints,
is the better measure of the work. The last eight-core run with a figure
(commit a12ae00, warm, no other build on the machine) passed in 1,116 s.
The warm eight-core run of commit 052f259, the merged design of this round,
passed in 1,194 s (20 minutes 8 s with the package installs), inside the
half-hour aim, at load averages of 14 to 20 beside two layouts and no
other build. Its steps ended at lint 148 s (120 s of CPU time), elab 658 s
(315 s), mutants 932 s (1,970 s), formal 1,051 s (229 s), equiv 1,166 s
(113 s), make test 1,188 s (2,626 s) and coverage 1,194 s (lines 99.7%,
branches 98.9%, 83 cover properties). The testbench objects of that tree
had been compiled into the cache by two runs that were stopped shortly
before, so the shared testbenches were built in 173 s.
The cold eight-core run of commit d16929d ran at load averages of 15 to
34, beside two layouts, a synthesis and the other verification jobs. The
L1 change of that commit rewrote the line of mutant M27, so M27 was not
applied and the mutant step failed. The run was then stopped in make test,
3,019 s after the command started, so it has no figure for the whole run and
already misses the half-hour aim. Its steps are given in the following
table, as the time from the start of the timed steps to the end of each
step and the user and system CPU time of the step.

=========== ========== ========== ==========================================
Step        End        CPU        Result
=========== ========== ========== ==========================================
lint        504 s      127 s      passed
elab        1,290 s    323 s      passed
formal      1,719 s    249 s      3 proofs passed
equiv       2,015 s    110 s      M06 proved equivalent by eqy
mutants     2,607 s    2,677 s    28 killed, M06 survived (waived), M27 not
                                  applied, failed
test        stopped    not given  the 14 unit tests ended (13 passed, 1
                                  known failure), and 78 of 124 top-level
                                  cases
coverage    not run
=========== ========== ========== ==========================================

In make test the three shared testbenches took 2,161 s of wall time and
1,722 s of CPU time. top-rand_long_inference_2011, which had passed in
every race run of section 2.5, failed on the drain bound, with a CTA
released 65 cycles after START_KILL against a bound of 64. The same
binary stopped at the same cycle when it was run again alone, so the
failure is in the design and not a race. Six more top-level cases were
ended by the stop.

The cold run of commit 0985092 took 4,474 s from the command's start, 20 s
of which installed ccache and the Python packages before the timed steps.
Its steps are given in the following table, as the time from the start of
the run to the end of each step and the user and system CPU time of the
step.

=========== ========== ========== ==========================================
Step        End        CPU        Result
=========== ========== ========== ==========================================
lint        277 s      121 s      passed
elab        1,552 s    335 s      passed
formal      2,406 s    262 s      3 proofs passed
mutants     3,698 s    2,137 s    29 killed, M06 survived (waived), 0 not
                                  counted
equiv       3,725 s    123 s      M06 proved equivalent by eqy
test        4,446 s    4,967 s    106 passed, 0 failed, 14 known failures
coverage    4,454 s    5 s        99.6% of lines, 99.0% of branches, 81
                                  cover properties, below the goal only
                                  through the five known failures that
                                  write no coverage file
=========== ========== ========== ==========================================

The run took 7,950 s of CPU time, which divides as the following table
shows. The figures per target are those that ``run_tests.py`` prints for
each make, children included.

====================================================== ==========
Part                                                   CPU
====================================================== ==========
mutants, 30 copies with their builds                   2,137 s
top-level testbenches, three builds beside the units   1,827 s
unit tests, 14 targets with their 26 builds            1,750 s
top-level cases, 106 targets                           1,376 s
elab, both builds                                      335 s
proofs                                                 262 s
equivalence proof of M06                               123 s
lint                                                   121 s
====================================================== ==========

The largest single targets were top-tenant_mix_3 (422 s), test-lsu (389
s, one build at Verilator's default -Os), test-icache (338 s, four builds),
test-l1 (313 s, two builds at -O1) and the three load-store mutants (170 to
284 s each). The full-compute testbench holds 90 MB of fast code, compiled
at -O1, and 77 MB of slow code, compiled at -O0, and Verilator itself took
72 s of its CPU time. The compiler cache served 584 of the run's 1,237
compiles, from builds earlier in the same run.

GCC's alias walk takes most of the -O1 compile of the fast code. One 3.4
MB fast file of the full-compute testbench took 19.3 s of CPU time at -O1,
38% of it in that walk. It took 7.1 s with ``-fno-tree-fre`` and 9.9 s with
``--param=sccvn-max-alias-queries-per-access=100``. The simulation speed
of a testbench built with these flags was not measured, because the
machine had no time to spare for the builds, so the flags are unchanged.

The following changes were made from these figures:

- test-l1-rate runs the two binaries that test-l1 builds, after it in the
  same chain, so each L1 array size is built once. In the cold run above
  test-l1-rate started after test-l1 had ended and the cache served most of
  its two builds (33 s of CPU time), so the saving there was small. It is
  larger where both start at once.
- The expected times in ``dv/tools/durations.txt`` are the CPU times of
  this cold run.

Nothing was moved out of CI and no case was shortened. The three
mixed-tenant cases took 717 s of CPU time together, and every other
top-level case 1 to 30 s, so a shorter case would save little beside the
builds.

In the previous round, a warm two-core run ended every step in 2,655 s,
with 2,573 s of CPU time in make test, but its mutant step failed because
M27 reached the runner's wall-clock limit, whose floor is now 30 minutes.
A cold six-core run on the shared machine was stopped after about 90
minutes.

2.5 Shared outputs
------------------

Every output of the CI targets has exactly one writer at a time, and every
reader starts after its writer has ended. The outputs that more than one
target reads are given in the following table.

================================= ============================ ==============================
Output                            Writer                       Readers
================================= ============================ ==============================
``build/model/oc_model``          the first make of make test, test-model and every top-level
                                  before any test, linked to a case
                                  temporary name and renamed
``build/tb/<config>/Voc_tb_top``  one make of make test beside every top-level case of the
                                  the unit tests, one folder   configuration, after that make
                                  per configuration            has ended
``build/model/cases/<case>/``     the case's own make, which   the same make
                                  also assembles its kernels
                                  into the folder
``build/unit/l1/kb<size>/obj``    test-l1                      test-l1-rate, after test-l1
                                                               in one chain
``build/unit/launch/full``        test-launch                  test-launch-barrier-kill,
                                                               after test-launch in one chain
``build/coverage/<target>/``      the target alone             make coverage, after make test
                                                               has ended
``build/results/test.early``      make test, once, when the    the mutants, which start when
                                  last unit test has ended,    it exists
                                  to a temporary name that is
                                  renamed
``build/ccache.log``              every compile, one append    the summary of ``.ci/run``,
                                  each                         after every step has ended
================================= ============================ ==============================

Before this round the mutants took their baseline from
``build/results/test.tsv``, to which make test was still adding the results
of the top-level cases. Only whole lines of unit tests were read, so no run
went wrong, but the mutants now read ``test.early``, which is complete when
it appears. The compiler cache's statistics log is the one output with
many writers. ccache 4.11 opens it for appending and writes each compile's
record in one call, so records do not interleave.

Every other target builds into a folder of its own. The mutants build in
their copies under ``build/mutants/<id>``, the equivalence proof under
``build/mutants-equiv``, the proofs under ``build/formal/<proof>`` and elab
under ``build/elab``. Lint writes no file. The logs of the first and the
shared builds carry the name of the run (``test.prereq.log``,
``long.prereq.log``), so make test and make long no longer write the same
log.

Two patterns remain outside CI and are not guarded. make long and make
rand build the top-level testbenches without coverage into the folders of
make test, and make gls writes the case folder of rand_pnr_1, which make
test also writes. None of them may therefore run beside make test in one
build folder, and a later make test rebuilds the testbenches. make
coverage reads whatever coverage files exist, so it must start after make
test has ended.

The instruction-cache and launch unit binaries did not depend on the package, common and checker
sources, so a reused build folder could run a stale binary after such a
change. They now depend on every source they compile.

The race check is a whole make test from an empty build folder, in a
fresh clone of the tree, with the shared compiler cache and a Python
environment kept outside the clone. Five runs were made with the job count
that ``.ci/run`` passes on eight cores and no core mask (``rm -rf build &&
make test JOBS=8``), one after another, and one on two cores (``rm -rf
build && taskset -c 0,1 make test JOBS=2``), which started together with
the first. A failure other than the listed known failures would point to a
remaining race. The runs are given in the following table, with the
lowest and highest one-minute load average sampled each minute while the
run lasted.

===== ========= ========= ========== ================================== ==========
Run   Commit    Cores     Wall time  Result                             Load
===== ========= ========= ========== ================================== ==========
1     543594f   0 to 7    1,562 s    119 passed, 0 failed, 5 known      4 to 33
2     543594f   0 to 7    1,704 s    119 passed, 0 failed, 5 known      24 to 34
3     543594f   0 to 7    1,445 s    119 passed, 0 failed, 5 known      20 to 32
4     4d62a65   0 to 7    1,453 s    125 passed, 0 failed, 9 known      16 to 33
5     15ba2c2   0 to 7    2,229 s    125 passed, 0 failed, 9 known      16 to 30
two   543594f   0 and 1   3,750 s    119 passed, 0 failed, 5 known      4 to 34
===== ========= ========= ========== ================================== ==========

No run failed outside the known list, and in each run every known
failure of its commit failed. Commit 4d62a65 adds ten kill-drain cases, four
of them known failures. The two-core run shared cores 0 and 1 with run 1,
which had no core mask, so its wall time is not a two-core CI figure.

The machine was shared all the while with two layouts, a synthesis,
gate-level netlist builds and the other verification jobs, and up to 3.3
GB of swap was in use, so the wall times are upper bounds. Runs 1 to 4
took 2,065 s to 2,625 s of CPU time each, 180 s to 199 s of it in the
build of the three shared testbenches, whose C++ the cache served. Commit
15ba2c2 changes the load-store unit, so run 5 compiled the shared
testbenches afresh, in 1,622 s of CPU time and 1,305 s of wall time, and
took 4,194 s of CPU time in all. The last target to end in runs 1 to 5
was top-tenant_mix_3. It starts when the shared testbenches exist and
took 382 s to 455 s of CPU time but 884 s to 1,515 s of wall time at
these loads. A build folder
held 5.7 GB to 6.0 GB at the end of a run.

3 Fault causes at the top level
===============================

Every cause of the interface specification's cause table has a top-level
case, listed in the following table. In each case the faulting CTA runs
beside a clean CTA whose memory image is compared, and its record (tag, warp,
PC, cause and lanes) must match the model. The specification does not define
the warp, PC and lanes of a KILLED record, so only its tag and cause are
compared.

============= ============================================================
Cause         Cases
============= ============================================================
ILLEGAL       cause_decode, faults, tenant_mix_1 to 5
REG_RANGE     cause_decode, faults, tenant_mix_1 to 5
PC_RANGE      cause_decode, faults, tenant_mix_1 to 5
ADDR_RANGE    cause_access, faults, tenant_mix_1 to 5; global atomic:
              gatom_access
MISALIGNED    cause_access, faults, tenant_mix_1 to 5; global atomic:
              gatom_access
PERMISSION    cause_access, faults, tenant_mix_1 to 5; global atomic to a
              read-only, a write-only and a closed window: gatom_access
SLVERR        data read: cause_bus_data; write: cause_bus_data,
              bus_st_lines; refill: cause_bus_refill; store to a line valid
              in the L1: st_slverr_l1; stack spill: spill_buserr; exclusive
              read and exclusive write of a global atomic: gatom_buserr; data
              read, write and refill: tenant_mix_1 to 5
DECERR        data read: cause_bus_data, bus_ld_lines (beside SLVERR on
              another line of the load); write: cause_bus_data; refill:
              cause_bus_refill; load in flight at EXIT: exit_decerr; stack
              fill: spill_buserr; exclusive read and exclusive write of a
              global atomic: gatom_buserr; data read, write and refill:
              tenant_mix_1 to 5
BAR_MISMATCH  cause_barrier, bar_rules, faults, bar_mismatch_mix, tenant_mix_1
              to 5
BAR_TIMEOUT   cause_barrier, bar_timeout, bar_rules, bar_mismatch_mix,
              tenant_mix_1 to 5
STACK_OVF     stack_ovf, spill_ovf, faults, tenant_mix_3 to 5
KILLED        cause_kill, kill_inflight, kill_held, kill_barrier, reset_kill,
              spill_kill, gatom_kill, gatom_kill_wait, tenant_mix_1 to 5
ATOMIC        no exclusive monitor: atomic_noexcl, tenant_mix_3 to 5;
              exclusive writes failed once more than ATOM_RETRY allows, at
              16 after reset: gatom_retry_limit, at 2: gatom_retry_two, at 0:
              gatom_retry_zero
REJ_LENGTH    cause_reject, desc_reject, tenant_mix_1 to 5
REJ_FIELD     cause_reject, desc_reject, tenant_mix_1 to 5
REJ_CAPACITY  cause_reject, desc_reject, desc_reject_pnr, tenant_mix_1 to 5
============= ============================================================

The mixed-tenant cases come from ``gen_random_mix.py --tenants`` on fixed
seeds and are committed with their kernels. Each sends clean random-mix CTAs
and faulting CTAs of every cause back to back in random order, all with the
same array split, under random AXI latency, reordering and backpressure, with
the completion stream held over a window and one record read every 1,500
cycles. The seeds and options are listed in the following table. The
option ``--all-causes`` adds STACK_OVF and ATOMIC without an exclusive
monitor.

============ ==== ============================================= ===========
Case         Seed Options                                       Target
============ ==== ============================================= ===========
tenant_mix_1 1    ``--tenants 20 --length 300``                 make long
tenant_mix_2 2    ``--tenants 20 --length 300``                 make long
tenant_mix_3 3    ``--tenants 12 --all-causes --length 300``    make test
tenant_mix_4 4    ``--tenants 4 --all-causes --length 200``     make test
tenant_mix_5 5    ``--tenants 4 --all-causes --length 200``     make test
============ ==== ============================================= ===========

3.1 Random kernels on many seeds
--------------------------------

``make long`` runs the random kernel generator ``dv/model/oc_rand_kernel.py``
on ``LONG_SEEDS`` seeds per configuration (68 by default, from seed 1001) in
each of the full-compute, full-inference and pnr-compute configurations,
beside the mixed-tenant cases of ``dv/tests/long_cases.txt``. Each seed is
generated with ``--causes 1 --axi 1 --kill any``, with deep divergence on odd
seeds and global atomics where bit 1 of the seed is set. Its run file, kernel,
model output and testbench output stay in the seed's own folder
(``build/model/cases/long_<config>_<seed>``) and its log in
``build/results``. ``dv/tools/run_tests.py`` runs ``LONG_JOBS`` seeds at a
time (4 by default). A seed that cannot be generated, modelled or run counts
as a failure, as does a crash or the testbench's cycle watchdog. At the end
make long prints the largest drain after a kill with the seed that gave it,
the failing seeds, and the number of seeds that passed and failed.

Each seed holds two to five CTAs, each of up to eight warps. About a third
of them fault, each with one cause drawn from the following table, and
half of the seeds add one rejected descriptor at a random place in the
stream.

============= ===============================================================
Cause         How it is raised
============= ===============================================================
ILLEGAL       an opcode outside the instruction set
REG_RANGE     a register at the CTA's register count
PC_RANGE      a branch far beyond the code window
ADDR_RANGE    a load just past the end of window G0
MISALIGNED    a load two bytes off a word
PERMISSION    a store to the read-only window G0
SLVERR        a scratch line answered with SLVERR on reads and writes, or the
              first line of warp 0's stack region, which the first spill writes
DECERR        as for SLVERR, answered with DECERR
BAR_MISMATCH  warps 0 and 1 arrive at one barrier with counts of 64 and 96,
              and the other warps pass it by
BAR_TIMEOUT   every warp waits at a barrier whose count exceeds the CTA's
              threads, with BAR_WATCHDOG written to 30,000 cycles
STACK_OVF     nine nested divergent branches, with no stack region or with
              32 bytes of it per warp
ATOMIC        a global atomic on a line whose first 17 exclusive writes are
              answered OKAY, one more than ATOM_RETRY allows after reset
KILLED        see below
REJ_LENGTH    a descriptor of 13 beats
REJ_FIELD     window G2 not 128-byte aligned
REJ_CAPACITY  98,305 bytes of shared memory
============= ===============================================================

In four seeds of five, one CTA that raises no fault of its own is killed
through KILL_TAG. The testbench writes KILL_TAG when the first AXI write to a
trigger range is accepted, and an AXI slow range holds the accesses that the
kill is meant to meet in flight for 100, 300 or 600 cycles. The four kinds
are listed in the following table.

======== ============================== ===================== ==================
Kill     CTA code                       Trigger               Slow range
======== ============================== ===================== ==================
spill    nine nested divergent branches the first spill write the stack region
fill     the same, with a store at the  that store            the stack region
         innermost level
atomic   four global atomics            the first exclusive   the atomic words
                                        write
barrier  a store, then warp 0 waits for that store            the loaded line
         a load while the other warps
         wait at a barrier
======== ============================== ===================== ==================

The AXI timing of a seed is drawn as follows. The latency is uniform between
a minimum of 1, 2, 4 or 20 cycles and a maximum of 40, 120, 300 or 600
cycles. Unless the maximum is 600, a seed may send 2%, 5% or 10% of its
transactions up to 600 cycles (``+long_pct``, ``+long_max``). Ready on AR, AW
and W is high in 30% to 100% of cycles and a waiting R or B is offered in 30%
to 100%. Half of the seeds add stalls of up to 20, 100 or 400 cycles in which
no ready is given and no response is offered (``+stall_permille``,
``+stall_max``). Read data is reordered and interleaved across IDs, and in
most seeds write responses also overtake each other across IDs
(``+b_reorder``), while each ID keeps its order. The descriptor stream has
gaps in 0% to 90% of beats, the completion stream's ready is high in 10% to
100% of cycles, and half of the seeds hold it low for 2,000 to 20,000
cycles.

Two further options of the testbench memory are used by directed cases.
``+write_lat_min`` and ``+write_lat_max`` draw the latency of each write from
a range of its own, and with ``+write_at_resp`` a write's data reaches memory
only when its B is accepted, so a read sent before that B returns the data
from before the write. AXI allows both.

A special-function result can differ from the model's within its bound,
and sine and cosine outside [-pi, pi] have no bound, so such a result must
never choose a lane's path or address. The generator keeps the results of
MUFU, every loaded word and every value computed from them in the upper half
of a CTA's working registers, and its compares and loop counts read only the
lower half. The model refuses a kernel that breaks the rule (Reference Model
and Test Cases, section 1). The seeds of the two runs below were drawn before
the rule. The model refused 18 of the committed random cases, 13 seeds of
make long and five ``rand_`` cases of make test. Fifteen were drawn again
from the same seeds and options. rand_long_compute_1003,
rand_long_compute_1039 and rand_long_inference_1006, which fail on an
assertion or the drain bound, keep their kernels under ``set steered_lanes
exclude`` (known issues K20 and K26 to K33).

The 204 seeds of the default ``make long`` (1001 to 1068 in each
configuration) were run in two parts on the project's machine while other
jobs kept the load average between 17 and 46. ``make long`` at its defaults
(four seeds at a time) was stopped after 49 minutes with 135 seeds done.
tenant_mix_1 and tenant_mix_2 had been stopped at 12 minutes to free their
two slots, so they have no result from this run. The other 69 seeds then ran
in 11.5 minutes with ``make long LONG_TARGETS="..." LONG_CASES=``. A seed took
83 s on full compute, 85 s on full inference and 18 s on pnr compute on
average. The results are listed in the following table.

============== ====== ====== ====== ===============================================
Configuration  Seeds  Passed Failed Failing seeds
============== ====== ====== ====== ===============================================
full-compute   68     64     4      1011, 1016, 1039, 1043
full-inference 68     58     10     1001, 1010, 1025, 1026, 1032, 1042, 1043, 1044,
                                    1057, 1064
pnr-compute    68     67     1      1046
============== ====== ====== ====== ===============================================

Seed 1011 failed on a barrier-mismatch record that the model did not list.
The generator then sent warp 0 and warps 1 to 6 to one barrier with
different counts, the design recorded warp 1 (arriving second, after warp
0), and the model lists only the arriving warp and the warps that wait in
its own order. The generator now sends only warps 0 and 1 to that barrier.
Seed 1011 and the three other seeds that had used the old construction (full
compute 1009 and 1012, pnr compute 1005) pass when run again with ``make
long-<config>-<seed>``. Every other failing seed is committed as the case
``rand_long_<config>_<seed>`` and listed in the known issues (K26 to K31). A
kill was written in 155 of the 204 seeds. The largest drain printed by a seed
that ran to its end was 59 cycles (full inference, seed 1052). The drain
checker stopped four seeds on its bound of 64 cycles, with drains of 65, 179,
183 and 868 cycles.

``make long COVERAGE=1 LONG_SEEDS=20 LONG_JOBS=5`` was then run once on the
merged tree (commit 8864cd5, with the kill rule of the interface
specification's containment section and the load-return buffer), reusing the
testbenches of that revision's CI run, on the 8-core machine beside two
layout runs. It covers seeds 1001 to 1020 of each configuration (60 seeds)
and the mixed-tenant cases. 56 seeds passed and 4 failed: full inference
1001 (the committed case of K26) and full compute 1003 and 1005 and full
inference 1006, which stop on the drop-bound assertion of the load-store
kill checker (K33) and are committed as cases. Seeds 1010 and 1016, which
failed when drawn, pass on this tree. A kill was written in 45 of the 60
seeds, and the largest drain printed was 17 cycles. tenant_mix_1 and
tenant_mix_2 passed, with drains of at most 10 and 9 cycles. The
default 70 seeds per configuration were not run on the merged tree.

3.2 Random kernels on new seeds
-------------------------------

The following command was run once on seeds 2001 to 2015 of each
configuration, with the generator rule of section 3.1, on the shared 8-core
machine at a load average near 40::

    taskset -c 2-7 make long LONG_FIRST=2001 LONG_SEEDS=15 LONG_JOBS=2 LONG_CASES= JOBS=2 TB_JOBS=2

LONG_CASES was left empty to leave out tenant_mix_1 and tenant_mix_2, which
held both job slots for over 20 minutes in an earlier start of the same
run. That start was stopped before any seed had ended, when the generator
rule was added, so the mixed-tenant cases have no result from this run. The
run took 20.5 minutes, and a seed took 79 s on full compute, 68 s on full
inference and 17 s on pnr compute on average. A kill was written in 32 of the
45 seeds. The results are listed in the following table.

============== ====== ====== ====== =============
Configuration  Seeds  Passed Failed Failing seeds
============== ====== ====== ====== =============
full-compute   15     15     0
full-inference 15     13     2      2008, 2011
pnr-compute    15     15     0
============== ====== ====== ====== =============

Both failing seeds stop on the drain checker's bound of 64 cycles after a
kill, with 1,359 and 200 cycles, and are committed as the cases
``rand_long_inference_2008`` and ``rand_long_inference_2011`` (known issue
K30). The largest drain printed by a seed that ran to its end was 23 cycles
(pnr compute, seed 2006).

Seeds 4001 to 4096 of each configuration were then run on the design of
commit 543594f, in 16 batches of six seeds, with one command per batch of
the following form (FIRST from 4001 to 4091 in steps of six)::

    taskset -c 2-7 make long LONG_FIRST=FIRST LONG_SEEDS=6 LONG_JOBS=2 LONG_CASES= LONG_NAME=longFIRST JOBS=2 TB_JOBS=2

Each batch keeps its own tally (``build/results/longFIRST.tsv``), so a run
stopped at a deadline loses no finished seed. The mixed-tenant cases were
left out as before. The 288 seeds took 84 minutes on the shared machine, at
a load average of 25 to 28 where it was sampled, and a seed took 46 s on
full compute, 41 s on full inference and 11 s on pnr compute on average. A
kill was written in 233 of them. The results are listed in the following
table.

============== ====== ====== ====== =============
Configuration  Seeds  Passed Failed Failing seeds
============== ====== ====== ====== =============
full-compute   96     94     2      4016, 4039
full-inference 96     95     1      4016
pnr-compute    96     96     0
============== ====== ====== ====== =============

The three failing seeds stop on the drain checker's bound of 64 cycles, with
nothing of the CTA outstanding, and are committed as the cases
``rand_long_compute_4016``, ``rand_long_inference_4016`` and
``rand_long_compute_4039`` (known issue K30). Each CTA is killed by a fault
of its own, and the instruction that holds the drain is an older instruction
of the recorded warp, as the checker's message shows. The instructions and
their waits are listed in the following table.

======================== ======== ========================== ========== ========
Case                     Fault    Older instruction          Wait after Drain
                                                             the kill   (cycles)
======================== ======== ========================== ========== ========
rand_long_compute_4016   ILLEGAL  ``@!P3 ST.S`` at PC 0x1C60 18         309
rand_long_inference_4016 PC_RANGE ``LD.G2`` at PC 0xBE0      132        207
rand_long_compute_4039   PC_RANGE ``ATOM.G3.AND`` at PC      478        541
                                  0x1ED8
======================== ======== ========================== ========== ========

The wait is the number of cycles from the kill until the instruction entered
the load-store unit. The shared store of 4016 (full compute) is done 288
cycles after it entered, without an L1 request. The L1 request of the load of
4016 (full inference) goes out 62 cycles after it entered and is answered 5
cycles later. The atomic of 4039 ends without an exclusive
access, although an older instruction of the recorded warp must make its
accesses (known issue K34). The largest drain printed by a seed that ran to
its end was 33 cycles (full compute, seed 4054).

3.3 Random kernels on the merged tree
-------------------------------------

``make long LONG_JOBS=4 TB_JOBS=2`` was run at its defaults (seeds 1001 to
1070 in each configuration, 210 seeds, and tenant_mix_1 and tenant_mix_2) on
the tree that merges the park queue, the probe reads and the kept
instructions of this round, in a build folder of its own on the shared
8-core machine. It took 16 minutes, 77 s of which built the pnr testbench.
A kill was written, or a CTA faulted, in 196 seeds. The results are given
in the following table.

============== ====== ====== ====== =============
Configuration  Seeds  Passed Failed Failing seeds
============== ====== ====== ====== =============
full-compute   70     69     1      1033
full-inference 70     69     1      1020
pnr-compute    70     70     0
============== ====== ====== ====== =============

tenant_mix_1 and tenant_mix_2 passed, with drains of at most 8 and 6
cycles. The largest drain printed was 37 cycles (full compute, seed 1018).
Seed 1020 (full inference) stops on the drain checker's bound, with a CTA
released 76 cycles after its kill and nothing outstanding, its last load
reaching the L1 62 cycles after the kill. Seed 1033 (full compute) ends
without an assertion, but one word of a clean CTA's output differs from the
model (0x3EB38902 against 0x3EB37E00 at 0x1011A64). Both fail in the same
way on main and are committed as the cases ``rand_long_inference_1020`` and
``rand_long_compute_1033``.

3.4 Random kernels on seeds 1071 to 1210
----------------------------------------

Seeds 1071 to 1210 of each configuration (420 seeds) were run on main at
commit a20418a, with testbenches built from that commit, in 14 batches of
ten seeds. Each batch was one command of the following form (FIRST from
1071 to 1201 in steps of ten)::

    make long LONG_FIRST=FIRST LONG_SEEDS=10 LONG_JOBS=3 LONG_CASES= LONG_NAME=longFIRST JOBS=3 TB_JOBS=2

LONG_CASES was left empty so that the three job slots served seeds only, and
tenant_mix_1 and tenant_mix_2 have no result from this run. The batches took
73 minutes on the shared 8-core machine, at a load average between 17 and 29
where it was sampled, and a seed took 40 s on full compute, 37 s on full
inference and 11 s on pnr compute on average. A CTA was killed or faulted in
401 of the 420 seeds. The results are listed in the following table.

============== ====== ====== ====== =============
Configuration  Seeds  Passed Failed Failing seeds
============== ====== ====== ====== =============
full-compute   140    140    0
full-inference 140    140    0
pnr-compute    140    140    0
============== ====== ====== ====== =============

No seed failed, so no case was added. The largest drain printed was 47
cycles (full inference, seed 1101), and the next largest 27 cycles (full
inference, seed 1189).

4 Drain after a kill
====================

The launch unit's drain checker prints ``drain max N cycles`` at the end of a
simulation, the longest time from a killed CTA's last outstanding AXI
response to the release of its warps, registers and shared memory.
``oc_run_case.py`` prints the figure and fails a case whose drain exceeds 64
cycles, or that kills a CTA (any FAULT completion) and prints no figure.

The checker follows every L1 request of a CTA until its answer. A load is
pending from its acceptance by the L1 until the L1 returns its data, and a
store line until its B on ID 0, in store order. The exclusive read and write
of a global atomic are kept apart, because they use ID 64 and are answered on
the L1's atomic response ports. Each is pending until that answer, and its
RLAST or B counts as a response of the atomic's CTA. The count starts again
at the kill and at every counted response. At the release the checker
asserts that nothing of the CTA is pending and that the drain is within 64
cycles. It also asserts that no exclusive response arrives without an
exclusive access pending. A failure message names the event that started the
count, what was still pending, and the cycles of the CTA's last L1 request,
last L1 answer, last memory event to the scoreboard, last load data to the
write-back, last memory instruction into the load-store unit, last barrier
arrival and release, last busy warp and first warp release.

The slow cases are the following:

* kill_inflight, kills that land on loads, stores, instruction refills and
  32-lane shared atomics in flight, at four times;
* kill_held, a kill while the completion stream is held and the record queue
  holds 16 records;
* kill_barrier, kills that land on warps waiting at a barrier, one beside a
  spinning warp and one with every warp waiting and the watchdog off;
* l1_kill_queue, a CTA that faults while its loads are merged as fourth
  targets into a live CTA's 64 line misses, at 400 to 500 cycles of latency;
* gatom_kill_wait and gatom_kill_queued, kills of a CTA whose global atomics
  wait for the L1 port and the exclusive sequencer while a live CTA's loads
  hold every MSHR at 400 cycles of latency, the second while an issued atomic
  has not yet entered the load-store unit.
* kill_lsu_held, a kill of a one-warp CTA on sub-core 0 while a live CTA's
  misses hold every MSHR at 400 cycles of latency and a live load of the same
  sub-core waits at the load-store port;
* kill_m2_fifth, a kill while a live CTA's fifth load to a missing line holds
  the L1's lookup stage, with the killed CTA's load, a hit, behind it in the
  load-store stream;
* kill_coalesce_hold and kill_store_coalesce, the same hold with the killed
  CTA's 32-line load or 32-line store in the coalescer. The store may still
  send its lines, and word 0 of each line already holds the stored value, so
  the compared image is the same whether or not a line is sent and the other
  31 words of each line must be unchanged.

In the seed-1 runs the killed store of kill_store_coalesce sent its last three
lines after the kill, when the hold ended, and its CTA was released 5 cycles
after their last write response. kill_lsu_held was also run with the kill
delay swept from 60 to 1,500 cycles in steps of 20, and no drain exceeded 11
cycles. The run file keeps one kill, 250 cycles after the first slow read.

On the tree with the kill rule of the interface specification's containment
section, the make test run of the CI (``bash .ci/run``) gave drains of 8
cycles for kill_m2_fifth and 10 for kill_coalesce_hold, which were released
212 and 214 cycles after the kill before that rule.

These four kills are timed from the AXI port. The testbench writes KILL_TAG a
set number of cycles (``+kill_delay``) after the first read address in a range
(``+kill_read_lo``, ``+kill_read_hi``), so the kill lands inside a 400-cycle
miss whatever the admission time.

The L1 unit test times the L1's share alone: a killed CTA's target in the
last slot of the last of 64 four-target lines in the serve queue, and a
killed CTA's hit behind them (microarchitecture specification, section 6.2).

A second set of cases puts an instruction of the recorded warp that is
older than its fault behind live work, where it keeps a place that its own
fault can still need:

* fault_drain_store_wait, a load hit behind a live CTA's 32-line stores whose
  write responses come 600 cycles late;
* fault_drain_shared_atomic, a load hit behind eight warps of 32-lane shared
  atomics on one word;
* fault_drain_shared_fifth and fault_drain_shared_range, a shared load behind
  a fifth load to a missing line, in and out of the CTA's window;
* fault_drain_mshr_full, a load hit behind live misses that hold every MSHR;
* fault_drain_global_atomic, two older global atomics with forced exclusive
  failures beside a live CTA's atomics on other lines;
* fault_drain_store_store, an older store behind slow live stores.

kill_store_wait, kill_shared_atomic_wait and kill_barrier_slow_load kill a
CTA through KILL_TAG beside the same live work or at a barrier while a slow
load is outstanding. kill_return_backlog kills a CTA of the pnr
configuration while a register-bank flood holds completed loads of live
CTAs. make test-lsu holds the return port of the pnr configuration while one
CTA's loads take every live credit, kills that CTA, and checks that the 36
returns leave within the return path's share (microarchitecture
specification, section 6.1.1). Its "kill kept" case checks that a kept
shared load retires without a pass and that a kept four-line global load
passes a live 32-pass load. Known issue K30, now closed, names the cases
that failed and the mends that made them pass.

4.1 Park queue and kept requests
--------------------------------

A third set of cases checks the rules of the park queue and of kept
requests (architecture specification, sections 8 and 9). In most of them a
live CTA's misses hold every MSHR, and a faulting CTA must be released
within 64 cycles of the later of its fault and its last response. The cases
are listed in the following table.

===================== ========================================================
Case                  Content
===================== ========================================================
kept_older_load       eight one-warp CTAs each make one load that is out of
                      its window (lanes 16 to 31) or answered DECERR and then
                      fault with ILLEGAL, with the load alone or behind a
                      32-line load, so the kill finds it in a collector unit,
                      at the port or behind the coalescer; the record must
                      name the older load
kept_line_fill        four one-warp CTAs each load and store a line that a
                      live CTA fills for 2,500 cycles with four targets, then
                      fault; the fill watch requires a write and a second read
                      of each line before the fill's last beat
atom_st_ld            a global atomic add, a store and a load to the same
                      words in one warp, with the exclusive reads 300 cycles
                      late and two to five exclusive writes failed per line;
                      the words must end as stored and the load return them,
                      and a faulting CTA runs the same three instructions
                      before its fault
hits_under_misses     a one-warp loop of 100 dependent hits runs alone and
                      then beside 64 misses per round with a fifth target
                      waiting, and the cycles per hit of both runs are
                      printed
kill_two_close        two CTAs fault within one read latency of each other,
                      each with five kept misses, one line shared
kill_park_full        a KILL_TAG kill and two faulting CTAs with kept misses
                      while the live misses fill the park queue and hold the
                      stream
version_reg           VERSION is read through APB (interface specification,
                      section 6), beside a faulting CTA
atom_after_store      one warp stores to its own words, runs a global atomic
                      add on them and faults with ILLEGAL, with reads
                      answered after 20 to 40 cycles and writes after 8 to
                      400, each write reaching memory with its B. The words
                      must end as stored plus one. atom_after_store_inference
                      and atom_after_store_pnr run the same input.
===================== ========================================================

The cases and the three K30 cases were run with seed 1, with ``make
top-<case>``, on main with this testbench and on a scratch merge of main
with the load-store, L1, issue and launch changes of this round as they
stood at 23:00. The results are given in the following table, with the
largest drain printed.

========================= ============================== ==============================
Case                      Main                           Merge
========================= ============================== ==============================
kept_older_load           passed, 37 cycles              passed, 37 cycles
kept_line_fill            failed: every kept store       passed, 5 cycles
                          written after the fill, no
                          second read; 5 cycles
atom_st_ld                passed, 5 cycles               passed, 4 cycles
hits_under_misses         passed, 14 cycles; 63.0        passed, 16 cycles; 63.0
                          cycles per hit alone, 123.2    cycles per hit alone, 115.6
                          beside the misses              beside the misses
kill_two_close            passed, 11 cycles              passed, 10 cycles
kill_park_full            passed, 11 cycles              passed, 10 cycles
version_reg               failed: 0x028 reads zero with  passed, 16 cycles
                          pslverr set; 14 cycles
fault_drain_scratch_load  passed, 14 cycles              passed, 15 cycles
fault_drain_mshr_full     failed, 112 cycles             failed, 113 cycles, the kept
                                                         load entering the load-store
                                                         unit 97 cycles after the kill
rand_long_inference_4016  failed, 80 cycles              failed, 79 cycles, the kept
                                                         load's L1 request 62 cycles
                                                         after it entered the
                                                         load-store unit
========================= ============================== ==============================

On the merged tree of section 3.3 the same cases gave the same results,
apart from a drain of 4 cycles for kept_line_fill and 115.4 cycles per hit
beside the misses, and fault_drain_store_store passed with 4 cycles.

An earlier merge, at 22:30, failed kept_older_load with a drain of 318
cycles, released a few cycles after the DECERR answer of a kept load's probe
read, and held the answers of kept stores after their write responses, which
failed fault_drain_store_store (719 cycles) and make long seeds 5004 and
5007 (full compute) and 5007 (full inference). All of these pass on the
later merge, where fault_drain_mshr_full, which passed at 22:30 with 17
cycles, fails again. kept_older_load, kept_line_fill, atom_st_ld,
kill_two_close, kill_park_full, hits_under_misses and version_reg also
passed with seeds 2 to 4 on the earlier merge, apart from kept_older_load.

The fill watch shows what the drain bound alone cannot. On main the kept
stores of kept_line_fill wait for the live fill and then send their writes,
whose own responses restart the drain count, so the drain stays at 5
cycles although the stores waited about 2,100 cycles for the fill.

fault_drain_scratch_load had failed only because its timed kill of CTA
0xA4213 was never due. The case was cut down from seed 1057 of make long,
whose kill of that CTA was timed by the first write to its stack region.
The cut-down kernel of the CTA makes three loads and runs off its code
window (PC_RANGE at 0x108) before any spill, so no write ever reaches the
trigger range, and the model expects that PC_RANGE record. The testbench
now stops waiting for a kill when its CTA completes, and counts a kill that
was never written as an error only when the CTA did not end on a fault of
its own.

4.2 Kept accesses behind live work
----------------------------------

The places of the interface specification's list of waits (Faults and error
records, section 5.2.1) that depend on live work, or did before the return
credit, store credit, exclusive read and L1 hold and pass registers gained
bounds of their own, have directed cases. In most of them a one-warp CTA
makes a global access and then faults with ILLEGAL, so the access is older
than the recorded fault and is kept, while a clean CTA holds the resource
that the access waits for. The cases run under the drain checker's 64-cycle
bound like every other case. They are listed in the following table.

====================== ====================================== ==============================================
Place                  Cases (full, pnr)                      Live work
====================== ====================================== ==============================================
store credit at the    fault_drain_store_store,               4 warps of 32-line stores, write responses 600
sub-core port          kept_store_credit_pnr,                 cycles late, on the kept warp's sub-core
                       kept_spill_credit,
                       kept_spill_credit_pnr
L1 park queue, behind  kept_store_park,                       4 warps each load a line and store to it at
a store                kept_store_park_pnr                    once, 600 cycles late, so the store parks for
                                                              the line's fill
exclusive sequencer    fault_drain_global_atomic,             2 warps of global atomics, 300 cycles late,
                       kept_atomic_sequence,                  and in the two new cases 8 exclusive writes
                       kept_atomic_sequence_pnr               of each line failed
return credit at the   fault_drain_mshr_full (full            16 warps of six loads each, 500 cycles late
sub-core port          configuration only)
L1 request port        fault_drain_store_wait,                32-line stores 600 cycles late
                       kill_park_full,                        (fault_drain_store_wait), or 6 warps that load
                       kept_port_closed,                      the same 32 lines 600 cycles late, so fifth
                       kept_port_closed_pnr                   and sixth targets fill the park queue
return credit, every   kept_credit_wait,                      64 loads of 16 warps, four per warp, answered
live credit taken      kept_credit_wait_inference             after 1,000 cycles
L1 kept register,      kept_register_store_hit                74 line misses at 2,000 cycles take every MSHR
store, with a second                                          and fill the park queue and the hold and pass
killed CTA's hit                                              registers
behind it
L1 request port, a     kill_port_live_hold,                   75 line misses at 2,000 cycles, the last held
KILL_TAG kill, live    kill_port_live_hold_inference,         in the port register
request in the port    kill_port_live_hold_pnr
register
L1 request port, a     kill_behind_port_shared_load,          75 line misses at 2,000 cycles, the last held
killed or kept shared  kill_behind_port_shared_store,         in the port register
pass or a kept hit     kill_behind_port_kept_shared_load,
behind the live        kill_behind_port_kept_shared_store,
request in the port    kill_behind_port_kept_hit,
register               kill_behind_port_shared_load_pnr,
                       kill_behind_port_kept_shared_load_pnr,
                       kill_behind_port_kept_shared_atomic,
                       kill_behind_port_shared_load_inference
L1 request port, a     kill_behind_port_atomic                75 line misses at 2,000 cycles, the last held
dropped global                                                in the port register
atomic's marker behind
the live request
L1 kept register,      kill_behind_kept_store,                72 line misses at 2,000 cycles take every MSHR
store, behind live     kill_behind_kept_store_line,           and fill the park queue, and two store lines
stores in the hold and kill_behind_kept_store_shared,         wait in the hold and pass registers
pass registers         kill_behind_kept_store_pnr,
                       kill_behind_kept_store_line_pnr
exclusive sequencer    kill_behind_sequencer,                 4 warps of global atomics on 4 lines, 300
and its queue full, a  kill_behind_sequencer_hit,             cycles late, 8 exclusive writes of each line
fourth atomic in the   kill_behind_sequencer_shared,          failed
coalescer              kill_behind_sequencer_shared_loop,
                       kill_behind_sequencer_pnr
load-store port        kill_behind_store_line,                a global atomic on half a line, 300 cycles
register, a store      kill_behind_store_line_hit,            late, 8 exclusive writes failed, and a store
line behind another    kill_behind_store_line_shared,         to the other half
CTA's atomic           kill_behind_store_line_shared_loop,
                       kill_behind_store_line_pnr,
                       kill_behind_store_line_shared_pnr,
                       kill_behind_store_line_kept,
                       kill_behind_store_line_inference
L1 park queue, behind  kill_behind_park_store,                a line loaded at 2,000 cycles and stored to at
a store, with another  kill_behind_park_store_loop            once, so the store parks for the fill
faulting CTA's hit
m2, a probe FIFO       kill_behind_probe_fifo,                none, the 32 kept line misses of a faulting
entry, behind another  kill_behind_probe_fifo_hit,            CTA at 2,000 cycles hold every probe entry;
killed CTA's kept line kill_behind_probe_fifo_hit_3cta and    in the 3cta cases two such CTAs are ahead of
                       its _pnr and _inference forms          the hit
m2, behind a kept load kill_behind_park_probe and its _pnr    a live CTA's 64 misses at 4,000 cycles hold
from the park queue    and _inference forms                   every MSHR, and another killed CTA's 8 probe
                                                              reads at 2,000 cycles every probe entry
====================== ====================================== ==============================================

The spill of kept_spill_credit comes from the fourth of four nested
diverging branches, which makes the stack nine entries deep, and it is
followed at once by the illegal word. kept_port_closed and
kept_port_closed_pnr admit the faulting CTA first, so its line is installed
before the port closes, and its hit comes 150 delay rounds later. The pnr
cases use the same kernels as the full ones with all warps on the one
sub-core.

The new cases were run once with seed 1 on main (commit a20418a) with
``make top-<case>`` or ``dv/tb/oc_run_case.py``. Each was then run again with
``+axi_debug`` to find the cycle at which the kept access reached AXI. The
results are given in the following table. The descriptor and completion
cycles are the testbench's (``TIME`` lines), and the AXI cycle is the
memory model's, whose count starts about five cycles later, at the end of
the first reset.

======================== ====== ====== ========== ========== ========== =====
Case                     Config Result Last       Kept       Completion Drain
                                       descriptor access on
                                       beat       AXI
======================== ====== ====== ========== ========== ========== =====
kept_spill_credit        full   passed 67         8,843      9,457      4
kept_spill_credit_pnr    pnr    passed 127        6,452      7,067      4
kept_store_credit_pnr    pnr    passed 127        11,880     12,495     4
kept_store_park          full   passed 76         2,204      2,807      4
kept_store_park_pnr      pnr    passed 163        2,950      3,565      4
kept_atomic_sequence     full   passed 67         11,340     11,434     11
kept_atomic_sequence_pnr pnr    passed 87         11,331     11,425     11
kept_port_closed         full   failed -          none (hit) -          229
kept_port_closed_pnr     pnr    failed -          none (hit) -          288
======================== ====== ====== ========== ========== ========== =====

Every kept store, spill and atomic reached AXI between about 2,100 and 11,800
cycles after its CTA's last descriptor beat, behind the live work, and its
CTA was released within 11 cycles of its own last response. The kept store
of kept_store_park reached AXI 17 cycles after the live store ahead of it.
kept_port_closed and kept_port_closed_pnr stop on the drain bound. The hit
entered the load-store unit 5 cycles before the kill and reached the L1 214
cycles (full) and 266 cycles (pnr) after it, and the CTA was released 229
and 288 cycles after the kill with nothing outstanding. A hit has no AXI
response of its own, so its wait at the closed port counts in full (known
issue K30). With seeds 2 and 3, kept_spill_credit_pnr, kept_store_park_pnr
and kept_atomic_sequence_pnr passed with the same drains, and
kept_port_closed_pnr failed with drains of 240 and 279 cycles.

The older cases of the first table were run again with seed 1 on the same
commit. fault_drain_store_store (4 cycles), fault_drain_global_atomic (12)
and kill_park_full (10) passed, and fault_drain_mshr_full (113) and
fault_drain_store_wait (517) failed on the drain bound as known issue K30
lists.

5 Reset in traffic
==================

A reset case asserts ``rst_n`` at a set cycle. The testbench resets its AXI
memory with the block, checks that no port transfers while the block is in
reset and for the two edges that the synchronizer takes, then sends a
descriptor beat and an APB read of ID in the first cycle after the internal
reset ends. The CTAs before the reset are not compared. A line that one of
them may have stored to is not defined after the reset, so it is left out of
the compare, and so is every value loaded from it. The CTAs after the reset
must match the model, and their inputs are written by the host after the
reset where the case checks that no cache line survived it. The cases are
reset_loads, reset_stores, reset_refill, reset_kill (a reset six cycles after
a kill, while the killed CTA drains) and reset_apb (a reset in the access
phase of an APB read).

The block has one reset, ``rst_n``, and its ports are the descriptor
stream, the completion stream, the AXI master and APB. The following table
lists what the top-level reset cases do to each port.

================= ================================ ================================
Port              Reset in traffic                 First cycle after the reset
================= ================================ ================================
descriptor stream descriptors offered through the  a beat offered, which must be
                  reset (every case)               taken in the second cycle
completion stream held low from the start, with 16 not tested, the block has no
                  faulting CTAs sent before the    completion to offer
                  reset (reset_done_held)
AXI reads         loads, refills and exclusive     not tested, the block starts no
                  reads outstanding                read in that cycle
AXI writes        stores, exclusive writes and     not tested, as for reads
                  stack spills outstanding
APB               a read cut in its access phase   a read of ID (every case) or a
                  (reset_apb)                      write of STARVE_BOUND
                                                   (``+reset_first_write``), with
                                                   no wait state
================= ================================ ================================

With ``+reset_registers`` the testbench writes IRQ_ENABLE, STARVE_BOUND and
ATOM_RETRY before the reset, and after it checks that ``irq`` is low and that
IRQ_ENABLE, IRQ_STATUS, ERR_COUNT, ERR_TAG, STARVE_BOUND and ATOM_RETRY read
their reset values (STARVE_BOUND the value of the first write where there is
one). A register that the run file sets is left out, because the testbench
writes it again after the reset. The cases that use these checks are
reset_pnr (the pnr configuration, loads and stores in flight),
reset_done_held (a reset while the completion stream has been held low from
the start and 16 CTAs that fault on their first instruction have been sent,
after which only the new CTAs' completions and record may appear) and reset_atomic_spill (a reset while one CTA's global
atomics hold an exclusive sequence and another CTA spills its stack, both
300 cycles late, after which the host rewrites the atomics' lines).

The launch unit test test-launch-reset asserts the reset inside a descriptor
and inside an APB write, in its setup or its access phase, while a CTA runs.
Both ports offer transfers through the reset. In the cycle in which the reset
ends the stream offers its next beat and an APB access starts its setup phase.
The test checks that nothing is taken during the reset, that the beat is taken
in the second cycle and the access completes without a wait state, and that
the cut write has no effect. The stream either starts a whole descriptor,
which must complete, or sends the rest of the cut one, which must be rejected
with REJ_LENGTH under the tag of its first beat.

6 Cover points
==============

The cover points are listed in the following table with the test that hits
each. A point without a test says so.

==================================================== ==============================
Cover point                                          Test
==================================================== ==============================
every opcode of both builds                          test-issue, int_ops, fp32_ops,
                                                     fp16x2, fp64, idp4a, sfu
every illegal-encoding class of isa 2.4              test-issue, faults
every fault cause                                    faults, bar_rules, bar_timeout,
                                                     stack_ovf, atomic_noexcl,
                                                     bus_ld_lines, bus_st_lines
every descriptor rejection                           desc_reject, desc_reject_pnr
divergence, nested, looped, EXIT inside divergence   branches, div_loop, div_paths,
                                                     exit_div
stack at eight entries and overflow                  div_paths, stack_ovf
barrier by a partial warp                            bar_partial
full warps closing and opening phases in one cycle   bar_same_cycle
two and four warps at one barrier in one cycle,      test-launch
closing one, two or four phases, or mismatching
same-warp store then load, global and shared         st_ld_same
store, barrier, load by another warp                 bar_neighbour
write-after-read through the collectors              st_overwrite
back-to-back dependent pair, register and predicate  dep_pair
branch with an empty I-buffer                        bra_ibuf
load miss, store, load on one line                   ld_st_ld
64 reads in flight                                   vadd
conflict-free and stride-2 shared access             smem_stride
32 lanes atomic on one shared word                   atomics
32 lanes atomic on one global word                   atomics, gatom_retry
global atomic retried below and at ATOM_RETRY        gatom_retry
global atomic past ATOM_RETRY, one or two lines      gatom_retry_limit
ATOM_RETRY written to 2 and to 0 before launch       gatom_retry_two,
                                                     gatom_retry_zero
kill while an exclusive read or write waits for the  test-lsu
L1 port
kill of a global atomic that waits for the sequencer test-lsu, gatom_retry_limit
load passing a global atomic that waits for the      test-lsu
sequencer
killed CTA's loads, stores and shared passes behind  test-lsu, rand_compute_1,
a held stream, dropped before the L1                 rand_gatom_1
older instruction of the recorded warp checked off   test-lsu, fault_drain_store_wait,
the stream (kept path)                               fault_drain_shared_atomic
older global atomic of the recorded warp running its test-lsu, gatom_retry_last,
exclusive sequence after the kill                    fault_drain_global_atomic
kept store, spill, atomic or hit behind live work,   the cases of section 4.2
full and pnr configurations
killed CTA's returns behind a held return port, pnr  test-lsu
random initial values with a reset that starts low   rand_pnr_1_init3,
                                                     rand_pnr_1_init5
ALU collector unit reported free before its first    test-collect, fma_loop
half leaves
launch that waits for registers                      regs_full
registers and shared memory zero at start            zero_init
reset in traffic, access in the first cycle after    reset_loads, reset_stores,
                                                     reset_refill, reset_kill,
                                                     reset_apb, reset_pnr,
                                                     reset_done_held,
                                                     reset_atomic_spill,
                                                     test-launch-reset
registers at their reset values after a reset in     reset_pnr, reset_done_held,
traffic, APB write in the first cycle                reset_atomic_spill
kill while a spill is in flight                      spill_kill
APB kill                                             cause_kill, kill_inflight,
                                                     kill_held, kill_barrier
kill of a global atomic waiting behind load misses   gatom_kill_wait,
                                                     gatom_kill_queued
cache invalidate between launches                    inval_relaunch
load in flight at EXIT, late DECERR, slot reused     exit_decerr
store rejected on a line valid in the L1             st_slverr_l1
ALU results flooding one register bank               bank_flood
mixed tenants under random AXI timing                tenant_mix_1 to 5
all L1 splits in both configurations                 test-l1
killed target behind a full serve queue, killed hit  test-l1, l1_kill_queue
FP32/INT32 results for one bank in every cycle       test-writeback
while SFU, variant, load and zeroing writes wait
kill while full MSHRs hold the load-store path       kill_lsu_held
kill behind a fifth target waiting in the L1         kill_m2_fifth
kill while the L1 holds the coalescer, load or store kill_coalesce_hold,
                                                     kill_store_coalesce
load returns beside a register-bank flood            ret_flood
younger warp streaming SFU instructions beside older sfu_starve
streaming warps, starvation bound
==================================================== ==============================

7 Targets measured
==================

The figures that tests measure are listed in the following table.

====================================== ============ ==================================
Figure                                 Target       Measured by
====================================== ============ ==================================
FP32 lane occupancy, dependent FMA,    >= 90%       top-fma_loop, counter FP32_BUSY
8 warps per sub-core                                over the issue window
AXI reads in flight                    64           top-vadd, AXI memory model
shared access passes                   1 and 2      test-lsu
drain after kill                       64 cycles    every case that kills a CTA, from
                                                    the drain checker's figure
====================================== ============ ==================================

Two cases print figures that the specification gives no number for, and fail
only on their results and on the order below. ret_flood runs a hostile CTA
whose four warps on sub-core 0 load a word of 32 lines four times a round and
write 64 ALU results a round, beside two clean CTAs whose warps on sub-cores 1
to 3 stream loads that hit in the L1. In the first half of the run the ALU
results avoid the register bank of the hostile loads, and in the second half
they all go to it. The load rate of a half is the clean CTAs' load bytes
(49,152 per CTA) divided by the cycles from the first clean descriptor's last
beat to the last clean completion, both taken at the ports (the ``TIME`` lines
of the testbench output). The flood aims at one bank only if warp 4k of the
hostile CTA sits in warp slot k, which the specification does not state.
sfu_starve runs three one-warp CTAs that each issue 400 SFU instructions back
to back and a younger one-warp CTA that issues 16, all on sub-core 0, with
STARVE_BOUND written to 32. The younger CTA must complete before every older
one.

The figures of one run of each are given in the following table (seed 1,
``make top-ret_flood`` and ``make top-sfu_starve``).

=============================================== =================================
Figure                                          Result
=============================================== =================================
clean load rate, ALU results in other banks     7.11 bytes per cycle
clean load rate, ALU results in the load bank   6.90 bytes per cycle
younger SFU CTA, completion                     cycle 1,147, before the older
                                                three (15,956 to 16,014)
=============================================== =================================

8 Proofs
========

8.1 SIMT stack
--------------

``make formal-issue-simt`` checks the SIMT stack with SymbiYosys at a reduced
size, with groups of two entries instead of four. The stack keeps two groups
on chip, so four entries are on chip, and the local-memory layout, the spill
and fill rules and the overflow rule are those of the interface
specification (stack region) at that size. The sizes are listed in the
following table.

=========================== =====
Size                        Proof
=========================== =====
entries per group           2
on-chip entries, top incl.  4
stack region per warp       1 group (16 bytes)
entries per warp in all     6
warp slots                  2
PC bits that can be set     2
=========================== =====

The harness drives the stack as issue does: an operation only for a live warp
that is not busy, EXIT only for active lanes, and no split that would exceed
the stack, which issue faults with STACK_OVF. Kills, barrier releases and new
warps in free slots come at any time. A local-memory model accepts each
request after any delay, keeps the words that a spill wrote, and answers a
fill after any delay with those words or with a bus error. The harness keeps a
reference stack of the mask, PC, reconvergence PC and parent of every stack
position. The proof reads a model of the register-file macro that keeps the
four rows that this size addresses and fails on any other row.

The properties are the following, checked in every cycle of the bound:

* the children of a split are disjoint and their union is the parent;
* a split stores the old top and the not-taken child with the masks of the
  branch rules, and the kept child that runs first becomes the top;
* every stored position lies inside its parent and apart from its siblings,
  and the top lies inside the live lanes, inside its parent and apart from
  its siblings;
* the on-chip entries plus the spilled entries equal the reference depth;
* a pop returns the entry of the reference position, less the exited lanes,
  also when the entry came back from the region;
* a fill writes back exactly the entries of the reference positions that
  were spilled;
* no pop reads a level that is out in the region or before its fill has been
  written;
* every spill and fill is one group inside its own warp's region;
* the overflow output is asserted for a diverging branch exactly when the
  branch would exceed the stack;
* after a fill answered with a bus error the warp writes nothing, pops
  nothing and stays busy until it is killed.

The properties that need no reference stack are also written as concurrent
SVA in the SIMT stack checker, which runs in the unit test and at the top
level at the shipped size: the split masks and stored entries, pops only
from on-chip levels, a spill or fill inside its region, a fill that returns
what was spilled, the overflow rule and the hold after a fill error. The
reference-stack properties are written only in the harness, and in
simulation the unit test compares the active mask and the next PC with its
own stack model instead.

The tasks of the target are listed in the following table, with the warps
that the harness sets up and the lanes that can be active. The times were
taken with ``make formal-issue-simt``, which runs the four tasks two at a
time, on the project's 8-core machine while it carried other runs.

========== ===== ===== ===== ===== ================================= =========
Task       Warps Lanes Mode  Depth Result                            Wall time
========== ===== ===== ===== ===== ================================= =========
deep       1     3     BMC   21    no assertion fails in steps 0     80 s
                                   to 20
reach      1     3     cover 21    spill, fill, pop of the filled    32 s
                                   entry and fill bus error reached
pair       2     4     BMC   14    no assertion fails in steps 0     39 s
                                   to 13
pair_reach 2     4     cover 14    spill and overflow reached        7 s
========== ===== ===== ===== ===== ================================= =========

A cover run fails unless every one of its cover points is reached. The pop of
a filled entry is first reached in step 20, after the spill in step 8 and the
fill in step 18, so the deep task holds every step of that path. An overflow
needs three nested splits and so four lanes, which only the pair size has. The
pair task checks two warps that share the spill engine and the single fill
buffer, to a depth that holds a spill and the pops after it but not a fill.
The whole target took 82 s. In an earlier run of the deep and reach sizes,
with a load average above 30 on the machine, the deep check reached step 20
after 230 s and the reach run reached the pop of the filled entry after 403 s.

9 Coverage
==========

make test builds every unit and top-level testbench with Verilator's
``--coverage-line`` and ``--coverage-user``, because it runs each test
target with ``COVERAGE=1``. Every simulation writes its own coverage file
under ``build/coverage/<test target>/``, and a test target removes the files
of its earlier runs before it starts. A kept binary depends on a stamp of its
coverage flags, so a change of ``COVERAGE`` rebuilds it. ``make coverage``
merges the files of every test of make test with ``verilator_coverage`` and
reports the figures of the shipped RTL, which is the file list of
``rtl/oc_sm_compute.f`` and ``rtl/oc_sm_inference.f``. The testbenches, the
checkers and the macro models are not counted. A unit is a folder under
``rtl/``.

Verilator places a point on every procedural block, case item and branch
arm (if, else and the two arms of a conditional operator), and each point
spans a set of source lines. A source line is hit when a point that spans it
was hit in any instance and any test. A branch arm is counted in the same
way. Continuous assignments carry no point, and code that no build elaborates
has none, so neither is in the figures. The points that were not hit are
listed in ``build/coverage/missed.txt``.

The goal is 90% of the lines and 90% of the branch arms in total, with every
cover property hit. make coverage fails unless the goal is met, and CI fails
with it. The exit status of ``dv/tools/coverage.py`` is given in the
following table, and make prints it in its error line.

====== ===================================================================
Status Meaning
====== ===================================================================
0      goal met
1      broken run: a test of make test that is not a known failure wrote
       no coverage file, a file is unreadable or holds a line that is not
       parsed, verilator_coverage failed, an exclusion has no reason or
       excludes nothing, or the script stopped on an error
3      goal missed: the line or the branch figure is below 90%, or a cover
       property was never hit
====== ===================================================================

A test that stops on a failed assertion or ``$fatal`` writes no coverage
file, because Verilator writes the file only at ``$finish``. A test that is
listed in ``dv/known_failures.txt`` and wrote no file is named in the report
and left out, and the figures and the verdict are those of the other tests.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line: a source
file, optionally with a line or a range of lines, and the reason.

9.1 Cost of the coverage flags
------------------------------

The cost of the flags was measured on two unit testbenches. Each was built
cold, without ccache, with and without the flags at the same time, while
other jobs kept the 8-core machine at a load average near 15. The build time
is Verilator's own figure for translation and C++ compile, and the run time
is the simulation's wall time. The results are given in the following
table.

=================== ================= ================= ===================
Testbench           Generated C++     Build             Runs
=================== ================= ================= ===================
test-alu, without   6.0 MB, 19 files  66 s              3.8 s
test-alu, with      6.9 MB, 25 files  75 s (+13%)       4.7 s
test-lsu, without   12.1 MB, 35 files 288 s             68 s, three seeds
test-lsu, with      14.0 MB, 43 files 371 s (+29%)      65 s, three seeds
=================== ================= ================= ===================

The runs of test-lsu took the same time within the spread that the load
causes.

The full-compute testbench was built in the same way (``make
build/tb/full-compute/Voc_tb_top TB_JOBS=2``, without ccache), at different
times. Without the flags it took 672 s, 67 s in Verilator and 595 s of C++
compile, at a load average near 12. With the flags and every file at -O1,
Verilator took under two minutes, but the C++ compile had not ended after 65
minutes, at load averages of 7 to 22, when it was stopped. The full-inference
build, with ccache, was stopped after 78 minutes in the same state. The design
is flattened into the testbench, so every instance registers its own points,
about 84,000 registrations in the slow code and 40,002 of them in one
generated function. The compile that had not ended was the group of slow
files that holds them. That group was compiled again by hand at -O0 with the
same flags otherwise (without the precompiled header) and took 121 s.

A coverage build of a top-level testbench therefore compiles its slow code at
-O0 and the rest at -O1, where a build without coverage compiles everything at
-O1. The slow code runs once, at construction. With this setting the
full-compute build took 509 s, 69 s in Verilator and 429 s of C++ compile, at
a load average near 8, and generated 158 MB of C++ in 148 files against 118
MB in 106 files without coverage. The simulation of top-vadd took 1.9 s with
coverage and 1.1 s without, by Verilator's own figure, each run beside other
cases.

9.2 Cover properties
--------------------

The cover points of section 6 that a checker can see in one cycle are
written as cover properties in the checkers, as listed in the following
table. make coverage prints the hit count of every cover property of the
checkers, these and the L1 checker's own, summed over every test.

================================================ ============================
Cover point                                      Cover properties
================================================ ============================
every opcode of both builds                      ``c_op_<opcode>``, picked
                                                 for issue without a fault
                                                 (``oc_issue_chk``)
every fault cause                                ``c_fault_<cause>``, a
                                                 FAULT completion with that
                                                 cause (``oc_launch_chk``)
every descriptor rejection                       ``c_rej_length``,
                                                 ``c_rej_field``,
                                                 ``c_rej_capacity``
divergence, nested, EXIT inside divergence       ``c_split``,
                                                 ``c_split_nested``,
                                                 ``c_exit_divergent``
                                                 (``oc_simt_stack_chk``)
stack at eight entries and overflow              ``c_spill``, ``c_fill``,
                                                 ``c_fault_stack_ovf``
barrier by a partial warp                        ``c_bar_partial_warp``
load miss, store, load on one line               ``c_store_waits``
                                                 (``oc_l1_chk``)
64 reads in flight                               ``c_mshr_full``
registers and shared memory zero at start        ``c_rf_zero``,
                                                 ``c_smem_zero``
kill while a spill is in flight                  ``c_kill_in_spill``
APB kill                                         ``c_fault_killed``
cache invalidate between launches                ``c_l1_inval``,
                                                 ``c_ic_inval``
all L1 splits in both configurations             ``c_split_1`` to
                                                 ``c_split_3``,
                                                 ``c_split_change``
killed target behind a full serve queue          ``c_dead_read``
================================================ ============================

The other cover points of section 6 are sequences over several units or
instructions (an ordering case, a retry count, a reset) and are not written
as properties. They are hit only by the tests that section 6 names.

9.3 Figures
-----------

The figures over all of make test were taken from a clean-clone ``bash
.ci/run`` on six cores, where make coverage read the 141 coverage files of
96 test targets (test-model writes none). They are given in the following
table. The goal was met, and all 81 cover properties were hit. No exclusion
is in ``dv/coverage/exclusions.txt``.

========= ============ ============ ============== ==============
Unit      Lines        Lines hit    Branch arms    Arms hit
========= ============ ============ ============== ==============
collect   362          99.7%        98             100.0%
common    23           100.0%       24             100.0%
exec      611          99.5%        206            99.5%
fetch     420          100.0%       156            100.0%
issue     913          99.8%        244            96.3%
l1        502          100.0%       214            100.0%
launch    805          99.0%        254            98.4%
lsu       683          99.7%        208            99.0%
pkg       30           100.0%       0              none
top       1            100.0%       2              100.0%
total     4,350        99.6%        1,406          98.9%
========= ============ ============ ============== ==============

Verilator places line and branch points only in procedural code, so the
continuous assignments of the RTL carry no point and are not in these
figures.

Earlier, the unit tests alone gave 98.5% of 4,164 lines and 97.1% of 1,344
branch arms, with 33 of the 81 cover properties reached only at the top
level. make coverage itself takes about 5 s.
