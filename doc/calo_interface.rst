Tattler-CALO interface specification
====================================

Tattler-CALO takes the tower energies of a calorimeter of ``N_ETA`` rows by 16 columns on one
input link per row, calibrates every tower with its own look-up table, finds high towers, 2x2
clusters and overlapping 8x8 jet patches, and sends eight 16-bit trigger words every bunch
crossing on eight output links in the frame format of Tattler-TCU. It keeps the calibrated towers
and trigger words of every crossing in a storage ring, which Level-1 and Level-2 read back by
event address. The structure follows the Data Storage and Manipulation board of "Trigger Level 0
Architecture: TCU and DSM Boards" (section 2): input look-up tables for gain correction and
pedestal subtraction, a cyclic storage ring with a pointer reset, and an output delay line of
placeholders that aligns trees of different length.

This document is the contract for the RTL, the C reference model and the tests. Where the RTL
and this document disagree, this document decides which one is fixed.

Parameters
----------

The parameters live in ``tt_calo_pkg`` and can be overridden at compile time with the macros
named below. The shipped build is the default.

===================  =======================  =======  ==========================================
Parameter            Macro                    Default  Range
===================  =======================  =======  ==========================================
``N_ETA``            TT_CALO_N_ETA            16       8 to 16, a multiple of 4
``ALIGN_DEPTH``      TT_CALO_ALIGN_DEPTH      16       4 to 32
``RING_DEPTH``       TT_CALO_RING_DEPTH       256      64 to 1024, a power of two
``HOT_WINDOW_LOG2``  TT_CALO_HOT_WINDOW_LOG2  16       8 to 16
===================  =======================  =======  ==========================================

A value outside its range stops elaboration of ``tattler_calo`` with ``$fatal``. The hot-tower
window is ``W = 2^HOT_WINDOW_LOG2`` crossings. Word, record and register fields keep their full
widths at every size, and bits of rows or patches beyond the build's count read as zero. At
``N_ETA = 16`` there are 12 jet patches, and at ``N_ETA = 8`` there are 4.

Ports
-----

Every port is synchronous to ``clk_i`` except ``rst_ni``, which can be asserted at any time.
Its release must meet the input budgets below, as from a reset synchronizer clocked by
``clk_i``, because the recovery and removal checks of the block's registers assume them.

==========================  ===  =============  ===================================================
Port                        Dir  Width          Description
==========================  ===  =============  ===================================================
``clk_i``                   in   1              360 MHz clock
``rst_ni``                  in   1              asynchronous active-low reset of the whole block
``bc_strobe_i``             in   1              bunch-crossing strobe, high one cycle in nine
``link_valid_i``            in   N_ETA          frame strobe per input link
``link_frame_i``            in   N_ETA x 156    tower frame per link (see Tower links)
``psel_i`` ... ``pprot_i``  in                  APB4 requester signals, 16-bit ``paddr_i``
``prdata_o``                out  32             APB4 read data
``pready_o``                out  1              APB4 ready
``pslverr_o``               out  1              APB4 error
``out_valid_o``             out  8              frame strobe per output link, all eight together
``out_frame_o``             out  8 x 44         trigger-word frame per output link
``s_axis_req_tvalid_i``     in   1              readout request valid
``s_axis_req_tready_o``     out  1              readout request ready
``s_axis_req_tdata_i``      in   32             ``[15:0]`` event address, ``[23:16]`` tag, ``[31:24]``
                                                ignored
``m_axis_rec_tvalid_o``     out  1              record stream valid
``m_axis_rec_tready_i``     in   1              record stream ready
``m_axis_rec_tdata_o``      out  256            record beat
``m_axis_rec_tlast_o``      out  1              high on the last beat of a record
``irq_o``                   out  1              level interrupt
==========================  ===  =============  ===================================================

The APB requester signals are ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[15:0]``,
``pwdata_i[31:0]``, ``pstrb_i[3:0]`` and ``pprot_i[2:0]``. ``pprot_i`` is ignored. Link ``r`` is
element ``r`` of ``link_valid_i`` and ``link_frame_i`` and carries row ``r`` of the grid.

The timing of the ports rests on the budgets below, which are those of Tattler-TCU and which the
logic that drives and takes them outside the block must meet. Every figure counts from the clock
edge as it reaches the register beyond the port, which hangs on the same clock tree as the block's
own registers.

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


Clock, crossings and phases
---------------------------

A crossing is nine cycles. The first ``bc_strobe_i`` after reset locks the phase counter. The
cycle of that strobe is not part of any crossing. Crossing 0 starts nine cycles later, and every
crossing's first cycle (phase 0) coincides with the expected strobe. From then on the counter
flywheels. A strobe in any other phase is a timing fault and is ignored, and a missing strobe
changes nothing. Timing faults are counted from crossing 256 on, as every other event is.

