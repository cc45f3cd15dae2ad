Tattler-TCU interface specification
===================================

Tattler-TCU aligns 16 trigger input channels, takes 32 partition busy lines, evaluates 64
trigger classes and a minimum-bias generator, and issues one 64-bit command word every bunch
crossing, exactly three crossings after the crossing's aligned input. It hands out event tokens
from a pool of 4,096, takes Abort and Accept responses from Level-1 and Level-2, takes tokens back
from Level-1, Level-2 and DAQ, and sends one trigger-type record for every Initiate. The structure
follows the Level-0 trigger control unit of "Trigger Level 0 Architecture: TCU and DSM Boards"
(section 3), with the command encodings of its table 1.

This document is the contract for the RTL, the C reference model and the tests. Where the RTL
and this document disagree, this document decides which one is fixed.

Parameters
----------

The parameters live in ``tt_pkg`` and can be overridden at compile time with the macros named
below. The shipped build is the default.

================  ==============  =======  ================================================
Parameter         Macro           Default  Range
================  ==============  =======  ================================================
``N_CHANNELS``    TT_N_CHANNELS   16       4 to 16
``N_CLASSES``     TT_N_CLASSES    64       16 to 64, a multiple of 8
``N_TOKENS``      TT_N_TOKENS     4096     256 to 4096, a power of two
``ALIGN_DEPTH``   TT_ALIGN_DEPTH  32       4 to 32
================  ==============  =======  ================================================

A value outside its range stops elaboration of ``tattler_tcu`` with ``$fatal`` (slang, Yosys and
Verilator lint). Command-word and record fields keep their full widths at every size. Channel and class bits
beyond the build's count read as zero.

Ports
-----

Every port is synchronous to ``clk_i`` except ``rst_ni``, which can be asserted at any time.
Its release must meet the input budgets below, as from a reset synchronizer clocked by
``clk_i``, because the recovery and removal checks of the block's registers assume them.

==========================  ===  ==================  ==================================================
Port                        Dir  Width               Description
==========================  ===  ==================  ==================================================
``clk_i``                   in   1                   360 MHz clock
``rst_ni``                  in   1                   asynchronous active-low reset of the whole block
``bc_strobe_i``             in   1                   bunch-crossing strobe, high one cycle in nine
``link_valid_i``            in   N_CHANNELS          frame strobe per channel
``link_frame_i``            in   N_CHANNELS x 44     frame per channel (see Link frames)
``busy_i``                  in   32                  partition busy lines, high is busy
``lumi_i``                  in   16                  luminosity of the crossing, sampled at phase 0
``polarization_i``          in   4                   polarization bits, sampled at phase 0
``psel_i`` ... ``pprot_i``  in                       APB4 requester signals, 16-bit ``paddr_i``
``prdata_o``                out  32                  APB4 read data
``pready_o``                out  1                   APB4 ready
``pslverr_o``               out  1                   APB4 error
``m_axis_tt_tvalid_o``      out  1                   record stream valid
``m_axis_tt_tready_i``      in   1                   record stream ready
``m_axis_tt_tdata_o``       out  128                 one record per beat
``m_axis_tt_tlast_o``       out  1                   always high with tvalid
``s_axis_resp_tvalid_i``    in   1                   response stream valid
``s_axis_resp_tready_o``    out  1                   response stream ready
``s_axis_resp_tdata_i``     in   64                  response
``s_axis_ret_l1_*``         mix  tvalid, tready, 32  token returns from Level-1
``s_axis_ret_l2_*``         mix  tvalid, tready, 32  token returns from Level-2
``s_axis_ret_daq_*``        mix  tvalid, tready, 32  token returns from DAQ
``cmd_valid_o``             out  1                   high at phase 0 from crossing 4 on
``cmd_word_o``              out  64                  command word, valid with ``cmd_valid_o``
``irq_o``                   out  1                   level interrupt
==========================  ===  ==================  ==================================================

The APB requester signals are ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[15:0]``,
``pwdata_i[31:0]``, ``pstrb_i[3:0]`` and ``pprot_i[2:0]``. ``pprot_i`` is ignored.

The timing of the ports rests on the budgets below, which the logic that drives and takes them
outside the block must meet. Every figure counts from the clock edge as it reaches the
register beyond the port, which hangs on the same clock tree as the block's own registers.

=========  ===================================================  ======================================
Budget     Inputs (every one but ``clk_i``)                     Outputs
=========  ===================================================  ======================================
delay      driven from a register clocked by ``clk_i`` through  reach the register beyond through at
           at most 800 ps of logic after its clock edge         most 800 ps of logic before its next
                                                                clock edge
hold       old value held for at least 50 ps after that edge    old value held by the block for at
                                                                least 50 ps after the clock edge
drive      as by a ``BUFx2_ASAP7_75t_R`` cell                   into a load of at most 4 fF
=========  ===================================================  ======================================

An output is therefore valid no later than 1,928 ps after the clock edge, which is the 2,778 ps
period less the output delay budget and the 50 ps setup uncertainty.

Clock, crossings and phases
---------------------------

A crossing is nine cycles. The first ``bc_strobe_i`` after reset locks the phase counter. The
cycle of that strobe is not part of any crossing. Crossing 0 starts nine cycles later, and every
crossing's first cycle (phase 0) coincides with the expected strobe. From then on the counter
flywheels. A strobe in any other phase is counted as a timing fault and ignored, and a missing
strobe changes nothing.

We number port crossings from 0 after reset with the crossing number ``q``. In this document ``q``
counts on without wrapping. ``XNUM`` shows its low 32 bits, and request registers are compared with
those bits (see Configuration shadowing and requests). Crossing ``q`` is the nine cycles from its
phase-0 cycle to the cycle before the next phase 0. An input event is said to happen in crossing
``q`` when its cycle lies in crossing ``q``. A stream transfer happens in the cycle where tvalid and
tready are both high. An APB access happens in the cycle where ``psel_i``, ``penable_i`` and
``pready_o`` are all high.

Crossings 0 to 1023 after a reset are the start-up interval (``INIT_XINGS`` is 1024). During it
the units initialise their RAMs, every stream input holds tready low, no Initiate is decided, and
no counter, rate monitor, luminosity bin or minimum-bias counter moves. Every later crossing is a
running crossing. The start-up interval happens once after each reset, and the wrap of ``XNUM``
from 2^32-1 to 0 does not start it again. Processing of crossing ``m`` means the aligned crossing
``m``, so the rule applies to its stages wherever they run.

Pipeline and fixed latency
--------------------------

Every crossing passes through five stages, each one crossing long. Nothing in them can stall.

=====  ==============  ===========================================================================
Stage  Port crossing   Work on aligned crossing ``m``
=====  ==============  ===========================================================================
A      ``m``           read the aligned slot of every channel
C0     ``m+1``         register the aligned word, filtered busy and luminosity, evaluate classes
C1     ``m+2``         prescale, action table, trigger decision for slot ``m+4``
C2     ``m+3``         token pop, response slot, record into the history queue, command built
C3     ``m+4``         ``cmd_word_o`` driven at phase 0
=====  ==============  ===========================================================================

