Synthesis and timing
====================

Tattler-TCU is synthesized with the stock OpenROAD flow for ASAP7 and timed at 360 MHz
(2,778 ps) at the slow corner (WC, the SS Liberty files) and the fast corner (BC, the FF Liberty
files), with the Liberty views of the RAM macros added to both. The layouts are checked for setup
and hold at both corners, and the netlist of ``make synth`` for setup at WC and hold at BC.

The block is synthesized whole at the default size (16 channels, 64 classes, 4,096 tokens,
alignment depth 32) and at the reduced size (4 channels, 16 classes, 256 tokens, alignment
depth 4), the smallest sizes of the interface specification. The requirements allow a
whole-block layout of up to 40,000 standard cells, and even the reduced block is far above that,
so we lay out the eight units one by one at the reduced size, each as its own top.

Flow
----

``make synth``, ``make pnr`` and ``make gate`` run outside CI and write into ``BUILD``.
``make synth`` runs the flow's ``synth`` step with ``syn/config.mk``, then ``syn/sta.tcl``
through the flow's ``run`` step, which times the netlist at both corners, and last
``syn/report_synth.py``. ``TT_SIZE=reduced`` selects the reduced size, in a ``FLOW_VARIANT``
folder of its own, and ``SYNTH_TOP`` makes a unit the top (``make synth SYNTH_TOP=tt_class
TT_SIZE=reduced``) with the same configuration and constraints.

Slang reads the RTL with ``TT_RAM_MACROS`` defined. ``tt_ram_sp`` then keeps an array of up to
4,096 bits in flops and tiles a larger one, in width and depth, from one fakeram kind chosen by
depth: ``fakeram7_64x256`` up to 64 words, ``fakeram_256x64`` up to 256 and ``fakeram7_2048x39``
above. ``FORCE_MACROS`` tiles an array of any size, as the lane tables and glitch counts of
``tt_class`` do. The models in ``dv/macros`` only let Slang elaborate, and the flow takes the LEF
and Liberty views of the platform in their place.

Synthesis is hierarchical, so that the block run has the unit boundaries of the layouts and gives
exact cells and worst paths for each unit. The eight units are kept (``SYNTH_KEEP_MODULES``,
under the instance-path names that Slang gives them). Inside a unit the flow keeps the modules
above the platform's ``SYNTH_MINIMUM_KEEP_SIZE`` and flattens the rest, and
``syn/report_synth.py`` adds the kept modules into their unit.

``make pnr`` takes every unit of ``PNR_UNITS`` (all eight by default) in turn through the flow to
``finish`` at the reduced size, in ``$(PNR_DIR)/<unit>`` with ``PNR_CORES`` threads. It then
times the final layout per corner with ``syn/pnr_sta.tcl`` and prints the figures with
``syn/report_pnr.py``. A failing unit does not stop the loop, but the target fails.

``make gate`` simulates the netlist of ``make synth TT_SIZE=reduced`` from the same ``BUILD``,
without delays. ``gate-smoke`` runs ``smoke`` on it in Verilator against the C reference model and
``gate-tests`` runs ``irq`` seed 1 and ``live_reads`` seed 127 on the same simulator.
``gate-reset`` starts every flop and RAM word at X in Icarus and fails on an X or Z on nine
control outputs in the 600 cycles after reset. Verilator 5.052 lets a flop built from the flow's
user-defined primitives take the value that another flop receives at the same edge, so the
Verilator build takes its two flop cells from ``dv/gate/tt_gate_cells.v``. ``gate-cells`` runs
these against the flow's models in Icarus for 100,000 random cycles, and fails unless they cover
exactly the sequential cells of the netlist.

Report checks
-------------

``syn/report_synth.py`` prints, for each unit, the standard cells, the RAM macros, the worst setup
slack at WC, the worst register-to-register setup slack at WC and the worst hold slack at BC, and
for the design the worst slack, total negative slack and violating endpoints. It fails when the
netlist, a report, a section or a figure is missing, when a line of the cell statistics does not
parse or a path has no slack, when the units do not add up to the totals of the design hierarchy,
and when a timing report is older than the netlist.