We number port crossings from 0 after reset with the crossing number ``q``, which counts on
without wrapping here. ``XNUM`` shows its low 32 bits, and request registers are compared with
those bits. Crossing ``q`` is the nine cycles from its phase-0 cycle to the cycle before the next
phase 0, and an input event happens in crossing ``q`` when its cycle lies in it. A stream
transfer happens in a cycle where tvalid and tready are both high, and an APB access completes in
the cycle where ``psel_i``, ``penable_i`` and ``pready_o`` are all high.

Crossings 0 to 255 after a reset are the start-up interval (``INIT_XINGS`` is 256). In it the
block initialises its lane tables and the header ring, no frame is sent, the request stream holds
tready low, no counter or hot monitor moves and no crossing is stored in the ring. Every later
crossing is running. ``STATUS.running`` reads one from crossing 256 on.

Pipeline and fixed latency
--------------------------

Every crossing passes through five stages, each one crossing long. Nothing in them can stall.

=====  ==============  ============================================================================
Stage  Port crossing   Work on aligned crossing ``m``
=====  ==============  ============================================================================
A      ``m``           read the aligned slot of every link
L      ``m+1``         look up every tower, mark the ring slot, write the column words to the ring
S      ``m+2``         2x2 cluster sums, 4x4 block sums and total Et
M      ``m+3``         cluster local maxima, jet patches, thresholds and high towers
O      ``m+4``         trigger words packed and framed, ring header completed
=====  ==============  ============================================================================

"Aligned input" of crossing ``m`` is the phase-0 cycle of port crossing ``m+1``. Its eight
frames leave at phase 0 of port crossing ``m+5+D``, exactly ``(4+D)`` crossings later, where
``D`` is the output delay (see Output delay line). No load or error changes this.

Crossing ID, event address and markers
--------------------------------------

The local crossing ID ``L`` is a 12-bit counter that steps by one every crossing. ``L`` of
crossing 0 is 0 after reset, and a crossing-ID load sets ``L`` of its requested crossing to
``XID_LOAD_VALUE``. The aligned crossing ID of crossing ``m`` is ``A(m) = L(m) - ALIGN_LATENCY``
modulo 4096, with the alignment latency active for crossing ``m``.

The event address ``E`` is a 16-bit counter that steps by one every crossing. ``E`` of crossing 0
is 0 after reset, and a pointer reset sets ``E`` of its requested crossing to ``EVT_RESET_VALUE``.
This is the pointer reset of the DSM boards, and its value is chosen to match the block's depth
in the trigger tree. Aligned crossing ``m`` is stored under ``E(m)``.

Each crossing carries a marker through the stages with its crossing number, ``A(m)``, ``E(m)``
and the configuration-swap and snapshot flags. A unit applies a flag when the flagged crossing
reaches its own stage, so a swap at crossing ``s`` divides the crossings at ``s`` in every unit.

Tower links
-----------

Each input link carries a 156-bit frame with a one-cycle ``link_valid_i`` strobe, at any phase
and at most one per cycle.

=========  ====================================================================================
Bits       Field
=========  ====================================================================================
155:28     payload, the tower of column ``c`` in bits ``28+8c+7`` to ``28+8c``
27:16      crossing ID of the payload
15:0       CRC-16, polynomial x^16+x^12+x^5+1 (0x1021), initial value 0xFFFF, no final
           inversion, over the 140 bits 155:16, most significant bit first
=========  ====================================================================================

A frame whose CRC does not match is discarded and counted as a CRC error. Its crossing ID is not
trusted, so it touches no slot, no offset and no second-frame check. A frame presented before
crossing 0 is ignored. The CRC detects every error of one to three bits in a frame, so no such
frame can add energy.

Alignment
---------

Each link has ``ALIGN_DEPTH`` slots, used as a ring. The slot read in crossing ``m`` holds the
frame for the aligned ID ``A(m)``. Every slot starts as a placeholder. In stage A of crossing
``m`` the slot of ``A(m)`` is read for every link and refilled with a placeholder. The read sees
every frame presented in crossings before ``m``, whatever the phase of its arrival.

A good frame presented in crossing ``c`` with crossing ID ``x`` is handled in this order:

1. When the link already presented a good frame in crossing ``c``, the frame is a slip and is
   discarded. Nothing else happens to it.
2. Its arrival offset ``A(c) - x`` (modulo 4096) is compared with the link's tracked offset. When
   the link has a tracked offset and the two differ, the frame counts a slip. The offset then
   becomes the tracked one.
3. With the distance ``d = (x - A(c)) mod 4096``, the window of unread IDs is
   ``1 <= d <= ALIGN_DEPTH``. Inside the window and with its slot a placeholder, the payload is
   written into the slot read in crossing ``c+d``. Inside the window with its slot already
   written, or outside the window, the frame is discarded and counts a slip unless step 2 counted
   one.