"Aligned input" of crossing ``m`` is the phase-0 cycle of port crossing ``m+1``, where C0
registers its aligned word. Its command word leaves at phase 0 of port crossing ``m+4``, exactly
27 cycles later, whatever the load or error mix. We call the command word of port crossing ``n``
slot ``n``. Slot ``n`` belongs to aligned crossing ``n-4`` and its crossing-ID field is that
crossing's aligned ID, for every command kind.

``cmd_valid_o`` is high in the phase-0 cycle of every crossing with ``q >= 4`` and low in every
other cycle. Slots of aligned crossings in the start-up interval carry Ignore.

Crossing ID, event address and crossing markers
-----------------------------------------------

The local crossing ID ``L`` is a 12-bit counter that steps by one every crossing. ``L`` of
crossing 0 is 0 after reset. A crossing-ID load sets ``L`` of its requested crossing to
``XID_LOAD_VALUE``.

The aligned crossing ID of crossing ``m`` is ``A(m) = L(m) - ALIGN_LATENCY`` modulo 4096, with the
alignment latency active for crossing ``m``.

The event address ``E`` is a 16-bit counter that steps by one every crossing. After reset,
``E`` of crossing 0 is the reset value of ``EVT_RESET_VALUE`` (0). A pointer reset sets ``E`` of
its requested crossing to ``EVT_RESET_VALUE``. A record carries ``E`` of its aligned crossing.

Each crossing carries a marker through the stages: its crossing number, ``A(m)``, ``E(m)``, and
the configuration-swap, snapshot and luminosity-swap flags. A unit applies a flag when the flagged
crossing reaches its own stage, so a swap or snapshot at crossing ``s`` divides the crossings at
``s`` in every unit.

Link frames
-----------

Each channel carries a 44-bit frame with a one-cycle ``link_valid_i`` strobe, at any phase and at
most one per cycle.

=======  =====================================================================================
Bits     Field
=======  =====================================================================================
43:28    payload
27:16    crossing ID of the payload
15:0     CRC-16, polynomial x^16+x^12+x^5+1 (0x1021), initial value 0xFFFF, no final inversion,
         over the 28 bits 43:16, most significant bit first
=======  =====================================================================================

A frame whose CRC does not match is discarded and counted as a CRC error. Its crossing ID is not
trusted, so it touches no slot and no offset. A frame presented before crossing 0 is ignored.

Alignment slots
---------------

Each channel has ``ALIGN_DEPTH`` slots, used as a ring. The slot read in crossing ``m`` holds the
frame for the aligned ID ``A(m)``. Every slot starts as a placeholder.

In stage A of crossing ``m`` the slot of ``A(m)`` is read for every channel and refilled with a
placeholder. The read sees every frame presented in crossings before ``m``.

A good frame presented in crossing ``c`` with crossing ID ``x`` has the distance
``d = (x - A(c)) mod 4096``. The window of unread IDs is ``1 <= d <= ALIGN_DEPTH``:

* inside the window and its slot a placeholder: the payload is written into the slot read in
  crossing ``c+d``;
* inside the window and its slot already written: a slip, and the second frame is discarded;
* outside the window: a slip, and the frame is discarded.

The slot of a frame is therefore fixed by its distance from the aligned ID and not by the ID
alone, so any depth from 4 to 32 works across the wrap of the 12-bit ID.

Each channel also tracks its arrival offset ``L(c) - x`` (modulo 4096) of the last good frame. A
good frame whose offset differs from the tracked one counts a slip, and its offset becomes the
tracked one. A frame counts at most one slip. A frame inside the window is written whatever its
offset, so a link that moves by one crossing inside the window is counted once and re-absorbed.

When ``A(m)`` is not ``A(m-1)+1``, whatever the cause (a crossing-ID load or a change of the
alignment latency can make it so), the read of crossing ``m`` finds every slot of every channel a
placeholder: frames presented before crossing ``m`` are dropped without being counted, and every
tracked offset is forgotten. The first good frame after that sets the offset without a slip.

A slot read as a placeholder is a missing frame. The channel is then invalid for the crossing,
its payload is replaced by its ``NOFIRE`` word, and its bit in the channel-valid vector is
cleared. Missing frames are counted per channel.

Bit masks and rate monitors
---------------------------

The aligned word is ``N_CHANNELS`` x 16 bits, channel ``c`` in bits ``16c+15`` to ``16c``. A bit is
masked when its software mask bit or its automatic mask bit is set. A masked bit reads as zero in
the aligned word and is set in the masked-bit vector that goes with the word. Mask changes written
in crossing ``c`` take effect for aligned crossing ``c+1``.

The rate monitors count, for every bit, the ones of the aligned word after no-fire substitution
and before masking, over windows of 65,536 running crossings. Window ``k`` is aligned crossings
``1024 + 65536k`` to ``1024 + 65536k + 65535``. At the end of a window, with ``n`` the count:

* ``n > HOT_THRESHOLD`` sets the bit's hot flag;
* ``n = 65536`` sets its stuck-at-one flag, and ``n = 0`` its stuck-at-zero flag.

A window end uses the ``HOT_THRESHOLD`` and ``LINK_CTRL`` active for the window's last crossing.
The hot, stuck-at-one and stuck-at-zero flag vectors are replaced at every window end. Reads of
the flags and of the automatic masks in the crossing of a window end and the one after may return
the old or the new values. When ``AUTO_MASK_EN`` is set, a bit flagged hot gets its automatic mask
bit, and when ``STUCK0_MASK_EN`` is set, so does a bit flagged stuck at zero. Automatic masks
apply from the first crossing of the next window and stay until software clears them. A clear
completed in the crossing of a window end or later removes the bit, also when that window end
sets it. A flag is newly set when it is set at a window end and was clear after the previous
window end. Each newly set flag counts one event of its kind for its channel and raises the
matching sticky status bit, so a bit that is newly hot and newly stuck at one counts in both
``HOT_EVENTS`` and ``STUCK_EVENTS``.

Class evaluation
----------------

Each class has a 256-bit mask, a 256-bit value, a 32-bit required-idle mask and an enable bit.
Class ``k`` matches crossing ``m`` when ``(word XOR value) AND mask`` is zero over the aligned
word. It reads channel ``c`` when any of its mask bits of channel ``c`` is set, and it reads a
masked bit when its mask and the masked-bit vector share a bit.

=========================  =========================================================================
Term                       Condition
=========================  =========================================================================
clean match                matches, every channel it reads is valid, and it reads no masked bit
can fire                   clean match, enabled, and no partition of its required-idle mask busy
=========================  =========================================================================

