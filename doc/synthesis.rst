Synthesis and timing
====================

Tattler-TCU is synthesized with the stock OpenROAD flow for ASAP7 and timed before placement at
360 MHz (2,778 ps). Setup is checked at the slow corner (WC, the SS Liberty files) and hold at the
fast corner (BC, the FF Liberty files), with the RAM macro Liberty views added to both. Every
figure in this note comes from ``make synth``. Unless a section says otherwise it is the default
build of 16 channels, 64 classes, 4,096 tokens and an alignment depth of 32.

Flow
----

``make synth`` runs three steps in ``build/synth``:

* the flow's ``synth`` step with ``syn/config.mk``, which writes the netlist and the cell
  statistics;
* ``syn/sta.tcl`` through the flow's ``run`` step, which loads the netlist with both corners and
  writes the timing reports;
* ``syn/report_synth.py``, which prints the standard cells and RAM macros of each unit, the
  worst setup slack at WC and hold slack at BC of the design, and the worst setup,
  register-to-register setup and hold slack into each unit. It fails when a report, a section or
  a figure is missing, when a line of the cell statistics does not parse, when the unit counts do
  not add up to the totals of the design hierarchy, and when the timing reports are older than
  the netlist.

The script does not print paths, logic levels, flop counts or areas. Where this note quotes them,
they are read from the reports in ``reports/asap7/<design>/<variant>`` (``synth_stat.txt`` and
``synth_sta_*.txt``).

The configuration makes these choices:

* Slang reads the RTL with ``TT_RAM_MACROS`` defined, so ``tt_ram_sp`` tiles every array above
  4,096 bits from ``fakeram7_64x256``, ``fakeram_256x64`` or ``fakeram7_2048x39``. The models in
  ``dv/macros`` only let Slang elaborate, and the flow uses the Liberty views in their place.
* Synthesis is hierarchical with the eight units kept as modules. Yosys flattens everything inside
  a unit, so the block run gives exact unit counts but no sub-unit counts.
* The coarse ``synth`` pass runs with ``-noabc`` and without an adder map. The flow's ABC pass then
  maps to the RVT cells for the 2,778 ps period.
* ``SYNTH_TOP`` and ``TT_SIZE`` select another top and the reduced size from the same
  configuration and constraints, for example ``make synth SYNTH_TOP=tt_class TT_SIZE=reduced``.

The timing script puts port paths in their own path groups, so the clock group holds only
register-to-register paths. These groups exist in the timing session alone and are not written to
the flow's SDC.

Constraints
-----------

``syn/constraints.sdc`` serves the block and any unit used as a top.

===================================  ============================================================
Constraint                           Value
===================================  ============================================================
clock ``clk`` on ``clk_i``           2,778 ps
clock uncertainty, setup and hold    50 ps
port clock ``clk_ports``             virtual, 2,778 ps, source latency 150 ps
input delay, every input             800 ps max, 50 ps min, against ``clk_ports``
output delay, every output           800 ps max, 50 ps min, against ``clk_ports``
input driving cell                   ``BUFx2_ASAP7_75t_R``
output load                          4 fF
===================================  ============================================================

The interface specification gives no port budgets. We assume that the logic outside the block
uses at most 800 ps of the cycle on either side of a port, which leaves 1,128 ps for a path from
an input to an output, and that it holds its outputs for at least 50 ps.

The budgets count from the clock as it reaches a register on the far side of the port. That
register sits on the same clock tree as the registers inside, so the ports are timed against a
virtual copy of ``clk`` that arrives 150 ps after ``clk_i``, the insertion delay we assume for the
tree. Before clock-tree synthesis ``clk`` carries the same 150 ps as an ideal latency, so the
estimate cancels out. After it the propagated tree replaces the estimate for the registers inside.
Without this, a port path would see the launch at the ideal edge and the capture after the whole
tree, and the 50 ps minimum delay would turn into a hold requirement of about 200 ps on every
input.

The trees of ``tt_cmd`` and ``tt_regs`` reach most of their registers before 150 ps at the
fast corner (section "Clock tree and hold repair" gives the latencies), so a port path is
credited more hold slack there than a far-side register on a tree of that size would give. The layout results below list the runs with an early latency of 80 ps for the hold checks,
which did not get through the hold repair, so the completed runs use the single latency.

``rst_ni`` has the same budgets as the data inputs, so its recovery and removal checks are timed
on the buffered reset net after placement. ``syn/sta.tcl`` sets a false path from it for ``make
synth`` alone, because the reset net has no buffer tree before placement.

Cells and macros
----------------

Standard cells and RAM macros per unit at the default size (``make synth``, commit 0824b44).
Its RTL differs from the present one in one line of ``tt_regs`` and in the phase-copy output
that ``tt_prescale`` and ``tt_lumi`` now connect for an assertion.

=================  ==============  ===========================================
Unit               Standard cells  RAM macros
=================  ==============  ===========================================
``tt_regs``        9,624           none
``tt_link_rx``     137,723         none
``tt_class``       31,822          26 ``fakeram7_64x256``
``tt_prescale``    19,000          2 ``fakeram7_64x256``
``tt_cmd``         9,166           2 ``fakeram_256x64``
``tt_token``       8,171           4 ``fakeram7_2048x39``
``tt_history``     12,249          1 ``fakeram7_64x256``
``tt_lumi``        39,141          8 ``fakeram7_2048x39``
top level          19              none
total              266,915         43
=================  ==============  ===========================================