A frame counts at most one slip. A link that moves by one crossing inside the window is counted
once and re-absorbed.

When ``A(m)`` is not ``A(m-1)+1``, whatever the cause (a crossing-ID load or a change of the
alignment latency), the read of crossing ``m`` finds every slot of every link a placeholder.
Frames presented before crossing ``m`` are dropped without being counted, and every tracked
offset is forgotten.

A slot read as a placeholder is a missing frame. The link is then invalid for the crossing, all
16 of its towers read as zero, and the missing frame is counted for the link.

Look-up tables
--------------

Every tower ``t = 16r + c`` (row ``r``, column ``c``) has a table of 256 entries of 8 bits that
maps its raw value to calibrated Et. After reset every table is the identity (entry ``v`` holds
``v``). Tower ``(r, c)`` is looked up in lane ``2r + c/8``, so each of the ``2 N_ETA`` lanes looks
up eight towers per crossing, one per cycle, and uses the ninth cycle as its software slot.

The calibrated Et of tower ``t`` in aligned crossing ``m`` is zero when its link is invalid in
``m`` or the tower is masked for ``m`` (see Masks and hot towers), and otherwise the entry of its
raw value in its table. Every later unit, the hot monitors and the ring use this value.

Software reaches the tables through ``TABLE_ADDR`` (tower index in bits 15:8, raw value in bits
7:0) and ``TABLE_DATA``. A ``TABLE_DATA`` access waits for the software slot of its tower's lane,
which lies in some port crossing ``b``, and completes in crossing ``b+1`` no later than its
phase-1 cycle.

* A write is refused with ``pslverr_o`` when ``STATUS.started`` reads one in the cycle of the
  slot and the tower's ``SW_MASK`` bit is clear in the configuration active for aligned crossing
  ``b-1`` or for aligned crossing ``b``. A refused write changes nothing.
* A write that is taken sets the entry, and the look-ups of aligned crossings ``b`` and later use
  it.
* A read returns the entry in bits 7:0 and zero elsewhere.
* Every access that is not refused steps the raw-value field of ``TABLE_ADDR`` by one, wrapping
  from 255 to 0 within the tower. A tower index at or beyond ``16 N_ETA`` reads zero and ignores
  writes. Such an access waits for a software slot like any other and is never refused after the
  start-up interval.

Software therefore masks a tower, swaps, reloads its table, unmasks and swaps again, so no
crossing uses a half-written table and no second bank is needed. ``STATUS.started`` reads zero
until the first configuration swap after reset, so before the run every table can be written.

Masks and hot towers
--------------------

A tower is masked for aligned crossing ``m`` when its ``SW_MASK`` bit is set in the configuration
active for ``m`` or its ``AUTO_MASK`` bit is set in the phase-0 cycle of port crossing ``m+1``.

Each tower has a hot monitor. Window ``k`` is aligned crossings ``256 + kW`` to ``256 + kW + W -
1``. The monitor counts the crossings of the window in which the tower's calibrated Et is at or
above the ``HOT_THRESHOLD`` active for that crossing, so a threshold of 0 counts every crossing.
At the end of a window, with ``w`` its last crossing and ``n`` the count:

* the tower is flagged hot when ``n > HOT_LIMIT``, with the ``HOT_LIMIT`` active for ``w``;
* the hot flags (``HOT``) are replaced by the flags of this window in the phase-0 cycle of port
  crossing ``w+2``;
* a tower flagged now and not after the previous window end is newly hot, and each newly hot
  tower steps ``HOT_EVENTS`` once and raises the hot sticky bit;
* with ``AUTO_MASK_EN`` active for ``w``, every tower flagged hot gets its ``AUTO_MASK`` bit in the
  phase-0 cycle of port crossing ``w+2``, so it is masked from aligned crossing ``w+1`` on.

An automatic mask stays until software clears it with a write of one. The clear takes effect in
the cycle after the write completes. When that cycle is the phase-0 cycle in which a window end
sets bits, the bits it sets stay set. The hot monitor of a masked tower counts its calibrated Et of zero.

The link-status word of aligned crossing ``m`` has bit ``r`` set when link ``r`` is invalid in
``m`` or all 16 of its towers are masked for ``m``.

High towers and clusters
------------------------

The largest tower Et of a crossing is the largest calibrated Et of its towers. High-tower flag
``i`` (``i`` = 0 to 2) is set when the largest tower Et is at or above ``HTi``.

