Verification
============

The top-level testbench drives ``tattler_tcu`` through its ports only and compares it with the C
reference model, which it calls over DPI-C. Every event of a port crossing is reported to the model
in cycle order, the model then runs the crossing, and its results are compared with what the block
presents. Rules that the model does not predict, or that we want checked by a second implementation,
are checked by the testbench itself from the interface specification.

The testbench reads no value from inside the block, with three exceptions that set up a case.
``lumi_swap_scrub`` times its accesses by the scrub's busy net. ``xnum_wrap`` moves the
crossing-number counter forward and reads the marker to show that the wrap is reached. Neither
takes an expected value from the block. ``counter_carry`` checks ``u_dut.u_prescale.snap_busy_o``
for a running snapshot, reads every ``RAW``, ``ACCEPTED``, ``INPUT_COUNT``, ``MB_RAW`` and
``MB_ACCEPTED`` counter, sets it to ``CARRY_TARGET`` (0xFFFFFFFC) and moves the model's counter by
``CARRY_TARGET`` less the value read. The testbench's own minimum-bias count moves with ``MB_RAW``.
The step is taken from the block's value, so a mismatch before the move is kept and no fault is
hidden.

Testbench
---------

All inputs change at the falling edge and all outputs are sampled at the rising edge, so the
testbench sees each cycle as the block does. It numbers crossings itself from the strobe it drives,
and it keeps the local ID, event address and alignment latency of every crossing from the requests
it writes.

============================  ====================================================================
File                          Content
============================  ====================================================================
``tt_tb_pkg.sv``              DPI-C imports, register addresses, frame CRC
``tt_tb_random.svh``          xorshift random number generator, included by the package (and by the
                              Tattler-CALO testbench)
``tt_tb.sv``                  clock, reset, DUT, timebase and crossing IDs, verdict and figures
``tt_tb_drivers.svh``         strobe, links, busy, luminosity, streams and APB drivers
``tt_tb_monitor.svh``         sampling, model calls and the scoreboards
``tt_tb_spec.svh``            checks written from the specification: busy filter, minimum bias,
                              ``STATUS``, ``irq_o``, shadow-register bookkeeping
``tt_tb_config.svh``          APB tasks, table and request helpers, traffic generator, drain
``tt_tb_tests.svh``           sequences of ``smoke`` to ``rates`` and the dispatch, one process per
                              test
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
``tt_tb_tests_requests.svh``  requests set 2^31 - 1 crossings ahead and late requests
``tt_tb_tests_early.svh``     requests written before crossing 0 while the strobe is held low
``tt_tb_tests_rows.svh``      class rows never written since reset
``tt_tb_tests_access.svh``    luminosity swaps during the scrub, accesses in the start-up interval
``tt_tb_tests_wrap.svh``      crossing-number counter moved forward to its wrap
``tt_tb_tests_staging.svh``   action-mask staging register, high-word latch of the 48-bit counters
                              and bins
``tt_tb_tests_edges.svh``     value writes and ID loads around a raise, a late request replaced,
                              ``IRQ_ENABLE`` bits 31:15, frames before crossing 0, reads in the
                              scan crossing with the stale FIFO full
``tt_tb_tests_worst.svh``     bin reads back to back through the luminosity scrub, ``RECLAIM``
                              with the response FIFO nearly full
``tt_tb_tests_windows.svh``   rate window ends, a swap in the last crossing of a window,
                              ``AUTO_MASK`` clears around a window end
``tt_tb_tests_mixed.svh``     ``INTERACTION_MASK`` at the build's class count
``tt_tb_tests_counters.svh``  48-bit event counters moved to just below 2^32 and carried
``tt_tb_errors.cpp``          simulator error count, so an assertion failure ends with a verdict
``tt_tb.vlt``                 width waivers for testbench arithmetic
============================  ====================================================================

Every test starts from a random initial state. The simulators are built with ``--x-assign unique
--x-initial unique``, and each run gets ``+verilator+rand+reset+2`` with a seed taken from the test
name. The seed is recorded in the first line of the log, so a failure can be repeated. The reset
falls 1 ps after time zero, so every flop leaves its random value through the asynchronous reset
before the first clock edge, as in silicon. Verilator gives every word of an array the same random
value, so the flop array of ``tt_ram_sp`` fills each word with ``$urandom`` in an ``initial`` block
under ``ifdef VERILATOR``, following ``+verilator+seed``. The stimulus comes from a private xorshift
generator seeded by ``+SEED``, so a test and seed give the same run on every machine.

Verilator inlines every task and function at each call site and unrolls loops of up to 64
iterations with constant bounds. Tests that repeat a sequence therefore loop over a queue, which is
not unrolled, and keep one call site per heavy task. A failure only sets a flag, which one always
block turns into the verdict and the figures. Without these rules the generated C++ of the default
build grows many times over.

Reference model
---------------

The model (``dv/model/tt_model.c``) follows the interface specification, section "Order of events
within a crossing", step by step. ``make model-selftest`` runs its self-test, whose expected values
come from the same reading of the specification. The testbench calls it as follows:

* ``tt_model_init`` once, with the build parameters
* ``tt_model_early_cycle`` in every cycle before crossing 0, with the busy lines and the phase once
  locked, so the busy filter counts low samples from reset. From crossing 0 on,
  ``tt_model_bad_strobe``, ``tt_model_frame`` and ``tt_model_busy`` are called in every cycle, and
  ``tt_model_lumi`` at phase 0.
* ``tt_model_response``, ``tt_model_return`` and ``tt_model_record_taken`` for every accepted
  response, return and reclaim write, and every record transfer
* ``tt_model_apb_write_strobe`` and ``tt_model_apb_read`` for every completed APB access. A write
  returns the expected ``pslverr_o``. A read returns the expected data for its cycle, or
  ``pslverr_o``, or that either of two values may show, and ``tt_model_read_care`` gives the bits
  to compare.
* ``tt_model_irq`` in every cycle, the level of ``irq_o`` registered from the ``IRQ_STATUS`` and
  ``IRQ_ENABLE`` values of the cycle before
