Unit boundaries
===============

The block is split into eight units around a fixed crossing pipeline. This note gives what
passes between them and in which phase, so each unit can be built and reviewed alone. The port
behaviour is in the interface specification, and its section "Order of events within a crossing"
is what the phases below implement. "Crossing ``q``" is a port crossing and "phase ``p``" the
cycle with ``phase == p`` in it.

Timebase
--------

``tt_regs`` drives ``phase_o`` and ``marker_o`` from registers. Once locked, ``phase_o`` is 0 in
the cycle of the expected strobe. ``marker_o`` loads at the start of phase 0 of crossing ``q`` and
holds the stage-A marker of crossing ``q`` for nine cycles. ``marker_o.valid`` is low until
crossing 0 and ``marker_o.run`` is high from crossing 1024 on. ``marker_o.xid_jump`` is set when
the aligned ID is not the previous one plus one.

A unit with wide fan-out keeps its own registered copy of the phase, stepped in parallel with
``phase_o``, rather than decoding ``phase_o`` in many places.

``cfg_o`` carries the shadow configuration. It does not change from the raise of a swap at ``s`` until
crossing ``s+4`` or the fall of ``swap_busy_i``, whichever is later, so every unit copies the same values
when the swap flag reaches its stage.

Pipeline signals
----------------

=========================  ===========  ========================================  ====================================
Signal                     From, to     Loads                                     Holds
=========================  ===========  ========================================  ====================================
``aligned_o``              link, class  start of phase 0, crossing ``m+1``        aligned crossing ``m``, 9 cycles
``class_res_o``            class, C1    start of phase 2, crossing ``m+2``        aligned crossing ``m``, 9 cycles
``pass_o``                 prescale     phases 5 to 8 of crossing ``m+2``         winner of ``m`` passed
``decision_o``             cmd, C2      start of phase 0, crossing ``m+3``        decision of slot ``m+4``, 9 cycles
``issue_token_o``          token        start of phase 1, crossing ``m+3``        token of that decision (0 if none)
``token_avail_o``          token, cmd   valid in phase 7                          step 6 of the Order of events
``hist_full_o``            history      valid in phase 7                          credit used up, step 6
=========================  ===========  ========================================  ====================================

``tt_aligned_t`` is the C0 register itself. ``tt_class`` evaluates from it during phases 1 to 8
of crossing ``m+1``.

The C1 work of crossing ``q`` is: prescale read from phase 2, ``pass_o`` by phase 5, the decision
in phase 7 or 8, and ``decision_o`` registered at the next phase 0. ``tt_prescale`` writes its row
back once ``decision_o`` is known, in phases 0 and 1 of the next crossing, before its next read
in phase 2.

Token and response handshakes
-----------------------------

All of these refer to crossing ``q``.

=====================  ============  =============================================================
Signal                 Phase         Meaning
=====================  ============  =============================================================
``resp_check_o``       0 to 8        response accepted in ``q-1`` with a legal command (valid low
                                     if none); ``tt_cmd`` counts bad commands itself
``resp_check_ok_i``    3 to 8        the response is valid (step 2)
``resp_fifo_empty_o``  3 to 6        FIFO holds no entry after step 2, before step 4
``marker_push_o``      3 and 5       one-cycle pulse, append a marker for the token (step 3)
``release_o``          6             one-cycle pulse, a marker was retired at the head (step 4)
``resp_fifo_room_o``   every cycle   at least six FIFO entries are free, counting what is accepted
                                     and not yet appended; gates every return and response tready
=====================  ============  =============================================================

``tt_token`` tracks a marker it pushed for the first return of the crossing, so the second return
of the same crossing sees a non-empty FIFO. ``tt_cmd`` retires the head marker or pops the head
response after phase 6, so the step order holds.

Token state RAM schedule
------------------------

The per-token state RAM is single-port and runs this schedule every crossing. A write and a
later read of the same row in one crossing see each other, which gives the outcomes in the
interface specification, section "Requests that meet".

=====  =======================================
Phase  Access
=====  =======================================
0      issue write (step 1)
1      response check read (step 2)
2      first return read (step 3)
3      first return write
4      second return read
5      second return write
6      release write (step 4)
7      age scan read (step 5)
8      age scan write, when marked stale
=====  =======================================

The free-list RAM takes the pop of the issue, up to three pushes (first return, second return,
release, in that order) and the head prefetch, in phases that ``tt_token`` chooses.

Register bus
------------