The cluster sum ``S(r, c)`` is the sum of towers ``(r, c)``, ``(r+1, c)``, ``(r, c+1)`` and
``(r+1, c+1)`` for ``r`` = 0 to ``N_ETA-2`` and every ``c``, with ``c+1`` taken modulo 16. Its
neighbours are the sums ``S(r', c')`` with ``r-1 <= r' <= r+1`` inside 0 to ``N_ETA-2`` and
``c'`` in ``c-1``, ``c`` and ``c+1`` modulo 16, other than itself. ``S(r, c)`` is a cluster when
it is at least ``CLUSTER_SEED`` and

* strictly greater than each neighbour in row ``r+1`` and the neighbour ``(r, c+1)``;
* greater than or equal to each neighbour in row ``r-1`` and the neighbour ``(r, c-1)``.

Of two equal neighbouring sums at most one is then a cluster. A row of 16 equal sums, whatever
the rows around it, holds no cluster, because each sum must beat its neighbour at ``c+1``. For
threshold ``i`` the count ``n`` of clusters with ``S >= CTi`` is reported as four thermometer
bits: bit ``j`` is set when ``n >= j+1``.

Jets and total Et
-----------------

The block sum ``B(i, j)`` is the sum of the towers of rows ``4i`` to ``4i+3`` and columns ``4j``
to ``4j+3``. The jet patch ``P(i, j) = B(i, j) + B(i+1, j) + B(i, j+1) + B(i+1, j+1)`` for ``i``
= 0 to ``N_ETA/4 - 2`` and ``j`` = 0 to 3, with ``j+1`` taken modulo 4, is an 8x8 patch, and
patches overlap by four towers. Patch ``P(i, j)`` has index ``4i + j``.

* Jet mask ``i`` (for ``JP0`` and ``JP1``) has bit ``4i+j`` set when ``P(i, j) >= JPi``.
* For each of ``JP0`` to ``JP2`` the count of patches reaching it is reported as thermometer bits
  in the same way as the cluster counts.
* The largest patch is the patch with the largest sum, the lowest index on a tie. Its sum is
  reported divided by four (rounded down, 12 bits) with its index.
* The total Et is the sum of all calibrated towers (at most 65,280). Total-Et flag ``i`` is set
  when the total is at or above ``ETi``.

Trigger words and output frames
-------------------------------

Each running crossing yields eight 16-bit trigger words, and every trigger condition is a single
bit, so a Tattler-TCU class can match it with a mask and a value.

====  =====================================================================================
Word  Bits
====  =====================================================================================
0     ``[2:0]`` high-tower flags 0 to 2, ``[3]`` total-Et flag 0, ``[4]`` total-Et flag 1,
      ``[15:8]`` largest tower Et
1     cluster thermometer bits, ``[3:0]`` for ``CT0``, ``[7:4]`` for ``CT1``, ``[11:8]`` for
      ``CT2``
2     jet mask 0 (``JP0``), patch ``p`` in bit ``p``
3     jet mask 1 (``JP1``)
4     jet thermometer bits, ``[3:0]`` for ``JP0``, ``[7:4]`` for ``JP1``, ``[11:8]`` for ``JP2``
5     total Et
6     ``[11:0]`` largest patch sum divided by four, ``[15:12]`` its index
7     link-status word, bit ``r`` for link ``r``
====  =====================================================================================

Bits not listed are zero. Word ``w`` goes out on output link ``w`` as a frame in the layout of
Tattler-TCU's link frame: ``[43:28]`` the word, ``[27:16]`` the aligned crossing ID of its
crossing and ``[15:0]`` the CRC-16 of bits 43:16, computed as for the input frames.
``out_valid_o`` is high for one cycle, at phase 0, on all eight links together, and low in every
other cycle. ``out_frame_o`` is zero whenever ``out_valid_o`` is low.

Output delay line
-----------------

The output delay line holds ``D = OUT_DELAY`` crossings (0 to 31, shadowed). With ``D(q)`` the
output delay active for aligned crossing ``q-5``, port crossing ``q`` has aligned crossing
``k = q - 5 - D(q)`` due. Let ``h`` be the newest crossing that was sent or dropped, 255 after
reset. At phase 0 of ``q``:

* when ``k >= 256`` and ``k > h``, the frames of ``k`` are sent, the crossings ``h+1`` to ``k-1``
  are dropped and each one steps ``DROPPED``, and ``h`` becomes ``k``;
* otherwise nothing is sent, and the receiving link sees a missing frame.

A rise of ``D`` by ``n`` at a swap therefore inserts ``n`` crossings without a frame, and a fall
by ``n`` drops and counts the ``n`` oldest crossings in the line, because one link carries one
frame per crossing. Every frame that is sent leaves ``4+D`` crossings after its aligned input,
with the ``D`` in force when it leaves. After reset the line holds ``D`` crossings without a frame.

Storage ring
------------