* ``tt_model_end_crossing`` at the last cycle of crossing ``q``, then ``tt_model_slot`` (slot
  ``q+1``), ``tt_model_record_pop``, ``tt_model_free_count`` and ``tt_model_resp_ahead`` (entries
  ahead of a response accepted in ``q``)
* ``tt_model_protocol_errors``, the count of stimulus the block should have refused (a third
  return in a crossing, a response before crossing 1024). The testbench fails on any count.

The live registers (``STATUS``, ``IRQ_STATUS``, ``XNUM``, ``XID``, ``FREE_COUNT``,
``ALLOCATED_COUNT``, ``RESP_OCCUPANCY`` and ``OCCUPANCY``) follow the interface specification,
section "Live registers". Reads that may return either of two values are not compared: a snapshot
counter or a luminosity bin in crossings ``s`` to ``s+3``, and the rate flags at a window end. The
``STATUS`` busy bits are left out from crossing ``s+4`` of their raise up to the bound of that
section (crossing ``s+60`` for a swap or snapshot, 1,024 crossings for a luminosity swap), while
every other bit of the same read is compared.

Checks
------

Against the model:

* the command word at phase 0 of every crossing from crossing 4, with ``cmd_valid_o`` low in
  every other cycle
* every record transfer, in stream order
* ``pslverr_o`` of every APB access, and the data of every read that the model predicts, the live
  registers at the cycle of the read included
* ``irq_o`` in every cycle after reset, and low during reset
* ``FREE_COUNT`` at quiet points, where all partitions are held busy, the streams have drained and
  the stale-token poller is held off.

From the specification, by the testbench alone:

* the crossing-ID field of slot ``n`` equals the aligned ID of crossing ``n-4``, Ignore carries no
  fields, start-up slots carry Ignore, no fourth Initiate in a row, and the minimum gap where a test
  enables it
* every record matches the token, crossing ID, DAQ command, mask, crossing number and event
  address of its Initiate, every Initiate yields one record, and the record's minimum-bias flag
  equals the testbench's own minimum-bias counter for its crossing
* every response issued was accepted, and a valid response accepted in crossing ``a`` with ``k``
  entries ahead is issued by slot ``a+4+3k``, inside the bound of ``4(k+1)`` crossings
* the issued mask of every Initiate shares no partition with the busy vector of its crossing,
  which the testbench filters itself from the ``busy_i`` history it drove, with ``BUSY_HOLD``
  taken from port crossing ``s+1`` of its swap
* ``GLITCHES[p]`` and ``MB_RAW`` equal the testbench's own counts of the crossings before the
  latest snapshot, read from ``s+4`` on
* ``STATUS`` locked, running and the five pending bits against the requests written (one crossing
  of margin around a raise), the busy bits low before the first raise, and the active luminosity
  table against the number of luminosity swaps
* ``irq_o`` low whenever ``IRQ_ENABLE`` is zero, and high within two cycles of an ``IRQ_STATUS``
  read that shows an enabled bit
* stream tready low before crossing 1024, at most one return per cycle and two per crossing, one
  response per crossing, records held until taken and carrying ``tlast``, and a closed record
  presented in the next crossing whose tready is high throughout
* zero data from every read refused before crossing 1024
* ``FREE_COUNT + ALLOCATED_COUNT = N_TOKENS``, ``ID``, ``PARAMS``, ``XNUM``, ``XID``, and the
  snapshot copies of ``INITIATES``, ``ABORTS``, ``ACCEPTS`` and ``RECORDS_SENT`` counted from the
  ports.

Directed tests add their own checks, listed with the tests below. A cycle watchdog, the APB
driver's wait limit and any RTL assertion end the run with ``FAIL``. Every test prints its figures
in ``FIGURE`` lines (slots checked, records, response bound, token conservation, APB reads
predicted, busy filter, ``STATUS`` bits, shadow registers taken through a swap), and the directed
tests also print the cases they reached.

Running
-------

``make test`` runs the unit tests of ``tt_token`` and ``tt_link_rx`` in their two configurations,
then builds the five variants of the top-level testbench and runs the list in
``dv/run_tests.py``. ``make test-long`` runs the 10^6-crossing token test. A single test runs as::

    build/tb/default/Vtt_tb +TEST=random +SEED=3

``+MAX_ERRORS=n`` continues past the first mismatch, ``+VERBOSE`` prints request writes and
``+TRACE_FROM=a +TRACE_TO=b`` prints every port of crossings ``a`` to ``b`` cycle by cycle. The
first line of each log in ``build/tb/<variant>/logs`` holds the full command of the run.

