Tattler-CALO unit boundaries
============================

Tattler-CALO is split into seven units around a fixed crossing pipeline, each instantiated once in
``tattler_calo``. This note gives what passes between them and in which phase, so that each unit
can be built and reviewed alone. The port behaviour is in the "Tattler-CALO interface
specification". "Crossing ``q``" is a port crossing, "phase ``p``" the cycle with ``phase == p``
in it, and aligned crossing ``m`` is in stage A in crossing ``m``, L in ``m+1``, S in ``m+2``, M in
``m+3`` and O in ``m+4``.

Timebase and configuration
--------------------------

``tt_calo_regs`` drives ``phase_o`` and ``marker_o`` from registers. Once locked, ``phase_o`` is 0
in the cycle of the expected strobe. ``marker_o`` loads at the start of phase 0 of crossing ``q``
and holds the stage-A marker of crossing ``q`` for nine cycles: ``xnum = q``, ``E(q)``, ``A(q)``,
``run`` from crossing 256 on, and the swap and snapshot flags of a request raised at ``q``.

``cfg_o`` is the active configuration. It loads from the shadow registers in the phase-0 cycle of
a swap raised at ``s`` and holds for at least eight crossings, because the next swap is raised no
earlier than ``s+8``. A unit that works on aligned crossing ``m`` in crossing ``m+X`` keeps its own
copy of the fields it uses and loads it when the crossing entering that stage carries the swap
flag. The spacing of eight crossings is what lets every unit copy from one bank, so shadow writes
never wait.

Pipeline signals
----------------

=================  ================  ===============================================  ===========================
Signal             From, to          Timing                                           Content
=================  ================  ===============================================  ===========================
``aligned``        link_rx, lut      loads at the start of phase 0, crossing ``m+1``  marker, link-valid bits and
                                                                                      raw towers of ``m``
``columns``        lut, cluster,     marker and link status in phases 0 to 8 of       calibrated column words of
                   jet, ring         ``m+1``, column ``p`` in phase ``p+1``           ``m``
``cluster_res``    cluster, out      loads at the start of phase 0, crossing ``m+4``  marker, link status, high
                                                                                      towers, cluster counts
``jet_res``        jet, out          loads at the start of phase 0, crossing ``m+4``  patches, largest patch,
                                                                                      total Et
``trigger``        out, ring         phases 1 to 8 of crossing ``m+4``                eight trigger words of ``m``
=================  ================  ===============================================  ===========================

Register bus and faults
-----------------------

``tt_calo_regs`` decodes the APB page and raises one request towards the unit of pages 1 to 4,
held until the unit answers with a one-cycle ready. It passes the answer to ``pready_o`` in the
same cycle, so a ``TABLE_DATA`` answer in the phase-0 cycle after the software slot completes the
access in that cycle. Every unit answers other accesses in the cycle after the request.

Each unit reports the fault events handled in crossing ``q`` in a register that changes at phase
0 and holds for the whole of crossing ``q+1``, and ``tt_calo_regs`` ORs them into ``IRQ_STATUS``
at the start of phase 0 of ``q+2``. Counters step only in running crossings, and each keeps a
snapshot copy loaded when the marker of crossing ``s`` carries the snapshot flag.

Unit schedules
--------------

``tt_calo_link_rx``
    Four links share one single-port slot RAM of payload and crossing ID. Every frame's CRC,
    second-frame, offset and window checks run in its arrival cycle, and the slot flags are
    flops. A frame that wins its slot in crossing ``c`` waits in input buffer ``c mod 2`` of its
    link and is written in phases 0 to 3 of crossing ``c+1``, link ``k`` of a group in phase
    ``k``. The aligned reads follow in phases 4 to 7, so an on-time frame is always in the RAM
    when its slot is read, and two buffers per link take a frame in phase 8 of one crossing and
    another in phase 0 of the next.

``tt_calo_lut``
    Every lane reads its RAM in phases 0 to 7 and gets the data a cycle later, so column ``p``
    leaves in phase ``p+1`` with masking and the invalid-link zero applied after the RAM. Phase
    8 is the software slot of every lane. After reset an initialisation pass writes the identity
    into all lanes at once in 2,048 cycles. Each lane has one incrementer and one threshold
    comparator for the hot monitors of its eight towers.

``tt_calo_cluster``
    Vertical pair sums are formed as the column words arrive, and the 2x2 sums of columns ``c``
    and ``c+8`` are stored in phase ``c+2`` of crossing ``m+1``, the two wrapping sums in phase
    8. The neighbour comparisons run in crossing ``m+2`` on a copy of the sums that rotates by
    one column per cycle, so no operand multiplexers are needed, and the result waits a crossing
    before it loads into ``cluster_res``.

``tt_calo_jet``
    The 4x4 block sums are built as the column words arrive. Row pairs are formed in stage S,
    and the patches, total Et, thresholds, counts and a one-level-per-cycle largest-patch tree
    run in stage M.

``tt_calo_out``
    The trigger words of ``m`` are packed in phase 0 of crossing ``m+4`` and written into delay
    line slot ``m mod 32`` in phase 1. The send decision for crossing ``q`` is taken in phase 2
    of ``q-1``, so a delay of 0 works, and the frames, their CRCs and both counters take effect
    at phase 0 of ``q``.

``tt_calo_ring``
    Phase 0 marks the slot of the crossing in stage L and pops the head request. Phase 1 reads
    the requested header. Phase 2 completes the crossing in stage O, unless one of the three
    crossings after it marked the same slot, which can happen after a pointer reset, and reads
    every column RAM but column 1. Phase 3 reads column 1, which is written in phase 2. The
    status is known in phase 5, and with ``tready`` high a record read in crossing ``q`` leaves
    from phase 7 of ``q`` to phase 6 of ``q+1``. The write watch stays in the design, although
    with this schedule every write that it could see follows the phase-0 mark that the header
    read already sees.