Aligned crossing ``m`` is stored in ring slot ``E(m) mod RING_DEPTH``. The towers are kept in
eight column RAMs, and the slot's header holds ``E``, the crossing ID, a complete flag, the
link-status word and the eight trigger words. In stage L (port crossing ``m+1``) the slot is
first marked with ``E(m)`` and not complete, then its eight column words are written, and in
stage O (port crossing ``m+4``) its header is completed. Crossings of the start-up interval are
not stored, and after reset no slot is complete.

A request for event address ``e`` whose record is read in port crossing ``q`` is answered from
slot ``e mod RING_DEPTH``. Let ``j`` be the newest running aligned crossing with ``j + 1 <= q``
that was stored in that slot. The record is OK when ``j`` exists, ``E(j) = e`` and ``j + 5 <= q``.
Otherwise it is NOT_HELD. An OK record carries the crossing ID, link-status word, trigger words
and calibrated towers of crossing ``j``. A slot being written in the crossing of the read is
therefore never OK, and neither is a crossing whose header is not yet complete.

Readout
-------

Requests are accepted into a 16-entry FIFO. ``s_axis_req_tready_o`` is high in a cycle when
``STATUS.running`` reads one and the FIFO holds fewer than 16 requests at the start of the cycle.
It is low during reset and in the start-up interval.

The ring holds at most two records at once. A record is held from the crossing in which it is
read until the cycle in which its last beat is transferred. In the phase-0 cycle of every running
crossing ``q`` the request at the head of the FIFO leaves it, and its record is read in crossing
``q``, when it was accepted in a crossing before ``q`` and at most one record is held at the start
of that cycle. Requests are answered strictly in the order of acceptance, one record per request.

A record is one header beat, followed by eight tower beats when its status is OK. ``tlast`` is
high on its last beat. Once ``m_axis_rec_tvalid_o`` is high it stays high, with data and ``tlast``
unchanged, until the beat is transferred. Output backpressure holds the records and, through the
two-record limit, the requests behind them, and never stalls the pipeline. When
``m_axis_rec_tready_i`` is high from phase 0 of crossing ``q`` on, the last beat of a record read
in crossing ``q`` is transferred before the end of crossing ``q+1``, so the ring answers one
request per crossing.

===========  ==========================================================================
Header bits  Field
===========  ==========================================================================
15:0         event address of the request
23:16        tag of the request
35:24        aligned crossing ID (OK), zero (NOT_HELD)
39:36        status, 0 OK, 1 NOT_HELD
63:48        link-status word (OK), zero (NOT_HELD)
191:64       trigger word ``w`` in bits ``64+16w+15`` to ``64+16w`` (OK), zero (NOT_HELD)
===========  ==========================================================================

Header bits not listed are zero. Tower beat ``p`` (``p`` = 0 to 7) holds the calibrated towers of
columns ``p`` and ``p+8``: lane ``l = 2r + (c/8)`` in bits ``8l+7`` to ``8l``, so tower ``(r, p)``
sits at lane ``2r`` and tower ``(r, p+8)`` at lane ``2r+1``. Bits beyond ``16 N_ETA`` are zero.

Each record read counts in ``RECORDS_OK`` or ``RECORDS_NOT_HELD``, and a NOT_HELD record raises
the not-held sticky bit.