``syn/report_pnr.py`` prints the figures of section "Layout results", with the worst slack and
total negative slack of setup and of hold at WC and at BC. It fails when:

* the layout, a report, a stage log, an elapsed time or a figure of the final metrics is missing,
  a line of ``6_tt_sta.txt`` does not parse, or ``6_tt_sta.txt`` is older than ``6_final.odb``
* a net is unrouted or the detailed router left a DRC violation
* a setup or hold slack is negative at WC or at BC, or the flow's final metrics give a negative
  worst slack (which catches a violation smaller than the 0.1 ps rounding of ``6_tt_sta.txt``)
* a check at a corner times no path (a slack of 10^6 ps or more)
* the worst slack of a check over both corners differs by more than 0.5 ps from the flow's final
  metrics, which would mean that the two timing runs did not time the same layout
* the unit has more than 40,000 standard cells (macros, tap, filler and decap cells not counted).

It also prints the worst hold slack after global route and its drop to the final hold slack at BC,
which is what ``HOLD_SLACK_MARGIN`` must cover.

Constraints
-----------

``syn/constraints.sdc`` serves the block and every unit used as a top.

==========================  ============================  ============================================================
Constraint                  Value                         Reason
==========================  ============================  ============================================================
clock ``clk`` on ``clk_i``  2,778 ps                      360 MHz
setup uncertainty           50 ps                         jitter, and the skew of the ideal clock before the tree
hold uncertainty            20 ps                         the skew of the propagated tree is computed and jitter does
                                                          not apply to a same-edge check, so this covers the on-chip
                                                          variation that the corners do not model
port clock ``clk_ports``    virtual, source latency       the registers beyond the ports hang on the same clock tree
                            150 ps
input delay                 800 ps max, 50 ps min, every  assumed budget of the logic beyond the port
                            input and ``rst_ni``
output delay                800 ps max, -50 ps min,       assumed budget of the logic beyond the port, and every
                            every output                  output holds its old value as long as an input assumes
input driving cell          ``BUFx2_ASAP7_75t_R``         assumed driver beyond the port
output load                 4 fF                          assumed load beyond the port
==========================  ============================  ============================================================

Both interface specifications state these budgets in their section "Ports". The logic beyond a
port uses at most 800 ps of the cycle, which leaves 1,128 ps for a combinational path from an
input to an output. Every input assumes that its driver holds the old value for 50 ps after the
clock edge. The minimum output delay is negative so that every output holds its old value that
long plus the hold uncertainty, and the budgets of two units then compose where an output of one
drives an input of the other. A positive one would relax the hold check of an output instead (at
+50 ps an output could change 30 ps before the capture edge). The hold repair pads every output
that is driven too early.

The budgets count from the clock as it reaches a register beyond the port, not from ``clk_i``,
because that register hangs on the same clock tree and sees the same insertion delay. A launch at
the bare clock edge against a capture after the whole tree would add the tree's delay to the hold
requirement of every input. Before clock-tree synthesis ``clk`` carries an ideal latency of
150 ps, the insertion delay we assume, and the port clock the same 150 ps as a source latency, so
the estimate cancels out. After it the budgets move onto a register of the unit's own tree.

``rst_ni`` has the budgets of the data inputs, so that its recovery and removal checks are timed on
the buffered reset net after layout. The one timing exception is a false path from ``rst_ni`` that
``syn/sta.tcl`` sets for ``make synth`` alone, because the reset net has no buffer tree before
placement. The SDC has no false path, multicycle path or delay override. ``syn/sta.tcl`` also
puts the port paths in path groups of their own, which never reach the flow's SDC, so that the
clock group holds register-to-register paths only.

Flow settings
-------------

==============================  ======================  ==============================================================
Setting (``syn/config.mk``)     Value                   Reason
==============================  ======================  ==============================================================
``SYNTH_HDL_FRONTEND``          ``slang``               the RTL is SystemVerilog
``SYNTH_HIERARCHICAL``          1                       cells and timing per unit
``SYNTH_KEEP_MODULES``          the eight units         keeps the unit boundaries (block top only)
``SYNTH_ARGS``                  ``-noabc``              Yosys skips its own ABC run, so the flow's ABC pass, which is
                                                        given the clock period, maps the logic