A test that fails for a known reason is listed in ``dv/tests/known_issues.txt`` with one pattern
(such as ``small/lumi/*``) and the reason per line. It is then reported as ``KNOWN`` and does not
fail the run, and a listed test that passes is pointed out.

===========  ==================================  ==========================================
Variant      Channels, classes, tokens, depth    Tests
===========  ==================================  ==========================================
``default``  16, 64, 4096, 32                    every test except ``interaction_classes``,
                                                 and ``long`` in ``make test-long`` only
``small``    4, 16, 256, 4                       every test except ``interaction_classes``
                                                 and ``long``
``narrow``   4, 64, 4096, 32                     every test except ``long``, ``rates``,
                                                 ``lumi_wide``, ``xnum_wrap``,
                                                 ``staging_latch``, ``rule_edges``,
                                                 ``wait_worst``, ``rate_windows``,
                                                 ``counter_carry`` and ``early_requests``,
                                                 seed 1 only
``wide``     16, 16, 256, 4                      as ``narrow``
``mid``      7, 24, 1024, 13                     ``smoke`` and ``random``, seed 1 only
===========  ==================================  ==========================================

The ``mid`` build takes values inside the ranges that the others leave out: two RAMs per lane row
(7 to 14 channels), two lanes per class RAM (24 and 32 classes) and a depth that is not a power of
two.

Tests
-----

=======================  ===============================================================================
Test                     Stimulus and what it checks
=======================  ===============================================================================
``smoke``                a few classes, actions, factors and two swaps, clean traffic, error accesses
``random``               random classes, deadtime, busy hold and masks, traffic with responses, returns
                         and record backpressure
``crc``                  every 1-, 2- and 3-bit error of the 44-bit frame. No class may fire, and
                         ``CRC_ERRORS`` must equal the frames corrupted
``links``                missing, extra and out-of-window frames, slips either way, strobe faults,
                         alignment latency changes
``reset``                resets at random phases, APB and stream accesses in the first cycle after, ID
                         loads
``tokens``               duplicate, unknown and stale returns, races, Abort behind 40 entries
``token_random``         random returns with faults, conservation checks at quiet points
``long``                 the same for 10^6 crossings (``make test-long`` only)
``resp_bound``           saturating triggers and a response in every crossing to one long-lived token,
                         until a response has ``RESP_DEPTH - 8`` entries ahead or 1,500 crossings have
                         passed, then a drain. The deepest response must have had ``RESP_DEPTH - 16``
                         entries ahead or more, and the FIFO must drain to empty
``deadtime``             each deadtime rule alone, then together, with the veto counters
``history``              past and future windows 0 to 3 and 2,047, a stalled record stream
``lumi``                 bin sequences, swaps on a bin, idle bins, swaps on a trigger crossing
``corner``               old frames after an ID load, lowered factors, responses into an empty FIFO
``veto``                 hot, software-masked and stuck-at-zero veto bits. The class must fire exactly
                         on its low-veto crossings before the mask and never from the mask crossing on
``rates``                stuck and hot bits over two rate windows with automatic masks and the sticky
                         bits after each window end. ``NOFIRE``, ``HOT_THRESHOLD`` and ``LINK_CTRL`` are
                         swapped in mid-window while channel 3 carries no frame, so two bits exceed the
                         threshold by exactly one and are flagged hot only if the swap takes effect at
                         its crossing
``irq``                  every request's pending bit and both luminosity tables, then one case per fault
                         kind, 18 in all, covering every sticky bit but hot and stuck. Each case must
                         step its counter and set its own sticky bit and no other, ``irq_o`` must follow
                         ``IRQ_ENABLE``, and only W1C of its own bit may clear it
``busy``                 pulses with gaps around the hold on 24 partitions, demand triggers and minimum
                         bias, ``BUSY_HOLD`` swapped through eight values from 0 to 64, ``GLITCHES``
                         read after each
``minbias``              the minimum-bias entry alone with factors from 0 to 200 and minimum gaps 0 to
                         3, every slot and ``MB_RAW`` and ``MB_ACCEPTED`` predicted from the testbench's
                         own counter
``shadow``               every shadow register other than the three of ``rates`` swapped ten crossings
                         ahead under traffic, and ``AGE_LIMIT`` swapped so that a scan falls in ``s+2``
                         (old limit) and ``s+3`` (new)
``swaps``                five pairs of swaps as close as software can request them, with tables that
                         differ per bank, a snapshot and a swap on one trigger crossing, and ``RAW[k]``
                         and ``ACCEPTED[k]`` read from ``s+4``, ``ACCEPTED`` also counted from the
                         records
``meet``                 every row of "Requests that meet" up to the APB access during a background
                         copy, returns at issue from each port, each race in both orders, swaps,
                         snapshots and luminosity swaps on a trigger crossing alone and together, and
                         table accesses over every phase around a swap
``limits``               the stale FIFO filled, found again and drained, the free list emptied, and the
                         token, history, bucket and gap rules blocking one Initiate together.
                         ``STALE_FOUND`` must read 16, 16 and 20, and each veto counter must step by the
                         crossings between two snapshots
``nofire_readback``      every ``NOFIRE``, page-0 shadow and request-free read-write register,
                         ``SW_MASK``, ``FACTOR`` and action entry written with distinct values and bits
                         beyond each field, read back before and after a swap
``age_wrap``             ``AGE_LIMIT`` above, equal to and below ``q >> 8`` early in a run, tokens
                         issued in the crossing that scans them, limits 0xFFFF, 0x8000 plus the coarse
                         number and 1. Every ``STALE`` entry must be outstanding
``busy_reset``           busy lines high from reset until shortly before crossing 0, a ``BUSY_HOLD`` of
                         several thousand cycles, and triggers on classes that need those partitions
                         idle
``live_reads``           random traffic with reads of every live register at random cycles, random
                         ``IRQ_STATUS`` clears and ``IRQ_ENABLE`` values
``align_window``         ``ALIGN_LATENCY`` equal to ``ALIGN_DEPTH`` with channels arriving up to three
                         crossings late, single frames at distances ``ALIGN_DEPTH + 1``, ``ALIGN_DEPTH``
                         and 0, and a latency above the depth, every slot predicted by the testbench
                         (only the frame at ``ALIGN_DEPTH`` may fire)
``class_priority``       every class alone, every neighbouring pair (so every lane-group boundary),
                         every class against the last, disabled classes, factor 0 and the whole aligned
                         word. The trigger word must be the lowest class that can fire, and Ignore where
                         none may
``prescale_limits``      factor 2 with ``MIN_GAP`` 2, so that every second pass is vetoed and still
                         clears the counter, factors 0x800002 and 0x1000002 (taken as 2),
                         ``MINBIAS_FACTOR`` 0x800003, every slot predicted by the testbench
``lumi_scrub_read``      three luminosity swaps under triggers, ``LUMI_BIN`` read from ``s+4`` while
                         ``STATUS`` shows the scrub, then a ``LUMI_SWAP_AT`` write during a scrub. It
                         fails when no read meets a running scrub or the scrub still shows 1,100
                         crossings after the swap
``lumi_swap_scrub``      luminosity swap writes in the first and last cycle of the scrub and an access
                         right after it, checked against the model
``startup_access``       accesses to the token and luminosity pages before and at crossing 1024, which
                         must be refused before it
``regmap``               reads of every word of pages 0 to 7 and every 16th of pages 8 to 15,
                         misaligned, read-only, read-pop, unmapped and partial-strobe accesses under
                         triggers, ``pslverr_o`` against the testbench's own decode, then the
                         action-mask staging, staging bits beyond the build's word and a class row
                         beyond the build's classes
``return_arbiter``       saturating triggers, unknown returns waiting on all three ports and ``RECLAIM``
                         written back to back for 600 crossings. No waiting source may be passed by more
                         than three grants of the others
``realign``              links numbering frames from their own count through three block resets, each
                         followed by a crossing-ID load, and in the last two rounds a one-crossing move
                         of every link. ``SLIPS`` and ``MISSING`` must step as the numbering gives, no
                         slot may Initiate early, sticky bits must stay clear once settled, and classes
                         must fire again
``xnum_start``           resets of 2 to 12 cycles, each followed by reads of ``XNUM``, ``XID`` and
                         ``STATUS`` until each has been read in every cycle from before the locking
                         strobe to crossing 0, with requests written before crossing 0 in every fourth
                         round. ``XNUM`` and ``XID`` must read zero before crossing 0, and the locked
                         and pending bits must be set from the cycle after the strobe or the write
``status_edges``         ``STATUS`` read back to back across phase 0 of crossing 1024, across the raise
                         of five requests and behind each request write, compared with no margin. A read
                         is needed in phase 8 before and phase 2 after both edges
``lumi_wide``            luminosity of about 0xFFFF in two bins for the 70,000 crossings between two
                         swaps, compared with the model and the testbench's own sums. Bin 5 must pass
                         2^32, and the high word of bin 6 read after bin 5 must return the high word
                         latched from bin 5
``far_request``          every request register written 2^31 - 1 crossings ahead (pending, not late),
                         then five crossings ahead, then 2^31 and more ahead, raised in the next
                         crossing as late with ``IRQ_STATUS`` bit 1 and ``LATE_REQUESTS`` stepping
``early_requests``       the strobe held low for 60 cycles after reset while ``EVT_RESET_VALUE``,
                         ``XID_LOAD_VALUE`` and the pointer-reset, ID-load, luminosity-swap and swap
                         requests are written with 0 (seed 1), 0xFFFFFFFF (2), 1 (4) or 2 (5), or with
                         ``PTR_RESET_AT`` written after the locking strobe (3). ``XID`` and ``STATUS``
                         read in crossings 0 to 3 must also match the values of a write counted in
                         crossing 0, so every late value is raised at crossing 1
``staging_latch``        ``ACTION_MASK`` written for one entry and committed by the command write of
                         another, a command read and a second mask write between the mask and command
                         writes, a refused command write in between, read-backs and Initiates after a
                         swap. Then bin 5 driven past 2^32 and bin 6 below it, and high words read after the
                         low word of another bin, of another page and of ``INPUT_COUNT``, each compared
                         with the model and with the testbench's own value
``xnum_wrap``            the crossing number moved forward by 0xFFFF0000 in a running crossing, with no
                         class enabled, so that it wraps to zero 65,536 crossings after reset.
                         ``cmd_valid_o`` must stay high through the wrap, and the marker must show the
                         moved numbers
``rule_edges``           ``EVT_RESET_VALUE`` and ``XID_LOAD_VALUE`` written in the last phase in which a
                         page-0 write completes before the raise and in the raise crossing, a
                         crossing-ID load to the value the counter would have had and one with a jump,
                         a late request replaced before its raise, ``IRQ_ENABLE`` bits 31:15, frames
                         before crossing 0, and ``STALE`` reads completing in phase 7 of crossings whose
                         age scan finds a due token with the stale FIFO full. Each access must complete
                         in the crossing and phase that the case needs
``wait_worst``           luminosity swaps that freeze tables with no bin or one bin hit, ``LUMI_BIN``
                         reads back to back through each scrub, ``STATUS`` read between them in one,
                         and ``RECLAIM`` written with the response FIFO nearly full under saturating
                         triggers. Every wait against its bound, the scrub over before ``r+1024``, and
                         every bin read against the model and the testbench's own sums
``rate_windows``         two rate window ends, the first with ``HOT_THRESHOLD`` at its reset value and
                         ``LINK_CTRL`` 3, the second with a swap raised in the window's last crossing to
                         a threshold of 65,534 and ``LINK_CTRL`` 2 (``STUCK0_MASK_EN`` alone).
                         ``AUTO_MASK`` clears completing in the window-end crossing, in the one before
                         and in the one after, each in a fixed crossing and phase
``interaction_classes``  ``INTERACTION_MASK`` bits beyond the build's classes, then the last class with
                         them. The past and future flags of every record are checked by the testbench as
                         well as by the model
``counter_carry``        every ``RAW``, ``ACCEPTED`` and ``INPUT_COUNT`` counter and ``MB_RAW`` and
                         ``MB_ACCEPTED`` moved to 0xFFFFFFFC in a quiet running crossing, the model's
                         counters moved by the same step, then every class and minimum bias firing past
                         2^32. Both words of every counter read before and after the carry and compared
                         with the model, and every high word must step by one
``blank_rows``           class rows read after power-up, after swaps and writes in several orders, and
                         after a block reset, after which every row must read as zero and no slot may
                         Initiate. ``INPUT_COUNT`` of a class never active with a written row must count
                         every running crossing
=======================  ===============================================================================

The unit testbenches (``dv/unit``) drive ``tt_token`` and ``tt_link_rx`` alone against reference
classes (``tt_token_ref.svh``, ``tt_link_ref.svh``), in the default and a small configuration. The
``tt_token`` tests are ``init``, ``returns``, ``marker``, ``same_crossing``, ``double``,
``race``, ``age``, ``age_wrap``, ``arbiter``, ``reset``, ``regs`` and ``random``. Its
``age_wrap`` drives the crossing number across the wrap of the 16-bit coarse time, which a
top-level test reaches only after 2^24 crossings, and a token must be stale across the wrap
exactly when its age modulo 65,536 is above ``AGE_LIMIT``. The ``tt_link_rx`` tests are ``crc``,
``window``, ``missing``, ``flush``, ``offset``, ``mask``, ``regs``, ``snapshot``, ``reset``,
``rate_window`` and ``random``.

Assertions and formal proofs
----------------------------

Every unit carries concurrent assertions (``TT_ASSERT``), compiled in simulation only, and any
failure ends the test with ``FAIL``. Among them, ``copies_agree`` of ``tt_phase_copy`` checks that
the phase copies agree and hold at most one set bit, and ``fault_in_known_phase`` in the ``tt_regs``
unit fails on a fault outside the phase tables of "Unit boundaries", section "Fault events".

``make formal`` runs two SymbiYosys harnesses through ``formal/run.py``. A task passes only when
sby reports ``PASS``, and a failure, an undecided result, an error or the limit of 600 s per task
fails the target.

* ``tt_token_formal`` proves token conservation, every token either free exactly once or
  outstanding, token 0 never issued, and every returned token allocated with exactly one marker in
  the FIFO. The tasks ``prove`` and ``prove16`` use pools of 8 and 16 tokens (k-induction,
  Bitwuzla, depth 12). ``cover`` reaches a released marker, a freed return, a marked second return
  and a stale token within 50 cycles.
* ``tt_cmd_resp_formal`` proves, at the full 256 entries, one accepted response per crossing, a
  check for every accepted response, entries leaving at the head by the rule of step 4 and
  unchanged, nothing lost and the occupancy within the depth (k-induction, Yices, depth 12).
  ``cover`` reaches a marker retired behind a response and a response issued behind two entries
  within 56 cycles.

The token pool is set through ``TT_N_TOKENS`` below the build range, because the ownership
invariant compares every free-list row with every token and grows with the square of the pool.
The task ``prove32`` (32 tokens) runs on request only, and no run of it is recorded. The concurrent SVA
versions (``formal/tt_token_sva.sv``, ``formal/tt_cmd_resp_sva.sv``) are bound into ``tt_token``
and ``tt_cmd_resp`` in every top-level test at the build sizes, and into ``tt_token`` in every
``tt_token`` unit test. The Murphi model of the token and response ordering (``make model``,
``make model-faults``) is described in "Protocol model".

``make formal-faults`` (outside CI) plants the seven deliberate test bugs listed in
``formal/run.py``, each in its own copy of the RTL. A bug counts as caught only when a task fails
with a trace from reset. A failed induction step without a trace, a pass, an error or the time
limit counts as not caught. The tasks ``prove`` and ``bmc`` run first. The short room margin
shows only in a nearly full FIFO, about 86 crossings from reset, so it also runs the ``deep`` task
of ``tt_cmd_resp_formal``. That task fixes every control input to a schedule that adds a response
and two markers each crossing and never issues, leaves out the eight properties on entry contents,
and checks the others with btormc from cycle 738 to 900. The table gives the run of
``make formal-faults`` on commit 18a89df, which caught all seven.

========================  ===================================  ========================================  =====
Deliberate test bug       Change on a copy of the RTL          Caught by                                 Time
========================  ===================================  ========================================  =====
``release_not_pushed``    a retired marker pushes no token     ``bmc``, ownership, step 36               82 s
``marked_row_freed``      the marker row is not returned       ``bmc``, ownership, step 24               43 s
``null_token_forgotten``  allocated count starts at 0          ``prove``, conservation, step 10          9 s
``refill_keeps_pointer``  head refill keeps the read pointer   ``prove``, ownership, step 11             14 s
``head_bypass_late``      head bypass at a count of 1 or less  ``bmc``, ``head_mirrors_ram``, step 26    43 s
``issue_in_initiate``     issue ignores the slot's Initiate    ``bmc``, ``head_taken_by_rule``, step 27  42 s
``room_margin_short``     ``ROOM_MARGIN`` 2 instead of 6       ``deep``, ``room_promised``, step 777     855 s
========================  ===================================  ========================================  =====

Mutants
-------

The mutants are deliberate test bugs. Each is a one-line change that is applied to a copy of the
RTL, never to the product. ``dv/mutants/mutants.tsv`` holds the 30 mutants of this block (M01 to
M32). ``scripts/mutants.py draw`` picked their lines with ``shuf`` across the eight units, half of
them on control lines, and gave each line the first operator of a fixed list that fits it. A row
gives the old and new text and the tests that must catch it. New rows are appended, and a row whose
line has left the units is removed with a resolution.

``make mutants`` (one make per mutant in ``make ci``) copies ``rtl``, ``dv``, ``sw``, ``formal``,
``scripts`` and the Makefile into the build folder for each mutant, applies the mutant to that copy
and runs its tests there. A mutant is killed when a test fails other than by its wall-clock limit. A
mutant that survives without a resolution, does not build, has lost its line, is decided by no test
or only times out fails the target, and so do more than two waivers. ``dv/mutants/resolutions.tsv``
holds the resolutions:

* M04 and M23 were removed because their lines left the units (the phase decode of
  ``tt_prescale`` moved into ``tt_phase_copy``, and the glitch counters of ``tt_class_busy`` into a
  RAM). M31 and M32 were drawn in their place.
* M19 is equivalent, because both casts zero-extend the one-bit operand to the same sum. It is
  proved with eqy by ``scripts/mutants.py prove M19``, last run on the RTL of db1cac1, which
  ``make mutants`` does not rerun.
* M22 (reverse rotation of the return arbiter) is waived. The interface specification, section
  "Returns", leaves the order free as long as a requesting source is passed by at most three
  acceptances of the others, and that bound, which ``return_arbiter`` checks, holds for either
  rotation.

Results
-------

The targets are the figures of the block's requirements. ``make test``, ``make coverage``,
``make formal``, ``make mutants`` and ``make ci`` are from ``.ci/run`` in a fresh clone of commit
3cc039a with an empty HOME and four jobs, and ``make test-long`` on the same commit.

==================  ============================  ==================================================
Make target         Target                        Result
==================  ============================  ==================================================
``make test``       command word exactly 3        2,230,297 of 2,230,297 slots carry the aligned ID
                    crossings (27 cycles) after   of crossing ``n-4`` and match the model,
                    its aligned input             ``cmd_valid_o`` low in the 17,858,779 other
                                                  cycles, and high through the wrap of the
                                                  crossing number in ``xnum_wrap``
``make test-long``  the same                      1,002,378 of 1,002,378 slots, 8,019,060 other
                                                  cycles
``make test``       every valid response in       59,350 responses, the largest ``k`` 250 issued
                    order within ``4(k+1)``       after 517 crossings (bound 1,004), smallest margin
                    crossings                     0 crossings (``k = 0``), none after ``a+4+3k``
``make test-long``  the same                      122,187 responses checked, largest ``k`` 10,
                                                  smallest margin 0 crossings (``k = 0``)
``make test-long``  free plus outstanding tokens  21 quiet points over 1,002,383 crossings,
                    equal 4,096 after 10^6        429,652 Initiates, 12,859 stale tokens reclaimed,
                    random crossings with faults  ``FREE_COUNT`` equal to the model at each
``make test``       every 1- to 3-bit frame       14,234 frames corrupted on each of four builds,
                    error detected, none fires a  56,936 in all, every one counted, no Initiate from
                    class                         a corrupted crossing
``make test``       no trigger reaches a busy     404,854 Initiates checked, 23,831 while the filter
                    partition                     held a low line busy, 22,135 glitches counted
``make test``       sticky bits and ``irq_o``     18 cases per build for the 13 fault bits other
                                                  than hot and stuck, which ``rates`` and
                                                  ``rate_windows`` check at two window ends each.
                                                  ``irq_o`` compared in 20,096,372 cycles, 394,117
                                                  of them high
``make test``       every register read           353,486 of 385,020 reads compared with the model,
                    predicted                     198,448 of them live. The others are error and
                                                  refused reads, checked for ``pslverr_o`` (and a
                                                  refused read for zero data), and 38 reads that
                                                  may return either of two values, which are not
                                                  compared
``make test``       no access waits past its      490,448 accesses checked against the bound of
                    bound (at most 64 crossings)  their kind, the longest 226 cycles (``ROW_WRITE``
                                                  during a swap). 1,516 token and luminosity
                                                  accesses refused before crossing 1024
``make test``       shadow registers and swaps    17 of 20 register groups in ``shadow`` and 3 in
                    effective at their crossing   ``rates``. 5 swap pairs per build, the closest 25
                                                  crossings apart
``make test``       every test passes             195 top-level tests on five builds and 58 unit
                                                  tests
``make coverage``   90% of lines and branches,    100.0% of lines, 99.9% of branches, 33 of 33 cover
                    every cover point             points ("Code coverage", section "Results")
``make formal``     proofs of ownership and       token conservation and ownership (8 and 16 tokens)
                    order                         and response ordering proved unbounded, every
                                                  cover reached
``make mutants``    every mutant killed,          28 of 30 killed, M22 waived, M19 equivalent from
                    equivalent or waived          its resolution
``make ci``         half an hour                  not met. 537 checks of both blocks passed, none
                                                  failed, in 58 min 1 s with four jobs, ``make
                                                  test`` 28 min 36 s of it. Tattler-TCU alone took
                                                  24 min 6 s on the quiet 8-core machine on commit
                                                  db1cac1
==================  ============================  ==================================================

To show that the testbench's own checks can fail, we applied, on commits before the release,
deliberate test bugs to copies of the testbench, of the C model or of ``tt_class`` and ran each
affected test with ``+MAX_ERRORS=100000`` on the small build. The copies are not kept, so these runs
cannot be repeated from the repository. Each bug was reported by the check it targeted:

* the issued mask against the filtered busy history (filter one cycle too long)
* ``GLITCHES[p]`` (glitches counted twice)
* the minimum-bias slot prediction and ``MB_RAW`` (request one crossing early)
* the record minimum-bias flag
* ``STATUS`` bit 10 and the pending bits
* ``irq_o`` against ``IRQ_ENABLE``
* an ``IRQ_STATUS`` case
* ``ACCEPTED[k]`` against the records
* ``STALE`` in the ``AGE_LIMIT`` case
* ``HOT[1]`` after the ``NOFIRE`` swap
* the response bound (``a+3+3k``)
* ``blank_rows`` (two RTL bugs, also on the default build)
* ``xnum_start`` and ``status_edges`` (``XNUM``, ``XID``, locked, pending and running bits a cycle
  or a crossing off, in the model or the testbench)
* ``lumi_wide`` (sums kept to 32 bits in the model, taken a crossing early, and the latched high
  word)

Requirements trace
------------------

Each requirement is listed with the sections of the interface specification that define it and
the tests that drive it. Every top-level test compares every slot, record, predicted register read
and ``irq_o`` with the model, so a requirement counts as exercised where a test drives its case.
An entry marked weak is driven only in part.

Features:

* one command in every crossing from 16 channels, 64 classes, 4,096 tokens and 32 partitions
  ("Parameters", "Pipeline and fixed latency"): every test on the default build
* lowest class first ("Class evaluation"): ``random``, ``swaps``, ``class_priority``
* prescale factors, 48-bit counters and snapshots ("Prescale", "Snapshots and counters"):
  ``smoke``, ``corner``, ``random``, ``swaps``, ``class_priority``, ``prescale_limits``,
  ``counter_carry``, weak
* token pool that throttles triggers ("Token pool", "Trigger decision"): ``tokens``, ``meet``,
  ``limits``, ``deadtime``, ``irq``
* action entries and command encodings ("Command word", "Register map"): every test, ``smoke``,
  ``nofire_readback``, ``meet``, ``swaps``, ``staging_latch``
* record and response FIFOs ("Trigger-type records", "Responses"): ``history``, ``resp_bound``,
  ``tokens``, ``wait_worst``
* responses in crossings without a trigger ("Responses"): ``corner``, ``deadtime``, ``irq``
* interaction windows and the record queue ("Trigger-type records", "Trigger decision"):
  ``history``, ``shadow``, ``limits``, ``deadtime``, ``irq``, ``interaction_classes``
* luminosity bins, forwarding, two tables, one swap in 1,024 crossings ("Luminosity"): ``lumi``,
  ``meet``, ``shadow``, ``lumi_scrub_read``, ``lumi_swap_scrub``, ``lumi_wide``,
  ``staging_latch``, ``wait_worst``
* link frames, CRC and no-fire word ("Link frames", "Alignment slots"): ``crc``, ``links``,
  ``irq``, ``rates``, ``veto``, ``realign``, ``rate_windows``
* alignment on the crossing ID ("Alignment slots"): ``links``, ``corner``, ``shadow``,
  ``align_window``, ``realign``, ``rule_edges``
* rate windows, hot flags and masks ("Bit masks and rate monitors"): ``rates``, ``veto``,
  ``rate_windows``, weak
* busy filter ("Busy filter"): ``busy``, ``busy_reset``, ``irq``
* minimum bias ("Minimum bias"): ``minbias``, ``corner``, ``prescale_limits``
* return arbiter ("Returns"): ``tokens``, ``token_random``, ``meet``, ``irq``,
  ``return_arbiter``, weak
* age scan and reclaim ("Age scan"): ``tokens``, ``limits``, ``age_wrap``, ``shadow``, ``irq``,
  ``rule_edges``, ``wait_worst``, unit test ``age_wrap``
* minimum gap, leaky buckets, run of four ("Trigger decision"): ``deadtime``, ``minbias``,
  ``limits``, ``irq``, every test
* input counters ("Class evaluation", "Snapshots and counters"): ``random``, ``swaps``, ``meet``,
  ``lumi``, ``class_priority``, ``blank_rows``, ``staging_latch``, ``counter_carry``, weak
* APB4 port ("Register map"): ``smoke``, ``nofire_readback``, ``swaps``, ``meet``, ``regmap``,
  ``staging_latch``, ``rule_edges``
* no APB access waits longer than 64 crossings ("Access waits"): the testbench's APB driver checks
  every access of every test against the table of that section, and ``wait_worst`` drives
  ``LUMI_BIN`` reads through the luminosity scrub and ``RECLAIM`` with the response FIFO nearly full
* token and luminosity pages refused before crossing 1024 ("Start-up access"):
  ``startup_access``
* configuration applied at a programmed crossing ("Configuration shadowing and requests"):
  ``shadow``, ``rates``, ``swaps``, ``meet``, ``far_request``, ``status_edges``,
  ``early_requests``, ``rule_edges``, ``rate_windows``
* crossing ID and event address ("Crossing ID, event address and crossing markers"): ``reset``,
  ``irq``, ``live_reads``, ``xnum_start``, ``early_requests``, ``rule_edges``, ``xnum_wrap``,
  every record
* stream ports ("Ports"): every test, ``random``, ``history``, ``resp_bound``
* clock and strobe ("Clock, crossings and phases"): every test, ``links``, ``irq``
* reset alone and in mid-traffic ("Reset"): ``reset``, ``realign``, ``xnum_start``,
  ``blank_rows``
* parameter ranges ("Parameters"): the five builds, weak

Targets, invariants and corner cases:

* fixed latency, one command per crossing ("Pipeline and fixed latency"): every slot of every
  test, through the wrap of the crossing number in ``xnum_wrap``
* response bound ("Order of events within a crossing"): every response of every test,
  ``resp_bound``, ``make formal``
* token conservation, every token free or outstanding ("Token pool"): ``long``, ``token_random``,
  the quiet points of every test, the token properties in every top-level test, ``make formal``
* frame errors detected ("Link frames"): ``crc``
* Abort and Accept only for an outstanding token ("Responses"): every test, ``token_random``,
  ``irq``
* one record for every Initiate ("Trigger-type records"): every test
* "Requests that meet": ``meet`` for every row up to the background copy, ``tokens``, ``lumi``,
  ``swaps``, and ``lumi_swap_scrub`` and ``lumi_scrub_read`` for a swap request during the scrub
* slip on one link while another drops frames ("Alignment slots"): ``links``

Error cases ("Errors"):

* bad CRC: ``crc``, ``irq``
* slip, missing frame: ``links``, ``irq``, ``rates``, ``align_window``, ``realign``
* hot or stuck bit: ``rates``, ``veto``, ``rate_windows``, weak
* busy glitch: ``busy``, ``busy_reset``, ``irq``
* bad return or response: ``tokens``, ``token_random``, ``irq``, ``return_arbiter``
* vetoed Initiate: ``deadtime``, ``limits``, ``irq``
* strobe in a wrong phase, late request: ``irq``, ``links``, ``far_request``, ``rule_edges``
* refused accesses and action entries: ``smoke``, ``regmap``, ``startup_access``,
  ``staging_latch``

The weak entries are those of the next section: the 48-bit counters, which pass 2^32 only where
``counter_carry`` moves them and never wrap, the prescale wrap, the rate-window cases that never
meet a window end, the arbitration order, and the tests that some builds leave out (see the table
in "Running").

Known weaknesses
----------------

* The acceptance rule of "Responses" (while the response FIFO holds at most 250 entries, a response
  presented in a running crossing is accepted in that crossing or the next, and a return within
  three crossings) is checked by no test. The tests check that tready is low before crossing 1024,
  that no accepted entry is lost and that every response meets its issue bound, so a block that
  held tready low for longer would pass them.
* The access-wait bounds of ``RECLAIM`` (room in the response FIFO) and of the luminosity scrub
  rest on an analysis of the RTL, on the assertions ``scrub_within_cycles`` and
  ``read_issued_in_time`` and on ``wait_worst``, not on a proof. ``wait_worst`` drives 4,095 stale
  bins with reads back to back, the most that a swap after the first can freeze, and its scrub
  must end before ``r+1024``. Its ``RECLAIM`` writes are checked against the bound of 576 cycles,
  but the test asks only for one write made with at least ``RESP_DEPTH - 8`` (248) of the 256
  entries of the response FIFO taken, so the worst case of the bound is not shown to be reached.

* The testbench checks the issued mask against the filtered busy lines but does not derive it.
  That the mask equals the entry mask less the busy partitions comes from the model.
* The ``STATUS`` busy bits are compared with the model in crossings ``s`` to ``s+3`` and from the
  bound on, but not in between, because the length of a bank copy, snapshot copy or scrub is the
  implementation's. The testbench's own ``STATUS`` checks keep one crossing of margin around a
  raise, except in ``xnum_start`` and ``status_edges``, which count cycles from the locking strobe
  and check the locked, running, pending and active-table bits in every read.
* The cycle timing of the live registers and of ``irq_o`` is compared with the model alone, and the
  model self-test derives its expected values from the same reading of the interface
  specification, section "Live registers", so a rule misread there would not be caught. The
  exceptions are ``XNUM`` and ``XID`` before crossing 0 and the ``STATUS`` bits other than the busy
  bits, which ``xnum_start`` and ``status_edges`` also check by themselves, and ``XID`` and every
  ``STATUS`` bit of crossings 0 to 3 in ``early_requests``. The phase tables by
  which ``tt_regs`` assigns each fault to its crossing are derived by hand from the source
  pipelines and guarded by the assertion ``fault_in_known_phase``.
* Only ``live_reads`` reads the live registers at random cycles, with random clears of
  ``IRQ_STATUS`` and random ``IRQ_ENABLE`` values. The other tests read them at points of their own
  sequences.
* ``NOFIRE`` and ``HOT_THRESHOLD`` only show at a rate window end, so they are taken through a swap
  in ``rates`` and ``rate_windows`` only. Each further case needs another window of 65,536
  crossings.
* The hot and stuck sticky bits are checked at two window ends in ``rates`` and two in
  ``rate_windows``. Every other fault is
  injected once per build in ``irq``.
* ``ACCEPTED[k]`` is counted from the records independently, ``RAW[k]`` only from the model (the
  testbench checks ``RAW[k] >= ACCEPTED[k]``).
* The 48-bit event counters pass 2^32 only in ``counter_carry``, where the testbench moves them
  there. That test covers the carry from bit 31 into bit 32, not the wrap at 2^48, and reaches
  into the flop array of the prescale counter RAM, so it builds only without ``TT_RAM_MACROS``.
  The block has no way to preset a counter, and we added no test mode for one.
* The 24-bit prescale counter of a class with factor 0 wraps only after 2^24 wins, at least 17
  times the crossings of ``long``, so the wrap is not simulated.
* Not every test runs on every build. The table in "Running" lists the tests of each build, and a
  test left out of a build is not run at its parameters.
* The model is told which returns the block accepted and does not predict the arbitration order,
  which the interface specification leaves free within its bound (a requesting source passed by at
  most three acceptances of the others). ``return_arbiter`` checks that bound.
* ``staging_latch`` leaves out the action-mask staging register across a configuration swap and
  after a block reset, and high-word reads on the prescale page, where every high word is zero.
* ``lumi_scrub_read`` fails when no bin read meets a running scrub. A scrub that ends by crossing
  ``s+3`` is allowed by the interface specification, so the test would fail on such a design and
  must then be changed.
* Seeds are fixed, and the random tests run on one to four seeds in ``make test``. A sweep of every
  top-level test with seeds that ``make test`` does not use (9,196 runs) was made once, on commit
  d1f7392. Its one fault, the ``STATUS`` locked bit one cycle late, was corrected in cebbbc1, and
  ``live_reads`` seed 127, which found it, is in ``make test``.
* The running and pending bits of ``STATUS`` change at phase 0, but from crossing 0 on the block
  completes no page-0 read in phases 0 and 1. ``status_edges`` in ``make test`` shows a read set up
  in phases 0 to 5 completing three cycles later and one set up in phases 6 to 8 completing in
  phase 2, on the default and small builds. The interface specification allows this, but the cycle
  of a change and the cycle after it cannot be read through the ports. ``status_edges`` reads both
  edges in phase 8 before and phase 2 after them, and a pending bit is first read four cycles after
  the write that sets it. Before crossing 0 reads complete in every cycle, and ``xnum_start`` reads
  ``XNUM``, ``XID`` and ``STATUS`` in each of them.
* Page-0 writes complete in phases 0 to 4 only, so ``rule_edges`` places the value writes before a
  raise in phase 4, not phase 8, of the crossing before it. A frame presented before crossing 0
  could only show as a tracked offset kept into the running crossings, which is what the test
  checks. ``AUTO_MASK`` clears complete in phases 1 to 4 only, so ``rate_windows`` tries phase 4 at
  one window end and phase 1 at the other.
* The wrap of the 32-bit crossing number is reached in ``xnum_wrap`` by moving the counter of
  ``tt_regs_timebase`` forward with no class enabled, so no Initiate, record or token meets the
  wrap, and ``XNUM`` is not read after the move.

* The fakeram models in ``dv/macros`` and the unreset payload and crossing-ID slots of
  ``tt_link_channel`` start with one random value per array in Verilator, so a single word left out
  of an initialisation pass is caught only when its own start value shows. A luminosity bin whose
  epoch bit differs from its table's reads as zero, so a bin left out of the clearing pass is missed
  on about half the initial-state seeds. With bin 0 of both tables left out (on an earlier commit, a
  deliberate test bug on a copy), ``lumi`` on the small build passed on the seed that ``make test``
  gives it.
* At gate level (``make gate``, "Synthesis and timing", section "Flow") the hot and stuck bits of
  ``IRQ_STATUS`` are checked only while clear, because only ``rates`` and ``rate_windows`` raise
  them and ``make gate`` runs neither. Its Verilator runs use behavioural models of the two flop
  cells in place of the flow's, which ``gate-cells`` checks against the flow's models in Icarus.
* The ``deep`` task of ``make formal-faults`` covers one fixed schedule that fills the response
  FIFO, and it is not run on the unchanged design. The ``prove`` task proves the same properties
  on every reachable state.
