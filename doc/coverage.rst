Code coverage
=============

We measure how much of the RTL the tests reach with Verilator's line coverage and the SVA cover
properties of the test plan. ``make coverage`` builds the top-level testbench in its four variants
and the unit testbenches of ``tt_token`` and ``tt_link_rx`` in their two configurations with
``--coverage-line --coverage-user``, runs every test of ``make test`` (the 10^6-crossing test of
``make test-long`` is left out), merges the data of the tests that passed and checks three figures
over the files ``rtl/*.sv``. The script is ``scripts/coverage.py``. It takes the test lists and
build commands from the two test runners, so a test added there is measured on the next run. It is
not part of ``make ci``.

Figures and targets
-------------------

=============  ====================================================================  ==========
Figure         What is counted                                                       Target
=============  ====================================================================  ==========
line           source lines that carry a Verilator line or branch point              90%
branch         arms of every decision (see below)                                    90%
cover points   entries of ``dv/coverage/cover_points.txt`` whose property was hit    all
=============  ====================================================================  ==========

A source line counts when it lies in the source range of at least one point, and it is hit when one
of those points has a count of one or more. These are the ``DA`` records that
``verilator_coverage --write-info`` writes for the RTL files, less the lines of cover properties.

Verilator 5.052 files the arms of a lone ``if`` (the implicit ``else`` included) and of ``?:`` as
branch points, but the arms of an ``if``/``else if`` chain and the items of a ``case`` as line
points with the comments ``if``, ``elsif``, ``else`` and ``case``. We count a branch for every point
of type branch and for every line point with one of those comments. Every arm of a decision is then
counted once, including the ``default`` item of a ``case``. Two paths have no point and are not
counted: the fall-through of a ``case`` without a ``default``, and the ``else`` of an ``if`` whose
``else`` is a further ``if`` (its arms cover that path). Blocks of type ``block`` add lines but no
branch.

Points are summed over instances, parameter sets and builds by source position, so a line or an arm
is hit when any variant hit it. Continuous assignments carry no line point, so ``tattler_tcu.sv``
and ``tt_pkg.sv`` have no point and add nothing to the figures. Generate branches that no build
elaborates are not measured. In ``tt_ram_sp`` these are the macro tiles, which only the synthesis
build (``TT_RAM_MACROS``) uses.

A cover point is hit when its property counted at least once in a test that passed. A point whose
property is ``-`` has no property yet, and it counts as missed, as does a property that no build
compiled. The ``verilator_coverage`` summary printed in ``build/cov/merge.log`` covers the testbench
files too and counts branches by its own rule, so its percentages are not the figures above.

Results
-------

Measured by ``make coverage`` on 101 tests (45 top-level, 56 unit). The top-level test
``default/rates/1`` failed in that run (``IRQ_STATUS`` showed the hot and stuck bits before the
first window end), so its data is not counted.

=============  ================================  ====================
Figure         Result                            Check
=============  ================================  ====================
line           99.0% (2,147 of 2,169 lines)      pass
branch         98.4% (933 of 948 branches)       pass
cover points   15 of 28                          fail
=============  ================================  ====================

Without any exclusion the same run gives 98.6% of lines (2,223 of 2,255) and 97.9% of branches (969
of 990).

=========  ===================  ===================
Unit       Lines                Branches
=========  ===================  ===================
link       262 of 262, 100%     102 of 102, 100%
class      271 of 276, 98.2%    121 of 122, 99.2%
prescale   178 of 185, 96.2%    82 of 87, 94.3%
cmd        382 of 384, 99.5%    170 of 171, 99.4%
token      328 of 328, 100%     124 of 125, 99.2%
history    118 of 122, 96.7%    48 of 50, 96.0%
lumi       231 of 235, 98.3%    96 of 99, 97.0%
regs       371 of 371, 100%     186 of 188, 98.9%
=========  ===================  ===================

``tt_ram_sp`` adds 6 lines and 4 branches, all hit.

Uncovered code
--------------

Both code figures meet their targets. The code no test reaches is all reachable by design, and it is
listed here so tests can be added.

* ``tt_class``: a ``ROW_READ`` of a class number beyond ``N_CLASSES``, which must load a zero
  row (``tt_class.sv`` lines 487 to 496).
* ``tt_prescale``: any read of ``FACTOR[k]`` (lines 408 to 410), a ``RAW`` or ``ACCEPTED`` read of
  a class beyond ``N_CLASSES`` (lines 419 to 425), and an unmapped address in page 3 (lines 427
  and 428).
* ``tt_cmd``: a write to a counter or an unmapped address in page 5 (lines 453 to 458).
* ``tt_history``: an unmapped address in page 6 and any write to page 6 (lines 320 to 326).
* ``tt_lumi``: a write or an unmapped address in pages 7 to 15 (``tt_lumi.sv`` lines 128 and
  129), a bin read issued while the scrub waits on a read (``tt_lumi_acc.sv`` line 292), and a
  bin read that finds a stale epoch before the scrub reached it (lines 327 to 330).
* ``tt_regs``: a read of ``XNUM`` or ``XID`` before crossing 0 (lines 619 and 621).
* ``tt_token``: an age scan while the crossing number divided by 256 is still below
  ``AGE_LIMIT``, where the window of young issue times wraps (line 355).

``build/cov/uncovered.txt`` lists the uncovered lines and arms of the latest run per unit. Line
numbers are those of the RTL at that run.

Cover points
------------

The 16 properties of the RTL (``TT_COVER``) stand for 16 requirements, and 15 were hit. The
testbench has no cover property. ``tt_cmd.all_vetoes`` (token, history and deadtime rules blocking
one Initiate together) was never hit.

Twelve points of the plan have no property yet: the nine possible cases of the interface
specification, section "Requests that meet", an empty free list, a used-up history credit and a full
stale FIFO. The descriptions of the ``tokens``, ``irq``, ``swaps`` and ``lumi`` tests name most of
these cases, but no property shows that they were reached, so they count as missed until a property
is added in the RTL or the testbench and named in ``cover_points.txt``. The cover-point figure
therefore fails.

Exclusions
----------

``dv/coverage/exclusions.txt`` gives each exclusion as a file, a line range, the text of its first
line and a reason. The text guards against edits that move lines, because an entry whose first line
no longer reads that text, or that excludes no point, fails both code checks.

===========================  =======  =====  ========  ============================================
Kind                         Entries  Lines  Branches  Reason
===========================  =======  =====  ========  ============================================
defensive default            4        8      4         a state register with unused encodings only
                                                       loads named states
unreachable by design        1        2      1         the four states of ``tt_prescale`` fill two
                                                       bits, so its ``default`` is never taken
assertion-only code          8        76     37        blocks under ``ifndef SYNTHESIS`` that only
                                                       feed assertions
===========================  =======  =====  ========  ============================================

Of the excluded code, only the five ``default`` arms and the saturation arm of the wait counter in
``tt_link_csr`` were never hit. The other assertion-only code is excluded because it is not part of
the netlist.

Running
-------

``make coverage`` runs ``scripts/coverage.py --build build/cov`` and ends with
``N passed, N failed`` over the three checks. It exits non-zero when a figure is below target, when
the exclusion or cover-point list has an error, when a build fails or when there is no coverage
data. The summary goes to
``build/cov/summary.txt``, annotated sources to ``build/cov/annotate`` and the lcov file to
``build/cov/merged.info``. ``--no-build`` reruns the tests on the simulators of the previous run.

The coverage builds are compiled at ``-O0``, because the coverage counters make the testbench C++
slow to compile at ``-O1`` while the tests stay short. Tests start as soon as their build is done,
longest first. The measured run took 11 minutes 42 seconds and 24 minutes of CPU time on 8 cores
that other jobs shared. The longest single steps were a top-level build (about 95 seconds alone at
four jobs) and the unit test ``link/default/rate_window/1`` (152 seconds).