``tt_regs`` decodes pages. Page 0 is its own. Pages 1 to 7 go to the link, class, prescale,
token, command, history and luminosity units, and pages 8 to 15 to the luminosity unit. A request
holds ``valid`` until the unit answers with a one-cycle ``ready``, with ``err`` for an unmapped
address or a refused value. A unit may hold its answer while a background copy runs or while it
initialises, and answers every request within the waits of the interface specification, section
"Access waits". ``tt_regs`` refuses the token and luminosity pages itself until crossing 1024, so
those units never see a request while they initialise.

Swaps, snapshots and busy signals
---------------------------------

Each unit applies a flag when the flagged crossing's marker reaches its stage: ``tt_link_rx`` in
A, ``tt_class`` and ``tt_lumi`` in C0, ``tt_prescale`` and ``tt_cmd`` in C1, ``tt_history`` and
``tt_token`` in C2 (port crossing ``s+3``). Snapshots of port-event counters (returns, responses,
Aborts and Accepts, records) are taken at the start of port crossing ``s+3``, and those of
``tt_regs`` (timing faults, late requests) at phase 0 of crossing ``s``. The table in the interface
specification, section "Snapshots and counters", gives the boundary of every counter.

``tt_class`` keeps its lane tables and its busy-glitch counters in RAM macros at every size
(``tt_ram_sp`` with ``FORCE_MACROS``), so the unit fits a layout run at the reduced size. When
there are few class rows (``N_CLASSES / 8``), lanes share a RAM, as far as the reads of a crossing
fit into phases 1 to 8:

=========  ===========  =========  ===============
Classes    Class rows   Lane RAMs  Lanes per RAM
=========  ===========  =========  ===============
16         2            2          4
24 and 32  3 and 4      4          2
40 to 64   5 to 8       8          1
=========  ===========  =========  ===============

Each lane RAM reads one row of one of its lanes per phase from phase 1 on, taking the lanes of a
row in turn. A row of eight classes is evaluated once all its lanes are read, so the last row
of a crossing is read in phase 8 or earlier. A lane row is ``2 * WORD_BITS + 33`` bits, which
takes one ``fakeram7_64x256`` up to 6 channels, two up to 14 and three above. A row that was never
written is marked blank in a flag per class instead of being cleared in the RAM. The lanes wait
``2 * N_CLASSES / 8`` cycles after reset before ``init_done_o`` may rise, as a clear pass over one
lane would.

The 32 glitch counters sit in one RAM of four rows of eight counters, each row with a live bank
and a snapshot bank. A row is read from its live bank in phase ``2r+1`` and written back in
phase ``2r+2``. In a crossing with a snapshot the new counts go to the other bank, which becomes
live, so the old live bank is the copy. Only the live banks are cleared after reset, and a
snapshot bank reads as zero until the first snapshot of its row. A ``GLITCHES`` read takes the
RAM in phase 0.

``tt_class`` keeps an active-bank bit and a dirty bit per class row. A row commit writes the
inactive bank and marks the row dirty, and a swap flips the dirty rows, so the class table needs
no copy after a swap and its ``swap_busy_o`` stays low. ``tt_cmd`` copies its action table.
``swap_busy_o`` is high while a bank copy after a swap runs, ``snap_busy_o`` while a snapshot
copy runs, and ``lumi_busy_o`` while the luminosity scrub runs. ``init_done_o`` rises once a unit
has initialised its RAMs, and it must be high before crossing 1024.

Fault events
------------

Each unit drives ``fault_o`` with one-cycle pulses of the events it counts. ``tattler_tcu`` ORs
them, and ``tt_regs_irq`` inside ``tt_regs`` keeps the sticky bits, the timing and
late-request counters, and drives ``irq_o``.

Every source sends its pulse a fixed number of cycles after the event, so the phase in which a
pulse is registered in ``tt_regs_irq`` tells whether the event was handled in the current port
crossing or in the one before. ``tt_regs_irq`` keeps a table of these phases per fault bit, collects the events
of crossing ``q`` over ``q`` and ``q+1``, and sets them together at the end of ``q+1``. A pulse in
a phase outside its table fails the assertion ``fault_in_known_phase``, so a change to the latency
of a source must come with a change to the table.

=========================  ==================================  ==============================
Fault                      Phases of the handling crossing     Phases of the next crossing
=========================  ==================================  ==============================
timing                     3 to 8                              0, 1
late request               3 to 7
CRC error, slip            5 to 8                              0 to 4
missing frame              6
hot, stuck bit                                                 0
busy glitch                                                    2
unknown, duplicate return  5, 7
invalid response           6
stale token                                                    1
the three vetoes                                               1
=========================  ==================================  ==============================

The live counts read through the register bus (free and allocated tokens, response FIFO and
history queue occupancy) come from copies loaded at the end of each crossing, so a read returns
the state after the previous crossing in every phase.
