Mutants
=======

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each is a one-line fault in the RTL
that ``make mutants`` applies to a copy of the repository, never to the product, and runs against the
tests named in its row. A mutant is killed only when a testbench reports the failure (a mismatch, a
failed assertion or its cycle watchdog). A build error, a crash or a wall-clock time-out is not a kill,
and the run fails on any such row and on any survivor that has no waiver.

The lines were drawn once with ``shuf`` by ``scripts/btm_mutants.py draw`` from the logic lines of each
unit (declarations, reset conditions, loop headers and elaboration checks are left out, while reset
values are drawn like other assignments). A draw takes half of a unit's share, rounded up, from its
control lines and the rest from its data path lines, and a unit without lines of one kind gives that
part from all its lines. An odd share therefore adds a control row, and the table holds 45 control rows
and 28 data path rows, not the half in control logic that the mutant rules ask for. Each row's fault is
the first operator of a fixed list that applies to the line: negate an ``if`` condition, swap ``&&`` and
``||``, swap ``==`` and ``!=``, ``<`` to ``<=``, ``>=`` to ``>``, swap ``1'b1`` and ``1'b0``, swap ``+``
and ``-``, drop a ``~``, ``<<`` to ``>>``, ``^`` to ``|`` and ``&`` to ``|``. The seed is
``batumi-dfe``. A later draw only adds rows, and a row leaves the table only if it does not build or its
line is gone.

=========  ====  =============================================================================
Column     Type  Meaning
=========  ====  =============================================================================
id         int   row number, never reused
unit       text  unit whose files the line was drawn from
file       text  file of the mutant
line       int   line number in that file when drawn
kind       text  control or data
operator   text  operator from the fixed list
old        text  the line as drawn, without indentation
new        text  the line with the fault
test       text  tests that must catch it (sharing one build)
waiver     text  reason, where a survivor is proved equivalent
=========  ====  =============================================================================

Draws
-----

The first draw took 30 rows from the modulator interface, sinc, droop, halfband, final filter, pair
unit, framer, time base and registers. A second draw, with the same seed, added rows 31 to 43 when the
grid-time units were built: one framer row in place of row 24, whose line left the design when the
framer stopped counting record indices, three rows each from the servo, the token generator and the
resampler, one from the local configuration switch and two from the test unit. Rows 32 and 35 fall on
reset values that the next event overwrites, so the servo and token generator checkers assert the reset
state of those registers.

A third draw added rows 44 to 53 when the test unit's top-level tests, the pair estimator and the servo's
lock count and pulse spacing were integrated: three rows from the test unit, four from the pair unit, two
from the servo and one from the time base. The test unit's rows first named the top-level tests
``top_test_dac`` and ``top_test_counters``. They now name the unit tests ``test_reset`` and
``test_count``, which compare ``test_dac_o`` and every count with the bench's model in every cycle and
kill the rows within seconds. Row 33's line moved when the servo gained its lock count, and its text
now appears three times in the file, so the row gives the new line number.

A fourth draw added rows 54 to 59 for the code of the first release's fixes, taking only lines added
or changed since the previous release of the table (``draw --since REV``, which reads ``git diff``):
two from the registers and one each from the pair unit, the test unit, the resampler and the local
configuration switch. Files split off from a module count as new, so rows 54 and 56 fall on code that
moved into ``btm_regs_chain.sv`` and ``btm_pair_combiner_mix.sv``. The seed of this draw is
``release-closure``. Row 59 first survived the local switch's bench, which did not look at the new
start strobe, so the checker now asserts that ``gen_start_o`` is exactly the strobe of the generation
that a switch starts, and ``local_cfg_switch`` kills the row. Each of the six rows names the unit test
that killed it.

A fifth draw added rows 60 and 61 from the lines of the write register of the final filter's input
buffer (seed ``input-register``). Row 60 is killed by ``final_fir_min64_c3``. Row 61 sets the reset
value of ``write_q`` and survives every test of its row, and its waiver shows it equivalent: the one
write it causes after reset goes to a slot that is empty and written again before it is read.