``ADDER_MAP_FILE``              empty                   adders go through ABC with the other logic. No comparison with
                                                        the platform's adder map is recorded
``VERILOG_DEFINES``             ``TT_RAM_MACROS``       large arrays become fakeram macros
``CORNER``, ``CORNERS``         WC, then WC and BC      setup and hold at both corners
``GDS_ALLOW_EMPTY``             ``fake.*``              the fakeram macros have no GDS
``MACRO_PLACE_HALO``            2 µm by 2 µm            the halo of the macro placer
``MACRO_PLACE_HALO``            8 µm by 2 µm            all pins of a ``fakeram7_64x256`` are on one edge, and at 2 µm
(``tt_class``)                                          two pin edges faced across a 4 µm channel that global route
                                                        overflowed
``CORE_UTILIZATION``            40 %                    room for the hold buffers added after clock-tree synthesis
``PLACE_DENSITY``               0.55                    below the platform's 0.60, to spread the cells for the buffers
``TNS_END_PERCENT``             100                     every violating endpoint is repaired
``SKIP_CTS_REPAIR_TIMING``      1                       the repair runs in ``syn/cts_repair.tcl`` (``POST_CTS_TCL``)
                                                        once the port reference is set
``TT_MAX_BUFFER_PERCENT``       100                     ``tt_prescale`` took 5,627 hold buffers after clock-tree
                                                        synthesis in ``make pnr`` on commit 817039b, 22 % of its
                                                        instances, past the flow's limit of 20 % (``RSZ-0060``)
``HOLD_SLACK_MARGIN``           40 ps                   detailed route takes up to 26.1 ps of the hold slack left
                                                        after global route (``tt_class``, section "Layout results")
==============================  ======================  ==============================================================

``CORE_UTILIZATION`` and ``PLACE_DENSITY`` have had these values since the first unit layouts.
No sweep of either is recorded, so their reasons are the room they leave, not a measured optimum.

Clock tree and hold repair
--------------------------

After clock-tree synthesis the registers of a unit see their clock at a latency of their own,
which differs between the corners. A fixed latency on the port clock would then be early at one
corner and late at the other, and ask for hold delays on every output at BC or every input at WC.
``syn/cts_repair.tcl`` therefore estimates the parasitics from placement, takes the register of
the unit with the median clock arrival at BC (macro clock pins left out), and reads
``syn/constraints.sdc`` again with that register's clock pin as the reference of every port budget
(``set_input_delay -reference_pin``). The budgets now follow the propagated clock at WC and at BC,
and ``write_sdc`` carries the reference into ``4_cts.sdc`` and every later SDC.

The script then runs the flow's repair of setup and hold with ``TT_MAX_BUFFER_PERCENT`` as the
buffer limit, and legalizes the placement. The flow repairs again after global route, with the
parasitics of the global routes. Both repairs pad every hold endpoint at BC up to
``HOLD_SLACK_MARGIN``, and each endpoint within the margin costs a buffer. Nothing repairs hold
after detailed route, so the margin alone absorbs the change to the extracted parasitics of the
routed layout. The paths that need it most run into the RAM macros, whose hold time is 50 ps.

The flow's final report times both corners with the extracted parasitics, but its metrics keep one
worst slack and one total negative slack per check over both corners, so a hold failure at BC
cannot be told from one at WC. ``syn/pnr_sta.tcl`` therefore loads ``6_final.odb``,
``6_final.sdc`` and ``6_final.spef`` with both corners and writes ``6_tt_sta.txt``, which holds the
worst slack and total negative slack of setup and hold at each corner, the standard cells, the
macros and the unrouted nets.

Cells and timing at the default size
------------------------------------

The table gives the cells and worst slacks of each unit in the block at the default size, from
``make synth`` on commit 2fa5e24, before placement and with an ideal clock. Setup is the worst path
into the unit at WC, ports included, register to register the worst path between registers and
macros, and hold at BC.

