Verification
============

The top-level testbench drives ``tattler_tcu`` through its ports only and compares it with the C
reference model, which it calls over DPI-C. Every event of a port crossing is reported to the
model in cycle order, the model then runs the crossing, and its results are compared with what the
block presents. Rules that the model does not predict, or that we want checked by a second
implementation, are checked by the testbench itself from the interface specification. The
testbench never reads a value from inside the block.

Testbench
---------

All inputs change at the falling edge and all outputs are sampled at the rising edge, so the
testbench sees each cycle exactly as the block does. It numbers crossings itself from the strobe
it drives, and it keeps the local ID, event address and alignment latency of every crossing from
the requests it writes.

============================  ====================================================================
File                          Content
============================  ====================================================================
``tt_tb_pkg.sv``              DPI-C imports, register addresses, frame CRC, random number generator
``tt_tb.sv``                  clock, reset, DUT, timebase and crossing IDs, verdict and figures
``tt_tb_drivers.svh``         strobe, links, busy, luminosity, streams and APB drivers
``tt_tb_monitor.svh``         sampling, model calls and the scoreboards
``tt_tb_spec.svh``            checks written from the specification: busy filter, minimum bias,
                              STATUS, ``irq_o``, shadow-register bookkeeping
``tt_tb_config.svh``          APB tasks, table and request helpers, traffic generator, drain
``tt_tb_tests.svh``           sequences of ``smoke`` to ``rates`` and the dispatch, one process
                              per test
``tt_tb_tests_faults.svh``    sticky bits and interrupt, busy glitches, minimum-bias rate
``tt_tb_tests_config.svh``    shadow registers, swap pairs, snapshot reads
``tt_tb_tests_veto.svh``      veto bits masked automatically, by software and stuck at zero
``tt_tb_tests_meet.svh``      requests that meet, limits, register read-back, age window
``tt_tb_tests_model.svh``     busy lines from reset, live registers at random cycles
``tt_tb_tests_release.svh``   alignment window, class priority, wide factors, reads during the
                              luminosity scrub, register map, return arbiter
``tt_tb_tests_realign.svh``   links that keep counting through a reset of the block
``tt_tb_tests_closure.svh``   live registers from reset to crossing 0 and around their edges, a
                              luminosity bin past 2^32
``tt_tb_tests_requests.svh``  requests set 2^31 - 1 crossings ahead and late requests 2^31 and more
                              ahead
``tt_tb_tests_rows.svh``      class rows never written since reset, before and after a swap and a
                              block reset
``tt_tb_errors.cpp``          simulator error count, so an assertion failure ends with a verdict
``tt_tb.vlt``                 width waivers for testbench arithmetic
============================  ====================================================================

Every test starts from a random initial state. The simulators are built with ``--x-assign unique
--x-initial unique`` and each run gets ``+verilator+rand+reset+2`` with a seed of its own, taken
from the test name and recorded as the first line of its log, so a failure repeats. The reset
falls 1 ps after time zero, so every flop leaves its random value through the asynchronous reset
before the first clock edge, as it does in silicon. Verilator gives every word of one array the
same random value, so the flop array of ``tt_ram_sp`` fills each word with ``$urandom`` in an
``initial`` block under ``ifdef VERILATOR``. The values follow ``+verilator+seed``, and a RAM word
read before it was written shows a value of its own.

The random stimulus comes from a private xorshift generator seeded by ``+SEED``, so a test and
seed give the same run on every machine.

Verilator inlines every task and function at each call site and unrolls loops of up to 64
iterations with constant bounds. Tests that repeat a sequence therefore loop over a queue (which is
not unrolled) and keep one call site per heavy task, and a failure only sets a flag that one
always block turns into the verdict and the figures. Without this the generated C++ of the
default build of ``make test`` grew from about 21 MB to about 250 MB.

Reference model
---------------

The model (``dv/model/tt_model.c``) follows the interface specification, section "Order of events
within a crossing", step by step. The testbench calls it as follows.

* In every cycle from crossing 0 on it reports a strobe in a wrong phase, every link frame and
  the busy lines, and at phase 0 the luminosity and polarization inputs. In the cycles from reset
  to crossing 0 it reports the busy lines and whether the phase is locked, so the busy filter
  counts low samples from reset.
* It reports every accepted response, return and reclaim write, and every record transfer.
* At the last cycle of crossing ``q`` it calls ``tt_model_end_crossing``, then takes the command
  word of slot ``q+1``, the records closed so far, the free count and the entries ahead of a
  response accepted in ``q``.
* Every completed APB access goes to the model. A write returns the expected ``pslverr_o``. A read
  returns the expected data for the cycle in which it completes, or ``pslverr_o``. The live
  registers (``STATUS``, ``IRQ_STATUS``, ``XNUM``, ``XID``, ``FREE_COUNT``,
  ``ALLOCATED_COUNT``, ``RESP_OCCUPANCY`` and ``OCCUPANCY``) follow the interface specification,
  section "Live registers".
* Some reads may return either of two values, and for them the model keeps its either-copy rule.
  A snapshot counter in crossings ``s`` to ``s+3``, a luminosity bin in ``s`` to
  ``s+3`` and the rate flags at a window end are not compared at all. The ``STATUS`` busy bits are
  left out of the comparison from crossing ``s+4`` of their raise up to the bound of that section
  (64 crossings for a swap or snapshot, 1,024 for a luminosity swap), while every other bit of the
  same read is compared.
* In every cycle the model gives the level of ``irq_o``, registered from the ``IRQ_STATUS`` and
  ``IRQ_ENABLE`` values of the cycle before.

The model also counts stimulus that the block should have refused (a third return in a crossing,
a response before crossing 1024), and the testbench fails on any such count.

Checks
------

Against the model:

* the command word at phase 0 of every crossing from crossing 4, with ``cmd_valid_o`` low in
  every other cycle;
* every record transfer, in stream order;
* every APB read other than the either-copy cases above, including the live registers at the
  cycle of the read, and ``pslverr_o`` of every access;
* ``irq_o`` in every cycle after reset, and low during reset;
* ``FREE_COUNT`` at quiet points, where all partitions are held busy and the streams have drained.

From the specification, by the testbench alone:

* the crossing-ID field of slot ``n`` equals the aligned ID of crossing ``n-4``, Ignore carries no
  fields, start-up slots carry Ignore, no fourth Initiate in a row, and the minimum gap where a test
  enables it;
* every record matches the token, crossing ID, DAQ command, mask, crossing number and event
  address of its Initiate, every Initiate yields one record, and the record's minimum-bias flag
  equals the testbench's own minimum-bias counter for its crossing;
* every response issued was accepted, and a valid response accepted in crossing ``a`` with ``k``
  entries ahead is issued by slot ``a+4+3k``, which is inside the bound of ``4(k+1)`` crossings;
* the issued mask of every Initiate shares no partition with the busy vector of its crossing,
  which the testbench filters itself from the ``busy_i`` history it drove, with ``BUSY_HOLD``
  taken from port crossing ``s+1`` of its swap;
* ``GLITCHES[p]`` and ``MB_RAW`` equal the testbench's own counts of the crossings before the
  latest snapshot, read from ``s+4`` on;
* ``STATUS``: locked, running, the five pending bits against the requests the testbench wrote
  (one crossing of margin on each side of a raise), the busy bits low before the first raise, and
  the active luminosity table against the number of luminosity swaps. In ``xnum_start`` and
  ``status_edges`` these bits are checked to the cycle, and ``XNUM`` and ``XID`` must read zero
  before crossing 0;
* ``irq_o`` low whenever ``IRQ_ENABLE`` is zero, and high within two cycles of an ``IRQ_STATUS``
  read that shows an enabled bit;
* stream tready low before crossing 1024, at most one return per cycle and two per crossing, one
  response per crossing, records hold until taken and carry ``tlast``, and a closed record is
  presented in the next crossing whose tready is high throughout;
* ``FREE_COUNT + ALLOCATED_COUNT = N_TOKENS``, ``ID``, ``PARAMS``, ``XNUM``, ``XID``, and the
  snapshot copies of ``INITIATES``, ``ABORTS``, ``ACCEPTS`` and ``RECORDS_SENT`` counted from the
  ports.

Directed tests add their own checks, listed with the tests below. A cycle watchdog, an APB wait
limit and any RTL assertion end the run with ``FAIL``.

Running
-------

``make test`` runs the unit tests of ``tt_token`` and ``tt_link_rx`` in their two configurations,
then builds the four variants of the top-level testbench and runs the list in
``dv/run_tests.py``. ``make test-long`` runs the 10^6-crossing token test. A single test runs
as::

    build/tb/default/Vtt_tb +TEST=random +SEED=3

The first line of each log in ``build/tb/<variant>/logs`` holds the full command of the run, with
the seed of its random initial state.

