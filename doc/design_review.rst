Design review
=============

We worked concrete cases through the planned design against the requirements and recorded every
fault that a case could show. R1 to R11 and S1 to S3 are faults of the plan. S4 to S7 were found
in the RTL, S4 and S5 by an analysis of the longest APB waits, S6 by a reading of the command slot
and S7 by a test of the rate window ends, and the fixes of S4 and S5 changed the specification.
S8 was found in the RTL, and S9 and S10 in the layout constraints and the layout check. The table
gives each fault, its fix and the test or run that covers it.

Faults and fixes
----------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Level-1 sends Abort for token T and returns T at once while responses are queued. The
       return frees T before the Abort reaches the head, so the Abort is lost, or issued for a
       free token, or for T reissued to a new event.
     - high
     - A valid return marks T returned and keeps it allocated. When the response FIFO holds any
       entry, a release marker goes through the FIFO and T is freed when it reaches the head.
       Responses are checked once, on acceptance.
     - ``tokens`` (Abort then return behind 40 queued entries), ``make model``, SVA
       ``marker_of_outstanding``, ``release_of_marker`` and ``issue_of_free_token`` bound into
       ``tt_token``
   * - R2
     - A response accepted late in crossing a, with the FIFO empty, can leave at a+5 or a+6,
       because the slots already decided and the run-of-four rule allow Initiates there.
     - high
     - Deadtime forbids three Initiates in a row while a response waits. With S3, a response
       accepted in crossing a is eligible for slot a+2, and the bound is slot a+4+3k.
     - ``resp_bound`` (saturating triggers, bound checked for every response), ``make model``
   * - R3
     - A luminosity bin not hit during one active interval reads back the sum from two
       activations earlier, because its one-bit epoch matches again.
     - high
     - A background scrub rewrites the stale bins of the frozen table as zero in the table's
       epoch. The scrub ends within 1024 crossings of its swap, and the next luminosity swap is
       raised no earlier than that (see S4).
     - ``lumi`` (a bin idle for an interval, then three swaps), ``lumi_swap_scrub``, SVA
       ``scrub_done_at_lumi_limit`` and ``scrub_within_cycles``
   * - R4
     - A veto bit (one a class requires to be zero) goes hot and is auto-masked to zero, and the
       class then fires whenever the veto was set.
     - high
     - Masked bits travel as a vector beside the word. A class that reads a masked bit cannot
       fire, nor count as an input or an interaction.
     - ``veto`` (a veto bit that goes hot with auto-mask, one masked by software and one stuck
       at zero, after which the class never fires)
   * - R5
     - After a reset of the block alone, the local crossing ID restarts and every channel slips
       for ever. A positional FIFO also never re-absorbs a one-crossing slip.
     - high
     - The crossing-ID counter is loaded at a programmed crossing. Slots are addressed by
       crossing ID and preloaded with placeholders, and an arrival-offset change counts one slip.
     - ``realign`` (links numbered by their own counter through resets of the block, realigned by
       a crossing-ID load, and a one-crossing move either way after it), ``links`` (slips of one
       crossing either way). ``reset`` runs resets in mid-traffic and crossing-ID loads with links
       that follow the block, so it cannot show the slip.
   * - R6
     - A second swap requested during the class-bank copy activates a bank that is half old and
       half new.
     - medium
     - Writes that request a swap, and table writes, wait while the previous swap's bank copy
       runs. In the RTL only the action table copies its bank, and the class table flips the rows
       written since the last swap.
     - ``swaps`` (five pairs of swaps as close as software can request them, with class banks
       that differ)
   * - R7
     - Luminosity forwarding that matches only consecutive crossings and only the bin loses an
       update for the pattern b, c, b and adds the old table's sum into the new one across a
       swap.
     - medium
     - Forward from the add and the write-back stages, matching table and bin.
     - ``lumi`` (b, c, b; b, b, b; one bin across a swap)
   * - R8
     - A response burst at one beat per cycle writes the single-port response RAM every cycle,
       so the head cannot be read and the bound is missed.
     - medium
     - At most one response is accepted per crossing, which leaves the other cycles of the
       crossing to the head reads.
     - ``resp_bound`` (full-rate response burst)
   * - R9
     - Even at 4 channels, 16 classes and 256 tokens the block stays near 60,000 to 70,000
       cells, because the busy logic, luminosity, response FIFO and queue do not shrink.
     - medium
     - ``make pnr`` runs unit by unit at reduced sizes from one configuration and SDC, and
       ``make synth`` covers the whole block.
     - ``make synth`` (cells per unit at both sizes), ``make pnr`` (unit layouts at the reduced
       size, see below)
   * - R10
     - The listed record fields add up to 137 bits against a one-beat 128-bit record.
     - low
     - The record carries the DAQ command and the issued mask, not the whole action word,
       because its trigger command is always Initiate.
     - every record compared whole with the model, and its token, crossing ID, DAQ command and
       mask with its Initiate, in all top-level tests
   * - R11
     - A future window of two crossings cannot close on entry, because the interaction flag of
       crossing t+2 is final only a crossing later.
     - low
     - A record closes once the interaction count through t+F is final.
     - ``history`` (windows 0, 1, 2, 3 and 2,047)
   * - S1
     - A crossing-ID load (or a lower alignment latency) leaves frames of old IDs in slots that
       the new aligned IDs read, and no ID is checked on reading, so an old frame fires a class.
     - high
     - When the aligned ID is not the previous one plus one, every slot of every channel reads as
       a placeholder and every tracked offset is dropped.
     - ``corner`` (old frames after a crossing-ID load), ``tt_link_rx`` unit test ``flush``
   * - S2
     - With an equality compare, lowering a prescale or minimum-bias factor below the running
       count silences the class until the 24-bit counter wraps, which takes up to 2^24 wins of
       the class, or up to 2^24 crossings (0.42 s) for minimum bias.
     - medium
     - Both prescalers fire and clear when the stepped count is greater than or equal to the
       factor. Factor zero still disables.
     - ``corner`` (factors lowered below the count)
   * - S3
     - A response accepted in crossing a into an empty FIFO, eligible only for slot a+3, misses
       the bound when slot a+2 has no Initiate and slots a+3 and a+4 carry Initiates.
     - medium
     - A response accepted in crossing a is checked and staged in crossing a+1 and can take slot
       a+2.
     - ``corner`` (response into an empty FIFO), ``make model``
   * - S4
     - A ``LUMI_SWAP_AT`` write issued while the scrub runs holds ``pready_o`` low for about
       8,200 cycles, which stalls the processor and trips the bus time-outs of an interconnect.
       Accesses to the token and luminosity pages also wait through the start-up interval.
     - medium
     - The write completes at once, and the next luminosity swap is raised no earlier than 1024
       crossings after the previous one. Until crossing 1024 the token and luminosity pages are
       refused with ``pslverr_o``. The interface specification gives the longest wait of every
       kind of access, at most 64 crossings.
     - ``lumi_swap_scrub``, ``startup_access``, the wait of every access in every test checked
       against its kind's bound
   * - S5
     - A ``LUMI_BIN`` read during a scrub over current bins waits up to 4,103 cycles, and
       back-to-back reads stretch a scrub of stale bins to crossing ``r+1028``. A swap raised
       before the scrub ends brings stale sums back (R3).
     - high
     - A read takes any cycle without a scrub write, at most one every 16 cycles while the scrub
       runs, so a read waits at most 26 cycles and the scrub ends by ``r+975``.
     - ``lumi_swap_scrub``, ``lumi_scrub_read``, ``wait_worst`` (stale bins read back to back, with
       one polarization per interval so that all but one bin go stale, which the test prints and
       does not check), SVA ``read_issued_in_time``, ``scrub_within_cycles`` and
       ``scrub_done_at_lumi_limit``
   * - S6
     - After the wrap of the 32-bit crossing number, every 2^32 crossings (107 s), ``cmd_valid_o``
       stays low for three slots while the decisions go on, so an Initiate in them pops a token
       and sends a record with no command on the port.
     - high
     - The command slot is counted while the run bit of the crossing marker is set, which holds
       from crossing 1024 until reset, as well as from crossing 3 on.
     - ``xnum_wrap`` (the crossing-number counter moved forward so that it wraps at crossing
       65,536), SVA ``cmd_every_crossing`` and ``command_every_crossing``
   * - S7
     - An ``AUTO_MASK`` clear completed in the crossing of a rate window end is lost when that
       window end sets the bit, because the window end reaches the mask register in phase 7 and the
       clear completes in phases 1 to 4. The bit stays masked, so a class that reads it cannot fire.
     - medium
     - The clears of a crossing are kept until its end and taken out of the masks that a window
       end sets in it.
     - ``rate_windows`` (clears completed in the crossing before a window end, in it and after it)
   * - S8
     - ``EVT_RESET_VALUE``, ``XID_LOAD_VALUE``, ``PTR_RESET_AT = 0``, ``XID_LOAD_AT = 0``,
       ``LUMI_SWAP_AT = 0`` and ``SWAP_AT = 0`` written before the locking strobe. The distance
       of a request was taken against the next crossing number, which reads 0 until crossing 0
       starts, so all four requests were raised at crossing 0 instead of crossing 1, and the
       crossing ID and event address stayed one crossing ahead for the whole run. Tattler-CALO
       counts the same writes correctly, so the event addresses of the two blocks differed by one.
     - high
     - The distance and the crossing of a late request are taken from a base crossing that reads 1
       until crossing 0 starts and the number of the next crossing from then on.
     - ``early_requests`` of both blocks (late values 0 and 0xFFFFFFFF and the value 1, and 2 in
       Tattler-TCU, written before the locking strobe, and in Tattler-TCU a ``PTR_RESET_AT``
       written between it and crossing 0 on one seed), SVA ``request_base`` and
       ``no_raise_at_crossing_0`` in ``tt_regs_timebase``
   * - S9
     - Two units joined at a port. The constraints gave every output a minimum output delay of
       +50 ps, which relaxes the output's hold check, so an output could change 30 ps before the
       capture edge, while the input beyond it assumed that its driver holds for 50 ps. Neither
       unit's layout enforced what the other assumed, and no layout of the whole block times the
       boundary.
     - medium
     - The minimum output delay is -50 ps, so every output holds its old value for 50 ps plus the
       hold uncertainty, which covers the 50 ps that every input assumes. Both interface
       specifications state the port budgets in section "Ports".
     - ``make pnr`` of the eight units with these constraints ("Synthesis and timing", section
       "Layout results")
   * - S10
     - A unit with hold slack -3 ps at WC and +15 ps at BC would have passed. The layout check
       failed only on setup at WC and hold at BC, and its cross-check with the flow took the worst
       slack over both corners.
     - medium
     - ``syn/report_pnr.py`` fails on a negative setup or hold slack at either corner and prints
       all four.
     - ``make pnr`` of the eight units, whose four slacks are in "Synthesis and timing", section
       "Layout results"


