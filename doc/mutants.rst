==============================
Ocotea-SM Mutant Testing
==============================

1 Mutants
=========

A mutant is a one-line fault placed deliberately in a copy of the RTL to
find out whether the unit test of that unit notices it. Mutants are test
bugs. They are applied only to copies of the tree under ``build/mutants/``
and never to the product sources. A mutant is killed when its unit test
fails, including through an assertion or the testbench cycle watchdog, and
it survives when the test passes.

The table ``dv/mutants/mutants.tsv`` holds 30 mutants, 15 in control logic
and 15 in datapath, spread over the launch, fetch, issue, collect, exec,
lsu and l1 units. Each row gives the file, the line, the old text, the new
text, the unit and the test that must kill it. The table was committed
before any run.

2 Drawing the lines
===================

2.1 Candidate lines
-------------------

A candidate line is a line of a unit's ``.sv`` file under ``rtl/launch``,
``rtl/fetch``, ``rtl/issue``, ``rtl/collect``, ``rtl/exec``, ``rtl/lsu`` or
``rtl/l1`` that sits in an ``always_ff``, ``always_comb`` or ``assign``
statement or in a function body, and to which at least one operator of
section 2.3 applies. Unit packages (``*_pkg.sv``) are left out because the
testbenches share their types and constants. Reset branches (any line that
names ``rst_n``), loop headers and lines with system tasks are left out.
Operators only match outside brackets and braces, so widths, part selects
and replication counts are never changed.

2.2 Control and datapath
------------------------

A line is control when it is an ``if``, ``else if`` or ``case`` selector
line, or when a name it assigns has a part (split at underscores) that is
one of valid, vld, ready, rdy, en, enable, state, cnt, count, sel, select,
ptr, grant, gnt, go, accept, push, pop, fire, stall or busy, or that ends in
valid, ready or enable (``m_axi_awvalid``). A continuation line takes the
names of the statement it continues. Every other candidate line is
datapath.

2.3 Operators
-------------

The operator list is ``dv/mutants/operators.tsv``. Each drawn line gets one
operator, chosen from those that apply to it by the SHA-256 hash of its
file and line number. The operators are listed in the following table.

================ ======================================================
Operator         Fault
================ ======================================================
eq_to_ne         ``==`` becomes ``!=``
ne_to_eq         ``!=`` becomes ``==``
land_to_lor      ``&&`` becomes ``||``
lor_to_land      ``||`` becomes ``&&``
and_to_or        binary ``&`` becomes ``|``
or_to_and        binary ``|`` becomes ``&``
add_to_sub       ``+`` becomes ``-``
sub_to_add       ``-`` becomes ``+``
lt_to_le         ``<`` becomes ``<=``
gt_to_ge         ``>`` becomes ``>=``
ge_to_gt         ``>=`` becomes ``>``
invert_cond      the condition of an ``if`` is inverted
const_plus_one   an unsized decimal constant is one too large
drop_term        the last operand of an ``&&`` or ``||`` chain is dropped
swap_ternary     the two arms of a ternary are exchanged
enable_stuck0    an enable is tied to zero
================ ======================================================

Only the first match on the line is changed.

2.4 Draw
--------

``dv/mutants/draw.py`` lists the candidate lines of a committed revision,
writes the control and datapath lists to ``build/mutants/draw/`` and
shuffles each with ``shuf --random-source``. The random source is a fixed
byte stream, the SHA-256 digests of the seed string followed by a counter,
so the draw repeats exactly for one seed, revision and coreutils ``shuf``
(9.7 was used). Lines are then taken from the shuffled lists in turn, one
unit after another, so every unit receives four or five rows. The table
was drawn at revision ffa449b0 from 1261 candidate lines with the
following command::

   python3 dv/mutants/draw.py --seed "ocotea-sm mutants 1"

The seed and revision are recorded in a comment line of the table.

3 Running
=========

``make mutants`` runs ``dv/mutants/run_mutants.py``. The target is defined
in ``dv/mutants/mutants.mk``. The runner first checks the table and the
waivers (columns, unique identifiers, known operators and classes, new text
different from old text, waivers that name rows, at most two waivers) and
stops with a failure on any problem. It then needs every named unit test to
pass unmutated on the revision under test (``MUTANT_REV``, default
``HEAD``). In CI the results of ``make test`` on the same revision are
passed with ``MUTANT_FLAGS="--baseline build/results/test.tsv"``. A test
missing from that file is run once in ``build/mutants/base/``, extracted
with ``git archive``. A test that fails unmutated makes its mutants not
counted. For each row the runner extracts the same revision into
``build/mutants/<id>/``, applies the row and runs the row's test with
``make BUILD=build <test>`` inside the copy. Make stops at the first
failing build or run of that test. The rows start in order of their test's
unmutated time, longest first, one per two cores and at most three at a
time (``MUTANT_JOBS`` overrides this). It prints one line per mutant and the
tally ``N killed, M survived, K not counted``, and writes
``build/mutants/results.tsv``. ``MUTANT_IDS`` runs a subset of the rows.