The 43 macros are 29 ``fakeram7_64x256``, 12 ``fakeram7_2048x39`` and 2 ``fakeram_256x64``.
``tt_class`` keeps its lane tables and its glitch counters behind ``tt_ram_sp`` with
``FORCE_MACROS``, so they are macros at every size.

A large share of the cells sits in event counters with their snapshot copies and in the
alignment slots, which the RTL holds in flops. Earlier unit runs at the default size
(``make synth SYNTH_TOP=<unit>``) show where the cells of the largest units go:

====================================  ==============  ===============================================
Sub-unit                              Standard cells  Main content
====================================  ==============  ===============================================
``tt_link_rate``                      44,180          a 17-bit rate counter for each of the 256 word
                                                      bits, and the flag vectors
``tt_link_csr``                       28,100          32-bit fault counters of five kinds for 16
                                                      channels, with snapshot copies
``tt_link_channel``, 16 instances     3,804 to 3,848  32 alignment slots of 17 bits each, per
                                      each            channel
``tt_lumi_inputs``                    34,162          48-bit clean-match counters of 64 classes,
                                                      with snapshot copies
``tt_class_busy``                     8,517           busy filters of 32 partitions, the glitch
                                                      counters being in one macro
``tt_class_lane``, 8 instances        1,230 each      the lane logic, each lane with three
                                                      ``fakeram7_64x256``
``tt_class`` outside its sub-units    17,587          the rest of the class unit
====================================  ==============  ===============================================

The ``tt_link_rx`` and ``tt_lumi`` rows come from the RTL before this note's last revision of
``tt_class``, the ``tt_class`` rows from the present RTL.

Timing
------

Summary of the block at the default size (``make synth``, commit 0824b44):

=====  ======  ===========  ====================  ===================
Check  Corner  Worst slack  Total negative slack  Failing endpoints
=====  ======  ===========  ====================  ===================
setup  WC      1,019.4 ps   0                     0
hold   BC      -71.8 ps     -216,754.5 ps         20,285
=====  ======  ===========  ====================  ===================

No setup path fails, so this run gives no reason to change the pipeline. Hold is checked here
with an ideal clock and is repaired by the flow after clock-tree synthesis. The layout runs below
show the result of that repair.

Worst slack into each unit (``make synth``, commit 0824b44):

===============  ===============  =====================  ===============
Unit             Setup WC (ps)    Register to register   Hold BC (ps)
                                  setup WC (ps)
===============  ===============  =====================  ===============
``tt_regs``      1,700.5          1,771.5                -65.8
``tt_link_rx``   1,691.7          1,691.7                -71.8
``tt_class``     1,462.6          1,884.1                -70.3
``tt_prescale``  1,661.9          1,661.9                -40.6
``tt_cmd``       1,653.6          1,732.5                -63.4
``tt_token``     1,436.2          1,667.3                -36.9
``tt_history``   1,365.9          1,787.4                -53.9
``tt_lumi``      1,801.7          1,801.7                -65.9
===============  ===============  =====================  ===============

Unit runs at reduced size
-------------------------

Each unit can be synthesized and timed as its own top with ``make synth SYNTH_TOP=<unit>
TT_SIZE=reduced``, with the same configuration and constraints as the block at the smallest sizes
of the interface specification (4 channels, 16 classes, 256 tokens, alignment depth 4). The unit
ports get the block's port budgets, so the port-to-register figures are a convention for a layout
trial and not a budget derived from the block.

Every unit run must stay at or below 40,000 standard cells. The figures below come from unit runs
made before the last revision of the RTL, except ``tt_class``, which was run after it:

===============  ==============  ======================  ===========  ==================
Unit             Standard cells  RAM macros              Setup WC     Register-to-
                                                         (ps)         register WC (ps)
===============  ==============  ======================  ===========  ==================
``tt_regs``      9,195           none                    888.5        1,803.2
``tt_link_rx``   24,693          none                    1,079.9      1,869.5
``tt_class``     16,496          10 ``fakeram7_64x256``  1,120.3      1,770.0
``tt_prescale``  25,826          none                    1,276.8      1,774.9
``tt_cmd``       9,530           2 ``fakeram_256x64``    1,003.1      1,803.6
``tt_token``     24,897          1 ``fakeram_256x64``    543.8        1,729.2
``tt_history``   12,804          1 ``fakeram7_64x256``   1,220.1      1,945.6
``tt_lumi``      13,690          8 ``fakeram7_2048x39``  1,444.6      1,858.7
===============  ==============  ======================  ===========  ==================

``tt_class`` came down from 53,018 cells when its lane tables and glitch counters moved into
macros. Its 10 macros take about 15,170 µm², about twice the standard-cell area they replaced,
and each uses 4 of its 64 rows. The worst setup path of ``tt_token`` (543.8 ps) is a
combinational path from ``bus_req_i`` to ``bus_rsp_o`` through 14 cells, which has only
1,128 ps between the two port budgets. In the block this path runs between ``tt_regs`` and
``tt_token``.

The whole block at the reduced size has 127,638 standard cells and 15 macros (``make synth
TT_SIZE=reduced``, commit 85d2712), with worst slacks of +1,030.5 ps for setup at WC and
-48.0 ps for hold at BC before placement. Before ``tt_class`` moved to shared lane RAMs (commit
7c83cc5) it had 132,813 cells and 22 macros. The design review (fault R9) expected 60,000 to
70,000 cells there.

===============  ==============  ======  ===========  ==================
Unit             Standard cells  Macros  Setup WC     Register-to-
                                         (ps)         register WC (ps)