===============  ==============  ==========  =============  ====================  ============
Unit             Standard cells  RAM macros  Setup WC (ps)  Register to register  Hold BC (ps)
                                                            WC (ps)
===============  ==============  ==========  =============  ====================  ============
``tt_class``     31,446          25          1,591.4        1,881.7               -6.6
``tt_cmd``       9,313           2           1,659.0        1,805.7               -12.8
``tt_history``   11,326          1           1,282.6        1,767.9               -18.0
``tt_link_rx``   138,021         0           1,637.9        1,637.9               10.8
``tt_lumi``      40,111          8           1,829.1        1,829.1               1.1
``tt_prescale``  18,696          2           1,558.5        1,558.5               -10.6
``tt_regs``      9,693           0           1,659.9        1,752.3               16.5
``tt_token``     8,164           4           1,407.9        1,683.3               1.9
top level        19              0
total            266,789         42
===============  ==============  ==========  =============  ====================  ============

The 42 macros are 28 ``fakeram7_64x256``, 12 ``fakeram7_2048x39`` and 2 ``fakeram_256x64``. The
worst setup slack of the design is 1,024.6 ps at WC. Before any hold repair, hold fails at 522
endpoints (worst -21.0 ps, total -4,763.5 ps), the block outputs under the minimum output delay of
-50 ps among them.

Cells and timing at the reduced size
------------------------------------

The table gives the same figures at the reduced size, from ``make synth TT_SIZE=reduced`` on
commit 2fa5e24.

===============  ==============  ==========  =============  ====================  ============
Unit             Standard cells  RAM macros  Setup WC (ps)  Register to register  Hold BC (ps)
                                                            WC (ps)
===============  ==============  ==========  =============  ====================  ============
``tt_class``     13,355          3           1,542.9        1,868.5               -6.6
``tt_cmd``       9,184           2           1,638.6        1,738.2               -9.7
``tt_history``   11,461          1           1,266.6        1,708.1               -18.0
``tt_link_rx``   23,871          0           1,702.5        1,702.5               10.8
``tt_lumi``      13,128          8           1,866.6        1,911.0               1.1
``tt_prescale``  25,815          0           1,662.0        1,662.0               13.0
``tt_regs``      9,150           0           1,568.0        1,708.6               13.9
``tt_token``     23,996          1           1,438.4        1,760.8               4.3
top level        19              0
total            129,979         15
===============  ==============  ==========  =============  ====================  ============

The 15 macros are 8 ``fakeram7_2048x39``, 4 ``fakeram7_64x256`` and 3 ``fakeram_256x64``. The
worst setup slack of the design is 1,059.5 ps at WC, and hold fails at 379 endpoints (worst
-21.0 ps, total -3,507.1 ps) before any hold repair. The endpoints include the block outputs, which
must hold for 50 ps plus the hold uncertainty.

A unit synthesized as its own top (``make synth SYNTH_TOP=<unit> TT_SIZE=reduced``), as in its
layout, gives its ports the block's port budgets. This is a convention for the layout and not a
budget derived from the block.

Layout results
--------------

For each unit at the reduced size ``make pnr`` records the standard cells, the macros, the core
area, the worst setup and hold slack at WC and at BC with the extracted parasitics, the total
negative slack, the router DRC violations, the unrouted nets and the run time, as printed by
``syn/report_pnr.py``. The standard cells include every buffer that the flow adds (hold, repair and
clock tree) and leave out tap, filler and decap cells. The run time is the sum of the elapsed times
in the stage logs.

The rows below come from ``make pnr`` with the present constraints and settings, the minimum output
delay of -50 ps included. Every unit in the table passes: all nets routed, no router DRC violation,
no negative setup or hold slack at either corner, and at most 40,000 standard cells. Slacks, TNS (the
sum over the four checks) and the hold drop are in ps.