A sixth draw added rows 62 to 66 from the lines added or changed for the grid that follows the drift
(the servo's divider and the token datapath), the rounded step mean of the pair estimator, the
registered start period of the resampler and the registered inputs of the register unit's transition
(``draw --since`` the previous table, seed ``batumi-dfe``), one row each. Rows 62, 63, 65 and 66 are
killed by ``servo_drift_limit``, ``token_rate0``, ``resampler_generation`` and ``regs_stop_bank``
within 2 s of run time. Row 64 narrowed the cast of the trim step into the step mean from 32 to 30
bits and survived ``pair_lms_converge``. The trim step has 26 bits and the sum is signed, so both casts
give the same value, and the row was waived as equivalent. eqy proved the changed statement, as a
module of its own with the trim step and ``metric_shift`` as inputs, equal to the original, and failed,
as it should, on a cast to 24 bits. That proof was a one-off eqy run, and neither its script nor a make
target for it is in the repository. An eqy run on the whole estimator had not finished its
partitioning after 20 minutes and was stopped.

With rows 20, 61 and 64 the table had three waived rows, one more than the mutant rules allow, so row
64 was taken out and row 67 was added on the same line in its place. Row 64 is the only row that left
the table for a reason other than a failed build or a gone line, and its line is still in the design.
Row 67 applies the same operator to the second ``+`` of the line, the one that adds the rounding term.
The step mean is then biased down by 2 to the power of ``metric_shift`` (64 at the default shift)
instead of being rounded to the nearest value. The operator's first match on the line is row 64's
fault, so ``draw`` cannot give row 67, and the row was written by hand. Of the 20 tests of the pair
unit's benches, run on the row with ``run --every``, only ``pair_lms_rate4`` and
``pair_lms_startup_rate4`` kill it. The others run at the default metric shift of 6 and update limit of
8,192, and the bench sees the step mean only through the converged bit of the status readout, which a
bias of 64 seldom changes. ``pair_lms_rate4`` (metric shift 8, update limit 128) kills the row after
12 s of run time, at the first status readout whose converged bit differs from the model's.

The same changes moved the lines of rows 33, 34, 35, 38, 40, 51, 52 and 58 without changing their text.
Their line numbers were set to the new lines, because the text of rows 33, 51 and 52 appears more than
once in its file.

A seventh draw added rows 68 to 76 for the IEEE 1588 time input, from the lines added or changed since
the table of the sixth draw (``draw --since`` that revision, seed ``batumi-dfe``). It took four rows
from the PTP unit, two from the PTP lines of the register unit, and one each from the time base and
the servo. The PTP unit is the script's unit ``ptp``, the files whose names begin with ``btm_ptp``, and
its package is left out like every other. Row 70 fell on the second line of a product in the
generator's grid label, where ``plus-to-minus`` turned the width of a cast, ``PtpPeriodMsW +
PtpRecipW``, into a negative one. It did not build and left the table, and a further draw of one PTP
row with the same seed added row 76 in its place. A share of one is a control row, so the eight rows
hold six control rows and two data path rows.

Each row was run alone with ``run --every`` against a list of candidates and names the fastest test
that killed it. The PTP rows ran the 18 tests of the PTP unit bench and the register rows the 20 tests
of the four-channel register build, the seven ``regs_ptp`` tests among them. Row 74 ran the three
tests of the PTP time base bench, ``timebase_reset``, ``timebase_glitch``, ``timebase_missing`` and
``timebase_holdover``, and row 75 the PTP time base bench, ``servo_drift_limit`` and
``timebase_reset``.

===  ========  ==========================  ========================================  =====================  ====
Row  Unit      File                        Fault                                     Killed by              Run
===  ========  ==========================  ========================================  =====================  ====
68   ptp       ``btm_ptp_clock.sv``        new addend applied before the crossing    ``ptp_latch``          1 s
69   ptp       ``btm_ptp_generator.sv``    realign index loaded outside its stage    ``ptp_latch``          1 s
71   ptp       ``btm_ptp_generator.sv``    reach0 never set                          ``ptp_latch``          1 s
72   regs      ``btm_regs_time.sv``        NEXT_LABEL strobe only when refused       ``regs_apb_protocol``  1 s
73   regs      ``btm_regs_apply.sv``       PTP period change inverted                ``regs_ptp_apply``     1 s
74   timebase  ``btm_pulse_tracker.sv``    holdover candidate on every edge          ``timebase_holdover``  16 s
75   servo     ``btm_servo.sv``            reciprocal valid from reset               ``servo_drift_limit``  1 s
76   ptp       ``btm_ptp_capture.sv``      capture lost when the FIFO has room       ``ptp_pop``            1 s
===  ========  ==========================  ========================================  =====================  ====

Row 72 is also killed by ``regs_ptp_refused``, which writes NEXT_LABEL in PTP mode, and the row names
both. Row 73 changes only the PTP grid check and the epoch label of a PTP period change, and of the 20
register tests only ``regs_ptp_apply`` kills it. Row 74's line changed only because the tracker is
held in PTP mode, and the held tracker takes no edge, so the PTP time base bench, ``timebase_reset``,
``timebase_glitch`` and ``timebase_missing`` pass with it. Of the tests run, only
``timebase_holdover``, which takes the tracker through holdover, kills it. Row 75 leaves reset with
a reciprocal of zero marked valid, which the servo checker's ``ptp_recip_exact`` compares with the
reciprocal of its zero addend in the first cycle after reset, so every bench with the servo kills it.

The PTP changes moved the lines of rows 26, 30, 32, 33, 34, 51, 52, 53, 55, 62 and 66 without changing
their text, and ``locate`` set them to the new lines.

An eighth draw added rows 77 to 79 for the register unit's rule on stale generator pulses and pulses
of the other source, from the lines changed since the table of the seventh draw (``draw --since``
that revision, seed ``batumi``, the script's default) with a share of three from the register unit. The
time base's one changed line, the new source output, has no operator of the list. Row 77 turns the stamp
comparison from ``<`` into ``<=``, so a pulse stamped in the set's strobe cycle counts as stale. The
generator never stamps a pulse in that cycle, but the interface document defines the unit's rule there,
and ``regs_ptp_stale`` sends such a pulse. Row 79 sets the reset value of the stale flag, which the next
cycle overwrites before any pulse can count, so the register checker asserts the flag clear in reset
(``a_ptp_stale_reset``), as the servo and token generator checkers do for rows 32 and 35. Each row was
run alone before the next CI run.

===  ========  ==========================  ========================================  =====================  ====
Row  Unit      File                        Fault                                     Killed by              Run
===  ========  ==========================  ========================================  =====================  ====
77   regs      ``btm_regs_ptp.sv``         pulse stamped in the strobe cycle stale   ``regs_ptp_stale``     1 s
78   regs      ``btm_regs_ptp.sv``         source comparison inverted                ``regs_ptp_stale``     1 s
79   regs      ``btm_regs_ptp.sv``         stale flag set in reset                   ``regs_ptp_stale``     1 s
===  ========  ==========================  ========================================  =====================  ====

The table holds 76 rows, and rows 20 and 61 are waived as equivalent. The last run of the whole table,
given in ``verification.rst`` (CI time), killed every row but the waived ones.

Running
-------

``make mutants`` first builds, from an unchanged copy, one binary of every build that the table's tests
use, so that the copies of the rows find every unchanged object in the compiler cache. It then takes
the rows longest first, by the expected time of their tests, and for each row copies the tree, applies
the fault and runs the row's tests one after the other, ending the row at the first test that reports
the fault. Each test is built before it is run, and every process of the build may use 3,600 s of
processor time. A build that fails or reaches the limit is reported as a build error or a build time-out
and counts as no kill. Only the run is timed against the test, and every process of it may use 900 s of
processor time. The limits are in processor time because the mutants run beside the rest of CI at a
lower priority, where wall time says little, and a build or run that is still going
after four hours of wall time is ended as well. A run that reaches a limit is a time-out, which is no
kill.

``make ci`` starts the mutants as soon as the suite's binaries are built, and they run beside the
suite's runs with every row of the table. Their copies are built with the suite's coverage flags
(``--set COVERAGE=1``), so every object that the fault leaves unchanged is found in the compiler cache
that the suite's builds filled, and the build from an unchanged copy is left out (``--no-warm``). In
the run given in ``verification.rst`` (CI time), 844 of 1,368 of the copies' compilations hit the cache, and
the whole table took 1,586 s (from the end of the builds at 1,936 s to 3,522 s) beside the suite's runs. The register bench is compiled at -O0, because
its one coroutine of 15 MB of C++, which every register fault changes, took minutes of gcc at -O1.
Verilator writes the same relative file names in every copy, so no base folder (``CCACHE_BASEDIR``)
needs to be set for the cache. ``make ci`` prints the hit rate of the suite's builds and of the mutants, and the result of every
row goes into its log. A row that survives without a waiver, does not build or times out fails the
mutant stage, and with it the run.

Each row names the fastest test that kills it, a unit bench in every row. The candidates of each row
(its unit's tests, and the smaller builds of the same bench) were run shortest first until one killed
the fault, and every kill but those of rows 67 (12 s) and 74 (16 s) came within 8 s of run time. The
rows of the registers unit (27 to 30) were not run for this choice and keep their list of tests,
shortest first, so the runner still stops at the first that kills. Row 20 survives every candidate, as its waiver states.
``scripts/btm_mutants.py run --every`` runs every test of the selected rows and prints the time and
result of each.

A test that reports its fault only through the cycle watchdog of a long run can exceed the limit, so
the testbench checks the faulted behaviour directly where it can. In ``top_test_dac`` every looped DAC
bit is compared with the model's as it is taken, and the run ends at the first bit that differs or
after 512 periods of a running DAC without a change of level. With this check row 44 ended
``top_test_dac`` after 9 s of run time, where it used to reach the runner's limit, before the row moved
to ``test_reset``.

Moved lines
-----------

A row gives the file and line number of its draw until ``locate`` (below) updates them. When the line
at that number no longer holds the
row's text, the runner searches the file for the text, and if it is not there, the other files of the
row's unit and every file whose name begins with the old file's name, which is where a module split off
from it would be. A single match is used and reported with its new place, several matches are
reported as ambiguous and a missing text as gone, and both count as failures of the row until the
table is corrected. ``scripts/btm_mutants.py locate`` makes the same search for every row, writes the new
file and line of each row that moved into the table, and lists the rows that are ambiguous or gone. A
row whose text is gone leaves the table, and a later draw adds rows for the new code. The table's line
numbers were first brought up to date this way when 15 rows had moved within their files.

When the registers, the servo and the pair combiner were split into smaller modules, ``locate`` moved
rows 20, 32 and 34 into the files split off from their own and followed the rows that moved within a
file. Rows 7, 33, 51 and 52 were ambiguous, because their text now appears more than once, and were
given the line of the same statement by hand. Row 28's statement moved into ``btm_regs_chain.sv``,
where its operand is the port ``merged_i``, so the row's old and new text name that port.