===============  ==============  ======  ===========  ==================
``tt_regs``      9,065           0       1,670.9      1,707.9
``tt_link_rx``   23,058          0       1,709.0      1,709.0
``tt_class``     12,772          3       1,513.0      1,843.0
``tt_prescale``  25,475          0       1,769.1      1,769.1
``tt_cmd``       9,223           2       1,587.1      1,769.3
``tt_token``     23,669          1       1,416.3      1,735.4
``tt_history``   11,249          1       1,246.8      1,705.3
``tt_lumi``      13,108          8       1,859.3      1,859.3
===============  ==============  ======  ===========  ==================

These are the units inside the block run, where the ports of a unit are internal nets, so their
setup figures are not those of the unit runs above.

Layout flow
-----------

``make pnr`` runs every unit in ``PNR_UNITS`` (all eight by default) as its own top at the reduced
size through the stock flow up to ``finish``. Each unit has its own flow folder in
``PNR_DIR/<unit>`` (``build/pnr`` by default), and ``PNR_CORES`` sets the OpenROAD threads. The
units use the configuration and constraints of ``make synth`` and therefore both corners.

The flow's final report extracts the parasitics of the routed layout and times both corners with
them, but its metrics hold one worst slack and one total negative slack per check, taken over
both corners. We therefore run ``syn/pnr_sta.tcl`` through the flow's ``run`` step after
``finish``. It loads ``6_final.odb`` with both corners and ``6_final.spef`` and writes
``reports/asap7/<unit>/reduced/6_tt_sta.txt``, which holds the worst slack and total negative
slack of setup and hold at WC and at BC, the standard cells and macros and the unrouted nets.

``syn/report_pnr.py`` then prints these figures for the unit:

=============================================  ==============================================
Figure                                         Source
=============================================  ==============================================
standard cells, macros, unrouted nets          ``syn/pnr_sta.tcl`` on ``6_final.odb``
core and die area                              final metrics (``6_report.json``)
setup and hold slack and TNS at WC and BC      ``syn/pnr_sta.tcl``, with the final SPEF
router DRC violations                          detailed route metrics (``5_2_route.json``)
run time                                       sum of the elapsed times in the stage logs
=============================================  ==============================================

The standard-cell count leaves out tap, filler and decap cells. A net with two or more pins and
no wire counts as unrouted.

The script fails, and so does ``make pnr``, when:

* a report, a log, a figure of the final metrics or a line of ``6_tt_sta.txt`` is missing or does
  not parse, or ``6_tt_sta.txt`` is older than ``6_final.odb``;
* a net is unrouted or the detailed router left DRC violations;
* the setup slack at WC or the hold slack at BC is negative;
* the worst slack of a check over both corners differs by more than 0.5 ps from the flow's final
  metrics, which would mean that the two sessions did not time the same layout.

The flow's ``run`` step does not return an OpenROAD error, so a failed timing session shows up as
a missing or stale ``6_tt_sta.txt``.

Before the first layout run, ``syn/pnr_sta.tcl`` was run once on the synthesized block netlist in
place of ``6_final.odb`` and without parasitics, to check its commands. It counted 168,159
standard cells and 12 macros, as ``make synth TT_SIZE=reduced`` did for that netlist. The present
reduced block has 127,638 cells and 15 macros. Every failure condition of ``syn/report_pnr.py``
above was exercised once on a hand-made report folder, which is not kept in the repository.

Clock tree and hold repair
~~~~~~~~~~~~~~~~~~~~~~~~~~

Before clock-tree synthesis the ports are timed against the virtual clock ``clk_ports``, which
arrives 150 ps after ``clk_i``, and ``clk`` carries the same 150 ps as an ideal latency. Once the
tree is built, the registers of a unit see their clock at a latency of their own, and this
latency differs by corner:

==============  =====================================  =====================================
Unit            Register clock latency, BC (ps)        Register clock latency, WC (ps)
==============  =====================================  =====================================
``tt_regs``     106.1 to 120.5, median 111.1           186.4 to 204.5, median 192.9
``tt_cmd``      132.6 to 153.9, median 141.8           230.6 to 257.9, median 244.1
``tt_class``    262.1 to 320.7, median 273.5           410.7 to 483.0, median 431.2
==============  =====================================  =====================================

The figures are taken after clock-tree synthesis with the parasitics estimated from placement.
A fixed port clock is early at one corner and late at the other, so every output needed a
hold delay at BC and every input a hold delay at WC. In ``tt_class`` the worst hold slack of
-250.7 ps was such a WC input path.

The registers on the far side of a port hang on the same clock tree as those of the unit, so
they see the same insertion delay. ``syn/cts_repair.tcl``, which the flow runs after
clock-tree synthesis (``POST_CTS_TCL``), therefore takes the register of the unit with the
median latency and reads ``syn/constraints.sdc`` again with that register's clock pin as the
reference of every port budget (``set_input_delay -reference_pin``). The budgets themselves are
unchanged. The reference follows the propagated clock at WC and at BC, and ``write_sdc`` writes
it into ``4_cts.sdc`` and from there into every later SDC, including ``6_final.sdc``, which
``syn/pnr_sta.tcl`` times.

The flow's own repair after clock-tree synthesis is switched off (``SKIP_CTS_REPAIR_TIMING``),
and ``syn/cts_repair.tcl`` runs it instead, after the port reference is in place. The settings
in ``syn/config.mk`` are:

============================  ======  =========================================================
Setting                       Value   Reason
============================  ======  =========================================================
``SKIP_CTS_REPAIR_TIMING``    1       the repair runs in ``syn/cts_repair.tcl`` with the port
                                      reference