Reach
'''''

Without a pointer reset in between, a request for running aligned crossing ``t`` is OK exactly
when its record is read in a crossing ``q`` with ``t + 5 <= q <= t + RING_DEPTH``. A request
accepted in crossing ``a`` is read in crossing ``a+1`` when the FIFO is empty and fewer than two
records are held, so it must be accepted from crossing ``t+4`` to ``t + RING_DEPTH - 1``. With
``n`` requests ahead of it and no backpressure it is read ``n`` crossings later, and every
crossing of backpressure that keeps two records held delays it by one more.

Tattler-TCU sends the trigger-type record of its aligned crossing no earlier than ``F + 2``
crossings after that crossing, where ``F`` is its ``FUTURE_WINDOW`` (see its interface
specification, Trigger-type records). Calorimeter crossing ``t`` reaches Tattler-TCU's aligned
input ``5 + D + a`` crossings after it, where ``a >= 1`` is the link and alignment delay. A
requester that takes event addresses from those records and spends ``r`` crossings before its
request is accepted, with ``n`` requests queued ahead, therefore needs
``5 + D + a + F + 2 + r + n <= RING_DEPTH - 1``. At the default depth of 256 with ``D = 0`` and
``a = 1``, the future window can be at most 247 less the reader's delay and queue, and a future
window of 300 can never be answered.

Configuration shadowing and requests
------------------------------------

Run configuration is written into shadow registers and takes effect at a programmed crossing.
Writing ``SWAP_AT = s`` in crossing ``c`` arms a configuration swap. Its distance is
``d = (s - (c+1)) mod 2^32``, taken on the low 32 bits of ``c``. With ``d < 2^31`` the swap is due
at crossing ``c+1+d``. With ``d >= 2^31`` the request is late. It is then due at crossing ``c+1``,
steps ``LATE_REQUESTS`` and raises the late-request sticky bit. A second write of a request
register before its request is raised replaces the crossing. A request register reads back the
last value written. A request register written before crossing 0 counts as written in crossing 0.

A configuration swap is raised at its due crossing, but no earlier than eight crossings after the
previous configuration swap. A swap due earlier stays pending and is raised at that crossing. In
the phase-0 cycle of the raise crossing ``s`` the shadow values become the active configuration
of aligned crossings ``s`` and later in every unit. The shadow values are those of the writes
completed in crossings before ``s``. Shadow writes never wait, and a shadow register reads back
the last value written, not the active one. ``SNAP_AT`` works the same way, with its own spacing
of eight crossings. ``PTR_RESET_AT`` and ``XID_LOAD_AT`` follow the same
distance and late rules but have no spacing, and use the value of the last write to ``EVT_RESET_VALUE`` or ``XID_LOAD_VALUE`` completed in a
crossing before their raise. The request registers, ``EVT_RESET_VALUE``, ``XID_LOAD_VALUE``,
``TABLE_ADDR`` and ``IRQ_ENABLE`` are not shadowed.

``ALIGN_LATENCY`` of a swap at ``s`` applies to ``A(s)`` and later IDs. ``OUT_DELAY`` of a swap at
``s`` applies from port crossing ``s+5`` on (see Output delay line).

Snapshots and counters
----------------------

A snapshot at crossing ``s`` copies every counter into its snapshot copy in the phase-0 cycle of
port crossing ``s``, which is what software reads. Counters keep running. The copy holds the
events handled in port crossings before ``s``. Every counter is 32 bits wide and wraps, and no
counter moves for an event handled in the start-up interval.

====================================  =======================================================
Counters                              Event handled in port crossing
====================================  =======================================================
``CRC_ERRORS``, ``SLIPS``             of the frame's arrival
``MISSING``                           ``m``, stage A of the aligned crossing
``HOT_EVENTS``                        ``w+1``, after the window's last crossing ``w``
``CROSSINGS_SENT``, ``DROPPED``       ``q``, whose phase 0 sends or drops
``RECORDS_OK``, ``RECORDS_NOT_HELD``  ``q``, in which the record is read
``TIMING_FAULTS``                     of the strobe
``LATE_REQUESTS``                     of the write
====================================  =======================================================

A read of a snapshot copy completed in the phase-0 or phase-1 cycle of crossing ``s`` may return
the old or the new copy. A later read returns the new one.

Live registers
--------------

``STATUS``, ``IRQ_STATUS``, ``XNUM``, ``XID``, ``AUTO_MASK`` and ``HOT`` show the present state of
the block. A read of ``XNUM`` completed in port crossing ``q`` returns ``q`` modulo 2^32, and one
of ``XID`` returns ``L(q)`` and ``E(q)``. Before crossing 0 both read zero.

=============  ==================  =========================================================
STATUS bit     Name                Reads one
=============  ==================  =========================================================
0              locked              from the cycle after the locking strobe until the next reset
1              running             from port crossing 256 until the next reset
2, 4, 8, 9     pending             configuration swap, snapshot, pointer reset and crossing-ID
                                   load: from the cycle after the write to the request
                                   register up to the last cycle of the crossing before its
                                   raise
3              started             from the phase-0 cycle of the first configuration swap
                                   after reset
=============  ==================  =========================================================

Sticky bits and interrupt
'''''''''''''''''''''''''

An event sets its ``IRQ_STATUS`` bit exactly when it steps one of the counters below, so nothing
is set in the start-up interval. The bits of the events handled in port crossing ``q`` are set together at phase 0 of
crossing ``q+2``. A write of one clears a bit from the next cycle on, except a bit that is set in
the cycle of the write or in that next cycle, which stays set. ``irq_o`` is registered: in every cycle it is the OR of
``IRQ_STATUS AND IRQ_ENABLE`` as a read completed in the previous cycle would have returned them,
and it is low during reset.

====  ==================  ================================
Bit   Event               Counter
====  ==================  ================================
0     timing              ``TIMING_FAULTS``
1     late request        ``LATE_REQUESTS``
2     CRC error           ``CRC_ERRORS``
3     slip                ``SLIPS``
4     missing frame       ``MISSING``
5     hot tower           ``HOT_EVENTS``
6     dropped crossing    ``DROPPED``
7     not-held record     ``RECORDS_NOT_HELD``
====  ==================  ================================

Reset
-----

``rst_ni`` resets the whole block, which is one clock domain. Every control register, counter,
status bit and configuration register takes its reset value, every table returns to the
identity, the phase is unlocked, and the pipeline, the request FIFO and the record buffers hold
nothing. During reset ``pready_o``, ``out_valid_o``, ``s_axis_req_tready_o``,
``m_axis_rec_tvalid_o`` and ``irq_o`` are low. A reset in mid-traffic drops every queued request
and record, including a record whose first beats were sent, and the requester learns of it from
the reset itself.

Start-up access
---------------

The lane tables are initialised in the start-up interval, so a ``TABLE_DATA`` access whose
software slot lies in the start-up interval is refused with ``pslverr_o``, as an access to an
unmapped address is. A refused read returns zero, and a refused write has no effect. An access
whose slot lies in crossing 255 completes in the phase-0 cycle of crossing 256 and is refused,
although
``STATUS.running`` already reads one in that cycle. Software that sets up its first table access
only after ``STATUS.running`` reads one is never refused for this reason. Refusing these accesses,
rather than holding ``pready_o`` low until the initialisation ends, keeps every access within its
wait. Every other access is taken in the start-up interval, also in the first cycle after reset
ends.

Access waits
------------

No access waits longer than 14 cycles. The table gives the longest wait of each kind of access,
in cycles from its setup cycle (``psel_i`` high, ``penable_i`` low) to the cycle in which
``pready_o`` is high, so the shortest possible wait is one cycle.

.. list-table::
   :header-rows: 1
   :widths: 53 7 35

   * - Access
     - Cycles
     - Waits for
   * - refused access (unmapped, misaligned, partial ``pstrb_i``, read-only register)
     - 2
     - nothing
   * - page 0
     - 3
     - nothing
   * - pages 1 to 4 other than ``TABLE_DATA``
     - 4
     - the unit's answer
   * - ``TABLE_DATA``, taken or refused
     - 14
     - the lane's software slot

A refused read returns zero.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 49 44

   * - Case
     - Outcome
   * - bad CRC
     - frame discarded, CRC counter, sticky bit
   * - slip (second frame, new offset, outside window, slot written)
     - frame discarded or written as above, slip counter, sticky bit
   * - missing frame
     - link invalid, towers zero, link-status bit, counter, sticky bit
   * - hot tower
     - flag, optional automatic mask, counter, sticky bit
   * - fall of ``OUT_DELAY``
     - oldest crossings dropped, counter, sticky bit
   * - record not held
     - header beat alone, counter, sticky bit
   * - strobe in a wrong phase
     - ignored, timing counter, sticky bit
   * - request 2^31 or more crossings ahead (late)
     - raised in the next crossing allowed, counter, sticky bit
   * - table write to an unmasked tower after the start
     - ``pslverr_o``, nothing written
   * - unmapped address, write to a read-only register, write with ``pstrb_i`` not all ones
     - ``pslverr_o``, nothing written

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 48 62

   * - Meeting
     - Outcome
   * - table write and a look-up of the same tower
     - the write uses the software slot, and the look-ups of aligned crossing ``b`` and later see it
   * - table write and a swap that unmasks the tower
     - refused when the tower is unmasked for aligned crossing ``b-1`` or ``b``
   * - automatic-mask clear and a window end
     - the window end's bits stay set
   * - readout request and the stage-L write of its slot
     - NOT_HELD, the slot is marked before any column word is written
   * - readout request and a crossing still in the pipeline
     - NOT_HELD until the header is complete (``j + 5 <= q``)
   * - two requests for one event address
     - each is answered, in order, by its own read
   * - pointer reset between a crossing and its request
     - the newest crossing in the slot decides, so a request for an address held by an older
       crossing is NOT_HELD
   * - swap, snapshot and pointer reset on one crossing
     - all three act on that crossing
   * - swap that changes ``OUT_DELAY``
     - rise inserts crossings without a frame, fall drops and counts
   * - two swaps less than eight crossings apart
     - the second is raised eight crossings after the first

Register map
------------

Addresses are byte addresses of 32-bit registers. Access types: RW read-write, RO read-only, W1C
write one to clear. "Shadow" registers take effect at a configuration swap. Counters read their
snapshot copies.

Page 0, control and configuration (``0x0000``)
'''''''''''''''''''''''''''''''''''''''''''''''

