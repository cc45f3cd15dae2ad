Tattler-CALO verification
=========================

The top-level testbench drives ``tattler_calo`` through its ports only and compares it with the C
reference model (``dv/calo/model/tt_calo_model.c``), which it calls over DPI-C. Both were written
from the "Tattler-CALO interface specification" without reading the RTL of the units, and where the
two disagreed the specification decided. The model is told every event of a cycle in order (frames,
requests, completed APB accesses, transferred record beats, wrong-phase strobes) with the phase of
its cycle, and it predicts the eight output frames of every phase-0 cycle, every APB read and
``pslverr_o``, ``irq_o`` and ``s_axis_req_tready_o`` in every cycle, and every record beat with
``tlast``.

Testbench
---------

Every test starts from a random initial state: the simulators are built with ``--x-assign unique
--x-initial unique`` and run with ``+verilator+rand+reset+2`` and a seed of their own, and reset is
dropped 1 ps after time zero. Assertions are on in every run. The testbench checks, besides the
model's predictions:

* quiet outputs in every cycle other than phase 0, and the AXI4-Stream rules of the record stream
  (``tvalid``, ``tdata`` and ``tlast`` held until the transfer);
* the APB wait of every access against its bound in "Access waits";
* the fixed latency on every frame: the output frame's crossing ID must be the aligned ID of the
  crossing ``4+D`` crossings before its aligned input, with ``D`` from the testbench's own record of
  the swaps;
* requests answered in order, no beat without an outstanding request, and no record with status OK
  whose slot was stored in the crossing of its read.

A test fails on any mismatch or assertion, on its cycle watchdog, and when it measured no frame or
read no register. The build sizes are:

=========  =====  ===========  ==========  ===============  ======================================
Build      N_ETA  ALIGN_DEPTH  RING_DEPTH  HOT_WINDOW_LOG2  Used for
=========  =====  ===========  ==========  ===============  ======================================
default    16     16           256         16               every test but the hot-tower tests
small      8      4            64          8                the lower ends of the ranges
align32    16     32           256         10               the upper end of the alignment depth
hot        16     16           256         8                hot-tower windows of 256 crossings
mid        12     13           128         10               values inside the ranges (``smoke``,
                                                            ``random_energy``, ``phases``,
                                                            ``readout_rate``)
=========  =====  ===========  ==========  ===============  ======================================

Tests
-----

====================  ==========================================================================
Test                  Stimulus and what it checks
====================  ==========================================================================
``smoke``             clean traffic, every frame and a few reads
``random_energy``     random towers, including 255 everywhere
``edges``             every grid edge and the column wrap, ties between neighbouring clusters, a
                      row of equal sums
``link_faults``       1- to 3-bit errors on every link, wrong IDs and missing frames (no corrupted
                      frame may add energy)
``phases``            frames at every phase, steady and jittered, including on-time frames in
                      phases 6 to 8 of the crossing before (design review C1)
``slip_drop``         a slip on one link while another drops frames, second frames in a crossing
``reset_traffic``     reset in mid-traffic with requests and a record in flight, and an APB access
                      in the first cycle after reset
``reset_phases``      a reset starting at each of the nine phases, one to three cycles long
``masks_hot``         software masks, hot towers and automatic masks, clears meeting window ends
``tables``            table loads before the run, and refused and accepted loads while running with
                      the mask, swap, load, unmask, swap sequence
``delay``             ``OUT_DELAY`` raised and lowered at swaps (C4)
``live_swap``         a swap, a snapshot and a pointer reset on live crossings and on one crossing
``readout_age``       requests for every slot age from ``RING_DEPTH-10`` to ``RING_DEPTH+4``, right
                      after reset, and for crossings still in the pipeline (C2)
``readout_rate``      one request per crossing sustained, with random and long backpressure, and at
                      the edge of the reach (C3)
``readout_ptr``       pointer resets between a crossing and its request
``readout_reset``     reset in mid-record
``regs_edges``        snapshot reads in phases 0 and 1, request writes in the last cycle of the
                      crossing before their raise, requests before crossing 0, late requests,
                      sticky-bit clears in the cycle of a set, wrong-phase strobes, frames before
                      crossing 0
``early_requests``    request and value registers written with 0, 0xFFFFFFFF and 1 before the
                      locking strobe and between it and crossing 0, with ``XID``, ``XNUM`` and
                      ``STATUS`` read in crossings 0 to 3 (every request raised at crossing 1)
``align_change``      ``ALIGN_LATENCY`` changed at swaps, and a crossing-ID load with a latency
                      change on one crossing
``hot_edges``         counts equal to ``HOT_LIMIT`` and one above, ``HOT_THRESHOLD`` 0, a tower hot in
                      two windows, clears just before, in and after a window end