``POST_CTS_TCL``              script  ``syn/cts_repair.tcl``
``TT_MAX_BUFFER_PERCENT``     100     the flow's limit of 20 % of the instances stopped earlier
                                      runs (``RSZ-0060``)
``HOLD_SLACK_MARGIN``         25      detailed route with the extracted parasitics took up to
                                      18.7 ps of the hold slack that global route had left
============================  ======  =========================================================

The margin applies to the repair after clock-tree synthesis and to the one after global
route. It costs buffers, because every hold endpoint within the margin is padded. In
``tt_cmd`` the repair after clock-tree synthesis inserted 886 hold buffers without a margin,
2,655 with 15 ps and 6,250 with 25 ps, which is 49 % of its 12,642 instances. The limit is
therefore 100 %.

Trial runs of clock-tree synthesis and global route on the placed databases of earlier layouts
(``make do-cts`` and ``make do-5_1_grt`` of the flow, older RTL), with the settings above:

.. list-table::
   :header-rows: 1

   * - Unit
     - Hold endpoints after CTS
     - Hold buffers after CTS, after global route
     - Hold BC after global route (ps)
     - Setup WC after global route (ps)
   * - ``tt_cmd``
     - 2,043
     - 6,250, 11
     - 25.0
     - 831.8
   * - ``tt_regs`` (30 ps margin)
     - 1,602
     - 4,523, 1
     - 30.9
     - 733.5
   * - ``tt_class``
     - 2,635
     - 4,994, not run
     - not run
     - 614.6 after CTS

The figures after global route use the parasitics estimated from the global routes. Detailed
route was not run with these settings.

The RAM macros of ``tt_class`` hang on a clock net of their own, which clock-tree synthesis
builds apart from the register tree and balances against it with a delay buffer. Its wires
average 317 µm, and the macro clock pins arrive between 263.8 and 430.0 ps at BC. The hold
checks from registers into the macro inputs (hold time 50 ps) are the larger part of the hold
repair of this unit. The options ``-distance_between_buffers``, ``-macro_clustering_size``,
``-no_obstruction_aware`` and ``-delay_buffer_derate`` left this net as it was.

Layout results
--------------

``make pnr`` figures per unit at the reduced size, from ``syn/report_pnr.py``. Setup is taken at
WC and hold at BC with the extracted parasitics of the routed layout. The standard cells include
the buffers that the flow adds (hold, repair and clock tree).

Completed runs (``make pnr``):

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL commit
     - Standard cells
     - Macros
     - Core / die area (µm²)
     - Setup WC, TNS (ps)
     - Hold BC, TNS (ps)
     - Router DRC
     - Unrouted nets
     - Run time (min)
   * - ``tt_cmd``
     - 3bca0f7
     - 13,508
     - 2
     - 7,106 / 7,463
     - 848.2, 0
     - -10.3, -460.6
     - 0
     - 0
     - 68.4
   * - ``tt_regs``
     - 3bca0f7
     - 12,401
     - 0
     - 3,169 / 3,418
     - 721.8, 0
     - -3.5, -83.7
     - 0
     - 0
     - 67.1
   * - ``tt_history``
     - 7d098b2
     - 13,458
     - 1
     - 8,542 / 8,945
     - 729.3, 0
     - -18.1, -90.5
     - 0
     - 0
     - 53.3
   * - ``tt_prescale``
     - c94bce7
     - 38,047
     - 0
     - 9,348 / 9,751
     - 535.3, 0
     - 17.9, 0
     - 0
     - 0
     - 129.1
   * - ``tt_lumi``
     - c94bce7
     - 24,361
     - 8
     - 72,652 / 73,798
     - 920.4, 0
     - 15.2, 0
     - 0
     - 0
     - 84.1
   * - ``tt_regs``
     - 4e65c47
     - 15,800
     - 0
     - 3,255 / 3,504
     - 768.3, 0
     - 18.8, 0
     - 0
     - 0
     - 34.0
   * - ``tt_cmd``
     - 00b3dd1
     - 17,951
     - 2
     - 7,115 / 7,487
     - 918.4, 0
     - 4.3, 0
     - 0
     - 0
     - 46.3
   * - ``tt_history``
     - 00b3dd1
     - 18,604
     - 1
     - 8,542 / 8,945
     - 661.5, 0
     - 4.0, 0
     - 0
     - 0
     - 83.0
   * - ``tt_link_rx``
     - 00b3dd1
     - 37,938
     - 0
     - 8,951 / 9,364
     - 710.4, 0
     - 15.6, 0
     - 0
     - 0
     - 108.3
   * - ``tt_token``
     - 00b3dd1
     - 35,514
     - 1
     - 10,555 / 11,006
     - 450.3, 0
     - -5.0, -5.5
     - 0
     - 0
     - 156.9

``tt_prescale``, ``tt_lumi``, ``tt_regs``, ``tt_cmd``, ``tt_history`` and ``tt_link_rx`` pass ``make
pnr``. They ran with the port
reference and hold repair of ``syn/cts_repair.tcl``, and so did the last ``tt_token`` run. In ``tt_regs`` (present RTL) the ports count from a
register at 112.8 ps at BC, 1,621 hold endpoints took 3,777 buffers after clock-tree synthesis
and 4 more after global route, and detailed route took the worst hold slack at BC from 25.0 to
18.8 ps, with hold at WC 57.4 ps. In ``tt_lumi`` the ports count from a register at 263.1 ps at
BC, 2,771 hold endpoints took 7,895 buffers after clock-tree synthesis, and detailed route took
the worst hold slack at BC from 25.0 to 15.2 ps, with hold at WC 60.2 ps. Its 8 macros set a
die of 73,798 µm².