A row is applied only if its old text is found exactly at its line. When
the file has changed since the draw, the line number is carried forward
through ``git diff`` from the draw revision to the revision under test. A
line that the diff touches is gone and the row is not applied.
A line that moved unchanged into another file is followed there by a
``# moved:`` comment in the table, which names the row, the new file and
line, and the revision at which the line stands there. The row's other
columns stay as drawn.

Each mutant ends in one of the states in the following table.

=============== ======= =====================================================
State           Counted Meaning
=============== ======= =====================================================
killed          yes     the test failed
survived        yes     the test passed
not applied     no      the old text is not at the line
build error     no      Verilator or the C++ compiler reported an error
timeout         no      the test ran past four times its unmutated time, and
                        at least 600 s
baseline failed no      the test fails without the mutant
=============== ======= =====================================================

The target fails when a survivor is not in ``dv/mutants/waivers.tsv`` or
when any row is not counted. At most two waivers are accepted.

4 Results
=========

The first run used the committed table at revision 8e138468, started with
``make -f Makefile -f dv/mutants/mutants.mk mutants`` because the
top-level Makefile does not include the fragment yet. Every unit test
passed unmutated. The run took 1611 s of wall time with three mutants at a
time, including about 7 minutes of unmutated runs, on a shared 8-core
machine. The tally was 27 killed, 3 survived, 0 not counted. The results
are given in the following table.

=== =================================== ======== ============== ============ ============================================
ID  Line                                Class    Operator       Test         Result
=== =================================== ======== ============== ============ ============================================
M01 rtl/launch/oc_launch_alloc.sv:257   datapath land_to_lor    test-launch  killed: second completion for one tag
M02 rtl/launch/oc_launch_apb.sv:154     control  land_to_lor    test-launch  killed: interrupt status wrong after a clear
M03 rtl/launch/oc_launch_contain.sv:110 datapath eq_to_ne       test-launch  killed: wrong fault cause in the completion
M04 rtl/launch/oc_launch_contain.sv:119 control  invert_cond    test-launch  killed: wrong fault record
M05 rtl/launch/oc_launch_intake.sv:274  control  eq_to_ne       test-launch  killed: unexpected error record
M06 rtl/fetch/oc_fetch.sv:353           datapath sub_to_add     test-icache  survived, equivalent (section 5)
M07 rtl/fetch/oc_fetch.sv:366           control  swap_ternary   test-icache  killed: fetch checker redirect assertion
M08 rtl/fetch/oc_icache.sv:192          control  invert_cond    test-icache  killed: wrong warp on a port
M09 rtl/fetch/oc_icache.sv:227          datapath land_to_lor    test-icache  killed: miss-table checker assertion
M10 rtl/fetch/oc_icache_miss.sv:283     datapath land_to_lor    test-icache  killed: wrong instruction data
M11 rtl/issue/oc_issue.sv:351           control  land_to_lor    test-issue   killed: warp did not retire
M12 rtl/issue/oc_issue.sv:475           control  lor_to_land    test-issue   killed: fault count wrong
M13 rtl/issue/oc_scoreboard.sv:254      datapath sub_to_add     test-issue   killed: warp did not retire
M14 rtl/issue/oc_scoreboard.sv:270      datapath land_to_lor    test-issue   killed: quiet flag wrong
M15 rtl/collect/oc_opcoll.sv:270        datapath and_to_or      test-collect killed: bank arbiter checker assertion
M16 rtl/collect/oc_writeback.sv:170     control  land_to_lor    test-collect killed: wrong operand value
M17 rtl/collect/oc_writeback.sv:239     datapath or_to_and      test-collect killed: wrong operand value
M18 rtl/collect/oc_writeback.sv:317     control  land_to_lor    test-collect killed: wrong operand value
M19 rtl/exec/oc_fma.sv:309              datapath add_to_sub     test-alu     killed: result mismatch
M20 rtl/exec/oc_int_unit.sv:68          datapath swap_ternary   test-alu     killed: result mismatch
M21 rtl/exec/oc_sfu.sv:80               control  invert_cond    test-sfu     killed: control fields differ
M22 rtl/exec/oc_sfu_lane.sv:52          control  const_plus_one test-sfu     killed: result mismatch
M23 rtl/lsu/oc_lsu_arb.sv:99            control  lor_to_land    test-lsu     killed: no progress (watchdog)
M24 rtl/lsu/oc_lsu_coalesce.sv:201      datapath eq_to_ne       test-lsu     killed: wrong bank enable
M25 rtl/lsu/oc_lsu_return.sv:179        datapath swap_ternary   test-lsu     killed: unexpected fault cause
M26 rtl/lsu/oc_lsu_return.sv:199        control  eq_to_ne       test-lsu     killed: response to the wrong sub-core
M27 rtl/l1/oc_l1.sv:282                 control  invert_cond    test-l1      killed: no drain (watchdog)
M28 rtl/l1/oc_l1.sv:656                 datapath eq_to_ne       test-l1      killed: error without a failed fill
M29 rtl/l1/oc_l1.sv:717                 datapath land_to_lor    test-l1      survived, killed after section 5
M30 rtl/l1/oc_l1_wr.sv:161              control  eq_to_ne       test-l1      survived, killed after section 5
=== =================================== ======== ============== ============ ============================================