``table_edges``       raw-value wrap, read after write, towers beyond the grid, refused writes that
                      leave ``TABLE_ADDR`` alone, writes across the unmasking swap, accesses whose
                      software slot is in crossing 255 (refused) or 256
``words_edges``       thresholds at 0 and at their maximum, total Et of 65,280, tied patches, a link
                      with all 16 towers masked
``regmap``            unmapped and read-only words refused in the start-up interval and while
                      running, rows beyond ``N_ETA`` reading zero with faults on every link, and
                      counter reads in phases 0 and 1 of a snapshot crossing
====================  ==========================================================================

The unit testbench of ``tt_calo_cluster`` (``dv/calo/unit``) drives the unit's ports with the timing
of "Tattler-CALO unit boundaries" and compares its result in every crossing with an independent C
implementation of the rule in "High towers and clusters", at ``N_ETA`` 8 and 16. Its tests cover
uniform, sparse and small-valued towers (many ties), towers of 255 everywhere and of zero, the grid
edges and the wrap, ties in all eight directions, a row of equal sums, thresholds and seed at 0, at
the exact sum, one above and at the maximum, saturation of the counts, swaps every eight to twelve
crossings, and resets.

Coverage and mutants
--------------------

``make coverage`` measures Tattler-CALO on its own data (``--block calo``), with the test-plan cover
points in ``dv/calo/coverage/cover_points.txt``. Its 30 mutants are rows M33 to M62 of the mutant
table, drawn by ``scripts/mutants.py draw --block calo --seed tattler-calo`` across the seven units
and committed before any run. Each row names the test that catches it. M57 turns off
``FORCE_MACROS`` of the ring's header RAM, which is above the 4,096-bit limit of the RAM wrapper at
every build size and so uses macros either way, and simulation never uses macros. It is resolved
as equivalent in ``dv/mutants/resolutions.tsv``, proved with eqy by ``scripts/mutants.py prove M57
--define TT_CALO_RING_DEPTH=64 --define TT_CALO_N_ETA=8`` at the reduced size.

Results
-------

``.ci/run`` on commit 3cc039a passed for both blocks. For Tattler-CALO its ``make test`` ran 87
top-level tests and 70 unit tests, all passing, with these figures summed over the top-level tests:

==============================================  ===================================================
Check                                           Figure
==============================================  ===================================================
fixed latency                                   32,227 sent crossings, every frame with the aligned
                                                ID of crossing ``q-5-D``
outputs against the model                       76,692 phase-0 cycles, 660,762 quiet cycles
APB reads against the model                     10,520 (22 with two allowed values), 388 refused
access waits                                    19,186 checked, the longest 11 of 14 cycles
frames with 1- to 3-bit errors                  2,413, none adding energy
records                                         4,567 requests, 2,976 OK and 1,259 NOT_HELD,
                                                27,677 beats compared
``irq_o`` and ``s_axis_req_tready_o``           692,989 cycles
==============================================  ===================================================

``make coverage`` gave 100.0 % of lines (1,241, 4 excluded), 99.8 % of branches (536 of 537, 3
excluded) and 21 of 21 cover points, and ``make mutants`` killed 29 of the 30 rows, with M57
equivalent. The branch arm that no test reached is the saturation of the wait counter of
``tt_calo_lut`` (line 445), a simulation-only counter behind the assertion
``answer_in_bounded_time``, which fails before the counter can saturate. It is not excluded.

Known weaknesses
----------------

* The hot-tower window of the shipped build (2^16 crossings) ends in no test. The window logic is
  tested in the hot build (2^8) and the window width only changes the counter width and the
  window-end compare.
* The clear of the header RAM after reset (design review C2) is exercised by no test. Every
  header word of the simulation RAM starts at a random value, so a stale header would answer OK
  only if its event address matched the request and its complete bit were set. The tests that
  reset in mid-run request crossings stored since the reset or never stored, and no mutant removes
  the clear.
* The largest ring of any build is 256 slots. ``RING_DEPTH`` 1024, the upper end of its range, is
  elaborated by ``make lint`` and runs in no test.
* The request stream is driven by the testbench, so its AXI4-Stream rules are not checked on the
  requester side, only the block's ``tready``.
* No counter is moved to its wrap and ``XNUM`` does not wrap in any test.
* Frames presented before crossing 0 are checked only through their absence of effect on the first
  running frames (``regs_edges``).
* The ring's write watch can never change a result with the ring's read schedule, because every
  stage-L write it could see follows the mark that the header read already sees. It is kept, and an
  assertion checks that no OK record had its slot written during its read.
