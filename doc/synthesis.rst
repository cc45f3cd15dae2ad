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

===================================  ==========================
Constraint                           Value
===================================  ==========================
clock ``clk`` on ``clk_i``           2,778 ps
clock uncertainty, setup and hold    50 ps
input delay, every data input        800 ps max, 50 ps min
output delay, every output           800 ps max, 50 ps min
input driving cell                   ``BUFx2_ASAP7_75t_R``
output load                          4 fF
``rst_ni``                           no input delay, false path
===================================  ==========================

The interface specification gives no port budgets. We assume that the logic outside the block
uses at most 800 ps of the cycle on either side of a port, which leaves 1,128 ps for a path from
an input to an output. The reset net has no buffer tree before placement, so it gets no input
delay and its recovery and removal checks are left to the chip's reset tree.

Cells and macros
----------------

Cell count per unit (``make synth``). The area is standard-cell area and leaves out the macros.

=================  ==============  ======  ==============  ==========================
Unit               Standard cells  Flops   Area (µm²)      RAM macros
=================  ==============  ======  ==============  ==========================
``tt_regs``        9,407           1,636   1,324.0         none
``tt_link_rx``     136,713         23,748  19,775.0        none
``tt_class``       54,753          8,931   7,690.7         24 ``fakeram7_64x256``
``tt_prescale``    18,981          4,023   2,955.7         2 ``fakeram7_64x256``
``tt_cmd``         9,123           1,961   1,416.2         2 ``fakeram_256x64``
``tt_token``       8,131           1,588   1,224.4         4 ``fakeram7_2048x39``
``tt_history``     11,502          2,581   1,773.3         1 ``fakeram7_64x256``
``tt_lumi``        39,220          7,196   5,680.7         8 ``fakeram7_2048x39``
top level          19              0       1.9             none
total              287,849         51,664  41,841.9        41
=================  ==============  ======  ==============  ==========================

RAM macros used (``make synth``):

======================  =====
Macro                   Count
======================  =====
``fakeram7_64x256``     27
``fakeram7_2048x39``    12
``fakeram_256x64``      2
======================  =====

A large share of the cells sits in event counters with their snapshot copies and in the
alignment slots. The RTL holds these arrays in flops rather than behind ``tt_ram_sp``. Unit runs
at the default size keep the sub-units and show where the cells of the three largest units go
(``make synth SYNTH_TOP=<unit>``):

====================================  ==============  ======  ===============================================
Sub-unit                              Standard cells  Flops   Main content
====================================  ==============  ======  ===============================================
``tt_link_rate``                      44,180          6,051   a 17-bit rate counter for each of the 256 word
                                                              bits, and the flag vectors
``tt_link_csr``                       28,100          5,714   32-bit fault counters of five kinds for 16
                                                              channels, with snapshot copies
``tt_link_channel``, 16 instances     3,804 to 3,848  658     32 alignment slots of 17 bits each, per
                                      each            each    channel
``tt_lumi_inputs``                    34,162          6,212   48-bit clean-match counters of 64 classes,
                                                              with snapshot copies
``tt_class_busy``                     13,739          2,755   busy filters and 32-bit glitch counters of
                                                              32 partitions, with snapshot copies
``tt_class_lane``, 8 instances        2,990 each      548     the lane logic, each lane with three
                                                      each    ``fakeram7_64x256``
``tt_class`` outside its sub-units    19,689          1,792   the rest of the class unit
====================================  ==============  ======  ===============================================

Timing
------

Summary (``make synth``):

=====  ======  ===========  ====================  ===================================
Check  Corner  Worst slack  Total negative slack  Failing endpoints, in either corner
=====  ======  ===========  ====================  ===================================
setup  WC      962.1 ps     0                     0
hold   BC      -47.7 ps     -153,676.3 ps         19,252
=====  ======  ===========  ====================  ===================================