Line numbers are those of the draw. ``oc_sfu.sv`` changed between the draw
and the run, and M21 was applied at its carried-forward line 104.

4.1 Run of the current table
----------------------------

The table as it stands (M01 to M32 without M11 and M29) was run at revision
aeb112f with ``make mutants MUTANT_FLAGS=--no-baseline``, three mutants at a
time with Verilator's C++ through ccache, on the 8-core machine beside other
builds. It took 1,351 s of wall time. The tally was 29 killed, 1 survived
(M06, waived as in section 5) and 0 not counted. The unit tests were not run
unmutated by this run. They pass in ``make test`` on the same revision,
except the separate targets test-l1-rate and test-launch-barrier-kill, which
no mutant names. CI now runs ``make mutants`` after the unit tests (Verification Plan, section 2).

5 Survivors
===========

M29 changes the L1 idle output (``l1_lc_idle_m``) so that it is asserted
whenever the serve and write paths are empty, even with a request in the
pipeline or a line fill outstanding. The L1 testbench never looked at idle.
The checker ``rtl/chk/oc_l1_order_chk.sv`` now asserts that idle is never
asserted with a line read outstanding or requested on AR, a write accepted
and not yet answered on B, a write request on AW or W, or a response to
the load-store unit. Instruction-cache refills share the read channel and
are told apart by the top AXI ID bit.

M30 makes the write tracker report a pending write only for other lines,
so a load miss can allocate an MSHR and read a line whose write has not
been answered. The same checker keeps its own list of written lines, from
acceptance of the store in m2 to its B response, and asserts that no miss
allocates on a listed line.

Both were run again at revision 1c65115e, which adds the checker, with
``make -f Makefile -f dv/mutants/mutants.mk mutants MUTANT_IDS="M29 M30"``.
The unmutated ``test-l1`` passed, and both mutants were killed, M29 by
``a_idle_no_read`` and M30 by ``a_miss_after_write``. The run took 143 s.

M06 is waived as equivalent. The fetch hold count is two bits wide, is
loaded with 2 when a bundle returns and is otherwise only compared with
zero. Counting down it runs 2, 1, 0, and with the mutant it runs 2, 3, 0,
so it is non-zero for the same two cycles in both cases.

``make mutants-equiv`` proves this with eqy (``dv/mutants/equiv.mk``). The
script ``dv/mutants/equiv.py`` applies the row to a copy of
``oc_fetch.sv`` under ``build/mutants-equiv/``, where the old text must
occur exactly once, and runs eqy on the original against the copy with the
configuration ``dv/mutants/equiv_M06.eqy``, at the shipped size of 16 warp
slots. The hold counts are left unmatched because they differ in the middle
cycle, and every other net is matched by name. The partition of each warp
that holds its count and its selection eligibility is proved by k-induction
with SymbiYosys (smtbmc with yices) at depth 5. That depth suffices because
from any pair of counts a reload gives 2 in both, and without one the two
zero flags either fall together or differ within three cycles. The other
partitions are proved by SAT induction at depth 5. The target fails unless
eqy reports every partition proved.

``make mutants-equiv JOBS=4`` passed on the revision that splits the L1.
eqy proved all 992 partitions, 976 by SAT and the 16 hold partitions by
k-induction, in 301 s of wall-clock time on a machine shared with other
builds (133 s of processor time). The same configuration with the count
decremented by two instead of one, run once by hand as a control, reports
the 16 hold partitions not equivalent.