========  ====================  ======  ==========  =========================================================
Offset    Name                  Access  Reset       Content
========  ====================  ======  ==========  =========================================================
0x000     ID                    RO      0x54430001  ``[31:16]`` 0x5443, ``[15:8]`` major, ``[7:0]`` minor version
0x004     PARAMS                RO      build       ``[4:0]`` N_ETA, ``[13:8]`` ALIGN_DEPTH, ``[26:16]``
                                                    RING_DEPTH, ``[31:27]`` HOT_WINDOW_LOG2
0x00C     STATUS                RO      0           see Live registers
0x010     IRQ_STATUS            W1C     0           ``[7:0]`` sticky bits
0x014     IRQ_ENABLE            RW      0           ``[7:0]``
0x018     XNUM                  RO      0           current port crossing number
0x01C     XID                   RO      0           ``[11:0]`` local crossing ID, ``[31:16]`` event address
0x040     SWAP_AT               RW      0           configuration swap request
0x044     SNAP_AT               RW      0           snapshot request
0x04C     PTR_RESET_AT          RW      0           pointer reset request
0x050     XID_LOAD_AT           RW      0           crossing-ID load request
0x054     EVT_RESET_VALUE       RW      0           ``[15:0]`` event address after a pointer reset
0x058     XID_LOAD_VALUE        RW      0           ``[11:0]`` local crossing ID after a load
0x060     TIMING_FAULTS         RO      0           counter
0x064     LATE_REQUESTS         RO      0           counter
0x100     ALIGN_LATENCY         shadow  4           ``[11:0]``
0x104     HOT_THRESHOLD         shadow  0           ``[7:0]`` Et
0x108     HOT_LIMIT             shadow  0x10000     ``[16:0]`` crossings per window
0x10C     HOT_CTRL              shadow  0           ``[0]`` AUTO_MASK_EN
0x110     HT0                   shadow  0           ``[7:0]``
0x114     HT1                   shadow  0           ``[7:0]``
0x118     HT2                   shadow  0           ``[7:0]``
0x11C     CLUSTER_SEED          shadow  0           ``[9:0]``
0x120     CT0                   shadow  0           ``[9:0]``
0x124     CT1                   shadow  0           ``[9:0]``
0x128     CT2                   shadow  0           ``[9:0]``
0x12C     JP0                   shadow  0           ``[13:0]``
0x130     JP1                   shadow  0           ``[13:0]``
0x134     JP2                   shadow  0           ``[13:0]``
0x138     ET0                   shadow  0           ``[15:0]``
0x13C     ET1                   shadow  0           ``[15:0]``
0x140     OUT_DELAY             shadow  0           ``[4:0]`` crossings
0x180+4r  SW_MASK[r]            shadow  0           ``[15:0]``, bit ``c`` masks tower ``(r, c)``
========  ====================  ======  ==========  =========================================================