with ``+MAX_ERRORS=n`` to continue past the first mismatch, ``+VERBOSE`` to print request writes
and ``+TRACE_FROM=a +TRACE_TO=b`` to print every port of crossings ``a`` to ``b`` cycle by cycle.
A test that fails for a known reason is listed in ``dv/tests/known_issues.txt`` with one pattern
(such as ``small/lumi/*``) and the reason per line. It is then reported as ``KNOWN`` and does not
fail the run, and a listed test that passes is pointed out.

===========  ==================================  ==========================================
Variant      Channels, classes, tokens, depth    Tests
===========  ==================================  ==========================================
``default``  16, 64, 4096, 32                    every test
``small``    4, 16, 256, 4                       every test except ``long``
``narrow``   4, 64, 4096, 32                     ``smoke``, ``random``
``wide``     16, 16, 256, 4                      ``smoke``, ``random``
===========  ==================================  ==========================================

Tests
-----

===================  ===============================================================================
Test                 Stimulus and what it measures
===================  ===============================================================================
``smoke``            a few classes, actions, factors and two swaps, clean traffic, error accesses
``random``           random classes, deadtime, busy hold and masks, traffic with responses, returns
                     and record backpressure
``crc``              every 1-, 2- and 3-bit error of the 44-bit frame, no class may fire, and
                     ``CRC_ERRORS`` equal to the frames corrupted
``links``            missing, extra and out-of-window frames, slips either way, strobe faults,
                     alignment latency changes
``reset``            resets at random phases, accesses in the first cycle after, ID loads
``tokens``           duplicate, unknown and stale returns, races, Abort behind 40 entries
``token_random``     random returns with faults and conservation checks
``long``             the same for 10^6 crossings (``make test-long`` only)
``resp_bound``       saturating triggers and a full-rate response burst up to a full FIFO
``deadtime``         each deadtime rule alone, then together, with the veto counters
``history``          past and future windows 0 to 3 and 2,047, a stalled record stream
``lumi``             bin sequences, swaps on a bin, idle bins, swaps on a trigger crossing
``corner``           old frames after an ID load, lowered factors, responses into an empty FIFO
``veto``             hot, software-masked and stuck-at-zero veto bits: the class fires exactly on its
                     low-veto crossings before the mask and never from the mask crossing on
``rates``            stuck and hot bits over two rate windows with automatic masks, and the hot and
                     stuck sticky bits after each window end. ``NOFIRE``, ``HOT_THRESHOLD`` and
                     ``LINK_CTRL`` are swapped at the middle crossing of the second window while
                     channel 3 carries no frame, so two bits count exactly one more than the
                     threshold and are flagged hot only if the swap takes effect at its crossing
``irq``              every request's STATUS pending bit and both luminosity tables, then one case per
                     fault kind: strobe in a wrong phase, late request, CRC error, slip, missing
                     frame, busy glitch, unknown and duplicate return, bad response command and
                     token, stale token, minimum gap, each bucket, run of four, response rule, empty
                     token pool and used-up history credit. Each case reads its counter before and
                     after (step of one, or at least one for the pool and the credit), then checks
                     that its sticky bit is set and no other, that ``irq_o`` follows
                     ``IRQ_ENABLE``, that W1C of the other bits leaves it and W1C of its own clears
                     it
``busy``             pulses with gaps shorter and longer than the hold on 24 partitions, demand
                     triggers and minimum bias, ``BUSY_HOLD`` swapped through 0, 1, 3, 17, 40, 4, 64
                     and 9, with ``GLITCHES`` read after each
``minbias``          no class, the minimum-bias entry alone with factors 7, 3, 1, 2, 1, 4, 200, 20
                     and 0 and minimum gaps 0 to 3: every slot is predicted by the testbench's own
                     minimum-bias counter and the run-of-four and gap rules, and ``MB_RAW`` and
                     ``MB_ACCEPTED`` are compared with its counts
``shadow``           every shadow register other than the three of ``rates`` written and swapped ten
                     crossings ahead under continuous triggers, busy traffic, responses and returns,
                     and ``AGE_LIMIT`` swapped so that the scan of a token never returned falls in
                     ``s+2`` (old limit) and in ``s+3`` (new limit)
``swaps``            five pairs of configuration swaps as close as software can request them, with
                     class, action and factor tables that differ per bank and payloads of every bank
                     on the links. Then a snapshot and a swap on one trigger crossing, and
                     ``RAW[k]`` and ``ACCEPTED[k]`` of every class read from ``s+4`` of a snapshot
                     taken under heavy triggering, with ``ACCEPTED`` also counted from the records
``meet``             every row of "Requests that meet": a return in its token's issue crossing from
                     each port, two returns of one token in one crossing, a port return racing a
                     reclaim in both orders, a response and a return of one token in one crossing,
                     an Abort then a return behind queued responses, a stale scan and a return of
                     one token in both orders, a configuration swap, a snapshot and a luminosity swap
                     on a trigger crossing alone and together, one luminosity bin in consecutive
                     crossings, and table accesses swept over every phase around a swap
``limits``           the stale FIFO filled by 20 unreturned tokens, found again on a later pass, then
                     drained and marked, the free list emptied with a trigger waiting, and 64 tokens
                     reissued with the record stream stalled, so that the token, history and bucket
                     rules and a minimum gap of 1 block one Initiate together. ``STALE_FOUND`` must
                     read 16, 16 and 20 at the three points, and each veto counter steps by the
                     crossings between two snapshots
``nofire_readback``  every ``NOFIRE``, the other page-0 shadow and read-write registers, ``SW_MASK``,
                     ``FACTOR`` and the 65 action entries written with distinct values, bits beyond
                     each field set, then read back before and after a swap, forward and in reverse
``age_wrap``         the age scan early in a run with ``AGE_LIMIT`` above, equal to and below
                     ``q >> 8``, tokens issued in the crossing that scans them, and the limits
                     0xFFFF, 0x8000 plus the coarse number and 1. Every ``STALE`` entry must be an
                     outstanding token, and each of the three cases must occur
``busy_reset``       busy lines high from reset until shortly before crossing 0, ``BUSY_HOLD`` of
                     several thousand cycles swapped in at the start, and triggers on classes that
                     need those partitions idle. The model predicts every slot from the busy lines
                     it was told in every cycle since reset
``live_reads``       random traffic with reads of every live register at random cycles, random
                     ``IRQ_STATUS`` clears and random ``IRQ_ENABLE`` values
``align_window``     ``ALIGN_LATENCY`` equal to ``ALIGN_DEPTH`` with channel ``c`` arriving ``c mod 4``
                     crossings late, so the frames of channel 0 wait the whole depth. Then single good
                     frames at distances ``ALIGN_DEPTH + 1``, ``ALIGN_DEPTH`` and 0 from the aligned
                     ID, and ``ALIGN_LATENCY`` one above the depth and back. The testbench predicts
                     every slot of the checked windows from "Alignment slots": an Initiate of the
                     expected class where a frame lies inside the window (of the three single frames
                     only the one at distance ``ALIGN_DEPTH``) and Ignore everywhere else
``class_priority``   every class alone, every pair of neighbouring classes (so every lane-group
                     boundary) and every class against the last one where they read different
                     channels, then classes 0 and 8 disabled, a winner with factor 0 and both
                     brought back at the next swap, and the last class matching every bit of the
                     aligned word, also with its top or bottom bit flipped. The trigger word of each
                     record must be the lowest class that can fire, and a crossing in which no class
                     may fire must carry Ignore
``prescale_limits``  class 0 winning every crossing with factor 2 and ``MIN_GAP`` 2, so that every
                     second pass is vetoed and still clears the counter and one slot in four
                     Initiates, then factors 0x800002 (top bit of the field) and 0x1000002 (a bit
                     beyond it, taken as 2) and ``MINBIAS_FACTOR`` 0x800003. The testbench predicts
                     the command of every slot
``lumi_scrub_read``  three luminosity swaps under triggers and random busy lines, with ``LUMI_BIN``
                     read from ``s+4`` for as long as ``STATUS`` shows the scrub, then a
                     ``LUMI_SWAP_AT`` write issued while a scrub runs. The test fails when no read
                     meets a running scrub or when ``STATUS`` still shows it 1,100 crossings after
                     the swap, and it prints how long the write waited
``regmap``           reads of every word of pages 0 to 7 and of every 16th word of pages 8 to 15,
                     reads and writes at addresses that are not a multiple of four in every page,
                     writes to every read-only, read-pop and unmapped word, and writes with
                     ``pstrb_i`` not all ones to every writable word (request registers, ``RECLAIM``
                     and ``ROW_WRITE`` included), all under triggers. ``pslverr_o`` of every access
                     is checked against the testbench's own decode of the register map. Then a mask
                     read after the command read of another entry, staging bits beyond the build's
                     word, and on the small build a class row beyond the build's classes, whose
                     payload must not fire
``return_arbiter``   saturating triggers with their returns on random ports, while unknown returns
                     are kept waiting on all three ports and ``RECLAIM`` is written back to back for
                     600 crossings. The testbench watches the four sources in every cycle and fails
                     when a waiting source is passed by more than three grants of the others, the
                     limit that round-robin among four sources allows
``realign``          links that number their frames from their own crossing count, which keeps
                     running through a reset of the block. The links start 1,000 crossings ahead
                     and are aligned by a crossing-ID load in the start-up interval. Three times
                     over, the block is reset at a random phase, runs with every frame outside the
                     window, and is realigned by a crossing-ID load to the links' ID, and in the
                     second and third round every link then moves one crossing late or early. The
                     ``NOFIRE`` words are class payloads, and no slot may Initiate before the
                     realigned frames arrive. ``SLIPS`` and ``MISSING`` of every channel are read
                     through snapshots and their steps checked against the link numbering: one
                     slip and one missing frame per crossing while misaligned, no slip after the
                     load and a missing frame for each crossing the frames cannot reach yet, and
                     one slip after a move (with one missing frame for the move that skips an ID).
                     The slip and missing-frame sticky bits must stay clear once the realigned links
                     have settled, and classes must fire again after each load and each move
``xnum_start``       resets of 2 to 12 cycles, each followed from the first cycle after the release by
                     back-to-back reads of ``XNUM``, ``XID`` and ``STATUS``, repeated until each has
                     been read before the locking strobe, in that strobe's cycle, in each of the nine
                     cycles up to crossing 0 and in crossing 0. In every fourth round
                     ``XID_LOAD_VALUE``, ``EVT_RESET_VALUE``, ``XID_LOAD_AT`` and ``PTR_RESET_AT`` are
                     written before crossing 0. Besides the model, the testbench counts cycles from
                     the locking strobe and requires ``XNUM`` and ``XID`` to read zero before crossing
                     0, the locked bit from the cycle after the strobe, and the pending bits from the
                     cycle after the write
``status_edges``     ``STATUS`` read back to back across phase 0 of crossing 1024, where the running
                     bit and the pending bits of five requests for that crossing change (after up to
                     seven resets), then across the raise of five requests written together for a
                     later crossing, five times or more with the last write rotated, and right
                     behind each request write. Every ``STATUS`` read of the test is compared with
                     the model and, with no margin, with the testbench's own running, pending and
                     active-table bits. The test needs a read in phase 8 before and in phase 2 after
                     both edges, and it prints the phases in which reads set up in each phase complete
``lumi_wide``        luminosity of 0xFFFF (its low byte varied in every eighth crossing) on
                     polarization 5 and every 97th crossing on polarization 6, for the 70,000
                     crossings between two luminosity swaps. All 16 bins of group 0 are compared with
                     the model and with the testbench's own sums, bin 5 must pass 2^32, and a read of
                     the high word of bin 6 after the low word of bin 5 must return the high word
                     latched from bin 5
``far_request``      each of the five request registers written 2^31 - 1 crossings ahead (it must
                     stay pending and not late), then replaced by a target five crossings ahead,
                     which must be raised there, then six writes 2^31 and more ahead, each of which
                     must be raised in the next crossing as late, with ``IRQ_STATUS`` bit 1 and
                     ``LATE_REQUESTS`` stepping. The testbench's request tracker failed this test
                     before it compared crossings in 32-bit serial arithmetic
``blank_rows``       every class row read back with ``ROW_READ`` after power-up and again after a
                     swap, each time with the staging row filled with other values first. Then rows
                     written once and swapped, written, swapped and written again, and written into
                     the shadow bank only, and a reset of the block, after which every row must read
                     as zero before and after the next swap. With every action entry set to
                     Initiate and factor 1, no slot may Initiate after the reset. ``INPUT_COUNT`` of
                     every class that was never active with a written row must equal the running
                     crossings before the snapshot, and its ``RAW`` must be zero
===================  ===============================================================================

The ``tt_token`` unit test ``age_wrap`` drives the crossing number across the wrap of the 16-bit
coarse time, which a top-level test cannot reach in fewer than 2^24 crossings. It issues tokens
just before the wrap and checks against the unit's reference that a token is stale across the
wrap exactly when its age modulo 65,536 is above ``AGE_LIMIT``.

Every test prints its figures with ``FIGURE`` lines: fixed latency (slots checked), records,
response bound (largest ``k`` and smallest margin), token conservation, APB reads predicted, busy
filter, STATUS bits and the shadow registers taken through a swap. The directed tests also print
the cases they reached, for example the crossings with two competing classes, the register-map
accesses checked, the cycles with two or more return sources waiting and the ``SLIPS`` and
``MISSING`` steps compared in ``realign``.

Results
-------

``make test`` was run in the CI run of commit 6ae0c4f and passed its 58 unit tests and 95
top-level tests, every one from a random initial state. ``make test-long`` was run on commit
6ae0c4f and passed in 307.3 s of simulation, with the figures of its earlier run on commit 7c83cc5.
At each of its 21 quiet points ``FREE_COUNT`` also equalled the model.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Target
     - Figure
     - Make target
   * - command word 27 cycles after its aligned input, in every crossing
     - 1,021,289 of 1,021,289 slots carry the aligned ID of crossing ``n-4`` and match the model,
       ``cmd_valid_o`` low in the 8,177,998 other cycles
     - ``make test``
   * -
     - 1,002,354 of 1,002,354 slots, 8,018,867 other cycles
     - ``make test-long``
   * - response issued within ``4(k+1)`` crossings
     - 31,960 responses, the largest ``k`` 250 issued after 272 crossings (bound 1,004), smallest
       margin 0 crossings (``k = 0``, delay 4), none after slot ``a+4+3k``
     - ``make test``
   * -
     - 122,494 responses, largest ``k`` 10, smallest margin 0 crossings (``k = 0``)
     - ``make test-long``
   * - ``FREE_COUNT + ALLOCATED_COUNT = N_TOKENS``
     - 111 quiet points, each also with ``FREE_COUNT`` equal to the model
     - ``make test``
   * -
     - 21 quiet points over 1,002,358 crossings and 429,771 Initiates, 12,822 stale tokens
       reclaimed
     - ``make test-long``
   * - every frame with a bad CRC discarded and counted
     - 14,234 frames with every 1-, 2- and 3-bit error injected per build, 14,234 counted in
       ``CRC_ERRORS``, no Initiate from a corrupted crossing (default and small)
     - ``make test``
   * - no trigger reaches a busy partition
     - 216,125 Initiates checked against the filtered ``busy_i`` history, 12,372 of them while a
       partition was held busy by the filter with its line low, 11,090 glitches counted
     - ``make test``
   * - sticky bits and ``irq_o``
     - 18 cases per build covering all 13 fault bits other than hot and stuck, and the hot and
       stuck bits at two window ends in ``rates``. ``irq_o`` compared with the model in 9,202,416
       cycles, 285,047 of them high
     - ``make test``
   * - every register read predicted
     - 166,086 of 181,114 APB reads compared with the model, 92,569 of them live registers. The
       other 15,028 are 8 error reads of the four ``smoke`` runs, the 2 latched high-word reads
       that ``lumi_wide`` checks itself, and the reads of ``regmap``, whose ``pslverr_o`` is checked
       against the testbench's own decode of the register map
     - ``make test``
   * - shadow registers effective from their swap crossing
     - 17 of 20 register groups in ``shadow`` and the other 3 in ``rates``
     - ``make test``
   * - two swaps as close as software can request them
     - 5 pairs per build with different class banks, the closest 25 crossings apart
     - ``make test``
   * - snapshot reads from ``s+4`` return the new snapshot
     - 128 (default) and 32 (small) ``RAW``/``ACCEPTED`` pairs issued in ``s+4``. The first read
       completed in ``s+12`` or ``s+13`` on the default build and in ``s+4`` or ``s+5`` on the
       small one, waiting while the copy ran
     - ``make test``

The first ``make test-long`` run failed at crossing 401,364 with ``FREE_COUNT 4068 +
ALLOCATED_COUNT 27``. ``FREE_COUNT`` matched the model, and every later quiet point of the same run
(continued with ``+MAX_ERRORS``) conserved the tokens. This points to the test's stale-token
poller, which could reclaim a token between the two count reads. The quiet point now holds the
poller off, and the run in the table is with that change.

Seed sweep
''''''''''

Every top-level test was run once on commit d1f7392 with seeds that ``make test``
does not use: ``random`` with seeds 100 to 850 on all four builds, ``token_random``,
``busy_reset`` and ``live_reads`` with seeds 100 to 700 on the default and small builds, and every
other test with 65 or 66 seeds, 9,196 runs in all. None hit the watchdog or an assertion. The 42
failures were all one fault: a ``STATUS`` read completing in the cycle after the locking strobe
read the locked bit as zero, one cycle later than "Live registers" of the interface specification
allows. Commit cebbbc1 corrected ``tt_regs``, and ``live_reads`` seed 127, which found it, is in
``make test``. The sweep found no wrong command, record or counter.

Deliberately broken checks
''''''''''''''''''''''''''

To show that the new checks can fail, we applied the deliberate test bugs below
to a copy of the testbench (never to the testbench in the repository), built the small variant
and ran each affected test with ``+MAX_ERRORS=100000``. Every one was reported. The copies are
not kept in the repository, so these runs cannot be repeated from it. The rows marked
"model" were applied to a copy of the C model instead, and the rows marked "RTL" to a copy of
``tt_class``, run on the default and small builds. The last eight rows were applied together
to one copy, and the test named in each row reported its bug with the message of its own check.

=====================================================  ===============================================
Deliberate test bug                                    Check that reported it
=====================================================  ===============================================
busy filter one cycle longer than ``BUSY_HOLD``        issued mask against the filtered busy history
every glitch counted twice                             ``GLITCHES[p]`` against the busy history
minimum-bias request one crossing early                minimum-bias slot prediction, ``MB_RAW``
record minimum-bias flag compared inverted             record flag against the minimum-bias counter
active luminosity table inverted                       ``STATUS`` bit 10
pending bits expected clear while armed                ``STATUS`` pending bits
``irq_o`` expected low while enabled                   ``irq_o`` against ``IRQ_ENABLE``
CRC case expecting the slip bit                        ``IRQ_STATUS`` case
records of crossing ``s`` counted in its snapshot      ``ACCEPTED[k]`` against the records
old ``AGE_LIMIT`` case expecting a stale token         ``STALE`` in the ``AGE_LIMIT`` case
hot bits of channel 3 expected as ``2'b10``            ``HOT[1]`` after the ``NOFIRE`` swap
response bound ``a+3+3k``                              response bound
RTL: ``ROW_READ`` of a blank row loads the RAM row     ``blank_rows``, model comparison and zero row
RTL: ``match_blank_i`` of every lane tied low          ``blank_rows``, ``INPUT_COUNT`` and Ignore slots
model: ``XNUM`` before crossing 0 expected as 1        ``xnum_start``, model comparison
``XID`` before crossing 0 expected as 1                ``xnum_start``, zero before crossing 0
locked bit expected one cycle late                     ``xnum_start``, exact ``STATUS`` bits
model: pending bits cleared one cycle early            ``status_edges`` and ``xnum_start``, model comparison
running bit expected from crossing 1025                ``status_edges``, exact ``STATUS`` bits
model: luminosity sums kept to 32 bits                 ``lumi_wide``, model comparison
luminosity sums taken one crossing early               ``lumi_wide``, bins against the driven sums
latched high word expected from the bin read           ``lumi_wide``, latched high word
=====================================================  ===============================================

Requirements trace
------------------

The table maps every feature, target, invariant, corner case and error case that the block must
meet to the section of the interface specification that defines it and to the tests and runs
that drive it. The faults that must be counted and reported are traced case by case, as the
section "Errors" of the interface specification lists them. Every top-level test compares every slot, record, register read and
``irq_o`` with the model, so a requirement counts as exercised where a test drives its case. A
row says so where a case is driven only in part.

.. list-table::
   :header-rows: 1
   :widths: 11 29 22 38

   * - Group
     - Requirement
     - Interface specification
     - Exercised by
   * - features
     - one command in every crossing from 16 channels, 64 classes, 4,096 tokens and 32 partitions
     - Parameters, Pipeline and fixed latency
     - every test on the default build, every slot checked
   * -
     - look-up from the aligned word to a trigger word, lowest class first
     - Class evaluation
     - ``random``, ``swaps``, ``class_priority`` (every class alone, every lane-group boundary,
       disabled classes, a class over the whole word)
   * -
     - 24-bit prescale factors and counters, 48-bit raw and accepted counters read through
       snapshots
     - Prescale, Snapshots and counters
     - ``smoke``, ``corner``, ``random``, ``swaps``, ``class_priority`` (factor 0),
       ``prescale_limits`` (a vetoed pass, factor bits 23 and 24). Weak: the wrap of the 24-bit
       counter and counter values above 2^32 are not reached
   * -
     - token pool that throttles triggers, with token 0 reserved
     - Token pool, Trigger decision
     - ``tokens``, ``meet``, ``limits``, ``deadtime``, ``irq``
   * -
     - action word of trigger command, DAQ command and partition mask, and the four command
       encodings
     - Command word, Register map
     - every test, ``smoke`` (illegal entry refused), ``nofire_readback`` (all 65 entries),
       ``meet`` and ``swaps`` (entry changed on the swap crossing)
   * -
     - record and response FIFOs of the level-1 and level-2 handshake
     - Trigger-type records, Responses
     - ``history``, ``resp_bound`` (240 entries or more ahead), ``tokens``
   * -
     - responses only in crossings without a trigger, then Ignore
     - Responses, Order of events within a crossing
     - ``corner``, ``deadtime``, ``irq`` (response rule)
   * -
     - past and future interaction windows up to 2,047 crossings, a 64-record queue that feeds
       deadtime
     - Trigger-type records, Trigger decision
     - ``history``, ``shadow``, ``limits``, ``deadtime``, ``irq``
   * -
     - luminosity bins by busy group and polarization, 48-bit sums with forwarding, two tables
       read out during the run
     - Luminosity
     - ``lumi``, ``meet``, ``shadow``, ``lumi_scrub_read`` (reads while the scrub runs),
       ``lumi_wide`` (one bin past 2^32, hit in every crossing)
   * -
     - frames of payload, crossing ID and CRC-16, with CRC errors, slips, missing frames and stuck
       bits detected and the no-fire word substituted
     - Link frames, Alignment slots
     - ``crc``, ``links``, ``irq``, ``rates``, ``veto``, ``realign``
   * -
     - alignment up to 32 crossings deep on the crossing ID, with placeholders
     - Alignment slots, Crossing ID, event address and crossing markers
     - ``links``, ``corner``, ``shadow``, ``align_window`` (window edges at full depth),
       ``realign`` (block reset with links that keep counting)
   * -
     - rate windows of 65,536 crossings that flag hot bits and mask them at a crossing boundary
     - Bit masks and rate monitors
     - ``rates``, ``veto``. Weak: the reset value of ``HOT_THRESHOLD`` and stuck-at-zero masking
       alone never meet a window end
   * -
     - busy glitch filter with a programmable hold
     - Busy filter
     - ``busy``, ``busy_reset``, ``irq``
   * -
     - 24-bit minimum-bias prescaler
     - Minimum bias
     - ``minbias``, ``corner``, ``prescale_limits`` (factor 0x800003)
   * -
     - three return ports through one arbiter, duplicate and unknown returns refused and counted
     - Returns
     - ``tokens``, ``token_random``, ``meet``, ``irq``, ``return_arbiter``. Weak: the arbitration
       order is not predicted, only the round-robin limit is checked
   * -
     - age scan and reclaim by software
     - Age scan
     - ``tokens``, ``limits``, ``age_wrap``, ``shadow``, ``irq``, unit test ``age_wrap``
   * -
     - deadtime of a minimum gap and two leaky buckets, one free slot in four
     - Trigger decision
     - ``deadtime``, ``minbias``, ``limits``, ``irq``, run of four in every test
   * -
     - per-class input counters
     - Class evaluation, Snapshots and counters
     - ``random``, ``swaps``, ``meet``, ``lumi``, ``class_priority``. Weak: values above 2^32
       are not reached
   * -
     - APB4 register and table-load port
     - Register map, Errors
     - ``smoke``, ``nofire_readback``, ``swaps``, ``meet``, ``regmap``
   * -
     - run configuration shadowed and applied at a programmed crossing
     - Configuration shadowing and requests
     - ``shadow``, ``rates``, ``swaps``, ``meet``, ``status_edges`` (pending bits on both sides
       of the raise)
   * -
     - 16-bit event address with a programmable reset value and a pointer reset
     - Crossing ID, event address and crossing markers
     - ``reset``, ``irq``, ``live_reads``, ``xnum_start`` (values and requests written before
       crossing 0), event address of every record
   * -
     - records out, responses and returns in, on AXI4-Stream
     - Ports, Trigger-type records, Responses, Returns
     - the stream checks of every test, ``random`` (backpressure), ``history`` (stalled
       stream), ``resp_bound``
   * -
     - one 360 MHz clock with a strobe in every ninth cycle
     - Clock, crossings and phases
     - every test, ``links`` (extra and missing strobes), ``irq`` (strobe in a wrong phase)
   * -
     - reset of the block alone and in mid-traffic, and an access in the first cycle after
     - Reset
     - ``reset`` (two resets, APB and stream transfers in the first cycle after), ``realign``
       (three resets with the links running), ``xnum_start`` (resets of 2 to 12 cycles, live
       registers read from the first cycle after each)
   * -
     - channels 4 to 16, classes 16 to 64, tokens 256 to 4,096, depth 4 to 32
     - Parameters
     - the four builds. Weak: ``narrow`` and ``wide`` run ``smoke`` and ``random`` only
   * - targets
     - command exactly three crossings after its aligned input
     - Pipeline and fixed latency
     - every slot of every test
   * -
     - every valid response in order within ``4(k+1)`` crossings
     - Order of events within a crossing
     - every response of every test, ``resp_bound``, ``make formal`` (response order)
   * -
     - tokens conserved after 10^6 random crossings with faults
     - Token pool
     - ``long`` (``make test-long`` only), ``token_random`` for 4,000 crossings in ``make test``
   * -
     - every 1- to 3-bit frame error detected, none fires a class
     - Link frames
     - ``crc``
   * - invariants
     - one command per crossing at a fixed latency
     - Pipeline and fixed latency
     - every test
   * -
     - every token free or outstanding, never both
     - Token pool
     - every test (no token issued while outstanding, the token counts at its quiet points),
       the token properties bound into ``tt_token`` in every top-level test, ``make formal``
   * -
     - Abort and Accept only for an outstanding token
     - Responses
     - every test, ``token_random``, ``irq`` (bad command, bad token)
   * -
     - one record for every Initiate
     - Trigger-type records
     - every test
   * - corner cases
     - token returned in its issue crossing
     - Requests that meet
     - ``tokens``, ``meet`` (from each port)
   * -
     - duplicate return racing a reclaim
     - Requests that meet
     - ``tokens``, ``meet`` (both orders)
   * -
     - one luminosity bin in consecutive crossings
     - Requests that meet, Luminosity
     - ``lumi``, ``meet``
   * -
     - snapshot or configuration swap on a trigger crossing
     - Requests that meet
     - ``meet``, ``swaps``, ``lumi``
   * -
     - slip on one link while another drops frames
     - Alignment slots
     - ``links``
   * - error cases
     - bad CRC
     - Link frames, Errors
     - ``crc``, ``irq``
   * -
     - slip, missing frame
     - Alignment slots, Errors
     - ``links``, ``irq``, ``rates``, ``align_window``, ``realign``
   * -
     - hot or stuck bit
     - Bit masks and rate monitors, Errors
     - ``rates``, ``veto``, weak as above
   * -
     - busy glitch
     - Busy filter, Errors
     - ``busy``, ``busy_reset``, ``irq``
   * -
     - unknown or duplicate return, bad response command or token
     - Returns, Responses, Errors
     - ``tokens``, ``token_random``, ``irq``, ``return_arbiter`` (unknown returns on every source)
   * -
     - vetoed Initiate
     - Trigger decision, Errors
     - ``deadtime``, ``limits``, ``irq``
   * -
     - strobe in a wrong phase, request for a crossing already past
     - Clock, crossings and phases, Configuration shadowing and requests, Errors
     - ``irq``, ``links``
   * -
     - unmapped, misaligned, read-only and partial-strobe accesses, illegal action entry
     - Register map, Errors
     - ``smoke``, ``regmap``

Known weaknesses
----------------

* The testbench checks the issued mask against the filtered busy lines, but it does not derive
  the issued mask itself: that the mask equals the entry mask less the busy partitions comes from
  the model.
* The ``STATUS`` busy bits are compared with the model in crossings ``s`` to ``s+3`` and from the
  bound on, but not in between, because the length of a bank copy, snapshot copy or scrub is the
  implementation's. The testbench's own ``STATUS`` checks keep one crossing of margin around a
  raise, except in ``xnum_start`` and ``status_edges``, which count cycles from the locking
  strobe and check the locked, running, pending and active-table bits in every read.
* The cycle timing of the live registers and of ``irq_o`` is compared with the model alone, and the
  model self-test derives its expected values from the same reading of the interface
  specification, section "Live registers". A rule misread there would not be caught by a second
  implementation. The exceptions are ``XNUM`` and ``XID`` before crossing 0 and the ``STATUS``
  bits other than the busy bits, which ``xnum_start`` and ``status_edges`` also check by
  themselves.
* Only ``live_reads`` reads the live registers at random cycles, together with random clears of
  ``IRQ_STATUS`` and random ``IRQ_ENABLE`` values. The other tests read them at the points their
  sequences choose.
* ``NOFIRE`` and ``HOT_THRESHOLD`` only show at a rate window end, so they are taken through a
  swap in ``rates`` only, on the default and small builds.
* ``HOT_THRESHOLD`` at its reset value 0x10000, which no count can exceed, and ``LINK_CTRL`` with
  ``STUCK0_MASK_EN`` alone never meet a window end. ``rates`` uses the thresholds 40,000 and
  32,767 with ``LINK_CTRL`` 3 and then 1, and ``veto`` uses 16,384 with 3. Each further case
  needs another window of 65,536 crossings.
* The hot and stuck sticky bits are checked at two window ends of one test. Every other fault is
  injected once per build in ``irq``.
* ``ACCEPTED[k]`` is counted from the records independently, ``RAW[k]`` only from the model
  (the testbench checks ``RAW[k] >= ACCEPTED[k]``).
* ``lumi_wide`` takes one luminosity bin past 2^32, with a high word of 1, but no test takes a
  48-bit event counter there, so the high words of ``RAW``, ``ACCEPTED``, ``MB_RAW``,
  ``MB_ACCEPTED`` and ``INPUT_COUNT`` are read as zero only. Each of them steps at most once per
  running crossing, so it needs 2^32 (about 4.3 x 10^9) crossings. In ``make test``,
  ``lumi_wide`` ran at about 3,500 to 4,000 crossings per second on the default build and 15,000
  on the small one, without traffic and on a loaded machine, and ``long`` ran at 2,840 with
  traffic in ``make test-long``. At 15,000 per second the counter needs about 80 hours, and the
  3,600 s limit of ``make test-long`` allows about 5.4 x 10^7 crossings (1.3% of 2^32). The block
  has no way to preset a counter, and we added no test mode for one.
* The 24-bit prescale counter of a class with factor 0 wraps only after 2^24 wins, which takes at
  least 17 times the crossings of ``long``, so the wrap is not simulated.
* The model is told which returns the block accepted and does not predict the arbitration
  order, which the interface specification leaves to the implementation within its bound (a
  requesting source passed by at most three acceptances of the others). ``return_arbiter`` checks
  that bound.
* Two cases of the interface specification are not driven or not compared:

  * a write of the mask of one entry followed by a command write of another, or a command read
    between a mask write and its command write. The interface specification, section "Page 5,
    command", makes ``ACTION_MASK`` one staging register, and the model follows it, but no test
    drives these sequences.
  * a read of the high word of a 48-bit counter after the low word of another counter of the
    same page. The section "Snapshots and counters" gives the latched high word of the other
    counter, but the model does not compare such a read. ``lumi_wide`` checks one such read
    itself, the high word of bin 6 after the low word of bin 5, which must return bin 5's high
    word of 1. Elsewhere every high word is zero, so the case cannot show.

* A ``LUMI_SWAP_AT`` write issued while the luminosity scrub runs holds ``pready_o`` low, and with
  it the whole APB bus, until the scrub ends. In ``lumi_scrub_read`` (``make test``) a write
  issued in crossing ``s+4`` completed in ``s+913`` on the default build and ``s+912`` on the
  small one, after 8,179 and 8,167 cycles (about 23 µs). The interface specification allows this
  in the sections "Configuration shadowing and requests" and "Luminosity", and it bounds the
  scrub at crossing ``s+1024`` in the section "Live registers". The wait stays inside the
  testbench's APB limit of 20,000 cycles, but software sees the stall.
* ``lumi_scrub_read`` fails when no bin read meets a running scrub. A scrub that ends by crossing
  ``s+3`` is allowed by the interface specification, so the test would fail on such a design and
  must then be changed.
* Seeds are fixed. The random tests run on one to four seeds in ``make test``, and the seed
  sweep above was run once, on commit d1f7392.
* The running and pending bits of ``STATUS`` change at phase 0 of a crossing, but from crossing
  0 on the block completes no read of page 0 in phases 0 and 1. In ``status_edges`` a page-0 read
  set up in phases 0 to 5 completed three cycles later (phases 3 to 8), and one set up in phases
  6, 7 or 8 completed in phase 2, on the default and small builds. The interface specification
  sets no limit on wait states, so this is allowed, but the cycle of the change and the cycle
  after it cannot be read through the ports. ``status_edges`` reads both edges in phase 8 before
  and phase 2 after them, and its reads issued across an edge waited through phases 0 and 1. For
  the same reason a pending bit is first read four cycles after the write that sets it, not in
  the cycle after. Before crossing 0 reads complete in every cycle, and ``xnum_start`` reads
  ``XNUM``, ``XID`` and ``STATUS`` in each of them.
* The interface specification states these rules, and the model implements them, but no test
  reaches the cycle or case that would tell a different design apart:

  * a write of ``EVT_RESET_VALUE`` or ``XID_LOAD_VALUE`` completing in phase 8 of the crossing
    before the raise that uses it;
  * a ``STALE`` read completing in phase 7 or 8 of a crossing whose age scan finds a due token
    with the stale FIFO full;
  * a clear of an ``AUTO_MASK`` bit completing inside the crossing of a rate window end;
  * the wrap of the 32-bit crossing number. The run bit of the crossing marker in
    ``tt_regs_timebase`` is set at crossing 1024 and held until reset, which we read in the RTL
    but did not simulate;
  * a crossing-ID load to the value the counter would have had anyway;
  * a frame presented before crossing 0;
  * a read of ``IRQ_ENABLE`` bits 31:15;
  * a late request write replaced by a second write before its raise;
  * a configuration swap at the last crossing of a rate window.

* The fakeram models in ``dv/macros`` and the unreset payload and crossing-ID slots of
  ``tt_link_channel`` still start with one random value per array in Verilator. A single word
  left out of an initialisation pass is caught only when its own start value shows. With bin 0
  of both luminosity tables left out of the clearing pass (a deliberate test bug on a copy),
  ``lumi`` on the small build failed on 7 of 17 initial-state seeds, and passed on the seed
  that ``make test`` gives it, because a bin whose epoch bit differs from its table's reads as
  zero.
