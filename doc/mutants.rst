Mutant testing
==============

We check the unit testbenches by planting one-line faults in the RTL and
running the unit test that should catch each one. Every fault is a row of
``dv/mutants/mutants.tsv``: the file and line, the old and the new text of
that line, and the test command. The rows are deliberate test bugs. They are
only ever applied to a copy of the tree, never to the design.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads each unit's RTL file list (package files are left
out, and the bound checkers sit in lists of their own, so they are never
drawn). A line is eligible when it holds a statement (an assignment, an ``if``
condition, a case item or a ``return``) and at least one operator below
applies to it. Comments, blank lines, declarations, port lists, port
connections, loop headers, generate blocks and bare ``begin``/``end`` lines are
skipped. An operator only changes the expression side of a statement, never
its target and never an index or part-select.

Each unit gets a share of the 30 rows in proportion to its eligible lines, with
at least two. Half the rows are control and half data. A line counts as control
when one of its signal names contains ``valid``, ``ready``, ``state``,
``count``, ``cnt``, ``ptr``, ``full``, ``empty``, ``stall``, ``grant``,
``busy``, ``last``, ``done``, ``flush``, ``enable``, ``fire``, ``pend`` or
``wait``, or has ``en`` or ``we`` as a whole part of the name. ``shuf`` picks
the lines of each unit and class, reading its random bytes from a SHA-256
stream of the draw seed, so the same seed gives the same draw.

The operators are tried in this fixed order, starting at a position picked
from the seed, file and line. The first one that applies is taken.

======================== ==================================================
operator                 change
======================== ==================================================
``invert_condition``     ``if (c)`` becomes ``if (!(c))``, or a ternary
                         condition is negated
``swap_equality``        first ``==`` and ``!=`` swapped
``swap_bitwise_and_or``  first ``&`` and ``|`` swapped
``swap_logical_and_or``  first ``&&`` and ``||`` swapped
``swap_add_sub``         first binary ``+`` and ``-`` swapped
``constant_off_by_one``  first constant plus one (minus one if it would
                         overflow its width)
``swap_less_less_equal`` first ``<``, ``<=``, ``>`` or ``>=`` swapped with
                         its strict or non-strict partner
``force_zero``           first signal term replaced by ``'0``
``force_one``            first signal term replaced by ``'1``
``drop_inversion``       first ``!`` or ``~`` removed
======================== ==================================================

A draw only appends. A later draw needs a new seed, skips lines that are
already in the table and numbers its rows after the last one. A row leaves the
table only when it no longer builds or its line is gone, and that removal is a
commit of its own.

Running
-------

``dv/mutants/run.py`` copies the tracked and untracked source files into
``build/mutants/<unit>``, once for each unit, and rewrites there the line of
every row of that unit as a schema. A schema line behaves as the row's new
text when the copy's selection names the row and as the old text otherwise.
The selection is the package variable ``ev_mutant_pkg::selected``, whose
initializer reads a row number from ``mutant.sel`` in the copy (0 selects no
row). The package is put at the top of each rewritten file in the copy only,
so the design never holds a switch. The selection is read before any process
or continuous assignment is evaluated and never changes during a run.

The runner builds the unit's testbench once, then writes each row's number
into ``mutant.sel``, removes the simulation logs of the run before and runs
the row's test again with ``BUILD`` pointed into the copy. The rows of a unit
run one after another, and the units run side by side (``--jobs``). The line
of row K is rewritten by its kind, with ``selected`` short for the package
variable:

- ``assign L = OLD;`` becomes
  ``assign L = (selected == K) ? type(L)'(NEW) : type(L)'(OLD);``.
- ``L <= OLD;`` becomes ``begin if (selected == K) L <= NEW; else L <= OLD; end``,
  and ``L = OLD;`` in the same way. Both sides must assign the same ``L``.
- In ``if (OLD) ...`` and ``end else if (OLD) ...`` the condition becomes
  ``((selected == K) ? |(NEW) : |(OLD))``.