Register bits above the listed fields are written as zero and read as zero.

Page 1, input links (``0x1000``)
''''''''''''''''''''''''''''''''

=========  ================  ======  =====  ===============================================
Offset     Name              Access  Reset  Content
=========  ================  ======  =====  ===============================================
0x000+4r   CRC_ERRORS[r]     RO      0      counter
0x040+4r   SLIPS[r]          RO      0      counter
0x080+4r   MISSING[r]        RO      0      counter
=========  ================  ======  =====  ===============================================

Page 2, look-up tables and hot towers (``0x2000``)
''''''''''''''''''''''''''''''''''''''''''''''''''

=========  ================  ======  =====  ===============================================
Offset     Name              Access  Reset  Content
=========  ================  ======  =====  ===============================================
0x000+4r   AUTO_MASK[r]      W1C     0      ``[15:0]`` automatic mask of row ``r``
0x040+4r   HOT[r]            RO      0      ``[15:0]`` hot flags of the last window
0x080      HOT_EVENTS        RO      0      counter of newly hot towers
0x100      TABLE_ADDR        RW      0      ``[15:8]`` tower index ``16r+c``, ``[7:0]`` raw value
0x104      TABLE_DATA        RW             ``[7:0]`` table entry at ``TABLE_ADDR``
=========  ================  ======  =====  ===============================================

Page 3, output (``0x3000``)
'''''''''''''''''''''''''''

=========  ================  ======  =====  ===============================================
Offset     Name              Access  Reset  Content
=========  ================  ======  =====  ===============================================
0x000      CROSSINGS_SENT    RO      0      counter of crossings whose frames were sent
0x004      DROPPED           RO      0      counter of crossings dropped by a fall of D
=========  ================  ======  =====  ===============================================

Page 4, storage ring (``0x4000``)
'''''''''''''''''''''''''''''''''

=========  ==================  ======  =====  ===============================================
Offset     Name                Access  Reset  Content
=========  ==================  ======  =====  ===============================================
0x000      RECORDS_OK          RO      0      counter
0x004      RECORDS_NOT_HELD    RO      0      counter
=========  ==================  ======  =====  ===============================================

Every address not listed is unmapped and ends with ``pslverr_o``, and so does an address that is
not a multiple of four and a write to a read-only register. Registers of rows beyond the build's
``N_ETA`` are mapped and read zero, and a write to a writable one of them is ignored without
error.
