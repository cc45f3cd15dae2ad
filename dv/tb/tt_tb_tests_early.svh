  // REQUESTS WRITTEN BEFORE CROSSING 0
  localparam logic [15:0] EARLY_EVENT_VALUE = 16'h1234;
  localparam logic [11:0] EARLY_LOCAL_VALUE = 12'h777;
  localparam int          EARLY_HOLD_CYCLES = 60;  // strobe low from the reset release
  localparam longint      EARLY_LAST_CROSSING = 3;

  longint early_checks = 0;

  // Values from the interface specification for a read completed in crossing c, with every
  // request raised at crossing r. Crossing 0 has L = 0 and E = 0, and the swap and
  // luminosity swap are the first after reset, so their busy bits are set in r to r+3.
  function automatic logic [31:0] early_xid(longint crossing, longint raise);
    if (crossing < raise) return {16'(crossing), 4'b0, 12'(crossing)};
    return {EARLY_EVENT_VALUE + 16'(crossing - raise), 4'b0, EARLY_LOCAL_VALUE + 12'(crossing - raise)};
  endfunction

  function automatic logic [31:0] early_status(longint crossing, longint raise);
    logic [31:0] status;
    bit          raised;
    raised = crossing >= raise;
    status = '0;
    status[ST_LOCKED] = 1'b1;
    status[ST_SWAP_PENDING] = !raised;
    status[ST_LUMI_PENDING] = !raised;
    status[ST_PTR_PENDING] = !raised;
    status[ST_XID_PENDING] = !raised;
    status[ST_SWAP_BUSY] = raised && crossing <= raise + 3;
    status[ST_LUMI_BUSY] = raised && crossing <= raise + 3;
    status[ST_LUMI_TABLE] = raised;
    return status;
  endfunction

  function automatic apb_done_t early_last_access(int unsigned addr);
    apb_done_t done;
    done = apb_log[apb_log.size() - 1];
    if (32'(done.addr) != addr) fail($sformatf("access log ends with 0x%04h, not 0x%04h", done.addr, addr));
    return done;
  endfunction

  // XID then STATUS, queued after the drivers of the last phase before crossing c, so the first
  // is set up in phase 0 or 1 and the second in the cycle after the first completes. Both must
  // complete in crossing c. The model compares the same reads in the monitor.
  task automatic early_reads(input longint crossing, input longint raise, input string what);
    int          first;
    logic [31:0] expected;
    apb_done_t   done;
    forever begin
      if (locked && (q >= crossing || (q == crossing - 1 && phase == PHASES - 1))) break;
      @(negedge clk_i);
      #1;
    end
    first = apb_log.size();
    queue_access(1'b0, REG_XID, '0);
    queue_access(1'b0, REG_STATUS, '0);
    wait_apb_idle();
    if (apb_log.size() != first + 2) fail($sformatf("%s: %0d accesses logged for two reads", what, apb_log.size() - first));
    for (int i = first; i < apb_log.size(); i++) begin
      done = apb_log[i];
      if (done.write || done.err || done.crossing != crossing) begin
        fail($sformatf("%s: read of 0x%04h meant for crossing %0d completed in crossing %0d phase %0d (pslverr %0d)",
                       what, done.addr, crossing, done.crossing, done.phase, done.err));
        continue;
      end
      expected = 32'(done.addr) == REG_XID ? early_xid(crossing, raise) : early_status(crossing, raise);
      early_checks++;
      if (done.data != expected) begin
        fail($sformatf("%s: %0s reads %08h in crossing %0d, the specification gives %08h (raise at crossing %0d)",
                       what, 32'(done.addr) == REG_XID ? "XID" : "STATUS", done.data, crossing,
                       expected, raise));
      end
    end
  endtask

  // Seed 1 writes 0, seed 2 0xFFFFFFFF, seed 3 0 with PTR_RESET_AT written between the locking
  // strobe and crossing 0, seed 4 writes 1 and seed 5 writes 2.
  task automatic test_early_requests();
    logic [31:0] value;
    logic [31:0] distance;
    logic [31:0] data;
    bit          after_lock;
    longint      raise;
    longint      snapshot_at;
    longint      release_at;
    longint      strobe_at;
    apb_done_t   done;
    int unsigned readback[$];
    string       what;
    watchdog_cycles = 200000;
    apb_gap_pct = 0;
    apb_log_on = 1'b1;
    case (seed)
      2: value = 32'hFFFF_FFFF;
      4: value = 32'd1;
      5: value = 32'd2;
      default: value = 32'd0;
    endcase
    after_lock = seed == 3;

    // counted as written in crossing 0, late when (value - 1) mod 2^32 >= 2^31
    distance = value - 32'd1;
    raise = distance[31] ? 1 : 1 + longint'(distance);
    what = $sformatf("requests = %08h", value);
    if (after_lock) what = {what, ", PTR_RESET_AT after the locking strobe"};

    // The power-up reset is asserted at 1 ps, when this test starts, so the test must see it
    // asserted before it waits for the release.
    strobe_hold = 1'b1;
    wait (!rst_ni);
    wait (rst_ni);
    release_at = cycle_count;

    // writes inside the hold
    apb_write(REG_EVT_RESET_VALUE, 32'(EARLY_EVENT_VALUE));
    apb_write(REG_XID_LOAD_VALUE, 32'(EARLY_LOCAL_VALUE));
    if (!after_lock) apb_write(REG_PTR_RESET_AT, value);
    apb_write(REG_XID_LOAD_AT, value);
    apb_write(REG_LUMI_SWAP_AT, value);
    apb_write(REG_SWAP_AT, value);
    if (cycle_count >= release_at + EARLY_HOLD_CYCLES) begin
      fail($sformatf("%s: writes before the lock completed %0d cycles after the reset release, the strobe is held for %0d",
                     what, cycle_count - release_at, EARLY_HOLD_CYCLES));
    end
    foreach (apb_log[i]) begin
      if (apb_log[i].locked || apb_log[i].err) begin
        fail($sformatf("%s: write of 0x%04h completed after the lock or refused (pslverr %0d)",
                       what, apb_log[i].addr, apb_log[i].err));
      end
    end

    // The hold is cleared just after a rising edge, away from the falling edge at which the
    // strobe driver reads it, so the first strobe can come at the 60th falling edge after the
    // release.
    do begin
      @(posedge clk_i);
      #1;
    end while (cycle_count < release_at + EARLY_HOLD_CYCLES);
    if (locked) fail($sformatf("%s: phase locked while the strobe was held low", what));
    strobe_hold = 1'b0;

    // Queued in the cycle of the locking strobe, so the write is set up in phase 1 and its wait
    // of at most 7 cycles ends before crossing 0.
    while (!locked) begin
      @(posedge clk_i);
      #1;
    end
    strobe_at = cycle_count - release_at - 1;
    if (strobe_at < EARLY_HOLD_CYCLES || strobe_at >= EARLY_HOLD_CYCLES + int'(PHASES)) begin
      fail($sformatf("%s: locking strobe %0d cycles after the reset release, not in the strobe period after the hold of %0d cycles",
                     what, strobe_at, EARLY_HOLD_CYCLES));
    end
    links_quiet();
    if (after_lock) begin
      apb_write(REG_PTR_RESET_AT, value);
      done = early_last_access(REG_PTR_RESET_AT);
      if (!done.locked || done.crossing >= 0 || done.err) begin
        fail($sformatf("%s: PTR_RESET_AT write completed in crossing %0d phase %0d, not between the locking strobe and crossing 0",
                       what, done.crossing, done.phase));
      end
    end

    // XID and STATUS in crossings 0 to 3
    for (longint crossing = 0; crossing <= EARLY_LAST_CROSSING; crossing++) begin
      early_reads(crossing, raise, what);
    end

    // read back the last value written, after the raise
    readback = '{REG_PTR_RESET_AT, REG_XID_LOAD_AT, REG_LUMI_SWAP_AT, REG_SWAP_AT};
    foreach (readback[i]) begin
      apb_read(readback[i], data);
      if (data != value) begin
        fail($sformatf("%s: request register 0x%04h reads back %08h", what, readback[i], data));
      end
    end

    // No late request is counted in the start-up interval. The snapshot is requested four
    // crossings ahead, so that its own write is not late.
    apb_gap_pct = 30;
    wait_until_crossing(INIT_XINGS + 4);
    irq_expect('0, IRQ_ALL & ~(32'h1 << IRQ_LATE), what);
    snapshot_at = q + 4;
    request_at(REG_SNAP_AT, snapshot_at);
    wait_until_crossing(snapshot_at + 4);
    wait_status_clear(32'h1 << ST_SNAP_PENDING | 32'h1 << ST_SNAP_BUSY);
    apb_read(REG_LATE_REQUESTS, data);
    if (data != 0) fail($sformatf("%s: LATE_REQUESTS reads %0d after the start-up interval", what, data));
    $display("FIGURE early_requests: %s, locking strobe %0d cycles after the reset release, raised at crossing %0d, %0d XID and STATUS reads of crossings 0 to %0d checked against the specification",
             what, strobe_at, raise, early_checks, EARLY_LAST_CROSSING);
    if (early_checks != 2 * (EARLY_LAST_CROSSING + 1)) fail($sformatf("%s: %0d reads checked", what, early_checks));
    apb_log_on = 1'b0;
    drain_and_finish(0);
  endtask

  initial begin
    #1;
    if (test_name == "early_requests") begin
      test_started = 1'b1;
      test_early_requests();
      finish_requested = 1'b1;
    end
  end