In ``tt_prescale`` the ports count from a register at 171.3 ps at BC. The repair after
clock-tree synthesis padded 5,146 hold endpoints to the 25 ps margin with 11,951 buffers, and the
repair after global route added 9 more. Detailed route with the extracted parasitics then took
the worst hold slack at BC from 25.0 to 17.9 ps. Hold at WC is 59.7 ps and setup at BC
1,265.5 ps. The hold buffers take the unit from 25,891 cells after the synthesis step of its layout run to 38,047, close to
the limit of 40,000.

In ``tt_cmd`` (present RTL) the ports count from a register at 144.4 ps at BC, 2,025 hold
endpoints took 6,275 buffers after clock-tree synthesis and 12 more after global route, and
detailed route took the worst hold slack at BC from 25.0 to 4.3 ps, with hold at WC 45.4 ps and
setup at BC 1,029.6 ps. In ``tt_history`` (present RTL) the ports count from a register at
160.8 ps at BC, 2,697 hold endpoints took 5,506 buffers after clock-tree synthesis and 89
endpoints took 108 more after global route, which left 24.6 ps, and detailed route took the worst
hold slack at BC to 4.0 ps, with hold at WC 66.0 ps and setup at BC 1,283.9 ps. In ``tt_link_rx`` (present RTL, started again
after the run stopped for lack of memory, below) the ports count from a register at 159.3 ps at
BC, 3,931 hold endpoints took 3,702 buffers after clock-tree synthesis and 22 endpoints took 25
more after global route, and detailed route took the worst hold slack at BC from 25.1 to 15.6 ps,
with hold at WC 40.6 ps and setup at BC 1,334.6 ps. It has 37,938 cells, within the limit of
40,000.

``tt_token`` (present RTL) misses hold at BC by 5.0 ps on one path and passes every other check.
Its ports count from a register at 199.0 ps at BC, 4,598 hold endpoints took 9,876 buffers after
clock-tree synthesis and 39 endpoints took 65 more after global route, which left the worst hold
slack at BC at 25.0 ps. Detailed route then took it to -5.0 ps on the path from bit 2 of the
initialisation address counter into ``addr_in[2]`` of the state RAM macro (``fakeram_256x64``,
hold time 50 ps), whose clock pin the tree reaches 20.8 ps after the counter's. Hold at WC is
46.1 ps and setup at BC 816.2 ps. The unit has 23,669 cells in the block run of ``make synth
TT_SIZE=reduced`` and 35,514 after layout.

Detailed route took 20.7 ps (``tt_cmd``), 20.6 ps (``tt_history``) and 30.0 ps (``tt_token``) of the 25 ps margin, against
6.2 to 9.8 ps in the three earlier runs, so the margin that the repair after global route keeps
is not enough for paths into the RAM macros. A repair of hold on the extracted parasitics of the
routed layout, followed by an incremental route of the changed nets, or a larger margin on the
paths into the macros, are the next things to try for ``tt_token``.

The first three runs in the table (``tt_cmd``, the earlier ``tt_regs`` run and ``tt_history``)
ran with the earlier flow, which timed the ports against the
virtual port clock alone and repaired hold without a margin. They route every net without a
router DRC violation and meet setup at WC, with 721.8 ps or more to spare. Hold at BC fails by a
few picoseconds on short paths: the worst of
``tt_regs`` is a flop that feeds itself through one gate, with 7 ps of clock skew against the
50 ps uncertainty, and the worst of ``tt_history`` runs from a flop into the data input of its
record macro, whose hold time is 50 ps. The flow repairs hold after clock-tree synthesis and after
global route with the estimated parasitics, and the extracted parasitics of the routed layout then
take these paths just below zero. ``make pnr`` therefore failed for all three. The RTL of
``tt_cmd`` and of that ``tt_regs`` run is that of commit 3bca0f7, before their live-register changes, and
that of ``tt_history`` is the present one.

Runs that stopped in clock-tree synthesis, because the hold repair reached the flow's limit of
buffers (20 % of the instances):

.. list-table::
   :header-rows: 1

   * - Setting
     - Unit
     - Hold endpoints
     - Hold buffers inserted
   * - port latency 80 ps early and 150 ps late, 20 ps hold margin (commits 9e5989c and 71cba55)
     - ``tt_class``, ``tt_regs``, ``tt_cmd``
     - 3,668, 1,643, 2,294
     - 4,514, 2,520, 2,519
   * - port latency 150 ps, 20 ps hold margin (commit 86e1bc4)
     - ``tt_regs``
     - 1,564
     - 2,521
   * - port latency 150 ps, no hold margin (commit 7d098b2)
     - ``tt_class``
     - 2,764
     - 4,512

In the last of these ``tt_class`` runs the worst hold slack before repair was -250.7 ps, on a
path from an input port at WC. Its die is sized for ten macros, so its clock tree is deeper than
those of ``tt_cmd`` and ``tt_regs`` and reaches the registers well after the 150 ps of the port
clock. After 4,512 buffers the worst hold slack was still -114.9 ps.

Runs with the port reference and the hold repair of ``syn/cts_repair.tcl`` (RTL of commit
c94bce7, which for these units is that of the present RTL):

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - Standard cells after CTS (hold buffers)
     - Hold BC, setup WC after CTS (ps)
   * - ``tt_class``
     - stopped in global route with 104 overflows after 30 extra iterations (``GRT-0116``)
     - 27,532 (4,994)
     - 25.0, 614.6