.. list-table::
   :header-rows: 1
   :widths: 14 9 8 7 16 16 12 5 7 5 8 8

   * - Unit
     - Commit
     - Cells
     - Macros
     - Core / die (µm²)
     - Setup WC, BC
     - Hold WC, BC
     - TNS
     - Hold drop
     - DRC
     - Unrouted
     - Minutes
   * - ``tt_class``
     - 2fa5e24
     - 16,988
     - 3
     - 15,980 / 16,513
     - 752.0, 1,328.5
     - 59.4, 14.4
     - 0
     - 26.1
     - 0
     - 0
     - 64.4
   * - ``tt_cmd``
     - 2fa5e24
     - 15,352
     - 2
     - 7,106 / 7,462
     - 900.6, 1,021.3
     - 55.4, 30.2
     - 0
     - 9.8
     - 0
     - 0
     - 60.2
   * - ``tt_history``
     - 2fa5e24
     - 16,082
     - 1
     - 8,542 / 8,945
     - 650.9, 1,263.7
     - 70.3, 16.4
     - 0
     - 24.0
     - 0
     - 0
     - 65.9
   * - ``tt_link_rx``
     - 1753087
     - 33,349
     - 0
     - 9,043 / 9,450
     - 698.0, 1,378.5
     - 54.4, 31.5
     - 0
     - 8.6
     - 0
     - 0
     - 72.6
   * - ``tt_lumi``
     - 1753087
     - 21,846
     - 8
     - 72,652 / 73,806
     - 964.7, 1,431.8
     - 83.0, 30.5
     - 0
     - 8.8
     - 0
     - 0
     - 89.3
   * - ``tt_prescale``
     - 192333d
     - 31,847
     - 0
     - 9,348 / 9,751
     - 562.6, 1,263.1
     - 61.4, 35.4
     - 0
     - 4.6
     - 0
     - 0
     - 111.1
   * - ``tt_regs``
     - 2fa5e24
     - 16,126
     - 0
     - 3,310 / 3,554
     - 731.1, 940.9
     - 55.9, 34.2
     - 0
     - 6.2
     - 0
     - 0
     - 58.4
   * - ``tt_token``
     - 192333d
     - 30,459
     - 1
     - 10,554 / 11,006
     - 419.1, 808.4
     - 42.5, 15.0
     - 0
     - 25.1
     - 0
     - 0
     - 114.7

Each run took its RTL from a fresh clone of the commit in the table, and the RTL of each unit is
the same at the release. The hold repair pads every output so that it holds for the 50 ps that the
inputs beyond it assume. The worst hold slack at WC is above that at BC in every unit. The run
times were measured on a machine shared with a second layout and with simulations.

The six runs on commits 192333d and 2fa5e24 were judged by ``syn/report_pnr.py`` before it also
failed on a negative worst slack in the flow's unrounded metrics. Their slacks are all 14 ps or
more above zero, so that test cannot change their verdict. The runs of ``tt_link_rx`` and
``tt_lumi`` were judged by the present script.

The hold drop is the worst hold slack after the repair of global route less the final hold slack at
BC. The largest, 26.1 ps in ``tt_class``, is below ``HOLD_SLACK_MARGIN`` (40 ps).

Gate-level checks
-----------------

``make gate`` on the netlist of ``make synth TT_SIZE=reduced`` of commit 2fa5e24 passes every
check. ``gate-cells`` compares the two flop models with the flow's in 100,000 random cycles with no
mismatch. ``gate-smoke`` compares 2,694 slots and 323 records with the model and predicts 352 of
354 reads. ``gate-tests`` passes ``irq`` seed 1 and ``live_reads`` seed 127, and ``gate-reset``
finds no unknown control output in the 600 cycles after reset from X.

Known limits
------------

* The block is larger than the design review expected. "Design review", section "Faults and
  fixes", fault R9, estimated 60,000 to 70,000 cells at the reduced size, and ``make synth
  TT_SIZE=reduced`` gives 129,979 standard cells. At the default size ``tt_link_rx`` alone has
  138,021 of the 266,789 standard cells (``make synth``).
* No layout of the whole block exists at either size. The unit layouts give the ports of each unit
  the block's port budgets. These compose for hold, because an output holds its old value as long
  as an input assumes. A path between two units is therefore covered by the two layouts
  only as far as both units see the clock at the latency of their own port reference, and the
  skew between the clock trees of two units is timed by no run.