No setup path fails, so this run gives no reason to change the pipeline. The worst path overall
runs from ``u_cmd/u_resp.accept_valid_q`` through 19 cells to ``prdata_o[31]`` and arrives at
965.9 ps, before the 800 ps output budget.

Worst register-to-register setup path into each unit (``make synth``):

===============  ===========  ======  ==========================================  ============================================
Unit             Slack (ps)   Levels  Startpoint                                  Endpoint
===============  ===========  ======  ==========================================  ============================================
``tt_regs``      1,727.1      12      ``u_regs/u_timebase.req_late_count_o``      ``u_regs/late_requests_q[31]``
``tt_link_rx``   1,689.8      16      ``u_regs/u_timebase.marker_o[65]``          ``u_link_rx/u_rate.hot_o[120]``
``tt_class``     1,789.0      13      ``u_link_rx/aligned_o[592]``                ``u_class/u_busy.count_q[799]``
``tt_prescale``  1,627.6      16      ``u_cmd/decision_o[60]``                    ``u_prescale/mb_accepted_q[47]``
``tt_cmd``       1,806.0      10      ``u_cmd/count_q[256]``                      ``u_cmd/count_q[287]``
``tt_token``     1,748.5      12      ``u_token/result_source_q[0]``              ``u_token/u_regs.duplicate_q[95]``
``tt_history``   1,694.8      13      ``u_regs/u_timebase.phase_o[1]``            ``u_history/interactions_q[15]``
``tt_lumi``      1,873.7      13      ``u_lumi/u_acc.scrub_bin_q[1]``             table 1 macro of ``u_lumi/u_acc``
===============  ===========  ======  ==========================================  ============================================

The tightest path after a RAM read is in ``tt_token``. The phase-8 age check compares the row
read from the token state RAM with the age window, and its result loads the stale FIFO in the
same cycle (15 levels, 1,791.3 ps slack, ``make synth``). The path holds the compare and the FIFO
write select but no add, because the stale counter counts from the registered ``stale_event_q``
a cycle later.

Every failing hold path fails by less than the 50 ps clock uncertainty, so with no uncertainty the
worst hold slack is +2.3 ps. The worst ones run from ``u_cmd/decision_o`` straight into the
record RAM of ``u_history`` and arrive at 52.3 ps, against the macro's 50 ps hold time and the
uncertainty. The flow repairs hold after clock tree synthesis, which is where these paths are
meant to be fixed.

The netlist has 78 pins over the 320 ps slew limit and none over the capacitance limit. All 78 are
pins on the ``phase[0]`` and ``phase[2]`` nets, each driven by an ``INVx1`` inside ``tt_regs``
and loaded in every unit. ABC cannot buffer across the kept unit boundaries, and the flow's design
repair after global placement buffers such nets.

Unit runs at reduced size
-------------------------

Each unit was synthesized and timed as its own top with ``make synth SYNTH_TOP=<unit>
TT_SIZE=reduced``. This uses the same configuration and constraints as the block at the smallest
sizes of the interface specification (4 channels, 16 classes, 256 tokens, alignment depth 4). The
unit ports get the block's port budgets, so the port-to-register figures are a convention for a
layout trial and not a budget derived from the block.

The specification gives no size limit for a layout run. We take 30,000 standard cells as the
limit for a unit to go to a later ``make pnr`` run. This limit is our working assumption and has
not been checked by a layout run.

===============  ==============  =====  ======================  ===========  ==================  ==========
Unit             Standard cells  Flops  RAM macros              Setup WC     Register-to-        Layout run
                                                                (ps)         register WC (ps)