- In a line of call arguments where one plain signal ``A`` is forced to
  ``'0``, that argument becomes ``((selected == K) ? type(A)'('0) : A)``.

The casts and the reductions keep each side at the width and signedness it
has alone. In a plain ternary the wider side would size the other, and a
``'0`` or ``'1`` side would make a signed side unsigned. A row whose line fits
none of these forms, or whose line another row of the unit already holds,
gets a textual copy of its own (``build/mutants/<id>``) with the new text on
its line, as before, and the run names it. When a schema copy does not build,
every row of its unit gets a textual copy, so that a row whose new text does
not build still leaves the table as ``no build``. ``--textual`` gives every
row its own copy, and ``--unselected`` first runs each schema copy with no row
selected, which must pass.

The row's test is the only one that runs, and every unit test ends at its
first failing seed or check, so a killed row costs one failing run and not
every seed. There is no unmutated run of its own unless ``--unselected`` asks
for it. In ``make ci`` the unit tests of ``dv/tests.list`` run every unit
test on the unmutated tree, so a failure of the tree fails CI there, and
``make mutants`` alone should follow a passing ``make test``. When the old text
is no longer on the recorded line but occurs exactly once in the file, the row
runs on that line and the report says so. Where the text stands on several lines
and none of them is the recorded one, ``dv/mutants/moved.txt`` pins the row to
the occurrence whose nearest nonblank line above has a given text, with its
reason. A pinned row runs only on that occurrence. A row of that kind that
``moved.txt`` does not name, or whose pin is followed by no occurrence or by
more than one, is reported as ``ambiguous line`` and fails the run, so a row
never runs on a guessed line. Each row has a wall-clock limit of an hour. It
only guards against a hang, which the testbench's cycle watchdog catches first
and counts as a kill.

The models are compiled at ``-O0``, because in most units the C++ build is
most of a mutant run. The units named in ``dv/mutants/optimized.txt`` keep
their test's own flags instead, because their simulation outweighs their build
(at ``-O0`` the LSU testbench ran over a hundred times slower). Those units start first, since their
runs are the longest. ``--optimized`` compiles every unit with its own flags.
The three survivors below gave the same outcome both ways.

A row named in ``dv/mutants/cases.txt`` runs its test with the make variables
given there, which select the cases that reach the row's line. They may only
be variables that the runs read (names ending in ``_INSTRS``, ``_SEEDS`` or
``_RUNS``), because the rows of a unit share the build of its copy. The ev_red
rows run only the FP sums, and their copy is built at ``-O0`` like the others.

A run that a signal from outside ends (the kernel, or a memory guard, killing
the largest process group when memory runs out) says nothing about the row.
The runner starts it again after a minute, at most twice, and then reports it
as ``stopped``. Before, such a build counted as ``no build`` and would have
taken its row out of the table.

============ ================================================================
outcome      meaning
============ ================================================================
killed       the test failed with a testbench check, an assertion or the
             testbench's cycle watchdog
survived     the test passed
no build     the copy did not build, so the row leaves the table
line gone    the old text is not in the file, so the row leaves the table
timeout      the wall-clock limit was reached, which is not a kill
stopped      the run was killed from outside three times (memory)
error        the test failed with no check message, the simulator crashed,
             or the unit's schema copy failed with no row selected
============ ================================================================

The last line of a run is ``N passed, N failed``. Killed rows pass, and every
other counted outcome fails. Rows that did not build or lost their line are
listed above it.

``make -f dv/mutants/mutants.mk mutants`` runs every row. ``mutants-ci`` runs
the rows of the units listed in ``dv/mutants/ci_units.txt``, which names the
units whose own tests pass. Every unit with rows is listed.

Results
-------

The first draw (seed 1) gave 30 rows, 15 control and 15 data, all of which
built and found their line. 27 were killed and 3 survived. Note that this
table was committed only after both runs had started. It was written before
them and not changed in between, but the order the rule asks for was not kept.

====== ======= ======= ======================== ============================ ===================================
row    unit    class   operator                 line                         outcome
====== ======= ======= ======================== ============================ ===================================
M001   seq     control constant_off_by_one      ``ev_seq_entry.sv:122``      killed, testbench watchdog
M002   seq     control swap_bitwise_and_or      ``ev_seq_entry.sv:104``       killed, ``ev_seq_chk`` assertion
M003   seq     data    force_zero               ``ev_seq_dec.sv:325``        killed, testbench checks
M004   seq     data    invert_condition         ``ev_seq_dec.sv:425``        survived
M005   seq     data    swap_equality            ``ev_seq_dec.sv:137``        killed, testbench watchdog
M006   lsu_chk control force_zero               ``ev_lsu_chk.sv:166``        killed, ``ev_lsu_chk_chk`` assertion
M007   lsu_chk control force_zero               ``ev_lsu_chk_buf.sv:54``     killed, flush watchdog
M008   lsu_chk control force_one                ``ev_lsu_chk.sv:701``        survived
M009   lsu_chk data    constant_off_by_one      ``ev_lsu_chk.sv:477``        killed, translation checks
M010   lsu_chk data    invert_condition         ``ev_lsu_chk.sv:578``        killed, translation checks
M011   sb      control swap_add_sub             ``ev_sb_core.sv:207``        killed, chaining distance check
M012   sb      data    force_zero               ``ev_sb.sv:27``              killed, chaining distance check
M013   cmt     control constant_off_by_one      ``ev_cmt.sv:193``            killed, retirement order check
M014   cmt     data    constant_off_by_one      ``ev_cmt.sv:192``            killed, ``mem_busy`` check
M015   fma     control force_zero               ``ev_fma_lead.sv:96``        killed, ``ev_fma_chk`` assertion
M016   fma     control force_zero               ``ev_fma_norm.sv:31``        killed, ``ev_fma_chk`` assertion
M017   fma     data    swap_bitwise_and_or      ``ev_lop3.sv:57``            killed, ``ev_fma_chk`` assertion
M018   fma     data    force_zero               ``ev_fma_expo.sv:65``        killed, result mismatch
M019   lane    control force_zero               ``ev_opc.sv:109``            killed, ``ev_lane_chk`` assertion
M020   lane    control force_zero               ``ev_opq.sv:53``             killed, ``ev_opq_chk`` assertion
M021   lane    data    force_zero               ``ev_opc.sv:137``            killed, flag check
M022   lsu     control constant_off_by_one      ``ev_lsu_wr.sv:439``         survived
M023   lsu     control force_zero               ``ev_lsu_wr.sv:434``         killed, testbench watchdog
M024   lsu     control swap_equality            ``ev_lsu_rd.sv:377``         killed, register data check
M025   lsu     control force_zero               ``ev_lsu_rd.sv:145``         killed, outstanding read check
M026   lsu     data    force_zero               ``ev_lsu_wr.sv:114``         killed, register read id check
M027   lsu     data    force_one                ``ev_lsu_ag.sv:184``         killed, testbench watchdog
M028   lsu     data    force_zero               ``ev_lsu_ovl.sv:30``         killed, testbench watchdog
M029   lsu     data    force_zero               ``ev_lsu_ag.sv:171``         killed, testbench watchdog
M030   lsu     data    force_zero               ``ev_lsu_rd.sv:447``         killed, ``ev_lsu_rd_chk`` assertion
====== ======= ======= ======================== ============================ ===================================

All 30 rows were run twice, the second time after later changes to the
scoreboard, commit and LSU files had moved the lines of M011 and M012. Both
runs gave the same outcome for every row. With two runs at a time on a shared
eight-core machine they took 22 and 16 minutes (40 and 30 minutes summed over
runs). The lsu and fma rows take about two thirds of that time.

Later changes
~~~~~~~~~~~~~

The three survivors (M004, M008 and M022) are killed now. Their checks were
added to the seq, page checker and LSU unit testbenches, and each mutant was
run again against them. M025 left the table when the AXI read address moved
into a queue and its line in ``ev_lsu_rd.sv`` went away, so 29 rows remain. A
later draw adds rows to bring the count back to 30. ``run.py`` follows a line
that only moved.

The second draw (seed 2) added M031 to M038, two rows each for ev_ialu,
ev_cvt, ev_fdiv and ev_perm, four of them control. The table was committed
before they were run. M021 left the table because its line in ``ev_opc.sv``
went away when the lane took four units, so 37 rows remain.

====== ======= ======= ======================== ============================ ===================================
row    unit    class   operator                 line                         outcome
====== ======= ======= ======================== ============================ ===================================
M031   ialu    control force_zero               ``ev_ialu.sv:53``            killed, ``ev_ialu_chk`` assertion
M032   ialu    data    force_one                ``ev_ialu_alu.sv:446``       killed, result mismatch
M033   cvt     control constant_off_by_one      ``ev_cvt.sv:240``            killed, ``ev_cvt_chk`` assertion
M034   cvt     data    swap_add_sub             ``ev_cvt_conv.sv:170``       killed, result mismatch
M035   fdiv    control swap_logical_and_or      ``ev_fdiv.sv:62``            killed, result mismatch
M036   fdiv    data    swap_logical_and_or      ``ev_fdiv_fp.sv:207``        survived, then killed (below)
M037   perm    control constant_off_by_one      ``ev_perm_mwr.sv:167``       killed, scalar value check
M038   perm    data    force_zero               ``ev_perm_rows_pass.sv:130`` killed, register data check
====== ======= ======= ======================== ============================ ===================================

M036 drops the early out of a divide word with a NaN operand. The result is
still right, only late, so it survived the first run. The ev_fdiv testbench now
fails a divide word whose every active slot has a NaN, infinite or zero operand
when it takes longer than the early-out latency of five cycles, and the row was
run again and killed.

After the lane took four units, M020 (``ev_opq.sv``, the operand queue's
ready forced high) survived in the full CI run, because the lane unit test no
longer filled an operand queue. The unit test now sends eight divide micro-ops
back to back, which fills the FDIV queue, and the row run again against
it was killed by the ``ev_opq_chk`` assertion.

M038's line moved to ``ev_perm_rows_pass.sv`` when the row pipeline was split
into its plan and pass stages. The row follows it, and its old text uses the
pass stage's name for the planned active flags (``plan_act_i``), so the fault is
the same.

The third draw (seed 3) added M039 to M044, two rows each for ev_red, the LSU
pipes and the LSU page checker, three of them control, after the reduction unit
and the indexed accesses were built. The table was committed before they were
run, with ``python3 dv/mutants/run.py --ids M039,M040,M041,M042,M043,M044``.

====== ======= ======= ======================== ============================ ===================================
row    unit    class   operator                 line                         outcome
====== ======= ======= ======================== ============================ ===================================
M039   red     control swap_bitwise_and_or      ``ev_red_fsum.sv:358``       killed, result mismatch
M040   red     data    constant_off_by_one      ``ev_red_fsum.sv:156``       killed, result mismatch
M041   lsu     control swap_logical_and_or      ``ev_lsu_ag.sv:260``         killed, ``ev_lsu_rd_chk`` assertion
M042   lsu     data    constant_off_by_one      ``ev_lsu_ag.sv:183``         survived, waived as equivalent
M043   lsu_chk control force_zero               ``ev_lsu_chk_out.sv:103``    killed, testbench assertion
M044   lsu_chk data    force_zero               ``ev_lsu_chk.sv:697``        killed, testbench assertion
====== ======= ======= ======================== ============================ ===================================

M042 changes the reset value of ``piece_q`` in the address generator from 0 to
1. The register is read only in the walk state, and the only way into that
state is the start in the idle state, which clears ``piece_q`` first. So no
test can see the change, and the row is waived as equivalent. It is the only
waived row.

The equivalence is proved by ``python3 dv/mutants/equiv.py M042``. The script
puts the row's change on a copy of ``ev_lsu_ag.sv``, renames its module
``ev_lsu_ag_mutant``, and builds a miter (``dv/mutants/equiv/ev_lsu_ag_miter.sv``)
in which the original and the copy share every input, start in reset and must
give equal outputs from the first reset edge on. Two runs check it, for
``STORE`` 0 and 1:

* SymbiYosys (``dv/mutants/equiv/ev_lsu_ag.sby``) runs it to a depth of 8
  cycles with every register of both copies free at power-up. Both tasks pass
  (about 25 minutes each on the shared machine).
* ABC's ``dprove`` proves it without a bound on the AIGER model that
  ``dv/mutants/equiv/ev_lsu_ag.ys`` writes. There every register without a
  reset starts at zero in both copies, because the proof needs the two copies
  to start in one state. ``dprove`` finds the register correspondence of the
  two copies and then proves the miter by induction in about 15 seconds. Both
  runs end with ``Networks are equivalent``.

eqy was not run. It cuts the design at the registers it matches by name, so
the partition that holds ``piece_q`` would see the walk state as a free input,
where the copies differ. The same matching in Yosys's ``equiv_make`` and
``equiv_induct`` (``piece_q`` and the wires computed from it left unmatched,
induction over four cycles) was run and left the walk state's outputs
unproved, because a walk that stalls can hold a different ``piece_q`` for any
number of cycles. The equivalence holds only over the states reachable from
reset, which the miter covers. As a check that the
miter sees a difference, M041 (``ev_lsu_ag.sv:260``, killed by the tests)
fails ``dprove`` in its third frame.

M030 left the table when the read pipe lost its e1 stage, because its line in
``ev_lsu_rd.sv`` went away with it, so 41 rows remain.

M039 and M040 were run on the reduction unit as it stood before its rebuild,
with the flags of ``mutants-ci`` (the test's own C++ optimization), as
``run.py`` does it: a copy of the tree, the unmutated ``test-red`` first, then
the row's change on a copy and ``test-red`` there. The unmutated run passed in
11.2 minutes. M040 was killed by a result mismatch of the reduction testbench
(43.5 minutes with its build), and so was M039 (45.7 minutes, a widening sum at
seed 1 that also raised a wrong NV flag). The rebuild of ``ev_red`` then
removed both lines from ``ev_red_fsum.sv``, so M039 and M040 left the table and
39 rows remain. ev_red has no row until a later draw adds some.

The registered shared read requests of the operand collector removed the line
of M019 (``assign lsu_fire = ...`` in ``ev_opc.sv``), because a shared read is
now taken into a register and reads its bank in the next cycle. M019 left the
table with its line. It had been killed by an ``ev_lane_chk`` assertion.

Before the rebuild of ``ev_red``, all 41 rows found their old text, 24 of
them on another line than the one drawn. M010, M022 and M029 now find their
text on two lines, none of them the drawn one. ``run.py`` used to take the
occurrence nearest to the drawn line. We followed each drawn line from the commit
that added its row to the current tree with ``git diff`` (the myers, patience
and histogram algorithms agree), and ``moved.txt`` pinned the rows to those
lines:

==== ================== ================ =========================
row  file               drawn statement  other line with the text
==== ================== ================ =========================
M010 ``ev_lsu_chk.sv``  846              816
M022 ``ev_lsu_wr.sv``   521              539
M029 ``ev_lsu_ag.sv``   203              120
==== ================== ================ =========================

A pin on a line number breaks as soon as a line above it is added or removed,
so the pins now name the text of the nonblank line above the drawn statement
instead. Each pin is followed by exactly one occurrence of its row's text:

==== ====================================== ===============================
row  line above the drawn statement         line above the other occurrence
==== ====================================== ===============================
M010 ``always_ff @(posedge clk_i) begin``   ``end else begin``
M022 ``beat_idx_q <= 1'b0;``                ``if (close) begin``
M029 ``state_q <= AG_MARK;``                ``piece_last = 1'b1;``
==== ====================================== ===============================

With the new pins ``run.py`` plants the three rows on the same lines as
before (846, 521 and 203). With seven lines added at the top of each file it
plants them seven lines lower, on the same statements, and it refuses each row
as ambiguous when its pinned text is gone or when a second copy of the pinned
pair is added.
The three rows were run again on the new pins (``run.py --ids
M010,M022,M029 --optimized``) and were killed, M010 by an assertion of the
page checker's bound checker and M022 and M029 by the cycle watchdogs of the
LSU testbench, in 5.4 minutes from start to end.

The page checker's step for unit-stride segment accesses moved M010's lines
by 31 (815 and 785 before it). For M022 and M029 the nearest occurrence was
the drawn statement. For M010 it was the other line, so its runs since the
text doubled planted the fault on another statement than the one drawn. M010
was run alone on its pinned line and was killed
by an assertion of the page checker's bound checker. M022 and M029 were killed
in the run of ``mutants-ci`` described below.

The fourth draw (seed 4) added M045 and M046 for ev_red, one control and one
data row, with ``python3 dv/mutants/draw.py --seed 4 --units red --count 2``.
The table was committed before any run, and it holds 41 rows with them.
In a run of ``make mutants-ci`` on this version, every other row was killed
except M010, which still had its old pin there and was refused as ambiguous
(it was then killed alone, as above), and M042, which survived as waived. M045 and M046 had no outcome after more than 20
minutes each. Their ev_red unit testbench printed nothing and kept a core
busy, and its cycle watchdog only covers the wait for an instruction's done,
so a mutant that stalls the unit elsewhere runs on until the wall-clock limit,
which is no kill. ev_red is therefore left out of ``ci_units.txt`` until its
testbench has a cycle watchdog over the whole run, and the two rows stay in
the table without an outcome.

====== ======= ======= ======================== ============================ ===================================
row    unit    class   operator                 line                         outcome
====== ======= ======= ======================== ============================ ===================================
M045   red     control invert_condition         ``ev_red_fsum.sv:126``       killed, testbench watchdog
M046   red     data    force_zero               ``ev_red_ostream.sv:98``     killed, testbench watchdog
====== ======= ======= ======================== ============================ ===================================

Both rows were started with ``python3 dv/mutants/run.py --ids M045,M046
--optimized`` on the shared machine. Neither got an outcome, because the
unmutated ev_red run never finished. The first attempt was stopped when the
machine ran out of memory during its build, and in the second the ``-Os``
build of the four-lane testbench alone outran the unmutated run's limit of
30 minutes (``timeout`` after 30.8 minutes). So there is no kill and no
survivor to report for these rows yet, and they still have to be run.

The ev_red testbench now has a second watchdog, over the whole run of a seed.
It fails the run when the cycle count reaches 400,000, whatever the case
driver is waiting for (reset, the queue taking a case, or the case's done).
The passing runs of ``make -f dv/unit/red/red.mk test-red`` take 159,791,
159,938 and 160,471 cycles for seeds 1 to 3, so the limit is 2.5 times the
longest. ev_red is back in ``ci_units.txt``.

Both rows were then run as ``mutants-ci`` runs them (``run.py --units red
--optimized``, two at a time, the models built through ccache), and both were
killed in every seed. The unmutated run passed in 17.6 minutes, and the rows
took 25.2 and 25.3 minutes with their builds, 43 minutes from start to end
(68.1 minutes summed over runs) on the shared machine. In each seed the
per-instruction watchdog fired first (M045 on a ``vfredusum`` case at SEW 16
with vl 30, M046 on the first ``vfredosum`` case, whose vl is 0). The next case was then never taken
from the queue, and the run ended at the whole-run limit. That wait for the
queue had no bound before, which is why both rows ran on without an outcome.

The ``.ci/run`` of the previous version failed four rows: M045 and M046,
whose unmutated ev_red run passed the runner's limit, then 30 minutes, and two
rows among M001 to M033 that its kept output does not name. All 41 rows were
then run on this version in two parts on the shared machine, three at a time
(the stage times are in the CI section of the verification plan). The first
part, ``make mutants-ci`` with every copy at its test's own flags, ran 13 rows
before it was stopped (M006 to M010, M043, M044, M022 to M024, M026, M027 and
M029), and all 13 were killed. The second part, ``dv/mutants/run.py`` with
the copies at ``-O0`` except ev_red, ran the other 28. 23 were killed, M042
survived and is waived, M001 and M005 timed out, and M045 and M046 were
still building when the run was stopped, after their unmutated ev_red run had
passed.
M001 and M005 are ev_seq rows that its cycle watchdog kills, and at ``-O0``
on the loaded machine each of the nine runs of that test went on to the
watchdog's 2 million cycles for about three minutes, so both ended at the old limit of four times
the 4.7-minute unmutated run (18.8 minutes) before their last seeds. The
limit of a row is now at least half an hour. M001 and M005 have not been run
again under it, and whether they were the two unnamed rows of the CI run is
not known.

When the page checker and the two pipes were split into their stages, five
rows moved with their statements into the new modules. Their old text is the
same, so the fault is the same, and the table names the new file and line:

==== ============================== ==============================
row  file before                    file now
==== ============================== ==============================
M006 ``ev_lsu_chk.sv``              ``ev_lsu_chk_gen.sv:262``
M022 ``ev_lsu_wr.sv``               ``ev_lsu_wr_beat.sv:197``
M023 ``ev_lsu_wr.sv``               ``ev_lsu_wr_beat.sv:192``
M024 ``ev_lsu_rd.sv``               ``ev_lsu_rd_asm.sv:231``
M026 ``ev_lsu_wr.sv``               ``ev_lsu_wr_rows.sv:84``
==== ============================== ==============================

M022 keeps its pin, whose line above stands once in ``ev_lsu_wr_beat.sv``.
M008, M009, M010 and M044 stay in ``ev_lsu_chk.sv`` on other lines, and
M010's pin still picks the register of the resolve stage. These rows have not
been run since the split.

The ev_seq testbench now has a progress watchdog like the LSU testbench's, and
the ev_red testbench ends a seed at its first case whose done never came. M045
and M046 run only the FP sums (``dv/mutants/cases.txt``), on a copy built at
``-O0``. ``make mutants-ci MUTANT_JOBS=1`` with ``MUTANT_FLAGS=--ids=...`` gave
the outcomes below. The lane rows were run again because the lane unit test
now builds at ``-O0``, as the mutant copies always did.

====== ======= ========================================= ===================== ==========
row    unit    ended at                                  row, with the build   CPU
====== ======= ========================================= ===================== ==========
M001   seq     progress watchdog, cycle 117,971          2.9 min (build)       2.7 min
M002   seq     ``ev_seq_chk`` assertion                  0.0 min               0.0 min
M003   seq     43 errors                                 0.1 min               0.0 min
M004   seq     2 errors                                  0.1 min               0.0 min
M005   seq     progress watchdog, cycle 4,072            0.0 min               0.0 min
M019   lane    ``ev_lane_chk`` assertion                 2.9 min (build)       3.3 min
M020   lane    ``ev_opq_chk`` assertion                  0.0 min               0.0 min
M045   red     case watchdog, case 2 (``vfredusum``)     5.3 min (build)       5.4 min
M046   red     case watchdog, case 0 (``vfredosum``)     0.2 min               0.2 min
====== ======= ========================================= ===================== ==========

In the CI rehearsal before these changes M001 and M005 ran on to the old
2,000,000-cycle limit (6.2 and 3.8 minutes of CPU) and M045 took 15.1 minutes
of CPU, most of it the ``-O1`` build of the copy and 69 s of simulation up to
case 1,698, the first FP sum of seed 1.

Survivors as first found
~~~~~~~~~~~~~~~~~~~~~~~~

M004 (``ev_seq_dec.sv:425``)
  The row count of the vs1 operand in the scoreboard entry of a widening
  instruction is set for ``.vf`` forms instead of ``.vv`` forms. At LMUL 1 and
  above both give the same count, so only fractional LMUL shows it. The test
  needs to check the scoreboard entry of ``vfwadd.vv`` at e16 mf2 (vs1 is one
  row at half rate) and of ``vfwmacc.vf`` (vs1 is left empty).

M008 (``ev_lsu_chk.sv:701``)
  The flush acknowledge is no longer held low in reset, so an acknowledge
  registered at the clock edge where reset is asserted shows in the first
  reset cycle. The
  testbench checks the outputs only after two reset cycles. The test needs to
  check every output in every reset cycle from the first, with a reset raised
  right behind a flush acknowledge or from random initial state
  (``+verilator+rand+reset+2``).

M022 (``ev_lsu_wr.sv:439``)
  The store carry register leaves reset marked valid for row 0. A unit-stride
  store whose first active element sits in the upper part of row 0 but in the
  second memory beat then hangs, because its first beat takes the stale carry
  and never gets row 0. This needs the first store after a reset to be
  misaligned with a nonzero ``vstart`` (for example e32, base 24 bytes into a
  beat, ``vstart`` 3).