* The timing of ``make synth`` has no wire parasitics and an ideal clock. Its slacks shrink after
  placement and clock-tree synthesis, and its hold figures come before any hold repair.
* The RAM macros are the fakeram timing models of the platform (clock to output 218 ps, hold time
  50 ps), not the views of a compiled memory.
* ``make gate`` runs without delays, so it checks function and reset, not timing.

Tattler-CALO
------------

Tattler-CALO, the calorimeter clustering and jet trigger, is synthesized with the flow, constraints
and settings of Tattler-TCU: the same clock, port budgets, corners (WC and BC), RAM
macro kinds and ``syn/sta.tcl`` timing. ``make synth SYNTH_TOP=tattler_calo`` selects it.
``syn/config.mk`` gives a top named ``tattler_calo`` or ``tt_calo_*`` the file list
``rtl/tattler_calo.f`` and the build macros of ``tt_calo_pkg``, and leaves every setting of
Tattler-TCU as it was.

The seven units are kept under the instance-path names that Slang gives them
(``tt_calo_lut$tattler_calo.u_lut``), so that ``syn/sta.tcl`` reports the worst paths into each
unit and ``syn/report_synth.py`` splits the cells by unit, as for Tattler-TCU. The top level has no
cells of its own.

Sizes
~~~~~

=========  =========  ===============  ==============  ===================
Size       ``N_ETA``  ``ALIGN_DEPTH``  ``RING_DEPTH``  ``HOT_WINDOW_LOG2``
=========  =========  ===============  ==============  ===================
default    16         16               256             16
reduced    8          4                64              16
=========  =========  ===============  ==============  ===================

The reduced size takes the smallest ``N_ETA``, ``ALIGN_DEPTH`` and ``RING_DEPTH`` of
"Tattler-CALO interface specification", section "Parameters". It keeps the default hot-tower
window, because the window sets the width of the hot monitor counters in ``tt_calo_lut`` and we
want the cell counts of the widest counters. A unit layout may have at most 40,000 standard cells,
and the reduced size decides whether a unit meets that limit.

RAM macros
~~~~~~~~~~

Every array of Tattler-CALO that is placed in macros goes through ``tt_ram_sp``, and the kind
follows from the depth as for Tattler-TCU.

===================  ============================================  =======================  =======================
Unit                 Arrays                                        Reduced                  Default
===================  ============================================  =======================  =======================
``tt_calo_link_rx``  slot RAM of four links, 140 bits              2 ``fakeram7_64x256``    4 ``fakeram7_64x256``
``tt_calo_lut``      lane table of 2,048 words of 8 bits per lane  16 ``fakeram7_2048x39``  32 ``fakeram7_2048x39``
``tt_calo_out``      delay line of 32 words of 140 bits            1 ``fakeram7_64x256``    1 ``fakeram7_64x256``
``tt_calo_ring``     header RAM (173 bits) and eight column RAMs   9 ``fakeram7_64x256``    35 ``fakeram_256x64``
                     (``16 N_ETA`` bits), ``RING_DEPTH`` words
                     each
===================  ============================================  =======================  =======================