===============  ==============  =====  ======================  ===========  ==================  ==========
``tt_regs``      9,195           1,588  none                    888.5        1,803.2             yes
``tt_link_rx``   24,693          4,189  none                    1,079.9      1,869.5             yes
``tt_class``     53,018          9,965  none                    932.1        1,520.2             no
``tt_prescale``  25,856          5,117  none                    1,242.4      1,740.9             yes
``tt_cmd``       9,530           1,997  2 ``fakeram_256x64``    1,003.1      1,803.6             yes
``tt_token``     24,897          4,637  1 ``fakeram_256x64``    543.8        1,729.2             yes
``tt_history``   12,804          2,582  1 ``fakeram7_64x256``   1,220.1      1,945.6             yes
``tt_lumi``      13,690          2,541  8 ``fakeram7_2048x39``  1,444.6      1,858.7             yes
===============  ==============  =====  ======================  ===========  ==================  ==========

``tt_class`` stays above the limit because its busy filter does not shrink with the class count
(13,664 cells) and its eight class lanes keep their table rows in flops once a lane holds only two
classes (3,875 cells each). The worst setup path of ``tt_token`` (543.8 ps) is a combinational
path from ``bus_req_i`` to ``bus_rsp_o`` through 14 cells, which has only 1,128 ps between the two
port budgets. In the block this path runs between ``tt_regs`` and ``tt_token`` and is covered by
the block figures above.

The whole block at the reduced size has 168,159 standard cells, 32,509 flops and 12 macros
(``make synth TT_SIZE=reduced``). The design review (fault R9) expected 60,000 to 70,000 cells
there.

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
standard cells and 12 macros, as ``make synth TT_SIZE=reduced`` does. Every failure condition of
``syn/report_pnr.py`` above was exercised on a hand-made report folder.

Gate-level checks
-----------------

``make gate`` simulates the block netlist of ``make synth TT_SIZE=reduced`` from the same
``BUILD`` (``results/asap7/tattler_tcu/reduced/1_2_yosys.v``, 4 channels, 16 classes, 256 tokens,
alignment depth 4). The cells are the RVT Verilog models of the ASAP7 platform in the flow and
its ``empty.v`` for the physical-only cells, and the RAM macros are the models in ``dv/macros``.
Both checks fail when the netlist or the cell models are missing. They are outside CI.

``gate-smoke`` builds the top-level testbench with Verilator against the netlist instead of the
RTL, with the defines of the small build, and runs the ``smoke`` test against the C reference
model. Every flop and RAM word starts from a random value (``--x-assign unique --x-initial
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

Results of ``make gate`` on the netlist of ``make synth TT_SIZE=reduced`` (168,159 standard
cells, 12 macros):

==============  ================================================================================
Check           Result
==============  ================================================================================
``gate-reset``  passes: 600 cycles checked after the release, none with an X or Z on the nine
                outputs
``gate-smoke``  passes (seed 1): 2,685 crossings, 2,681 command slots and 323 records compared
                with the model, 352 of 354 APB reads predicted, 323 Initiates, no error
==============  ================================================================================

The smoke run took 16.5 minutes of simulation, against 0.2 s for the RTL. Verilator needed about
25 minutes to translate the netlist into 290 MB of C++, and compiling that at ``-O0`` with two
jobs took about 35 minutes more. In that run the testbench inherited the time unit of the cell
models, so the time stamps in its log are 1,000 times too large. This does not change a
zero-delay run, and ``gate-smoke`` now lists the cell models last so that the testbench keeps its
1 ps unit. That run was translated with Verilator's ``-j 2`` and its C++ was then compiled file by
file, which is what the present options of ``gate-smoke`` do in one step. The target with these
options has not been run end to end.

To show that ``gate-reset`` can fail, a copy of its testbench that never asserts ``rst_ni`` was
run on the same netlist. All nine outputs were X in every one of the 40 cycles it checked.

Known limits
------------

* The timing is before placement. It has no wire parasitics and an ideal clock, so every slack
  above will shrink after placement and clock tree synthesis.
* The RAM macros are the ASAP7 fakeram timing models, with a clock-to-output delay of 218 ps and a
  hold time of 50 ps.
* The block run has no sub-unit figures. They come from unit runs, where the kept sub-unit
  boundaries limit optimization, so a unit's total there differs a little from the block run.
* No layout has been run, and the layout limit above is unconfirmed.
