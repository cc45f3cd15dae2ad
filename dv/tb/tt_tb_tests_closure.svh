  // LIVE REGISTERS FROM THE PORTS
  // Expected live values counted from the locking strobe, exact to the cycle, on top of the
  // model's comparison of the same reads.
  localparam int REQUEST_COUNT = 5;
  localparam longint CYCLES = longint'(PHASES);  // signed copies for the edge arithmetic
  localparam longint FIRST_RUNNING = longint'(INIT_XINGS);

  bit     edge_checks = 1'b0;
  longint edge_cycle = 0;  // rising edges since time zero
  longint edge_lock_cycle = -1;  // cycle of the locking strobe
  bit     request_armed[REQUEST_COUNT];
  longint request_write_cycle[REQUEST_COUNT];
  longint request_raise[REQUEST_COUNT];
  longint lumi_raise_list[$];

  // reads by register and cycle offset from the locking strobe
  localparam int START_OFFSETS = 20;  // -1 (before the lock) to 18 (phase 0 of crossing 1)
  longint start_reads[3][START_OFFSETS];
  longint start_reads_total = 0;

  // STATUS reads completed, and cycles a STATUS read waited, by offset from the edge, -3 to 3
  longint running_edge_reads[7];
  longint running_edge_held[7];
  longint pending_edge_reads[7];
  longint pending_edge_held[7];
  longint pending_fall_at = -1;  // crossing whose phase 0 clears the pending bits
  longint status_exact_checks = 0;

  // STATUS reads right behind a request write, and their distance from it in cycles
  int     last_request_written = -1;
  longint last_request_cycle = 0;
  longint pending_rise_reads[REQUEST_COUNT];
  longint pending_rise_nearest = -1;

  // page-0 reads of running crossings by the phase of their setup and of their completion
  longint read_phase_seen[PHASES][PHASES];
  int     read_setup_phase = -1;

  function automatic int request_index(logic [15:0] addr);
    case (32'(addr))
      REG_SWAP_AT: return 0;
      REG_SNAP_AT: return 1;
      REG_LUMI_SWAP_AT: return 2;
      REG_PTR_RESET_AT: return 3;
      REG_XID_LOAD_AT: return 4;
      default: return -1;
    endcase
  endfunction

  function automatic int pending_bit(int index);
    case (index)
      0: return ST_SWAP_PENDING;
      1: return ST_SNAP_PENDING;
      2: return ST_LUMI_PENDING;
      3: return ST_PTR_PENDING;
      default: return ST_XID_PENDING;
    endcase
  endfunction

  function automatic void edge_reset();
    edge_lock_cycle = -1;
    for (int r = 0; r < REQUEST_COUNT; r++) request_armed[r] = 1'b0;
    lumi_raise_list.delete();
  endfunction

  // port crossing of the current cycle, -1 before crossing 0
  function automatic longint edge_crossing();
    if (edge_lock_cycle < 0 || edge_cycle - edge_lock_cycle < CYCLES) return -1;
    return (edge_cycle - edge_lock_cycle - CYCLES) / CYCLES;
  endfunction

  function automatic void edge_write(logic [15:0] addr, logic [31:0] data);
    int     index;
    longint crossing;
    longint raise;
    int     ahead;
    index = request_index(addr);
    if (index < 0) return;
    crossing = edge_crossing() < 0 ? 0 : edge_crossing();
    ahead = int'(data - 32'(crossing + 1));
    raise = crossing + 1 + (ahead < 0 ? 0 : longint'(ahead));
    request_armed[index] = 1'b1;
    request_write_cycle[index] = edge_cycle;
    request_raise[index] = raise;

    // A luminosity swap not yet raised is replaced, and one due within 1024 crossings of the
    // previous swap is held until then.
    if (index == 2) begin
      if (lumi_raise_list.size() > 0 && lumi_raise_list[$] > crossing) void'(lumi_raise_list.pop_back());
      if (lumi_raise_list.size() > 0 && raise < lumi_raise_list[$] + LUMI_SWAP_SPACING) begin
        raise = lumi_raise_list[$] + LUMI_SWAP_SPACING;
      end
      request_raise[index] = raise;
      lumi_raise_list.push_back(raise);
    end
  endfunction

  function automatic void edge_status(logic [31:0] data);
    longint      crossing;
    longint      offset;
    logic [10:0] expected;
    logic [10:0] care;
    int          swaps;
    crossing = edge_crossing();
    offset = edge_lock_cycle < 0 ? -1 : edge_cycle - edge_lock_cycle;
    expected = '0;
    care = '1;
    care[ST_SWAP_BUSY] = 1'b0;
    care[ST_SNAP_BUSY] = 1'b0;
    care[ST_LUMI_BUSY] = 1'b0;
    expected[ST_LOCKED] = offset >= 1;
    expected[ST_RUNNING] = crossing >= FIRST_RUNNING;
    for (int r = 0; r < REQUEST_COUNT; r++) begin
      expected[pending_bit(r)] = request_armed[r] && edge_cycle > request_write_cycle[r] &&
                                 crossing < request_raise[r];
    end
    swaps = 0;
    foreach (lumi_raise_list[i]) if (lumi_raise_list[i] <= crossing) swaps++;
    expected[ST_LUMI_TABLE] = swaps % 2 == 1;
    status_exact_checks++;
    if (((data[10:0] ^ expected) & care) != 0) begin
      fail($sformatf("STATUS %08h in cycle %0d after the lock (crossing %0d), expected %03h on bits %03h",
                     data, offset, crossing, expected, care));
    end

    count_edges(1'b1);
    if (last_request_written >= 0) begin
      pending_rise_reads[last_request_written]++;
      if (pending_rise_nearest < 0 || edge_cycle - last_request_cycle < pending_rise_nearest) begin
        pending_rise_nearest = edge_cycle - last_request_cycle;
      end
    end
  endfunction

  // offset of the current cycle from phase 0 of a crossing, or 99 when not within 3 cycles
  function automatic int edge_offset(longint crossing);
    longint from_edge;
    if (edge_crossing() < 0 || crossing < 0) return 99;
    from_edge = (edge_cycle - edge_lock_cycle) - CYCLES * (crossing + 1);
    return from_edge >= -3 && from_edge <= 3 ? int'(from_edge) : 99;
  endfunction

  function automatic void count_edges(bit completed);
    int offset;
    offset = edge_offset(FIRST_RUNNING);
    if (offset != 99 && completed) running_edge_reads[offset+3]++;
    if (offset != 99 && !completed) running_edge_held[offset+3]++;
    offset = edge_offset(pending_fall_at);
    if (offset != 99 && completed) pending_edge_reads[offset+3]++;
    if (offset != 99 && !completed) pending_edge_held[offset+3]++;
  endfunction

  function automatic string live_name(int register);
    case (register)
      0: return "XNUM";
      1: return "XID";
      default: return "STATUS";
    endcase
  endfunction

  function automatic void edge_read(logic [15:0] addr, logic [31:0] data);
    longint offset;
    int     register;
    if (32'(addr) == REG_STATUS) edge_status(data);
    case (32'(addr))
      REG_XNUM: register = 0;
      REG_XID: register = 1;
      REG_STATUS: register = 2;
      default: return;
    endcase
    offset = edge_lock_cycle < 0 ? -1 : edge_cycle - edge_lock_cycle;
    if (offset < START_OFFSETS - 1) begin
      start_reads[register][int'(offset) + 1]++;
      start_reads_total++;
    end
    if (register == 2 || offset >= CYCLES) return;
    if (data != 0) begin
      fail($sformatf("%s reads %08h in cycle %0d after the lock, before crossing 0",
                     live_name(register), data, offset));
    end
  endfunction

  always @(posedge clk_i) begin
    edge_cycle++;
    if (!rst_ni) begin
      edge_reset();
    end else begin
      if (edge_lock_cycle < 0 && bc_strobe_i) edge_lock_cycle = edge_cycle;
      if (psel_i && !penable_i) read_setup_phase = edge_crossing() >= 0 && !pwrite_i ? phase : -1;
      if (psel_i && penable_i && pready_o && !pwrite_i && read_setup_phase >= 0 && paddr_i < 16'h0100) begin
        read_phase_seen[read_setup_phase][phase]++;
      end
      if (edge_checks && psel_i && penable_i && !pready_o && !pwrite_i && 32'(paddr_i) == REG_STATUS) begin
        count_edges(1'b0);
      end
      if (edge_checks && psel_i && penable_i && pready_o && !pslverr_o) begin
        if (pwrite_i && pstrb_i == 4'hF) edge_write(paddr_i, pwdata_i);
        if (!pwrite_i) edge_read(paddr_i, prdata_o);
        last_request_written = pwrite_i ? request_index(paddr_i) : -1;
        last_request_cycle = edge_cycle;
      end
    end
  end

  // Queued without waiting, so the driver presents them back to back.
  function automatic void queue_access(bit write, int unsigned addr, logic [31:0] data);
    apb_req_t request;
    request.id = apb_next_id++;
    request.write = write;
    request.addr = 16'(addr);
    request.data = data;
    request.strb = 4'hF;
    apb_queue.push_back(request);
  endfunction

  task automatic wait_apb_idle();
    while (apb_queue.size() > 0) @(negedge clk_i);
  endtask

  // Returns at the falling edge of the given phase, after the drivers of that edge have run.
  task automatic wait_crossing_phase(input longint crossing, input int at_phase);
    forever begin
      if (locked && q >= 0 && (q > crossing || (q == crossing && phase >= at_phase))) break;
      @(negedge clk_i);
      #1;
    end
  endtask

  // XNUM AND XID BEFORE CROSSING 0
  task automatic start_round(input int round);
    int unsigned live[3];
    int          first;
    int          reads;
    live = '{REG_XNUM, REG_XID, REG_STATUS};
    first = int'(rnd(3));
    reads = rnd_range(12, 16);
    apb_gap_pct = round % 3 == 0 ? 0 : 25;
    for (int i = 0; i < reads; i++) begin
      queue_access(1'b0, live[(first + i) % 3], '0);
      if (round % 4 == 3 && i == 2) begin
        queue_access(1'b1, REG_XID_LOAD_VALUE, 32'(rnd_range(1, 4095)));
        queue_access(1'b1, REG_EVT_RESET_VALUE, 32'(rnd_range(1, 65535)));
        queue_access(1'b1, REG_XID_LOAD_AT, 32'(rnd(2)));
        queue_access(1'b1, REG_PTR_RESET_AT, 32'(rnd(2)));
      end
    end
  endtask

  // every cycle before crossing 0, and crossing 0 itself
  function automatic bit start_covered();
    for (int r = 0; r < 3; r++) begin
      longint in_crossing_0;
      in_crossing_0 = 0;
      for (int o = 0; o <= PHASES; o++) if (start_reads[r][o] == 0) return 1'b0;
      for (int o = PHASES + 1; o < START_OFFSETS - 1; o++) in_crossing_0 += start_reads[r][o];
      if (in_crossing_0 == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_xnum_start();
    int rounds;
    watchdog_cycles = 600000;
    edge_checks = 1'b1;

    // the power-up reset first, then resets of 2 to 12 cycles
    start_round(0);
    rounds = 1;
    wait_lock();
    links_quiet();
    wait_until_crossing(6);
    wait_apb_idle();
    while (rounds < 200 && !start_covered()) begin
      reset_hold = rnd_range(2, 12);
      while (rst_ni) @(negedge clk_i);
      start_round(rounds);
      rounds++;
      wait_lock();
      links_quiet();
      wait_until_crossing(6);
      wait_apb_idle();
    end
    apb_gap_pct = 30;
    forget_staging();

    $display("FIGURE xnum_start: %0d rounds, %0d reads of XNUM, XID and STATUS before crossing 1",
             rounds, start_reads_total);
    for (int r = 0; r < 3; r++) begin
      string line;
      line = "";
      for (int o = 0; o < START_OFFSETS; o++) line = {line, $sformatf(" %0d", start_reads[r][o])};
      $display("FIGURE xnum_start %s reads per cycle from before the lock to phase 0 of crossing 1:%s",
               live_name(r), line);
    end
    if (!start_covered()) fail("some cycle before crossing 0, or crossing 0, saw no read of XNUM, XID or STATUS");

    // a short run to the end, with the model still comparing
    configure_demand_classes(min_int(4, N_CLASSES));
    arm_swap_at_start();
    payload_mode = PAYLOAD_DEMAND;
    demand_classes = '{0, 1, 2, 3};
    demand_pct = 30;
    gen_returns = 1'b1;
    run_crossings(100);
    drain_and_finish(0);
  endtask

  // STATUS AROUND ITS EDGES
  // Back-to-back reads from the given phase of the crossing before the edge until three
  // cycles after it.
  task automatic status_burst(input longint edge_at, input int start_phase);
    wait_crossing_phase(edge_at - 1, start_phase);
    for (int i = 0; i < 8; i++) queue_access(1'b0, REG_STATUS, '0);
    wait_apb_idle();
  endtask

  // The block completes no read in phases 0 and 1 of a crossing from crossing 0 on, so the
  // nearest reads are in phase 8 before the edge and phase 2 after it.
  function automatic bit edges_covered(longint reads[7]);
    return reads[2] > 0 && reads[5] > 0;
  endfunction

  function automatic string edge_line(longint reads[7]);
    string line;
    line = "";
    for (int i = 0; i < 7; i++) line = {line, $sformatf(" %0d", reads[i])};
    return line;
  endfunction

  task automatic write_requests(input longint at, input int last);
    for (int i = 1; i <= REQUEST_COUNT; i++) begin
      int index;
      index = (last + i) % REQUEST_COUNT;
      case (index)
        0: queue_access(1'b1, REG_SWAP_AT, 32'(at));
        1: queue_access(1'b1, REG_SNAP_AT, 32'(at));
        2: queue_access(1'b1, REG_LUMI_SWAP_AT, 32'(at));
        3: queue_access(1'b1, REG_PTR_RESET_AT, 32'(at));
        default: queue_access(1'b1, REG_XID_LOAD_AT, 32'(at));
      endcase
    end
    queue_access(1'b0, REG_STATUS, '0);
    wait_apb_idle();
  endtask

  task automatic test_status_edges();
    int passes;
    watchdog_cycles = 1500000;
    edge_checks = 1'b1;
    apb_gap_pct = 0;

    // running edge, also the raise of every request, once per reset
    passes = 0;
    do begin
      if (passes > 0) begin
        reset_hold = rnd_range(2, 6);
        while (rst_ni) @(negedge clk_i);
        while (!rst_ni) @(negedge clk_i);
      end
      wait_lock();
      links_quiet();
      apb_write(REG_XID_LOAD_VALUE, rnd(4096));
      apb_write(REG_EVT_RESET_VALUE, rnd(65536));
      wait_crossing_phase(20, 0);
      write_requests(INIT_XINGS, passes % REQUEST_COUNT);
      pending_fall_at = INIT_XINGS;
      status_burst(INIT_XINGS, 2 + passes % 4);
      passes++;
    end while (passes < 8 && !(passes >= 2 && edges_covered(running_edge_reads)));
    $display("FIGURE status_edges running edge: %0d resets, STATUS reads completed 3 cycles before to 3 after phase 0 of crossing %0d:%s, cycles waited:%s",
             passes - 1, INIT_XINGS, edge_line(running_edge_reads), edge_line(running_edge_held));
    if (!edges_covered(running_edge_reads)) fail("STATUS not read in phase 8 before and phase 2 after the running edge");

    // pending bits, five requests raised together with the last write rotated
    apb_gap_pct = 30;
    wait_until_crossing(INIT_XINGS + 1025);
    wait_status_clear(32'hFF << ST_SWAP_PENDING);
    passes = 0;
    do begin
      longint at;
      apb_gap_pct = 0;
      at = q + 6;
      pending_fall_at = at;
      apb_write(REG_XID_LOAD_VALUE, rnd(4096));
      apb_write(REG_EVT_RESET_VALUE, rnd(65536));
      write_requests(at, passes % REQUEST_COUNT);
      if (q >= at - 1) fail($sformatf("requests for crossing %0d written too late", at));
      status_burst(at, 2 + passes % 4);
      apb_gap_pct = 30;
      wait_until_crossing(at + 1025);
      wait_status_clear(32'hFF << ST_SWAP_PENDING);
      passes++;
    end while (passes < 10 && !(passes >= REQUEST_COUNT && edges_covered(pending_edge_reads)));
    $display("FIGURE status_edges pending edge: %0d raises, STATUS reads completed 3 cycles before to 3 after phase 0 of the raise crossing:%s, cycles waited:%s",
             passes, edge_line(pending_edge_reads), edge_line(pending_edge_held));
    $display("FIGURE status_edges STATUS reads right behind the request write (swap, snapshot, luminosity swap, pointer reset, ID load): %0d %0d %0d %0d %0d, nearest %0d cycles after the write",
             pending_rise_reads[0], pending_rise_reads[1], pending_rise_reads[2],
             pending_rise_reads[3], pending_rise_reads[4], pending_rise_nearest);
    $display("FIGURE status_edges STATUS reads checked exactly: %0d", status_exact_checks);
    if (!edges_covered(pending_edge_reads)) fail("STATUS not read in phase 8 before and phase 2 after a pending edge");
    for (int r = 0; r < REQUEST_COUNT; r++) begin
      if (pending_rise_reads[r] == 0) fail($sformatf("STATUS never read right behind the write that sets pending bit %0d", pending_bit(r)));
    end
    phase_sweep();
    drain_and_finish(0);
  endtask

  // One read set up in every phase, to show the phases in which a read can complete.
  task automatic phase_sweep();
    int unsigned live[3];
    live = '{REG_STATUS, REG_XNUM, REG_XID};
    apb_gap_pct = 0;
    for (int r = 0; r < 3; r++) begin
      for (int p = 0; p < PHASES; p++) begin
        wait_crossing_phase(q + 1, (p + PHASES - 1) % PHASES);
        queue_access(1'b0, live[r], '0);
        wait_apb_idle();
      end
    end
    apb_gap_pct = 30;
    for (int p = 0; p < PHASES; p++) begin
      string line;
      line = "";
      for (int c = 0; c < PHASES; c++) line = {line, $sformatf(" %0d", read_phase_seen[p][c])};
      $display("FIGURE page-0 reads of running crossings set up in phase %0d, completed in phases 0 to 8:%s",
               p, line);
    end
  endtask

  // LUMINOSITY BIN PAST 2^32
  // Every running crossing adds up to 0xFFFF to one bin, so a bin passes 2^32 after 65,538
  // crossings. Polarization 5 carries almost every crossing, 6 every 97th.
  localparam longint WIDE_CROSSINGS = 70000;

  function automatic logic [15:0] wide_lumi(longint crossing);
    return crossing % 8 == 0 ? 16'hFFFF ^ 16'((crossing / 8) % 256) : 16'hFFFF;
  endfunction

  function automatic logic [3:0] wide_pol(longint crossing);
    return crossing % 97 == 0 ? 4'd6 : 4'd5;
  endfunction

  task automatic test_lumi_wide();
    longint      first;
    longint      last;
    longint      sums[16];
    logic [31:0] low;
    logic [31:0] high;
    watchdog_cycles = 2000000;
    wait_lock();
    links_quiet();
    arm_swap_at_start();

    // every bin in group 0, whatever the busy lines
    busy_random(5, 20);
    first = INIT_XINGS + 8;
    last = first + WIDE_CROSSINGS;
    for (longint c = first - 4; c <= last + 8; c++) begin
      lumi_item_t item;
      item.lumi = wide_lumi(c);
      item.pol = wide_pol(c);
      lumi_plan[c] = item;
    end
    request_at(REG_LUMI_SWAP_AT, first);
    wait_until_crossing(first + 1100);
    wait_status_clear(32'h1 << ST_LUMI_PENDING | 32'h1 << ST_LUMI_BUSY);
    request_at(REG_LUMI_SWAP_AT, last);
    wait_until_crossing(last + 4);

    // aligned crossings first to last-1, sampled in port crossings first+1 to last
    for (int b = 0; b < 16; b++) sums[b] = 0;
    for (longint c = first + 1; c <= last; c++) sums[wide_pol(c)] += longint'(wide_lumi(c));
    for (int b = 0; b < 16; b++) begin
      apb_read(REG_LUMI_BIN + 8 * b, low);
      apb_read(REG_LUMI_BIN + 8 * b + 4, high);
      if ({high[15:0], low} != 48'(sums[b]) || high[31:16] != 0) begin
        fail($sformatf("LUMI_BIN[%0d] reads %04h_%08h, the crossings driven sum to %012h", b,
                       high, low, sums[b]));
      end
    end
    $display("FIGURE lumi_wide: LUMI_BIN[5] %012h and LUMI_BIN[6] %012h over crossings %0d to %0d",
             sums[5], sums[6], first, last - 1);
    if (sums[5] < 64'h1_0000_0000) fail("LUMI_BIN[5] did not pass 2^32");

    // The high word returns the value latched by the last low-word read of the page, also
    // when it belongs to another bin.
    apb_read(REG_LUMI_BIN + 8 * 5, low);
    apb_read(REG_LUMI_BIN + 8 * 6 + 4, high);
    if (high != 32'(sums[5] >> 32)) begin
      fail($sformatf("LUMI_BIN[6] high word %08h after the low word of LUMI_BIN[5], expected the latched %08h",
                     high, 32'(sums[5] >> 32)));
    end
    drain_and_finish(0);
  endtask

  // DISPATCH
  initial begin
    #1;
    if (test_name == "xnum_start") begin
      test_started = 1'b1;
      test_xnum_start();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "status_edges") begin
      test_started = 1'b1;
      test_status_edges();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "lumi_wide") begin
      test_started = 1'b1;
      test_lumi_wide();
      finish_requested = 1'b1;
    end
  end