A lane table uses 8 of the 39 bits of its ``fakeram7_2048x39``, the only kind of the three that
holds 2,048 words. At the reduced size the 16 tables take 53,662 µm² (3,353.9 µm² each in the
macro's Liberty view) of the 56,342 µm² that ``make synth SYNTH_TOP=tattler_calo TT_SIZE=reduced``
gives for ``tt_calo_lut``.

Results at the reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the cells and worst slacks of each unit from ``make synth SYNTH_TOP=tattler_calo
TT_SIZE=reduced`` on the RTL of commit ae05e96, before placement and with an ideal clock. The columns are those of the
Tattler-TCU tables. Setup is the worst path into the unit at WC, ports included, register to
register the worst path between registers and macros, and hold the worst path into the unit at BC.

===================  ==============  ==========  =============  ====================  ============
Unit                 Standard cells  RAM macros  Setup WC (ps)  Register to register  Hold BC (ps)
                                                                WC (ps)
===================  ==============  ==========  =============  ====================  ============
``tt_calo_cluster``  15,149          0           885.0          885.0                 17.4
``tt_calo_jet``      4,929           0           1,333.5        1,333.5               10.8
``tt_calo_link_rx``  30,752          2           258.5          1,229.1               8.2
``tt_calo_lut``      18,072          16          1,508.9        1,508.9               15.4
``tt_calo_out``      4,615           1           1,708.5        1,708.5               -17.0
``tt_calo_regs``     7,159           0           1,160.2        1,647.8               17.1
``tt_calo_ring``     16,590          9           1,556.9        1,959.2               -1.8
top level            0               0
total                97,266          28
===================  ==============  ==========  =============  ====================  ============

Every unit is below 40,000 standard cells, and ``tt_calo_link_rx`` is the largest at 30,752. The 28
macros are 16 ``fakeram7_2048x39`` and 12 ``fakeram7_64x256``. The worst setup slack of the design
is 258.5 ps at WC, and hold fails at 122 endpoints (worst -17.0 ps, total -2,026.6 ps) before any
hold repair. The timing report also counts 10,177 max slew and 23 max capacitance violations,
because synthesis does not buffer the large fanouts.

Results at the default size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the same figures from ``make synth SYNTH_TOP=tattler_calo`` (``TT_SIZE=default``)
on the RTL of commit ae05e96.

===================  ==============  ==========  =============  ====================  ============
Unit                 Standard cells  RAM macros  Setup WC (ps)  Register to register  Hold BC (ps)
                                                                WC (ps)
===================  ==============  ==========  =============  ====================  ============
``tt_calo_cluster``  30,031          0           564.5          564.5                 16.3
``tt_calo_jet``      10,072          0           1,378.0        1,378.0               10.8
``tt_calo_link_rx``  63,553          4           139.1          766.5                 8.3
``tt_calo_lut``      33,920          32          884.4          884.4                 15.4
``tt_calo_out``      4,520           1           1,626.8        1,626.8               -17.0
``tt_calo_regs``     7,555           0           1,142.3        1,537.3               17.2
``tt_calo_ring``     26,959          35          1,537.4        1,573.2               2.7
top level            0               0
total                176,610         72
===================  ==============  ==========  =============  ====================  ============

The 72 macros are 32 ``fakeram7_2048x39``, 35 ``fakeram_256x64`` and 5 ``fakeram7_64x256``. The
worst setup slack of the design is 139.1 ps at WC, and hold fails at 121 endpoints (worst -17.0 ps,
total -2,024.8 ps) before any hold repair. The timing report counts 16,856 max slew and 24 max
capacitance violations. ``tt_calo_link_rx`` has 63,553 standard cells at this size, above the
layout limit, which is judged at the reduced size.

Worst paths
~~~~~~~~~~~

The table gives the worst setup path into each unit at WC at the reduced size, from
``synth_sta_units.txt`` of the same run. The paths of ``tt_calo_cluster`` and ``tt_calo_jet`` start at a lane table of
``tt_calo_lut``, whose read data reaches them through the tower mask without a register, and the
path of ``tt_calo_out`` starts at the marker register of ``tt_calo_regs``.

===================  ==========================================  =========================================  ==========  ==========================================================
Unit                 Start                                       End                                        Slack (ps)  Logic
===================  ==========================================  =========================================  ==========  ==========================================================
``tt_calo_link_rx``  ``link_frame_i[149]``                       ``g_link[0].u_check.buffer_index_q[2]``    258.5       800 ps input budget, 24 XOR and XNOR gates of the frame
                                                                                                                        CRC, the CRC compare and the load enable of the input buffer
``tt_calo_cluster``  lane table macro of ``u_lut`` lane 7        ``column_top_q[1]``                        885.0       table read data, the tower mask, then the largest-tower
                                                                                                                        tree over the 16 lanes of the column
``tt_calo_regs``     ``bc_strobe_i``                             ``timing_count_q[31]``                     1,160.2     carry of the 32-bit timing counter
``tt_calo_jet``      lane table macro of ``u_lut`` lane 8        ``strip_q[28]``                            1,333.5     table read data, the tower mask and the strip adder
``tt_calo_lut``      lane table macro of lane 9                  ``g_lane[9].u_lane.count_q[114]``          1,508.9     table read data, the tower mask, the hot threshold compare
                                                                                                                        and the hot counter enable
``tt_calo_ring``     ``s_axis_req_tvalid_i``                     ``u_req.entries_q[6][0]``                  1,556.9     800 ps input budget and the request FIFO write enable
``tt_calo_out``      ``u_regs`` marker register (``marker_o``)   ``sent_q[31]``                             1,708.5     carry of the 32-bit sent-frame counter
===================  ==========================================  =========================================  ==========  ==========================================================

At the default size three units have a different worst path:

* ``tt_calo_link_rx`` keeps the frame CRC path, from ``link_frame_i[1558]`` to
  ``g_link[9].u_check.buffer_data_q[275]`` with 139.1 ps. The CRC and compare take 24 XOR and
  XNOR gates again, and the load enable of the input buffer then fans out to its data bits. This is
  the tightest path of the block. The RTL checks the CRC in the arrival cycle on purpose, so that
  the events of a frame presented at phase 8 reach the fault register of its own crossing.
* ``tt_calo_lut`` goes from the phase register ``u_phase.at_phase_o[8]`` to the ``we_in`` pin of
  the lane table of lane 0, with 884.4 ps. Every lane computes the same write enable (reset
  initialization or a table write in the software slot), so synthesis shares one inverter between
  the 32 lane tables. It drives 160 fF with a slew of 2,259 ps and a delay of 1,035 ps. The layout
  flow's design repair is expected to buffer this net, which is not measured here.
* ``tt_calo_ring`` goes from ``m_axis_rec_tready_i`` to ``u_send.m_axis_rec_tdata_o[192]``, with
  1,537.4 ps. The ready input takes the 800 ps input budget and then loads the 256-bit record
  output register through a chain of five buffers.

Hold failures before repair
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Hold fails in ``tt_calo_out`` and, at the reduced size, in ``tt_calo_ring``. No port and no other
unit has a negative hold slack. The worst path of each ends on a RAM macro pin, whose hold time is
50 ps, one gate from a register, and with the ideal clock the clock-to-output of the register and
the gate do not cover it at BC. Tattler-TCU fails hold in the same way before repair, and its unit
layouts pad these paths after clock-tree synthesis and after global route (section "Clock tree and
hold repair"). No layout of a Tattler-CALO unit has been run, so that repair is not yet shown to
close them.

* ``tt_calo_out``, -17.0 ps at both sizes: from ``u_out/trigger_o[64]`` through one inverter to
  ``wd_in[64]`` of the delay-line macro ``u_line``. The delay line is written in phase 1 straight
  from the trigger-word register (``line_wdata`` is ``trigger_q`` without logic), so the flop's
  output inverter is the only cell on the path. The ten worst hold paths of ``synth_sta_hold.txt``
  end on ``wd_in`` of ``u_line`` at both sizes.
* ``tt_calo_ring``, -1.8 ps at the reduced size: from the phase register
  ``u_ring/u_phase.at_phase_o[3]`` through one ``OAI21x1`` to ``ce_in`` of the column RAM of
  column 1. The chip enable of a column RAM is its write phase or read phase, decoded from the
  one-hot phase copy in one gate. At the default size the column RAMs are ``fakeram_256x64``, and
  the worst hold path of the unit runs into the header RAM with 2.7 ps.

Not run
~~~~~~~

* No layout of a Tattler-CALO unit has been run (``make pnr`` lists the units of Tattler-TCU only),
  so no figure after placement, clock-tree synthesis or routing exists, and the cell counts above
  leave out the buffers of the repairs.
* No unit of Tattler-CALO has been synthesized as its own top.
* ``make gate`` covers the netlist of Tattler-TCU only. No gate-level simulation of Tattler-CALO
  exists.
