Code coverage
=============

We measure how much of the RTL the tests reach with Verilator's line coverage and the SVA cover
properties of the test plan. ``make test`` builds the five variants of the top-level testbench and
the unit testbenches of ``tt_token`` and ``tt_link_rx`` in their two configurations with
``--coverage-line --coverage-user``. Every test that passes leaves its data in
``build/tb/<variant>/coverage`` or ``build/unit/coverage``. ``make coverage`` runs
``scripts/coverage.py``, which merges the data of every test of ``make test`` with
``verilator_coverage --write`` and reads the merged database. The 10^6-crossing test of ``make
test-long`` is left out. The test lists are those of the two test runners, so a test added there
is measured on the next run.

Every build and run starts from a random state, as in ``make test``. The builds use
``--x-assign unique --x-initial unique`` and each run gets ``+verilator+rand+reset+2`` with a seed
derived from its test name. The command line with that seed is the first line of the test's log.

Figures and targets
-------------------

==================  ==============================================================  ==========
Check               What is counted                                                 Target
==================  ==============================================================  ==========
line                source lines of ``rtl/*.sv`` that carry a line or branch point  90%
branch              arms of every decision in ``rtl/*.sv`` (see below)              90%
each cover point    the count of the property named in ``cover_points.txt``         1 or more
==================  ==============================================================  ==========

A source line counts when it lies in the source range of at least one point, and it is hit when one
of those points has a count of one or more. Points are summed over instances, parameter sets and
builds by source position, so a line or an arm is hit when any variant hit it.

Verilator 5.052 files the arms of a lone ``if`` (with its implicit ``else``) and of ``?:`` as branch
points, but the arms of an ``if``/``else if`` chain and the items of a ``case`` as line points with
the comments ``if``, ``elsif``, ``else`` and ``case``. The two arms of ``?:`` carry the comments
``cond_then`` and ``cond_else``. We count a branch for every branch point and for every point with
one of these six comments, so the ``default`` item of a ``case`` counts as well. The fall-through
of a ``case`` without a ``default`` has no point and is not counted.
Continuous assignments carry no line point, and generate branches that no build elaborates (the
macro tiles of ``tt_ram_sp``) are not measured.

A cover point is hit when its property counted at least once in a test that passed. The script
reads the user points of the database by module and property name. A point whose property is ``-``
has none yet, and a property that no build compiled counts as missed. Properties that are compiled
but not in the plan are listed after the plan.

Known shortfalls
----------------

A check that is unmet and named in ``dv/coverage/known_shortfalls.txt`` with a reason is reported
as ``KNOWN`` and not counted as failed. A listed check that passes is reported as still listed, so
the entry can be removed. A name there that is no check fails the run.

Results
-------

Measured by ``make coverage`` on the data of ``make test`` from ``.ci/run`` in a fresh clone of
commit 3cc039a, on 253 tests (195 top-level, 58 unit), all of which passed and were counted.

=============  =======================================  =======
Check          Result                                   Verdict
=============  =======================================  =======
line           100.0% (2,222 of 2,222 lines)            pass
branch         99.9% (969 of 970 branches)              pass
cover points   33 of 33 hit                             pass
=============  =======================================  =======

The exclusions took 126 lines and 66 branches out of the figures.

Uncovered code
--------------

No line was missed. The summary lists one branch arm that no test reached, line 393 of
``tt_token``. It is the fall-through of the state RAM schedule after the last phase, taken with no
phase bit set and no initialisation running.

The phase bits come from ``tt_phase_copy``, a register that has exactly one bit set from the second
cycle after reset on, and is all zero only in the first, when the initialisation of the state RAM is
already running and takes the first branch. We read this in the RTL. The assertions of
``tt_phase_copy`` check in every test that the copies agree with the phase and hold at most one set
bit, but they allow all bits clear, so that the arm is never reached after the first cycle rests on
that reading. It is not excluded, because the exclusion list keeps whole lines only.

Cover points
------------

The plan has 33 points, one property each, and every one was hit.
``known_shortfalls.txt`` lists none, so a missed point fails the run. The case "APB access and a
background copy on one table" is measured on the action table, the one table of the block with a
bank copy after a swap (``tt_cmd.access_waits_copy``). The class table flips its rows in one cycle
instead.

The units of the block carry 36 ``TT_COVER`` properties. The three that are not points of the plan
are compiled as well and listed after the plan in the summary:

* ``tt_class.access_waits_flip``, a row request that waits for the flip of the class table
* ``tt_class_busy.read_after_update``, a glitch-counter read in phase 0 of a crossing in which the
  counters are updated
* ``tt_regs_irq.clear_spares_new_bit``, an ``IRQ_STATUS`` clear in phase 0 that spares a bit set
  in the same cycle

Exclusions
----------

``dv/coverage/exclusions.txt`` gives each exclusion as a file, a line range, the text of its first
line and a reason. The text guards against edits that move lines, because an entry whose first line
no longer reads that text, or that excludes no point, fails the run.

======================  =======  ===================================================================
Kind                    Entries  Reason
======================  =======  ===================================================================
defensive default       4        a state register with unused encodings only loads named states
unreachable by design   1        the four states of ``tt_prescale`` fill two bits, so its
                                 ``default`` is never taken
simulation-only code    9        blocks under ``ifndef SYNTHESIS`` that only feed assertions and
                                 cover properties
======================  =======  ===================================================================

Running
-------

``make coverage`` ends with ``N passed, N failed`` over the line and branch checks, each cover
point and each error in the lists, the test data or the database. It exits non-zero when a check
fails that is not a known shortfall, when a list has a line it does not understand, when an
exclusion is stale, or when a test of ``make test`` has no current data. A test has none when it
failed, did not run or ran on an older simulator, and a simulator older than an RTL or testbench
source has none for any of its tests. A top-level test that failed and is listed in
``dv/tests/known_issues.txt`` is left out and reported as ``KNOWN``. Run without data, for example
on its own in a new build folder, the target fails and asks for ``make test`` first. A missing
``verilator_coverage`` fails every check. The summary goes to ``build/cov/summary.txt`` and the
merged database to ``build/cov/merged.dat``.

The instrumented simulators are compiled like the plain ones, at ``-O1`` for the top level. The
coverage points slow the tests down, and ``make test`` runs only the instrumented simulators, so the
wall-clock limits of the test lists apply to them. ``make test-long``, ``make test-top``,
``make test-unit`` and the mutants build without coverage, and a plain build in the same folder
makes the data of its variant stale. A simulator run by hand writes ``coverage.dat`` into its
working folder.
