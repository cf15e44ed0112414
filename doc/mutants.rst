Mutants
=======

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each is a one-line fault in the RTL
that ``make mutants`` applies to a copy of the repository, never to the product, and runs against the
tests named in its row. A mutant is killed only when a testbench reports the failure (a mismatch, a
failed assertion or its cycle watchdog). A build error, a crash or a wall-clock time-out is not a kill,
and the run fails on any such row and on any survivor that has no waiver.

The lines were drawn once with ``shuf`` by ``scripts/btm_mutants.py draw`` from the logic lines of each
unit (declarations, reset branches, loop headers and elaboration checks are left out), half of each
unit's share from control lines and half from data path lines. Each row's fault is the first operator
of a fixed list that applies to the line: negate an ``if`` condition, swap ``&&`` and ``||``, swap ``==``
and ``!=``, ``<`` to ``<=``, ``>=`` to ``>``, swap ``1'b1`` and ``1'b0``, swap ``+`` and ``-``, drop a
``~``, ``<<`` to ``>>``, ``^`` to ``|`` and ``&`` to ``|``. The seed is ``batumi-dfe``. A later draw
only adds rows, and a row leaves the table only if it does not build or its line is gone.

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
from the servo and one from the time base. The test unit's rows name the top-level test that catches
them, because its own bench does not loop the DAC into the chain. Row 33's line moved when the servo
gained its lock count, and its text now appears three times in the file, so the row gives the new line
number.

Running
-------

``make mutants`` first builds, from an unchanged copy, one binary of every build that the table's tests
use, so that the copies of the rows find every unchanged object in the compiler cache. It then takes
the rows longest first, by the expected time of their tests, and for each row copies the tree, applies
the fault and runs the row's tests one after the other, ending the row at the first test that reports
the fault. Each test is built before it is run. The build has a wall-clock limit of its own (2,400 s),
and a build that fails or runs out of time is reported as a build error and counts as no kill. Only the
run is timed: every process of it may use 900 s of processor time, and a run that is still going after
3,600 s of wall time is ended as well. The limit is in processor time because ``make ci`` runs the
mutants beside the rest of CI at a lower priority. A run that reaches either limit is a time-out, which
is no kill. Each row's test is the fastest test that kills it, and a unit bench wherever one does.
``scripts/btm_mutants.py run --every`` runs every test of the selected rows and prints the time and
result of each, which is how the tests were chosen.

A test that reports its fault only through the cycle watchdog of a long run can exceed the limit, so
the testbench checks the faulted behaviour directly where it can. In ``top_test_dac`` every looped DAC
bit is compared with the model's as it is taken, and the run ends at the first bit that differs or
after 512 periods of a running DAC without a change of level.

Moved lines
-----------

A row keeps the file and line number of its draw. When the line at that number no longer holds the
row's text, the runner searches the file for the text, and if it is not there, the other files of the
row's unit and every file whose name begins with the old file's name, which is where a module split off
from it would be. A single match is used and reported with its new place, several matches are
reported as ambiguous and a missing text as gone, and both count as failures of the row until the
table is corrected. ``scripts/btm_mutants.py locate`` makes the same search for every row, writes the new
file and line of each row that moved into the table, and lists the rows that are ambiguous or gone. A
row whose text is gone leaves the table, and a later draw adds rows for the new code. The table's line
numbers were last brought up to date this way when 15 rows had moved within their files, and none was
ambiguous or gone.