Runs
----

Every test named in the table is part of ``make test``, the ``tt_link_rx`` unit test ``flush``
included, and all of them passed in ``.ci/run`` on commit 3cc039a ("Verification", section
"Results"). The SVA properties named in the table are written in the RTL, or bound in for those
of R1, which also run in every ``tt_token`` unit test. They are active in every top-level test
except for a few crossings in which ``xnum_wrap`` and ``counter_carry`` turn them off to move a
counter, well away from the cases the rows name. ``make model`` found no error and
``make model-faults`` showed each of its three weakened copies failing on commit 9bda43b
("Protocol model", section "Sizes and results").

R9 is covered by its fix, not by its estimate. The block at the reduced size (129,979 cells in
``make synth TT_SIZE=reduced`` on commit 2fa5e24) is about twice the estimate in the failing case,
which is why ``make pnr`` lays out the units one by one ("Synthesis and timing", sections "Cells
and timing at the reduced size" and "Layout results").

Tattler-CALO
------------

The plan of Tattler-CALO had the same treatment before its RTL was written. C1 to C5 are faults
of that plan. Each fix is part of "Tattler-CALO interface specification", or of "Tattler-CALO unit
boundaries" where it is internal to the units (the write phases of C1 and the write watch of C2).
Every test named in these rows passed in ``.ci/run`` on commit 3cc039a ("Tattler-CALO
verification", section "Results").

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The slot RAM write of a link is scheduled after its aligned read. A frame that arrives on
       time at phase 6 of crossing n-1 waits for its write cycle, the read at phase 0 of n finds
       a placeholder (counted missing, zero energy), and the frame is then written into the slot
       already read and reappears 16 crossings later as crossing x+16 with the link valid.
     - high
     - Every frame presented in crossing c is written into its slot RAM in phases 0 to 3 of
       crossing c+1, before the aligned reads of phases 4 to 7, and its window check and slot
       flag are decided for its arrival crossing. The aligned read therefore always finds an
       on-time frame in the RAM, and the plan's read from the input register is not needed.
     - ``phases`` (frames at every phase, steady and jittered, against the model)
   * - C2
     - Crossing j+256 writes its towers into slot 100 at stage L and its header only at stage O,
       three crossings later. A request for E = 100 in between matches the old header and reads
       the new towers, and ends OK. After reset, NOT_HELD rests on a header RAM never written.
     - high
     - The header is marked with the new E and not complete at stage L before the first column
       write and completed at stage O, the ring watches its own writes from the header read on,
       and the header RAM is cleared after reset.
     - ``readout_age`` (every slot age from RING_DEPTH-10 to RING_DEPTH+4, requests right after
       reset and for crossings still in the pipeline). The clear of the header RAM after reset is
       exercised by no test ("Tattler-CALO verification", section "Known weaknesses").
   * - C3
     - With one read slot per crossing a 36-beat record takes eight crossings, so a queue of
       requests outlives the ring, and with Tattler-TCU's future window of 300 every request is
       NOT_HELD.
     - high
     - Eight column RAMs with eight free cycles each, the whole record read within one crossing
       into a record buffer, 256-bit beats, and the reach given exactly in the specification
       with its consequence for the future window.
     - ``readout_rate`` (one request per crossing sustained, with random and long backpressure,
       and at the edge of the reach)
   * - C4
     - Lowering D from 6 to 2 at crossing s makes crossings s-4 to s-1 and s to s+3 due in the
       same crossings on one link, so four crossings are lost while the plan promised a latency of
       4+D for every frame.
     - low
     - A fall of n drops and counts the n oldest crossings, a rise of n inserts n crossings
       without a frame, and every frame sent has the latency 4+D of the D in force when it
       leaves.
     - ``delay`` (D raised and lowered at swaps against the model, latency measured on every
       frame)
   * - C5
     - The largest tower Et is computed but appears in no trigger word and no record.
     - low
     - The largest tower Et goes into word 0 beside the high-tower and total-Et flags. Its
       position is dropped.
     - ``smoke`` and ``random_energy`` (word 0 compared with the model in every crossing)