M34 removes the term that drops a barrier watchdog timeout when the
timed-out CTA has no waiting warp left in the cycle after the expiry. At the
draw the term could not take effect, because the warps released by a close
or a kill in that cycle still counted as waiting. The pick now leaves out the
warps released in the pick cycle, so the arrival that closes the barrier in
the expiry cycle wins over the timeout (Microarchitecture Specification,
section 7.2). test-launch sweeps the closing arrival over gaps of
BAR_WATCHDOG - 3 to BAR_WATCHDOG + 3 cycles after the first, with
BAR_WATCHDOG at 40, and expects a clean CTA up to a gap of 41 and a timeout
on the first warp after it. It also sweeps an APB kill across the same
expiry. ``make mutants MUTANT_IDS=M34`` at revision ff0f948 passed
test-launch unmutated in 111 s and killed M34 in 72 s, on the gap of 41
cycles (``watchdog against an arrival 41 cycles later: 1 records, want 0``).
The same command at revision 7c9c444, after the timing changes of the
barrier unit, gave the same result (test-launch unmutated in 147 s, M34
killed in 89 s on the same gap).
The same sweep fails on the tree before the change in the same way, so the
case also found the late drop of the timeout.

6 Table upkeep
==============

A row leaves the table only when it does not build or when its line is
gone. Later draws use a new seed and only add rows, with the next free
identifiers and a new draw comment that records the seed and revision.

The two-stage issue and the double line buffer rewrote the lines of M11
(``rtl/issue/oc_issue.sv``) and M29 (``rtl/l1/oc_l1.sv``), so both rows left
the table at revision 3e4d1d3. Two rows were then drawn in their place with
the following command, which numbers new rows after the highest identifier
in the table::

   python3 dv/mutants/draw.py --seed "ocotea-sm mutants 2" --control 1 --datapath 1

The load-return buffer per sub-core removed the line of M26
(``rtl/lsu/oc_lsu_return.sv``), so that row left the table at revision
9150330, and one control row (M33) was drawn in its place with::

   python3 dv/mutants/draw.py --seed "ocotea-sm mutants 3" --control 1 --datapath 0

They are M31 (``rtl/launch/oc_launch_done.sv:67``, control, and_to_or,
test-launch) and M32 (``rtl/fetch/oc_fetch.sv:286``, datapath, land_to_lor,
test-icache).

The L1's request hold register rewrote the line of M27
(``rtl/l1/oc_l1.sv``), so that row left the table at revision abb98da, and
one control row was drawn in its place with::

   python3 dv/mutants/draw.py --seed "ocotea-sm mutants 4" --control 1 --datapath 0

It is M34 (``rtl/launch/oc_launch_barrier.sv:369``, control, drop_term,
test-launch). Run alone at revision abb98da with
``python3 dv/mutants/run_mutants.py --no-baseline M34``, it survived in
113 s. It was waived in ``dv/mutants/waivers.tsv`` as the second of the two
waivers until a directed case covered the cycle of the watchdog's expiry.
Section 5 gives the case that now kills it, and the waiver is removed.

The split of the operand collector moved the line of M15 unchanged from
``rtl/collect/oc_opcoll.sv`` into ``rtl/collect/oc_collect_release.sv``
(line 91 at revision be0b12a), so the row follows it there through a
``# moved:`` comment and stays in the table.

The split of the coalescer and of the return stage into control parts and
slices moved the lines of M24 and M25 unchanged. M24 moved from
``rtl/lsu/oc_lsu_coalesce.sv`` into ``rtl/lsu/oc_lsu_coalesce_slice.sv``
(line 52 at revision 0a27e7a), and M25 from ``rtl/lsu/oc_lsu_return.sv`` into
``rtl/lsu/oc_lsu_return_ctrl.sv`` (line 201 at revision 2c17856). Both rows
follow their lines through ``# moved:`` comments and stay in the table.
Run alone at revision 01edc80 with
``python3 dv/mutants/run_mutants.py --no-baseline --jobs 1 M24 M25``, both
were killed by test-lsu at their new lines.

The split of the SFU moved the line of M21 unchanged from
``rtl/exec/oc_sfu.sv`` into ``rtl/exec/oc_sfu_ctrl.sv`` (line 106 at
revision 36c7489), and the shared result queue of the SFU and variant units
then moved it into ``rtl/exec/oc_result_queue.sv`` (line 57 at revision
e0dff5e). The table has a ``# moved:`` comment for each step, and the later
one is followed. Run alone at revision 10312f6 with
``make mutants MUTANT_IDS=M21``, M21 was killed by test-sfu in 26 s.

The write tracker's record of the CTA of each write rewrote the line of M30
(``rtl/l1/oc_l1_wr.sv``), so that row left the table at revision 23e6857,
and one control row was drawn in its place with::

   python3 dv/mutants/draw.py --seed "ocotea-sm mutants 5" --control 1 --datapath 0

It is M35 (``rtl/launch/oc_launch_alloc.sv:179``, control, invert_cond,
test-launch). Run alone at revision 23e6857 with
``python3 dv/mutants/run_mutants.py --no-baseline M35``, it was killed by
test-launch in 86 s (a split change that is never applied, so a CTA never
starts and the testbench's cycle watchdog ends the run).