The clock tree of ``tt_class`` took its port reference from a register at 273.5 ps at BC, and
2,635 hold endpoints were padded to the 25 ps margin. The routing demand of the whole die was
12.8 % of its resources, so the overflow lies in small regions.

Congestion of ``tt_class`` and fewer macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We read the stopped run from its global-route database (``5_1_grt-failed.odb``) and from the final
congestion report of global route. The 104 overflows lie in 80 GCells of 0.57 µm, 48 of them
horizontal and 32 vertical, and all of them sit in two channels of 4 µm:

================================  ========  =========  ==============================================
Region (µm)                       GCells    Overflow   Between
================================  ========  =========  ==============================================
x 168.2 to 179.6, y 18.8 to 49.6  69        83         the two glitch-counter macros, pin edges at
                                                       x 171.6 and 175.6
x 71.3 to 79.2, y 46.7 to 49.6    11        21         the macros of lanes 4 and 7, pin edges at
                                                       x 73.5 and 77.5
================================  ========  =========  ==============================================

A ``fakeram7_64x256`` has all 521 signal pins on one vertical edge of 46.8 µm, on M4. With the halo of
2 µm the macro placer set these two pairs of macros pin edge to pin edge. 99 of the 104 overflows
lie at the height of the ``rd_out`` pins, and the nets named in the report are mostly the read
data of the counter RAM, then the read data of lanes 4 and 7 and the counter write data. By layer
the overflows are 4 on M2, 14 on M3, 12 on M4, 23 on M5, 34 on M6 and 17 on M7. Every one of the
ten macros had all 256 ``wd_in`` pins wired. A lane row uses 161 bits, so each lane macro had 95
write inputs tied off, with a tie cell for each (760 in all), and 161 loaded ``rd_out`` pins,
against 256 on each counter macro. The staging row drove the write inputs of all eight lane
macros.

``tt_class`` now needs fewer macros:

* With at most four class rows, lanes share a RAM. At the reduced size (two rows) four lanes share
  one, and each RAM reads one row of one lane per phase in phases 1 to 8. The class result keeps
  its timing, and a row that was never written is marked by a flag per class instead of a clear
  pass.
* The 32 glitch counters and their snapshot copies share one RAM. Each row of eight counters has
  a live bank and a snapshot bank, and a snapshot writes the new counts to the other bank and
  makes it live, so the row is still read and written once per crossing.

At the reduced size the unit has three macros, with 768 wired write inputs (190 of them tied off)
against 2,560 before and 578 loaded read outputs against 1,800. ``syn/config.mk`` also
gives ``tt_class`` alone a macro halo of 8 µm on the left and right (``MACRO_PLACE_HALO = 8 2``),
so two pin edges can no longer face each other across less than 16 µm.

=======================  ==============  ======================  ===========  ==================  ============
Size                     Standard cells  RAM macros              Setup WC     Register-to-        Hold BC
                                                                 (ps)         register WC (ps)    (ps)
=======================  ==============  ======================  ===========  ==================  ============
reduced                  12,601          3 ``fakeram7_64x256``   1,072.0      1,718.5             -34.8
default                  31,260          25 ``fakeram7_64x256``  1,193.6      1,852.7             -34.8
=======================  ==============  ======================  ===========  ==================  ============

The reduced size was measured with ``make synth SYNTH_TOP=tt_class TT_SIZE=reduced`` and the
default size with ``make synth SYNTH_TOP=tt_class``. Before the change the reduced size had
16,496 standard cells and 10 macros. At the default size the lanes still need all 24 of their
macros, since eight class rows take phases 1 to 8, and only the glitch counters save one. The
hold figures are before clock-tree synthesis, with 876 failing endpoints at the reduced size and
1,033 at the default size.

A layout of ``tt_class`` with this RTL and halo (commit c5f47ba) passed clock-tree synthesis,
where 1,772 hold endpoints took 4,712 buffers (21,735 cells), and global route with no overflow
left, where 119 more hold buffers left the worst hold slack at BC at 25.0 ps and the unit at
19,183 cells. It was in detailed route, the first iteration with 1,773 violations at 80 %, when
it had to be given up unfinished, so ``make pnr`` has no result for it yet.

Runs stopped by us in detailed route, to give their slot to the runs above (RTL of commit
d1f7392, flow without the port reference): ``tt_link_rx`` and ``tt_token``. After the repair of
global route they had no setup violation and 7 and 1 hold endpoints left, repaired with as many
buffers.

A run of ``tt_link_rx`` with the present flow and RTL (commit 00b3dd1) was stopped by the
machine's out-of-memory killer after 63 minutes of detailed route, when it held 9.7 GB beside a
second layout at the same size and the builds of other work. It had passed clock-tree synthesis
(3,931 hold endpoints, 3,702 buffers) and global route. It does not count as an attempt. The unit was started
again with a swap file on the machine and passed (table above).

Gate-level checks
-----------------

``make gate`` simulates the block netlist of ``make synth TT_SIZE=reduced`` from the same
``BUILD`` (``results/asap7/tattler_tcu/reduced/1_2_yosys.v``, 4 channels, 16 classes, 256 tokens,
alignment depth 4). The cells are the RVT Verilog models of the ASAP7 platform in the flow and
its ``empty.v`` for the physical-only cells, and the RAM macros are the models in ``dv/macros``.
Every check fails when the netlist or the cell models are missing. They are outside CI.