The winner (the crossing's trigger word) is the lowest-numbered class that can fire. The
per-class input counters count clean matches of running crossings. The interaction flag of the
crossing is set when any class of ``INTERACTION_MASK`` has a clean match. Mask bits beyond the
build's word width are ignored.

A class with an empty mask, as every class has after reset, reads no channel and so has a clean
match in every crossing. Its input counter steps in every running crossing, and when it belongs
to ``INTERACTION_MASK`` every crossing has the interaction flag.

Busy filter
-----------

Each busy line is filtered every cycle. A line is busy at once when ``busy_i`` is high, and goes
idle only after ``BUSY_HOLD`` consecutive low samples. With ``r`` the count of consecutive low
samples before the current cycle, a high sample with ``0 < r < BUSY_HOLD`` is a rejected glitch,
counted per partition. ``BUSY_HOLD = 0`` passes the line through. After reset every line is
idle, with its count of low samples saturated at 65,535, so the first high sample is never a
glitch.

The filter runs from the first cycle after reset, also before the lock and in the cycles up to
crossing 0. ``BUSY_HOLD`` keeps its reset value 0 until the first swap applies it, so a line is not
held busy before then, but its low samples from reset on count in ``r``. A hold raised later
therefore holds a line busy that went low before crossing 0 until ``r`` reaches the hold.

The busy vector of aligned crossing ``m`` is the filtered value after the last cycle of port
crossing ``m``. It is used for the required-idle masks, the issued partition mask and the
luminosity groups of that crossing.

Minimum bias
------------

The minimum-bias counter is updated once per running crossing. With factor ``f = MINBIAS_FACTOR``
and count ``n``, a factor of 0 holds the counter at zero and requests nothing. With ``f != 0`` the
counter steps to ``n+1``, and when ``n+1 >= f`` it raises a minimum-bias request and clears. A
factor lowered below the count fires at the next crossing, so a new factor applies from its swap
crossing.

Prescale
--------

Each class has a 24-bit factor and counter. On every running crossing that class ``k`` wins, its raw
counter steps, and its counter steps to ``n+1`` modulo 2^24, whatever the factor. When the factor
``f`` is not zero and ``n+1 >= f`` the class passes and its counter clears, else the counter keeps
``n+1``. Factor ``n`` therefore passes every ``n``-th win, and factor 0 passes nothing while its
counter keeps stepping and wraps. The counter clears on a pass even when the Initiate is then
vetoed. The accepted counter steps when the Initiate is issued for the class. Minimum bias has its
own raw counter (crossings with a request) and accepted counter (Initiates issued with the
minimum-bias entry).

Trigger decision
----------------

In C1 of aligned crossing ``m`` (port crossing ``q = m+2``) the slot ``m+4`` is decided.

* The class candidate exists when the winner passed its prescale, its action entry is Initiate,
  and its issued mask (entry mask AND NOT busy) is not zero.
* Else the minimum-bias candidate exists when minimum bias was requested, entry 64 is Initiate,
  and its issued mask is not zero.
* A crossing without a candidate counts one busy suppression when the winner passed its prescale
  with an Initiate entry, or minimum bias was requested with entry 64 Initiate. The issued mask
  of that entry was then zero.

An Initiate is decided for the candidate when a token is available, the history queue has credit,
and deadtime allows. When it is vetoed, every rule that blocks counts in its own veto counter, and
so several counters can step for one crossing. The record's minimum-bias flag is the crossing's
minimum-bias request, also when the class is issued.

=================  =====================================================================================
Rule               Blocks an Initiate in slot ``n`` when
=================  =====================================================================================
token              no token is available (see Order of events)
history            the history credit is used up (see Order of events, step 6)
minimum gap        fewer than ``MIN_GAP`` slots without Initiate lie since the last Initiate. The
                   rule blocks nothing before the first Initiate after reset
bucket ``i``       ``BUCKETi_PERIOD != 0`` and the bucket level is ``>= BUCKETi_SIZE``
run of four        slots ``n-1``, ``n-2`` and ``n-3`` all carry Initiates
response           a response waits, and slots ``n-1`` and ``n-2`` both carry Initiates
=================  =====================================================================================

Each bucket has a level and a leak counter. In every C1 of a running crossing, first the leak
counter steps, and when it is then equal to or above ``BUCKETi_PERIOD`` it clears and the level
falls by one (not below zero). Then the rule is checked, and an Initiate raises the level by
one. A bucket with period 0 holds level and counter at zero.

Token pool
----------

Tokens 1 to ``N_TOKENS-1`` are issued. Token 0 is the null token of every Ignore and is held as
allocated from reset, so free plus allocated tokens equal ``N_TOKENS`` at every cycle. A token is
free, outstanding, or returned (outstanding and returned, waiting for its release). The free list
is first in, first out. After initialisation it holds 1 to ``N_TOKENS-1`` in increasing order, and
freed tokens are appended in the order of the Order of events.

Each issued token holds the aligned crossing ID of its Initiate, its issue time (port crossing of
the issue divided by 256, 16 bits) and a stale bit. A token is "known" once it has been issued
after reset.

Returns
-------

A return is a 32-bit word, ``[23:12]`` token and ``[11:0]`` the crossing ID of its Initiate as seen
in the command word. Bits 31:24 are ignored. The three return ports and the software reclaim
register share one arbiter that accepts at most one return per cycle and at most two per crossing.
The order among requesting sources is left to the implementation, but a source that requests is
passed by at most three acceptances of other sources. Returns are processed in the order of
acceptance. Each source then has tready low for the rest of the crossing once two returns were
accepted.

A return is classified when it is processed (see Order of events):

==============  ======================================================================  ===========================
Class           Condition                                                               Action
==============  ======================================================================  ===========================
unknown         token 0, token ``>= N_TOKENS``, or a token never issued since reset      discarded, counted per port
duplicate       token free, already returned, or outstanding under another crossing ID  discarded, counted per port
valid           token outstanding, not returned, crossing ID matches                    accepted, counted per port
==============  ======================================================================  ===========================

A valid return marks the token returned. If the response FIFO holds no entry at that moment the
token is freed at once. Otherwise a release marker carrying the token is appended to the response
FIFO, and the token is freed when the marker reaches the head. A valid response therefore never
meets a freed token, and no check is needed at issue time. A duplicate that carries the crossing
ID of the token's current issue cannot be told from a valid return and is accepted.

Software reclaims a token by writing ``RECLAIM`` with the same format. The write completes in the
cycle the arbiter accepts it, and it is then processed as a return of source 3. Before crossing
1024 a ``RECLAIM`` write is refused (see Start-up access).

Age scan
--------

In every running crossing ``q`` the token ``q mod N_TOKENS`` is scanned (token 0 is skipped). With
age ``((q >> 8) - issue time) mod 65536``, a token that is outstanding, not returned and not stale,
with ``AGE_LIMIT != 0`` and age ``> AGE_LIMIT``, is marked stale and its token and crossing ID are
pushed into the 16-entry stale FIFO, provided the FIFO is not full. When it is full nothing is
marked, and the token is found again on a later pass. Every stale token counts once.

A token marked stale in port crossing ``q`` can be read from ``STALE`` from crossing ``q+1`` on.
The scan of crossing ``q`` finds the FIFO full when it holds 16 entries after every ``STALE``
read completed up to the end of crossing ``q``.

Responses
---------

A response is a 64-bit word in the layout of the command word: command, DAQ command, partition
mask, token, and the crossing ID of its Initiate. At most one response is accepted per crossing.
It is processed in the next crossing:

==================  ==============================================================  ======================
Class               Condition                                                       Action
==================  ==============================================================  ======================
bad command         command not Abort or Accept                                     discarded, counted
bad token           token not outstanding with that crossing ID, or returned         discarded, counted
valid               otherwise                                                       appended to the FIFO
==================  ==============================================================  ======================

Valid responses and release markers share a 256-entry FIFO. ``s_axis_resp_tready_o`` and the
return tready signals are low while the FIFO could not take what they might add, so no entry is
ever lost. While the FIFO holds at most 250 entries, counting the response and returns accepted
and not yet appended, a response presented in a running crossing is accepted in that crossing or
the next, and a return within three crossings. A valid response is issued as
``{command, DAQ command, mask, token, slot crossing ID}`` in the first slot that has no
Initiate and finds it at the head, in the order of acceptance.

Order of events within a crossing
---------------------------------

The token pool, the response FIFO, the deadtime state and the history queue change in this order
in every port crossing ``q``. The C model follows it literally.

1. Issue. If slot ``q+1`` was decided Initiate (in crossing ``q-1``), its token is popped from the
   head of the free list and becomes outstanding with the slot's aligned crossing ID and issue
   time ``q >> 8``. Its record enters the history queue.
2. Response. The response accepted in crossing ``q-1`` is classified, and a valid one is appended
   to the FIFO.
3. Returns. The returns accepted in crossing ``q-1`` are classified in their order of acceptance.
   Each valid one is freed at once or gets a marker, by the FIFO state at that moment.
4. Slot ``q+1`` and the FIFO head. If the head is a release marker it is retired and its token is
   freed. Otherwise, if the head is a response and slot ``q+1`` has no Initiate, the response is
   popped and issued in slot ``q+1``. At most one head entry is taken per crossing. The slot is
   otherwise Initiate or Ignore.
5. Age scan of token ``q mod N_TOKENS``.
6. Decision of slot ``q+2`` (C1 of aligned crossing ``q-2``). A token is available when the free
   list is not empty after steps 1 to 4. A response waits when the FIFO holds a response after
   step 4. The history credit counts the records decided in crossings before ``q`` less the
   records transferred on the record stream in crossings before ``q``, and it is used up at 64.
7. History closing (see Trigger-type records).

A response accepted in crossing ``a`` with ``k`` entries ahead of it in the FIFO (markers included)
is therefore issued no later than slot ``a+4+3k``, inside the bound of ``4(k+1)`` crossings.

Command word
------------

=======  ==============  ===============================================================
Bits     Field           Ignore / Initiate / Abort or Accept
=======  ==============  ===============================================================
63:60    command         0000 / 0001 / 0010 or 0011
59:56    DAQ command     0 / entry's DAQ command / response's DAQ command
55:24    partition mask  0 / issued mask / response's mask
23:12    token           0 / issued token / response's token
11:0     crossing ID     aligned ID of the slot's crossing, for every kind
=======  ==============  ===============================================================

Trigger-type records
--------------------

Every Initiate yields exactly one record. A record is one 128-bit beat with ``tlast`` high.

=======  ===================  =============================================================
Bits     Field                Content
=======  ===================  =============================================================
11:0     token                issued token
23:12    crossing ID          aligned crossing ID
39:24    event address        ``E`` of the aligned crossing
45:40    trigger word         winning class, or 0 for a minimum-bias Initiate
46       class trigger        1 when issued for the class, 0 for minimum bias
47       minimum bias         the crossing's minimum-bias request
51:48    DAQ command          of the entry used
83:52    issued mask          entry mask AND NOT busy
84       past                 interaction in the past window
85       future               interaction in the future window
101:86   channel valid        channel-valid vector, unused channels zero
127:102  crossing number      aligned crossing number, bits 25:0
=======  ===================  =============================================================

The record of aligned crossing ``t`` enters the queue in port crossing ``t+3`` with the windows
``P`` and ``F`` active for crossing ``t``. Its past flag is set when ``P > 0`` and a running
crossing in ``t-P`` to ``t-1`` had the interaction flag.

Interaction flags of aligned crossings up to ``q-2`` are final in port crossing ``q``. With
``I(u)`` the number of interaction crossings up to and including ``u``, a record closes in step 7
of the first crossing ``q`` in which every record ahead of it has closed, it has entered, and
``q-2 >= t+F``. At most one record closes per crossing. Its future flag is ``F > 0`` and
``I(q-2) - I(t) > 0``. Windows of 0 and 1 therefore close on entry and a window of 2 one crossing
later. A record held behind one with a longer window closes later, and its future flag then
covers the longer interval, which is conservative.

Closed records leave in queue order on ``m_axis_tt``. A closed record is presented no later than
the crossing after it closed while tready is high. The queue holds 64 records and the credit rule
of the decision keeps it from overflowing, so a stalled stream raises deadtime and no record is
dropped.

Luminosity
----------

Luminosity is accumulated for every running aligned crossing ``m``. ``lumi_i`` and
``polarization_i`` are sampled at phase 0 of port crossing ``m+1``. The bin is
``{group[7:0], polarization[3:0]}``, where ``group[g]`` is the OR of the busy vector of crossing
``m`` under ``GROUP_MASK[g]``. The 16-bit luminosity is added into the 48-bit bin of the active
table.

There are two tables. Table 0 is active after reset, and both read as zero. A luminosity swap at
crossing ``s`` makes the other table active for crossings ``s`` and later, and freezes the table
that held crossings before ``s``. Reads of ``LUMI_BIN`` return the frozen table, which holds the
sums of the crossings between the two latest swaps (or since reset). A bin that was not hit in
that interval reads zero. A read completed from port crossing ``s+4`` on returns the table frozen
at ``s``, and a read completed in crossings ``s`` to ``s+3`` may return either table.

After a luminosity swap raised at ``r``, the scrub of the frozen table runs in the background and
ends before crossing ``r+1024``. The next luminosity swap is therefore raised no earlier than
``r+1024``. A request due earlier, or late, stays pending (``STATUS`` bit 6) and is raised at
crossing ``r+1024``. The first luminosity swap after a reset has no such limit. A write of
``LUMI_SWAP_AT`` never waits for the scrub, and the crossing of every luminosity swap follows from
the register writes alone.

Configuration shadowing and requests
------------------------------------

Run configuration is written into shadow registers and tables and takes effect at a programmed
crossing. Writing ``SWAP_AT = s`` in crossing ``c`` arms a configuration swap. Its distance is
``d = (s - (c+1)) mod 2^32``, taken on the low 32 bits of ``c``. With ``d < 2^31`` the swap is
raised at crossing ``c+1+d``. With ``d >= 2^31`` the request is late. It is then raised at
crossing ``c+1``, steps ``LATE_REQUESTS`` and sets the late-request sticky bit. A request can
therefore be set at most 2^31-1 crossings ahead. Every crossing from the raised one on runs
wholly under the new configuration in every unit, and the shadow values then become the active
ones. Shadow registers, ``FACTOR`` and the action entries read back the last value written, not
the active one. A second write of a request register before its request is raised replaces the
crossing. A request register reads back the last value written, also after the raise and when
the request was late.

Three settings do not take effect with the aligned crossing ``s`` alone:

* ``BUSY_HOLD`` applies to the busy filter from the first cycle of port crossing ``s+1``. The low
  samples taken before that cycle count in ``r``, so a raised hold makes a line busy again when
  it went low less than the new hold ago.
* ``AGE_LIMIT`` applies to the age scans of port crossings ``s+3`` and later.
* ``ALIGN_LATENCY`` applies to the aligned crossing ID ``A(s)`` and later ones.

``SNAP_AT``, ``LUMI_SWAP_AT``, ``PTR_RESET_AT`` and ``XID_LOAD_AT`` work the same way. The
request registers, ``EVT_RESET_VALUE`` and ``XID_LOAD_VALUE`` are not shadowed. A pointer reset
or crossing-ID load raised at ``s`` uses the value of the last write to ``EVT_RESET_VALUE`` or
``XID_LOAD_VALUE`` completed in a crossing before ``s``.

From the raise of a configuration swap until every unit has applied it and finished its bank copy
(``STATUS.SWAP_BUSY``), writes to shadow registers, to the class and action tables, to prescale
factors and to ``SWAP_AT`` wait with ``pready_o`` low. Such a write is therefore part of the next
swap, and two swaps can never overlap. A write completed in crossing ``c`` is part of a swap
raised at crossing ``c+1`` or later. The same rule holds for ``SNAP_AT`` while a snapshot copy runs
(``STATUS.SNAP_BUSY``). ``LUMI_SWAP_AT`` does not wait, and its raise is limited instead (see
Luminosity).

Snapshots and counters
----------------------

A snapshot at crossing ``s`` copies every counter at once into its snapshot copy, which is what
software reads. Counters keep running. ``RAW``, ``ACCEPTED``, ``MB_RAW``, ``MB_ACCEPTED`` and
``INPUT_COUNT`` are 48 bits wide, and every other counter is 32 bits wide. All of them wrap. Each
counter counts events of one kind of crossing, and the snapshot holds the events of the crossings
before a boundary:

.. list-table::
   :header-rows: 1
   :widths: 65 22 11

   * - Counters
     - Event crossing
     - Holds
   * - CRC_ERRORS, SLIPS
     - port crossing of the frame
     - ``< s``
   * - MISSING, HOT_EVENTS, STUCK_EVENTS
     - aligned crossing
     - ``< s``
   * - GLITCHES
     - port crossing of the sample
     - ``< s``
   * - RAW, ACCEPTED, MB_RAW, MB_ACCEPTED, INPUT_COUNT, INITIATES, BUSY_SUPPRESSED, every VETO
       counter
     - aligned crossing
     - ``< s``
   * - RET_VALID, RET_UNKNOWN, RET_DUPLICATE, RESP_VALID, RESP_BAD_CMD, RESP_BAD_TOKEN, STALE_FOUND,
       ABORTS, ACCEPTS
     - port crossing ``q`` of the step that handles it (slot ``q+1``)
     - ``< s+3``
   * - RECORDS_SENT
     - port crossing of the transfer
     - ``< s+3``
   * - TIMING_FAULTS, LATE_REQUESTS
     - port crossing of the strobe or the write
     - ``< s``

INITIATES, ABORTS and ACCEPTS of a snapshot at ``s`` therefore cover the slots up to and including
slot ``s+3``. Reads of a snapshot counter wait while its snapshot is being copied. A read
completed from port crossing ``s+4`` on returns the new snapshot.

A 48-bit value is read as two words, low word first. Each page has one high-word latch. A read
of the low word of a 48-bit register loads the latch with that register's high word, and every
read of a high word of the page returns the latch until the next low-word read of the page. The
two words of one register read in this order never tear. Software must not interleave the reads
of two 48-bit registers of one page, because the second low-word read replaces the latch.

Live registers
--------------

``STATUS``, ``IRQ_STATUS``, ``XNUM``, ``XID``, ``FREE_COUNT``, ``ALLOCATED_COUNT``,
``RESP_OCCUPANCY`` and ``OCCUPANCY`` show the present state of the block rather than a snapshot.
Apart from the ``STATUS`` bits that follow requests and copies and from ``IRQ_STATUS`` bits cleared
by software, they change only at phase 0 of a crossing. Every read completed in port crossing ``q``
therefore returns the same value, and reads within one crossing agree with one another.

===================  ============================================================================
Register             Value of a read completed in port crossing ``q``
===================  ============================================================================
XNUM                 ``q`` modulo 2^32
XID                  ``L(q)`` and ``E(q)``
FREE_COUNT           free tokens after step 7 of crossing ``q-1``
ALLOCATED_COUNT      ``N_TOKENS`` less ``FREE_COUNT``
RESP_OCCUPANCY       entries of the response FIFO after step 7 of crossing ``q-1``, markers
                     included
OCCUPANCY            records that entered the history queue in crossings before ``q``, less the
                     records transferred in crossings before ``q``
IRQ_STATUS           the bits set by the events of crossings before ``q-1`` and not cleared since
===================  ============================================================================

Before crossing 0, ``XNUM`` and ``XID`` read zero. Reads of ``FREE_COUNT`` and ``ALLOCATED_COUNT``
are refused before crossing 1024 (see Start-up access). A request register written before
crossing 0 counts as written in crossing 0, so a late value (such as 0 or 0xFFFFFFFF) is raised at
crossing 1.

=============  ================  ==============================================================
STATUS bit     Name              Reads one
=============  ================  ==============================================================
0              locked            from the cycle after the locking strobe until the next reset
1              running           from port crossing 1024 until the next reset
2, 4, 6, 8, 9  pending           from the cycle after the write to the request register up to
                                 the last cycle of the crossing before its raise
3              swap busy         in crossings ``s`` to ``s+3`` of a swap raised at ``s``, then
                                 while the bank copies run, and never from crossing ``s+60`` on
5              snapshot busy     in crossings ``s`` to ``s+3`` of a snapshot raised at ``s``,
                                 then while the copy runs, and never from crossing ``s+60`` on
7              luminosity busy   in crossings ``s`` to ``s+3`` of a luminosity swap raised at
                                 ``s``, then while the scrub runs, and never from crossing
                                 ``s+1024`` on
10             active table      after an odd number of luminosity swaps, changing at phase 0
                                 of the raise crossing
=============  ================  ==============================================================

The length of a bank copy, snapshot copy or scrub is left to the implementation within these
bounds, so the three busy bits are the only live bits that a read from ``s+4`` up to the bound
may return either way.

Sticky bits and interrupt
'''''''''''''''''''''''''

An event sets its ``IRQ_STATUS`` bit exactly when it steps one of the counters below, so nothing is
set in the start-up interval. The bits of the events handled in port crossing ``q`` are set
together at phase 0 of crossing ``q+2``, which leaves every unit a crossing to report them. A
write of one clears a bit from the next cycle on, except a bit that is set in the cycle of the
write, which stays set. ``irq_o`` is registered: in every cycle it is the OR of ``IRQ_STATUS AND
IRQ_ENABLE`` as a read completed in the previous cycle would have returned them, and it is low
during reset. A write of ``IRQ_ENABLE`` applies from the cycle after it completes.

====  ==================  ===========================================  ==============================
Bit   Fault               Counters                                     Handled in port crossing
====  ==================  ===========================================  ==============================
0     timing              TIMING_FAULTS                                of the strobe
1     late request        LATE_REQUESTS                                of the write
2     CRC error           CRC_ERRORS                                   of the frame
3     slip                SLIPS                                        of the frame
4     missing frame       MISSING                                      ``m`` (stage A)
5     hot bit             HOT_EVENTS                                   ``m`` of the window end
6     stuck bit           STUCK_EVENTS                                 ``m`` of the window end
7     busy glitch         GLITCHES                                     of the sample
8     unknown return      RET_UNKNOWN                                  of step 3 that classifies it
9     duplicate return    RET_DUPLICATE                                of step 3 that classifies it
10    invalid response    RESP_BAD_CMD, RESP_BAD_TOKEN                 of step 2 that classifies it
11    stale token         STALE_FOUND                                  of step 5 that marks it
12    deadtime veto       VETO_GAP, VETO_BUCKET0, VETO_BUCKET1,        ``m+2`` (step 6)
                          VETO_RUN, VETO_RESPONSE
13    token veto          VETO_TOKEN                                   ``m+2`` (step 6)
14    history veto        VETO_HISTORY                                 ``m+2`` (step 6)
====  ==================  ===========================================  ==============================

Here ``m`` is the aligned crossing of the event.

Reset
-----

``rst_ni`` resets the whole block, which is one clock domain. Every control register, counter,
status bit and configuration register takes its reset value, the phase is unlocked, and the
pipeline holds no crossing. The units then initialise their RAMs (free list, token state, class
and action tables cleared to disabled and Ignore, prescale and luminosity tables cleared) within
the start-up interval. Until crossing 1024 every stream input holds tready low, no Initiate is
decided, and every command is Ignore. Accesses to the token and luminosity pages are refused
until crossing 1024 (see Start-up access). A reset in mid-traffic drops every outstanding token, queued
response and queued record, and the block starts again from an unlocked phase.

Start-up access
---------------

The token unit initialises its free list and token state, and the luminosity unit its two bin
tables, in the start-up interval. Until ``STATUS.running`` reads one, every access to page 4
(tokens) and to pages 7 to 15 (luminosity) is refused. It ends with ``pslverr_o`` as an access
to an unmapped address does, a read returns zero, and a write has no effect. Whether an access is
refused follows from the cycle in which it completes, so an access that completes in port crossing
1024 or later is taken. Software therefore polls ``STATUS.running`` before its first access to
these pages. Every other access is taken from the first cycle after reset, also before the phase
lock, within the waits given in Access waits.

Access waits
------------

No access waits for the start-up interval or for the luminosity scrub as a whole, and none waits
longer than 64 crossings (576 cycles). While the scrub runs, bus reads of ``LUMI_BIN`` take the RAM
port between its writes, at most one every 16 cycles, so the scrub still ends before the next
luminosity swap can be raised. The table gives the longest wait of each kind of access, in cycles
from its setup cycle (``psel_i`` high, ``penable_i`` low) to the cycle in which ``pready_o`` is
high, so the shortest possible wait is one cycle. Waits that follow a swap or snapshot rest on the
bounds of the busy bits in Live registers, and a write held from three crossings before a due
swap counts from there.

.. list-table::
   :header-rows: 1
   :widths: 53 7 46

   * - Access
     - Cycles
     - Waits for
   * - refused access (start-up, misaligned, partial ``pstrb_i``, unmapped or read-only page-0 word)
     - 2
     - nothing, decided in ``tt_regs``
   * - unmapped address of pages 1 to 7
     - 10, 576, 6, 4
     - the unit of its page, which refuses it within 10 cycles on page 1, 576 on pages 2 to 5, 6
       on page 6 and 4 on page 7
   * - page-0 read
     - 5
     - the read slot, phases 1 to 7
   * - page-0 write other than the rows below, request registers other than ``SWAP_AT`` and
       ``SNAP_AT``
     - 7
     - the write slot, phases 0 to 4
   * - ``SWAP_AT``, shadow register, ``FACTOR``, ``ACTION_CMD``, ``ACTION_MASK`` or ``ROW_WRITE``
       write
     - 576
     - the end of a configuration swap and its bank copies
   * - ``ACTION_CMD`` or ``ACTION_MASK`` read
     - 576
     - the action-table bank copy after a swap
   * - ``SNAP_AT`` write, ``RAW`` or ``ACCEPTED`` low-word read
     - 576
     - the end of a snapshot copy
   * - page 1 (link receiver)
     - 10
     - the link unit's answer, phases 0 to 3
   * - staging words, ``GLITCHES`` write
     - 17
     - a row request before it
   * - ``GLITCHES`` read
     - 19
     - a row request before it and the phase-0 slot of the counter RAM
   * - ``ROW_READ``
     - 24
     - a row request before it and the next phase-0 slot of the class RAMs that no bank flip takes
   * - other page-3 reads, write to a ``RAW``, ``ACCEPTED``, ``MB_RAW`` or ``MB_ACCEPTED`` word
     - 4
     - nothing
   * - ``RECLAIM`` write
     - 576
     - room in the response FIFO
   * - other page-4 accesses
     - 7
     - the token unit's answer, phases 1 to 6
   * - command counters, ``RESP_OCCUPANCY``
     - 5
     - nothing
   * - page 6 (history)
     - 6
     - the history unit's answer
   * - ``INPUT_COUNT``, ``LUMI_BIN`` high word
     - 4
     - nothing
   * - ``LUMI_BIN`` low word
     - 26
     - the drain of the accumulation pipeline after a swap, or one scrub write
   * - class page in the start-up interval
     - 18
     - the class RAM initialisation after reset
   * - prescale page in the start-up interval
     - 66
     - the prescale initialisation after reset
   * - command page in the start-up interval
     - 134
     - the action-table initialisation after reset

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 49 44

   * - Case
     - Outcome
   * - bad CRC
     - frame discarded, CRC counter, sticky bit
   * - slip (outside window, second frame, new offset)
     - frame discarded or written as above, slip counter, sticky bit
   * - missing frame
     - no-fire word, channel invalid, counter
   * - hot or stuck bit
     - flags, optional mask, counter, sticky bit
   * - busy glitch
     - line stays busy, counter, sticky bit
   * - unknown or duplicate return
     - discarded, counter per port, sticky bit
   * - bad response command or token
     - discarded, counter, sticky bit
   * - Initiate vetoed
     - Ignore or a response in the slot, counters
   * - strobe in a wrong phase
     - ignored, timing counter, sticky bit
   * - request 2^31 or more crossings ahead (late)
     - raised in the next crossing, counter, sticky bit
   * - unmapped address, write to a read-only register, write with ``pstrb_i`` not all ones, illegal
       action entry
     - ``pslverr_o`` with the access, nothing written

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 48 62

   * - Meeting
     - Outcome
   * - return of a token in the crossing it is issued
     - the return is processed a crossing later, against the issued token (Order of events, steps 1
       and 3)
   * - two returns of one token in one crossing
     - the first accepted is valid, the second a duplicate
   * - return racing a reclaim of one token
     - whichever the arbiter accepted first is valid
   * - response and return of one token, one crossing
     - the response is processed first, so the return gets a marker
   * - Abort then return with responses queued
     - the marker keeps the token allocated until the Abort is issued
   * - stale scan and return of one token
     - the return is processed first (step 3 before step 5)
   * - issue and release of one token in one crossing
     - impossible: a token is issued only from the free list
   * - swap, snapshot or luminosity swap on a trigger crossing
     - the flagged crossing and later use the new configuration, and the snapshot holds the counts
       of earlier crossings only
   * - two luminosity hits on one bin in a row
     - both are added (forwarding in the pipeline)
   * - APB access and a background copy on one table
     - the access waits until the copy has passed
   * - luminosity swap request and a running scrub
     - the write completes at once, and the swap is raised no earlier than 1024 crossings after the
       previous one

Register map
------------

Addresses are byte addresses of 32-bit registers. Access types: RW read-write, RO read-only,
WO write-only (reads return 0), W1C write one to clear, RC read pops. "Shadow" registers take
effect at a configuration swap. Counters read their snapshot copies. Bits outside a register's
listed fields are ignored on writes and read as zero.

Page 0, control and configuration (``0x0000``)
'''''''''''''''''''''''''''''''''''''''''''''''

========  ====================  ======  ==========  =========================================================
Offset    Name                  Access  Reset       Content
========  ====================  ======  ==========  =========================================================
0x000     ID                    RO      0x54540101  block identity and version, layout below
0x004     PARAMS                RO      build       build parameters, layout below
0x00C     STATUS                RO      0           [0] locked, [1] running, [2] swap pending, [3] swap
                                                    busy, [4] snapshot pending, [5] snapshot busy, [6]
                                                    luminosity swap pending, [7] luminosity busy, [8]
                                                    pointer reset pending, [9] crossing-ID load pending,
                                                    [10] active luminosity table (see Live registers)
0x010     IRQ_STATUS            W1C     0           sticky fault bits (table below)
0x014     IRQ_ENABLE            RW      0           [14:0], ``irq_o`` follows the OR of IRQ_STATUS AND IRQ_ENABLE (see Sticky bits and interrupt)
0x018     XNUM                  RO      0           current port crossing number
0x01C     XID                   RO      0           [11:0] local crossing ID, [31:16] event address
0x040     SWAP_AT               RW      0           configuration swap request
0x044     SNAP_AT               RW      0           snapshot request
0x048     LUMI_SWAP_AT          RW      0           luminosity swap request
0x04C     PTR_RESET_AT          RW      0           pointer reset request
0x050     XID_LOAD_AT           RW      0           crossing-ID load request
0x054     EVT_RESET_VALUE       RW      0           [15:0] event address after a pointer reset
0x058     XID_LOAD_VALUE        RW      0           [11:0] local crossing ID after a load
0x060     TIMING_FAULTS         RO      0           strobes in a wrong phase
0x064     LATE_REQUESTS         RO      0           late writes of request registers
0x100     ALIGN_LATENCY         shadow  4           [11:0]
0x104     HOT_THRESHOLD         shadow  0x10000     [16:0]
0x108     LINK_CTRL             shadow  0           [0] AUTO_MASK_EN, [1] STUCK0_MASK_EN
0x10C     BUSY_HOLD             shadow  0           [15:0] cycles
0x110     MINBIAS_FACTOR        shadow  0           [23:0]
0x114     INTERACTION_MASK_LO   shadow  0           classes 31 to 0
0x118     INTERACTION_MASK_HI   shadow  0           classes 63 to 32
0x11C     MIN_GAP               shadow  0           [11:0] slots
0x120     BUCKET0_SIZE          shadow  0           [11:0]
0x124     BUCKET0_PERIOD        shadow  0           [15:0] crossings, 0 disables
0x128     BUCKET1_SIZE          shadow  0           [11:0]
0x12C     BUCKET1_PERIOD        shadow  0           [15:0] crossings, 0 disables
0x130     PAST_WINDOW           shadow  0           [10:0] crossings
0x134     FUTURE_WINDOW         shadow  0           [10:0] crossings
0x138     AGE_LIMIT             shadow  0           [15:0] units of 256 crossings, 0 disables
0x140+4c  NOFIRE[c]             shadow  0           [15:0] no-fire word of channel ``c``
0x180+4g  GROUP_MASK[g]         shadow  0           partitions of luminosity group ``g``
========  ====================  ======  ==========  =========================================================

``ID`` is ``[31:16]`` 0x5454, ``[15:8]`` major version and ``[7:0]`` minor version, so 0x54540101
is version 1.1.

``PARAMS`` is ``[4:0]`` N_CHANNELS, ``[14:8]`` N_CLASSES, ``[19:16]`` log2 N_TOKENS, ``[29:24]``
ALIGN_DEPTH.

IRQ_STATUS bits: 0 timing, 1 late request, 2 CRC error, 3 slip, 4 missing frame, 5 hot bit,
6 stuck bit, 7 busy glitch, 8 unknown return, 9 duplicate return, 10 invalid response, 11 stale
token, 12 deadtime veto, 13 token veto, 14 history veto.

Page 1, link receiver (``0x1000``)
''''''''''''''''''''''''''''''''''

=========  ================  ======  =====  ===============================================
Offset     Name              Access  Reset  Content
=========  ================  ======  =====  ===============================================
0x000+4w   SW_MASK[w]        RW      0      software mask, bit ``j`` is word bit ``32w+j``
0x020+4w   AUTO_MASK[w]      W1C     0      automatic mask
0x040+4w   HOT[w]            RO      0      hot flags of the last window
0x060+4w   STUCK1[w]         RO      0      stuck-at-one flags of the last window
0x080+4w   STUCK0[w]         RO      0      stuck-at-zero flags of the last window
0x100+4c   CRC_ERRORS[c]     RO      0      counter
0x140+4c   SLIPS[c]          RO      0      counter
0x180+4c   MISSING[c]        RO      0      counter
0x1C0+4c   HOT_EVENTS[c]     RO      0      bits newly flagged hot, counter
0x200+4c   STUCK_EVENTS[c]   RO      0      bits newly flagged stuck, counter
=========  ================  ======  =====  ===============================================

Page 2, classes (``0x2000``)
''''''''''''''''''''''''''''

The class table is written through a staging row. Software fills the staging words, then writes
the class number to ``ROW_WRITE``, which copies the staging row into the shadow bank. Writing a
class number to ``ROW_READ`` copies that shadow row into the staging row. Both waits end when the
copy is done. ``ROW_WRITE`` of a class at or beyond ``N_CLASSES`` writes nothing, and ``ROW_READ``
of one loads a zero row.

=========  ================  ======  =====  ===============================================
Offset     Name              Access  Reset  Content
=========  ================  ======  =====  ===============================================
0x000+4w   STAGE_MASK[w]     RW      0      mask bits ``32w+31`` to ``32w``, w = 0 to 7
0x020+4w   STAGE_VALUE[w]    RW      0      value bits, w = 0 to 7
0x040      STAGE_IDLE        RW      0      required-idle partitions
0x044      STAGE_ENABLE      RW      0      [0] enable
0x080      ROW_WRITE         WO             [5:0] class
0x084      ROW_READ          WO             [5:0] class
0x100+4p   GLITCHES[p]       RO      0      counter of partition ``p``
=========  ================  ======  =====  ===============================================

Page 3, prescale (``0x3000``)
'''''''''''''''''''''''''''''

=========  ================  ======  =====  ===============================================
Offset     Name              Access  Reset  Content
=========  ================  ======  =====  ===============================================
0x000+4k   FACTOR[k]         shadow  0      [23:0] prescale factor of class ``k``
0x100+8k   RAW[k]            RO      0      48-bit counter, low word then high word
0x300+8k   ACCEPTED[k]       RO      0      48-bit counter
0x500      MB_RAW            RO      0      48-bit counter
0x508      MB_ACCEPTED       RO      0      48-bit counter
=========  ================  ======  =====  ===============================================

Page 4, tokens (``0x4000``)
'''''''''''''''''''''''''''

=========  ==================  ======  =====  ===============================================
Offset     Name                Access  Reset  Content
=========  ==================  ======  =====  ===============================================
0x000      RECLAIM             WO             return format, processed as source 3
0x004      STALE               RC      0      [31] valid, [23:12] token, [11:0] crossing ID,
                                                zero when the stale FIFO is empty
0x008      FREE_COUNT          RO      0      live count of free tokens
0x00C      ALLOCATED_COUNT     RO             live count of allocated tokens (token 0 included), ``N_TOKENS`` at reset
0x100+4s   RET_VALID[s]        RO      0      counter, s = 0 Level-1, 1 Level-2, 2 DAQ, 3 reclaim
0x120+4s   RET_UNKNOWN[s]      RO      0      counter
0x140+4s   RET_DUPLICATE[s]    RO      0      counter
0x160      STALE_FOUND         RO      0      counter
=========  ==================  ======  =====  ===============================================

Page 5, command (``0x5000``)
''''''''''''''''''''''''''''

The action table has entries 0 to 63 for the classes and 64 for minimum bias. ``ACTION_MASK`` is
one staging register seen at the mask address of every entry. A write to any mask address sets
it, a read of ``ACTION_CMD[e]`` loads it with the mask of entry ``e``, and a read of any mask
address returns it. A write of ``ACTION_CMD[e]`` commits the command word and the staging mask to
entry ``e`` of the shadow bank. Software must therefore write the mask and then the command word
of one entry, with no read of the action table between them. An entry whose trigger command is
not Ignore or Initiate is refused with ``pslverr_o``.

=========  ==================  ======  =====  ===============================================
Offset     Name                Access  Reset  Content
=========  ==================  ======  =====  ===============================================
0x000+8e   ACTION_CMD[e]       shadow  0      [3:0] trigger command, [7:4] DAQ command
0x004+8e   ACTION_MASK[e]      shadow  0      partition mask
0x400      INITIATES           RO      0      counter
0x404      ABORTS              RO      0      counter
0x408      ACCEPTS             RO      0      counter
0x40C      RESP_VALID          RO      0      counter
0x410      RESP_BAD_CMD        RO      0      counter
0x414      RESP_BAD_TOKEN      RO      0      counter
0x418      VETO_TOKEN          RO      0      counter
0x41C      VETO_HISTORY        RO      0      counter
0x420      VETO_GAP            RO      0      counter
0x424      VETO_BUCKET0        RO      0      counter
0x428      VETO_BUCKET1        RO      0      counter
0x42C      VETO_RUN            RO      0      counter
0x430      VETO_RESPONSE       RO      0      counter
0x434      BUSY_SUPPRESSED     RO      0      counter
0x440      RESP_OCCUPANCY      RO      0      live FIFO entries, markers included
=========  ==================  ======  =====  ===============================================

Page 6, history (``0x6000``)
''''''''''''''''''''''''''''

=========  ==================  ======  =====  ===============================================
Offset     Name                Access  Reset  Content
=========  ==================  ======  =====  ===============================================
0x000      OCCUPANCY           RO      0      live records in the queue
0x004      RECORDS_SENT        RO      0      counter
=========  ==================  ======  =====  ===============================================

Page 7 and pages 8 to 15, luminosity (``0x7000``, ``0x8000``)
''''''''''''''''''''''''''''''''''''''''''''''''''''''''''''''''

=============  ==================  ======  =====  ===========================================
Offset         Name                Access  Reset  Content
=============  ==================  ======  =====  ===========================================
0x7000+8k      INPUT_COUNT[k]      RO      0      48-bit clean-match counter of class ``k``
0x8000+8b      LUMI_BIN[b]         RO      0      48-bit bin ``b`` of the frozen table
=============  ==================  ======  =====  ===========================================

Every address not listed is unmapped and ends with ``pslverr_o``, and so does an address that is
not a multiple of four and a write to a register that is read-only or read-pops. Registers of
channels, classes and bits beyond the build's sizes are mapped and read zero. A write to a
writable one of them is ignored without error. All 65 action entries exist at every class count.