``gate-smoke`` builds the top-level testbench with Verilator against the netlist instead of the
RTL, with the defines of the small build, and runs the ``smoke`` test against the C reference
model. Every flop and RAM array starts from a random value (``--x-assign unique --x-initial
unique``, ``+verilator+rand+reset+2``), as in the RTL tests. The build leaves out the property
files of ``formal`` that the RTL tests bind into ``tt_token`` and ``tt_cmd_resp``, because those
modules are flattened into their units in the netlist. The assertions inside the RTL are gone from
the netlist as well, so this run checks the outputs against the model and nothing else.

``gate-reset`` runs ``dv/gate/tt_gate_reset_tb.sv`` in Icarus Verilog, where every flop and RAM
word starts at X. The clock and the crossing strobe run from time zero, ``rst_ni`` is held low for
32 cycles and then released, and every data input is held at zero. Just before each of the next
600 rising edges the testbench samples these outputs and fails on any X or Z:

* ``cmd_valid_o``, ``irq_o``, ``pready_o`` and ``pslverr_o``;
* ``m_axis_tt_tvalid_o``;
* ``s_axis_resp_tready_o``, ``s_axis_ret_l1_tready_o``, ``s_axis_ret_l2_tready_o`` and
  ``s_axis_ret_daq_tready_o``.

Neither simulation has timing. Verilator ignores the specify blocks of the cell models and Icarus
runs without ``-gspecify``, so both are zero-delay functional runs of the netlist.

``gate-tests`` runs further tests of the top-level testbench on the simulator that
``gate-smoke`` built, one after another, with the options of the smoke test and a log of its own
for each in ``gate/tests``. ``GATE_TESTS`` lists them as test and seed. By default it holds ``irq``
seed 1 and ``live_reads`` seed 127, which ``make test`` also runs on the small build. ``irq``
raises every sticky bit of ``IRQ_STATUS`` except the hot and stuck bits, each in a fault case of
its own, and takes ``irq_o`` through ``IRQ_ENABLE`` and W1C. The first APB access of ``live_reads``
seed 127 is a ``STATUS`` read in the cycle after the locking strobe, and the test then reads every
live register at random cycles. A test passes only when the simulator exits with code 0 and
prints its own ``PASS`` line. The check fails when ``GATE_TESTS`` is empty or when the simulator
is missing or older than the netlist.

Flop cell models
~~~~~~~~~~~~~~~~

The netlist holds two sequential cell types, ``DFFASRHQNx1_ASAP7_75t_R`` (14,202 instances) and
``DFFHQx4_ASAP7_75t_R`` (10,010), and no latch, scan flop or clock gate. The flow's models of
both are built from user-defined primitives, whose outputs Verilator updates in the same
evaluation as the clock edge. A flop can then take the value that another flop receives at the
same edge, so a two-flop path acts as one. In a run on this netlist with those models,
``live_reads`` seed 127 read ``ALLOCATED_COUNT`` (0x400c) in crossing 27 phase 2 as 256 where
the model expected 1, because the read found a copy register one cycle early.

For Verilator, ``gate-smoke`` therefore takes these two cells from ``dv/gate/tt_gate_cells.v``
in place of the flow's sequential cell file, and keeps the flow's models of the combinational
cells. The replacements have the same module names and ports and update their state with
nonblocking assignments. In ``DFFASRHQNx1_ASAP7_75t_R``, as in the flow's model, set (``SETN``
low) wins over reset (``RESETN`` low), and releasing set while reset is still low resets the
cell. Icarus in ``gate-reset`` keeps the flow's models.

``gate-cells`` checks the replacements against the flow's models:

* It lists the cells of the flow's sequential file that the netlist instantiates, and fails
  unless ``tt_gate_cells.v`` models exactly those.
* It runs ``dv/gate/tt_gate_cells_tb.sv`` in Icarus, which drives a renamed copy of each model
  and the flow's cell side by side from the same random inputs for 100,000 clock cycles (seed
  ``GATE_SEED``). ``D`` changes in the step of the rising edge, as a flop would drive it, 10 ps
  before and after the edge, and at random. ``SETN`` and ``RESETN`` are asserted and released
  between edges and in the step of the edge, and their pulses overlap.
* The outputs are compared 1 ps after every 10 ps step, and so after every clock edge and every
  set or reset event. The check fails on any difference, X included, and on an X after the first
  reset (``DFFASRHQNx1``) or the first clock edge (``DFFHQx4``). Both start from X.

Set and reset are never released in the same step, because the flow's model then follows the
order in which the simulator takes the two events. Every ``DFFASRHQNx1`` of the netlist has one
of the two pins tied high by a ``TIEHIx1`` cell (``SETN`` on 13,633 instances, ``RESETN`` on 569),
so this case cannot occur in it. The cells have no enable pin.

To show that ``gate-cells`` can fail, two copies of the models with deliberate test bugs were run
for 5,000 cycles each. A ``DFFASRHQNx1`` that ignores the release of set while reset is low gave
1,527 mismatches, and a ``DFFHQx4`` clocked on the falling edge gave 248,300. Both printed
``FAIL gate cells``. The copies are not kept in the repository.

Results
~~~~~~~

``make gate`` ran end to end on the netlist of ``make synth TT_SIZE=reduced`` of commit 00b3dd1
(132,813 standard cells, 22 macros). Its RTL and synthesis setup are those of commit 7c83cc5, and
the later RTL changes (the parameter range checks of ``tattler_tcu`` and the Verilator start
values of ``tt_ram_sp``) do not reach synthesis. The run shared the machine with two layout runs
(load average 9 to 10 on 8 cores).

=========================================  =========  ==========================================
Check                                      Run time   Result
=========================================  =========  ==========================================
``gate-cells``                             4.8 min    passes (seed 1): 10,000,003 compares
                                                      (200,000 after a clock edge, 41,979 after a
                                                      set or reset event), no mismatch and no X
                                                      after the first reset or clock
``gate-smoke``                             7.9 min    passes (seed 1): 2,694 command slots and 323
                                                      records compared with the model, 352 of 354
                                                      APB reads predicted (53 of them live
                                                      values), ``irq_o`` compared in 24,289
                                                      cycles, no error
``gate-tests`` ``irq`` seed 1              18 s       passes: 18 fault cases, ``IRQ_STATUS`` bits
                                                      0x7f9f set, held against W1C of other bits
                                                      and cleared by W1C, ``irq_o`` compared in
                                                      43,516 cycles and high in 479, 3,645 of
                                                      3,645 APB reads predicted
``gate-tests`` ``live_reads`` seed 127     12 s       passes: 2,173 of 2,173 APB reads predicted
                                                      (1,981 of them live values), ``STATUS``
                                                      locked bit set in 870 reads, ``irq_o``
                                                      compared in 31,646 cycles and high in
                                                      17,306
``gate-reset``                             2.0 min    passes: 600 cycles checked after the
                                                      release, none with an X or Z on the nine
                                                      outputs
=========================================  =========  ==========================================

The smoke build took 5.4 minutes of Verilator translation into 77 MB of C++ (99 files) and 2.4
minutes of compilation at ``-O0`` with 2 jobs, and the smoke test then simulated 2,698 crossings
in 9 seconds. With the flow's flop models, an earlier build on the same netlist gave 232 MB of
C++ in 21.3 minutes, and the smoke test took 21.6 minutes and ``irq`` 24.8 minutes. The
``gate-reset`` build took 0.3 minutes and its simulation 1.7 minutes, and the whole of ``make
gate`` took 15.1 minutes.

An earlier run of the same target on the same netlist, without ``gate-cells``, gave the same
figures for every check (``gate-smoke``, ``irq`` and ``live_reads`` passed in 23, 33 and 36
seconds of simulation), and ``make gate-cells`` alone gave the figures above in 5.4 minutes.

To show that the added runs can fail, we applied the deliberate test bugs below to copies of the C
reference model outside the repository. Each copy was compiled with the flags of the build and
linked with the unchanged objects of ``gate-smoke`` (built with the flow's flop models), and each test ran with the options of
``gate-tests`` on the netlist of commit 00b3dd1. The unchanged model linked the same way gives a
binary identical to that of ``gate-smoke``.

==========================  ===============================================  ==========================================
Test                        Deliberate test bug in the model                 Result on the netlist
==========================  ===============================================  ==========================================
``live_reads`` seed 127     ``STATUS`` bit 0 expected zero in the cycle      fails at its first read (crossing -1,
                            after the locking strobe                         phase 1): ``STATUS`` reads 00000001 where
                                                                             00000000 is expected. ``make gate-tests``
                                                                             with this simulator fails
``irq`` seed 1              ``irq_o`` expected low while the timing bit is   fails in crossing 2,538, phase 3:
                            the only bit set and enabled                     ``irq_o is 1, the model expects 0``
==========================  ===============================================  ==========================================

On the RTL of the small build, the first bug fails seed 127 of ``live_reads`` and neither seed 1
nor seed 2, so the gate list holds seed 127.

Earlier runs on the netlists of commit 7c83cc5 (132,813 standard cells), commit d1f7392 (132,485
standard cells), commit 8941975 (133,671 standard cells) and commit 56e8f11 (168,159 standard
cells) passed ``gate-smoke`` and ``gate-reset`` with the flow's flop models, the first three with
the same smoke figures. On 7c83cc5 the two checks took 33.1 and 2.6 minutes. The smoke test of
56e8f11 took 16.5 minutes of simulation against 0.2 s for the RTL, after about 25 minutes of
translation into 290 MB of C++ and 35 minutes of compilation at ``-O0``.

``make gate`` ran again on the netlist of commit 85d2712, after ``tt_class`` moved to shared lane
RAMs (127,638 standard cells, 15 macros, ``make synth TT_SIZE=reduced`` in 8 minutes). Every check
passed with the figures of the table above: the same two flop types in ``gate-cells``, 2,694
slots, 323 records and 352 of 354 reads in ``gate-smoke``, 3,645 of 3,645 reads in ``irq``,
2,173 of 2,173 in ``live_reads`` and 600 cycles with no unknown control output in ``gate-reset``.
The whole of ``make gate`` took 17 minutes beside two layout runs. The later commits change
tests and documents only.

To show that ``gate-reset`` can fail, a copy of its testbench that never asserts ``rst_ni`` was
run on the netlist of commit d1f7392. All nine outputs were X in every one of the 600 cycles it
checked, and it printed ``FAIL gate reset``. The copy is not kept in the repository.

Known limits
------------

* The timing of ``make synth`` is before placement. It has no wire parasitics and an ideal
  clock, so its slacks shrink after placement and clock-tree synthesis, as the layout results
  show.
* The RAM macros are the ASAP7 fakeram timing models, with a clock-to-output delay of 218 ps and a
  hold time of 50 ps.
* The block run has no sub-unit figures. They come from unit runs, where the kept sub-unit
  boundaries limit optimization, so a unit's total there differs a little from the block run.
* The layout runs so far cover the units listed in the layout results.
