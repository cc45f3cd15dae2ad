  // LUMINOSITY SWAPS AGAINST THE SCRUB
  // The luminosity traffic repeats every 80 crossings, so from the second swap on every scrub
  // rewrites the same bins and lasts as long as the one before. Accesses are placed in the
  // first and last cycles of a scrub from the cycles the previous scrub showed on
  // u_dut.lumi_busy. The net times the stimulus only, and no expected value comes from it.
  // An access is placed in a cycle when its first access cycle (the cycle after its setup)
  // falls there, because a write to a request register may wait for phase 0 to complete.
  localparam int REQUEST_EARLY = 0;  // due before r+1024
  localparam int REQUEST_EXACT = 1;  // due at r+1024
  localparam int REQUEST_LATE = 2;  // 2^31 or more crossings ahead
  localparam int REQUEST_AFTER = 3;  // due after r+1024
  localparam int BIN_READ = 4;  // LUMI_BIN read in place of a write
  localparam int SCRUB_CASES = 5;
  localparam int SCRUB_ROUNDS = 16;
  localparam int SCRUB_AFTER_AHEAD = 24;  // crossings past r+1024 of REQUEST_AFTER
  localparam int SCRUB_BIN = 16 * 2 + 7;  // bin read after the scrub, hit by the traffic

  typedef struct {
    string name;
    int    first;  // access in the scrub's first cycle
    int    last;  // access in its last cycle, or -1
    int    after;  // access in the first cycle after it, or -1
  } scrub_case_t;

  bit          scrub_watch = 1'b0;
  bit          scrub_traffic_on = 1'b0;
  bit          scrub_busy_last = 1'b0;
  longint      scrub_rises[$];  // cycles 9q+phase where lumi_busy rose
  longint      scrub_falls[$];  // first cycles low again
  logic [11:0] scrub_bin_log[RING];  // bin of each aligned crossing
  logic [15:0] scrub_lumi_log[RING];
  logic [31:0] scrub_group_mask[N_BUSY_GROUPS];
  longint      scrub_raises[$];  // every luminosity swap since reset, by the rule of the specification
  longint      scrub_rise_offset = -1;  // from phase 0 of the raise crossing
  longint      scrub_length = -1;
  int          scrub_done[SCRUB_CASES];
  int          scrub_tries[SCRUB_CASES];
  longint      scrub_bins_checked = 0;
  longint      scrub_status_checked = 0;

  function automatic scrub_case_t scrub_case(int index);
    scrub_case_t entry;
    entry.last = -1;
    entry.after = -1;
    case (index)
      0: begin
        entry.name = "early in the first cycle, due at r+1024 in the last";
        entry.first = REQUEST_EARLY;
        entry.last = REQUEST_EXACT;
      end
      1: begin
        entry.name = "due at r+1024 in the first cycle, LUMI_BIN read after the scrub";
        entry.first = REQUEST_EXACT;
        entry.after = BIN_READ;
      end
      2: begin
        entry.name = "late in the first cycle, early after the scrub";
        entry.first = REQUEST_LATE;
        entry.after = REQUEST_EARLY;
      end
      3: begin
        entry.name = "early in the first cycle, late in the last";
        entry.first = REQUEST_EARLY;
        entry.last = REQUEST_LATE;
      end
      default: begin
        entry.name = "late in the first cycle, due after r+1024 after the scrub";
        entry.first = REQUEST_LATE;
        entry.after = REQUEST_AFTER;
      end
    endcase
    return entry;
  endfunction

  function automatic string request_kind_name(int kind);
    case (kind)
      REQUEST_EARLY: return "early";
      REQUEST_EXACT: return "r+1024";
      REQUEST_LATE: return "late";
      REQUEST_AFTER: return "after r+1024";
      default: return "LUMI_BIN read";
    endcase
  endfunction

  function automatic longint cycle_now();
    return longint'(PHASES) * q + longint'(phase);
  endfunction

  // LUMINOSITY TRAFFIC
  function automatic logic [N_PARTITIONS-1:0] scrub_busy_of(longint crossing);
    int select;
    select = int'((crossing / 16) % 5);
    return select == 0 ? '0 : N_PARTITIONS'(1) << (select - 1);
  endfunction

  task automatic scrub_traffic();
    forever begin
      @(negedge clk_i);
      #1;
      if (scrub_traffic_on && rst_ni && locked && q >= 0 && phase == 0) busy_force = scrub_busy_of(q);
    end
  endtask

  // polarization of aligned crossing m is m mod 16
  function automatic void plan_scrub_lumi(longint from, longint to);
    for (longint c = from; c <= to; c++) begin
      lumi_item_t item;
      item.lumi = 16'(rnd_range(1, 65535));
      item.pol = 4'((c - 1) % 16);
      lumi_plan[c] = item;
    end
  endfunction

  task automatic scrub_setup();
    for (int g = 0; g < N_BUSY_GROUPS; g++) begin
      scrub_group_mask[g] = 32'h1 << g;
      apb_write(REG_GROUP_MASK + 4 * g, scrub_group_mask[g]);
    end
    request_at(REG_SWAP_AT, INIT_XINGS);
    plan_scrub_lumi(INIT_XINGS, INIT_XINGS + 24000);
    scrub_traffic_on = 1'b1;
  endtask

  // BINS AND THE SCRUB FROM THE PORTS
  always @(posedge clk_i) begin
    if (scrub_watch && rst_ni && locked && q >= 0) begin
      bit busy_now;
`ifndef TT_GATE_NETLIST
      busy_now = u_dut.lumi_busy;
`else
      busy_now = 1'b0;
`endif
      if (busy_now && !scrub_busy_last) scrub_rises.push_back(cycle_now());
      if (!busy_now && scrub_busy_last) scrub_falls.push_back(cycle_now());
      scrub_busy_last = busy_now;

      // lumi_i of aligned crossing q-1 with the busy vector of that crossing
      if (phase == 0 && q >= longint'(INIT_XINGS) + 1) begin
        longint     m;
        logic [7:0] group;
        m = q - 1;
        group = '0;
        for (int g = 0; g < N_BUSY_GROUPS; g++) group[g] = (spec_busy[int'(m % RING)] & scrub_group_mask[g]) != 0;
        scrub_bin_log[int'(m % RING)] = {group, polarization_i};
        scrub_lumi_log[int'(m % RING)] = lumi_i;
      end
    end else begin
      scrub_busy_last = 1'b0;
    end
  end

  function automatic longint scrub_bin_sum(int bin, longint from, longint to);
    longint sum;
    sum = 0;
    for (longint m = from; m < to; m++) begin
      if (scrub_bin_log[int'(m % RING)] == 12'(bin)) sum += longint'(scrub_lumi_log[int'(m % RING)]);
    end
    return sum;
  endfunction

  // The 80 bins of the traffic and three it never hits, or 16 of them and one of the three
  // in turn, which fit between the end of a scrub and the next raise.
  int scrub_bin_turn = 0;

  task automatic scrub_read_bins(input longint from, input longint to, input string what,
                                 input bit every_bin);
    int          traffic_bins[$];
    int          idle_bins[$];
    int          bin_list[$];
    logic [47:0] value;
    longint      expected;
    for (int s = 0; s < 5; s++) begin
      for (int p = 0; p < 16; p++) traffic_bins.push_back(16 * (s == 0 ? 0 : 1 << (s - 1)) + p);
    end
    idle_bins = '{16 * 3 + 5, 16 * 16 + 2, 4095};
    if (every_bin) begin
      bin_list = {traffic_bins, idle_bins};
    end else begin
      for (int i = 0; i < 16; i++) bin_list.push_back(traffic_bins[(16 * scrub_bin_turn + i) % 80]);
      bin_list.push_back(idle_bins[scrub_bin_turn % 3]);
      scrub_bin_turn++;
    end
    foreach (bin_list[i]) begin
      read_wide(REG_LUMI_BIN + 8 * bin_list[i], value);
      expected = scrub_bin_sum(bin_list[i], from, to);
      scrub_bins_checked++;
      if (value != 48'(expected)) begin
        fail($sformatf("%s: LUMI_BIN[%0d] reads %012h, the crossings %0d to %0d driven sum to %012h",
                       what, bin_list[i], value, from, to - 1, expected));
      end
    end
  endtask

  // STATUS AROUND A RAISE
  function automatic void scrub_status_check(apb_done_t done, int pending, string what);
    int raised;
    raised = 0;
    foreach (scrub_raises[i]) if (scrub_raises[i] <= done.crossing) raised++;
    scrub_status_checked++;
    if (done.data[ST_LUMI_TABLE] != 1'(raised % 2)) begin
      fail($sformatf("%s: STATUS %08h in crossing %0d has active table %0d, %0d luminosity swaps raised by then",
                     what, done.data, done.crossing, done.data[ST_LUMI_TABLE], raised));
    end
    if (pending >= 0 && done.data[ST_LUMI_PENDING] != 1'(pending)) begin
      fail($sformatf("%s: STATUS %08h in crossing %0d has luminosity swap pending %0d, expected %0d",
                     what, done.data, done.crossing, done.data[ST_LUMI_PENDING], pending));
    end
  endfunction

  task automatic scrub_status(input longint crossing, input int at_phase, input int pending,
                              input string what);
    logic [31:0] data;
    if (q > crossing || (q == crossing && phase > at_phase)) begin
      fail($sformatf("%s: STATUS read planned for phase %0d of crossing %0d, now crossing %0d phase %0d",
                     what, at_phase, crossing, q, phase));
      return;
    end
    wait_crossing_phase(crossing, at_phase);
    apb_read(REG_STATUS, data);
    scrub_status_check(apb_log[$], pending, what);
    if (apb_log[$].crossing != crossing) begin
      fail($sformatf("%s: STATUS read set up in crossing %0d completed in crossing %0d", what,
                     crossing, apb_log[$].crossing));
    end
  endtask

  // PLACED ACCESSES
  // Pushed two cycles ahead, so the driver sets the access up in the cycle before the target.
  function automatic longint access_start(apb_done_t done);
    return longint'(PHASES) * done.crossing + done.phase - done.wait_cycles + 1;
  endfunction

  task automatic place_access(input bit write, input int unsigned addr, input logic [31:0] data,
                              input longint target, output apb_done_t done);
    logic [31:0] rdata;
    bit          err;
    while (apb_queue.size() > 0) @(negedge clk_i);
    do begin
      @(negedge clk_i);
      #1;
    end while (cycle_now() < target - 2);
    apb_access(write, addr, data, 4'hF, rdata, err);
    done = apb_log[$];
  endtask

  function automatic logic [31:0] request_value(int kind, longint target, longint raised);
    longint crossing;
    crossing = target / PHASES;
    case (kind)
      REQUEST_EARLY: return 32'(crossing + 2);
      REQUEST_EXACT: return 32'(raised + LUMI_SWAP_SPACING);
      REQUEST_LATE: return 32'(crossing - 9);
      default: return 32'(raised + LUMI_SWAP_SPACING + SCRUB_AFTER_AHEAD);
    endcase
  endfunction

  task automatic place_kind(input int kind, input longint target, input longint raised,
                            output apb_done_t done);
    if (kind == BIN_READ) place_access(1'b0, REG_LUMI_BIN + 8 * SCRUB_BIN, '0, target, done);
    else place_access(1'b1, REG_LUMI_SWAP_AT, request_value(kind, target, raised), target, done);
  endtask

  // crossing a LUMI_SWAP_AT write asks for, c+1 when late
  function automatic longint request_due(apb_done_t done);
    int ahead;
    ahead = int'(done.data - 32'(done.crossing + 1));
    return done.crossing + 1 + (ahead < 0 ? 0 : longint'(ahead));
  endfunction

  function automatic bit request_late(apb_done_t done);
    return int'(done.data - 32'(done.crossing + 1)) < 0;
  endfunction

  // The raise the testbench tracks must agree with the one worked out here.
  function automatic void scrub_expect_raise(longint raise, string what);
    scrub_raises.push_back(raise);
    if (!lumi_pending || lumi_raise != raise) begin
      fail($sformatf("%s: luminosity swap expected at crossing %0d, the testbench tracks %0s%0d", what,
                     raise, lumi_pending ? "" : "none pending, last ", lumi_pending ? lumi_raise : last_lumi_raised));
    end
  endfunction

  // Waits for the end of the scrub of the swap at raise, and returns its rise and fall.
  task automatic scrub_wait_end(input longint raise, output longint rise, output longint fall);
    rise = -1;
    fall = -1;
    forever begin
      foreach (scrub_rises[i]) begin
        if (rise < 0 && scrub_rises[i] >= longint'(PHASES) * (raise - 1)) rise = scrub_rises[i];
      end
      if (rise >= 0) begin
        foreach (scrub_falls[i]) if (fall < 0 && scrub_falls[i] > rise) fall = scrub_falls[i];
      end
      if (fall >= 0) break;
      if (q > raise + LUMI_BUSY_XINGS + 8) begin
        fail($sformatf("u_dut.lumi_busy shows no whole scrub after the luminosity swap at %0d", raise));
        return;
      end
      @(negedge clk_i);
    end
  endtask

  // ONE ROUND
  // Starts before the raise of the pending swap and ends with the next swap pending.
  task automatic scrub_round(input int index, output bit placed);
    scrub_case_t entry;
    longint      raise;
    longint      previous;
    longint      first_target;
    longint      rise;
    longint      fall;
    longint      next_raise;
    apb_done_t   first_done;
    apb_done_t   second_done;
    apb_done_t   last_write;
    apb_done_t   status_done;
    bit          hit_first;
    bit          hit_second;
    logic [31:0] data;
    string       what;
    entry = scrub_case(index);
    raise = scrub_raises[$];
    previous = scrub_raises.size() > 1 ? scrub_raises[$-1] : INIT_XINGS;
    what = $sformatf("swap at %0d, case %0d (%s)", raise, index, entry.name);
    scrub_tries[index]++;

    scrub_status(raise - 1, 3, 1, {what, ", crossing before the raise"});
    first_target = longint'(PHASES) * raise + scrub_rise_offset;
    place_kind(entry.first, first_target, raise, first_done);
    last_write = first_done;
    apb_read(REG_STATUS, data);
    status_done = apb_log[$];
    scrub_status_check(status_done, 1, {what, ", after the first write"});

    if (entry.last >= 0) begin
      place_kind(entry.last, first_target + scrub_length - 1, raise, second_done);
    end else begin
      place_kind(entry.after, first_target + scrub_length, raise, second_done);
    end
    if (second_done.write) last_write = second_done;
    if (!second_done.write) begin
      longint expected;
      expected = scrub_bin_sum(SCRUB_BIN, previous, raise);
      scrub_bins_checked++;
      if (second_done.data != 32'(expected)) begin
        fail($sformatf("%s: LUMI_BIN[%0d] low word in crossing %0d reads %08h, the crossings %0d to %0d driven sum to %012h",
                       what, SCRUB_BIN, second_done.crossing, second_done.data, previous, raise - 1, expected));
      end
    end

    scrub_wait_end(raise, rise, fall);
    if (fall < 0) begin
      placed = 1'b0;
      return;
    end
    hit_first = access_start(first_done) == rise;
    hit_second = access_start(second_done) == (entry.last >= 0 ? fall - 1 : fall);
    placed = hit_first && hit_second;
    $display("FIGURE lumi_swap_scrub: swap at %0d, scrub cycles %0d to %0d of the raise crossing (%0d cycles), case %0d %0s: %0s issued %0s, completed in crossing %0d phase %0d (waited %0d), %0s issued %0s, completed in crossing %0d phase %0d (waited %0d)",
             raise, rise - longint'(PHASES) * raise, fall - 1 - longint'(PHASES) * raise, fall - rise,
             index, placed ? "placed" : "missed", request_kind_name(entry.first),
             hit_first ? "in the first cycle" : "off the first cycle", first_done.crossing,
             first_done.phase, first_done.wait_cycles,
             request_kind_name(entry.last >= 0 ? entry.last : entry.after),
             hit_second ? (entry.last >= 0 ? "in the last cycle" : "in the first cycle after") :
             (entry.last >= 0 ? "off the last cycle" : "off the first cycle after"),
             second_done.crossing, second_done.phase, second_done.wait_cycles);
    scrub_rise_offset = rise - longint'(PHASES) * raise;
    scrub_length = fall - rise;

    // the last write decides the next raise
    next_raise = request_due(last_write);
    if (next_raise < raise + LUMI_SWAP_SPACING) next_raise = raise + LUMI_SWAP_SPACING;
    scrub_expect_raise(next_raise, what);
    scrub_read_bins(previous, raise, what, 1'b0);
  endtask

  task automatic test_lumi_swap_scrub();
    longint      first_raise;
    longint      rise;
    longint      fall;
    longint      late_expected;
    int          rounds;
    logic [31:0] data;
    apb_done_t   done;
    watchdog_cycles = 600000;
`ifdef TT_GATE_NETLIST
    fail("lumi_swap_scrub times its stimulus by u_dut.lumi_busy, which a netlist build leaves out");
`endif
    scrub_watch = 1'b1;
    apb_log_on = 1'b1;
    fork
      scrub_traffic();
    join_none
    wait_lock();
    links_quiet();
    scrub_setup();
    apb_gap_pct = 0;

    // first swap after reset, raised where it is requested
    first_raise = INIT_XINGS + 120;
    request_at(REG_LUMI_SWAP_AT, first_raise);
    scrub_expect_raise(first_raise, "first swap after reset");
    scrub_status(first_raise - 1, 3, 1, "first swap, crossing before the raise");
    scrub_status(first_raise, 2, 0, "first swap, raise crossing");

    // an early request in the middle of the scrub, held to r+1024
    wait_until_crossing(first_raise + 300);
    apb_write(REG_LUMI_SWAP_AT, 32'(q + 5));
    done = apb_log[$];
    scrub_wait_end(first_raise, rise, fall);
    if (fall < 0) begin
      drain_and_finish(0);
      return;
    end
    scrub_rise_offset = rise - longint'(PHASES) * first_raise;
    scrub_length = fall - rise;
    $display("FIGURE lumi_swap_scrub: swap at %0d, scrub cycles %0d to %0d of the raise crossing (%0d cycles), early request in crossing %0d",
             first_raise, scrub_rise_offset, scrub_rise_offset + scrub_length - 1, scrub_length,
             done.crossing);
    scrub_expect_raise(first_raise + LUMI_SWAP_SPACING, "early request in the first scrub");
    scrub_read_bins(INIT_XINGS, first_raise, "first swap", 1'b0);

    // every case placed once, each tried again in a later round when it misses
    rounds = 0;
    for (int index = 0; index < SCRUB_CASES; index++) begin
      while (scrub_done[index] == 0 && scrub_tries[index] < 3 && rounds < SCRUB_ROUNDS) begin
        bit placed;
        scrub_round(index, placed);
        rounds++;
        if (placed) scrub_done[index]++;
      end
    end

    // the last raise, with no write after it
    scrub_status(scrub_raises[$] - 1, 3, 1, "last swap, crossing before the raise");
    scrub_status(scrub_raises[$], 2, 0, "last swap, raise crossing");
    scrub_wait_end(scrub_raises[$], rise, fall);
    scrub_read_bins(scrub_raises[$-1], scrub_raises[$], "last swap", 1'b1);

    // late request writes of the running crossings, the snapshot's own included
    snapshot_now();
    late_expected = 0;
    foreach (apb_log[i]) begin
      done = apb_log[i];
      if (done.write && !done.err && request_index(done.addr) >= 0 && done.crossing >= longint'(INIT_XINGS) &&
          done.crossing < last_snap_raised && request_late(done)) begin
        late_expected++;
      end
    end
    apb_read(REG_LATE_REQUESTS, data);
    if (longint'(data) != late_expected) begin
      fail($sformatf("LATE_REQUESTS reads %0d, %0d late request writes", data, late_expected));
    end

    // Reset in a scrub. The first swap after it is raised in the start-up interval, within a
    // few crossings of the last one before the reset, and the next is held 1024 crossings.
    apb_write(REG_LUMI_SWAP_AT, 32'(q + 1));
    scrub_expect_raise(later_of(request_due(apb_log[$]), scrub_raises[$] + LUMI_SWAP_SPACING),
                       "swap before the reset");
    wait_until_crossing(scrub_raises[$] + 10);
    reset_hold = rnd_range(2, 6);
    while (rst_ni) @(negedge clk_i);
    scrub_raises.delete();
    scrub_rises.delete();
    scrub_falls.delete();
    wait_lock();
    apb_write(REG_LUMI_SWAP_AT, 4);
    if (apb_log[$].crossing >= 3) fail($sformatf("LUMI_SWAP_AT written in crossing %0d, after crossing 2", apb_log[$].crossing));
    scrub_expect_raise(4, "first swap after the reset");
    scrub_status(3, 3, 1, "first swap after the reset, crossing before the raise");
    scrub_status(4, 2, 0, "first swap after the reset, raise crossing");
    apb_write(REG_LUMI_SWAP_AT, 20);
    scrub_expect_raise(4 + LUMI_SWAP_SPACING, "second swap after the reset");
    scrub_setup();
    scrub_status(scrub_raises[$] - 1, 3, 1, "second swap after the reset, crossing before the raise");
    scrub_status(scrub_raises[$], 2, 0, "second swap after the reset, raise crossing");
    // read while the scrub runs, which the reads must not wait for
    wait_until_crossing(scrub_raises[$] + 4);
    scrub_read_bins(INIT_XINGS, scrub_raises[$], "second swap after the reset", 1'b1);
    scrub_wait_end(scrub_raises[$], rise, fall);
    $display("FIGURE lumi_swap_scrub: swap at %0d after the reset, scrub cycles %0d to %0d of the raise crossing, bins read up to crossing %0d",
             scrub_raises[$], rise - longint'(PHASES) * scrub_raises[$],
             fall - 1 - longint'(PHASES) * scrub_raises[$], apb_log[$].crossing);

    $display("FIGURE lumi_swap_scrub: %0d rounds, cases placed %0d %0d %0d %0d %0d of tries %0d %0d %0d %0d %0d, %0d bins and %0d STATUS reads checked, %0d late writes",
             rounds, scrub_done[0], scrub_done[1], scrub_done[2], scrub_done[3], scrub_done[4],
             scrub_tries[0], scrub_tries[1], scrub_tries[2], scrub_tries[3], scrub_tries[4],
             scrub_bins_checked, scrub_status_checked, late_expected);
    for (int index = 0; index < SCRUB_CASES; index++) begin
      scrub_case_t entry;
      entry = scrub_case(index);
      if (scrub_done[index] == 0) begin
        fail($sformatf("case %0d (%s) never placed at the edges of a scrub", index, entry.name));
      end
    end
    scrub_traffic_on = 1'b0;
    busy_force = '0;
    apb_gap_pct = 30;
    drain_and_finish(0);
  endtask

  // START-UP ACCESS
  localparam int STARTUP_REGS = 10;
  localparam int STARTUP_PASSES = 10;

  longint startup_refused_edge[STARTUP_REGS];  // in crossing 1023
  longint startup_taken_edge[STARTUP_REGS];  // in crossing 1024
  longint startup_before_lock = 0;
  longint startup_after_lock = 0;  // locked, before crossing 0
  longint startup_in_interval = 0;
  longint startup_edge_refused[8];  // 4 cycles before to 3 after phase 0 of crossing 1024
  longint startup_edge_taken[8];
  longint startup_releases = 0;

  function automatic int unsigned startup_addr(int index);
    case (index)
      0: return REG_RECLAIM;
      1: return REG_STALE;
      2: return REG_FREE_COUNT;
      3: return REG_ALLOCATED_COUNT;
      4: return REG_RET_VALID + 4 * 3;
      5: return REG_INPUT_COUNT + 8 * 2;
      6: return REG_INPUT_COUNT + 8 * 2 + 4;
      7: return REG_LUMI_BIN + 8 * 5;
      8: return REG_LUMI_BIN + 8 * 5 + 4;
      default: return REG_LUMI_BIN + 8 * 4095;
    endcase
  endfunction

  function automatic int startup_index(logic [15:0] addr);
    for (int i = 0; i < STARTUP_REGS; i++) if (32'(addr) == startup_addr(i)) return i;
    return -1;
  endfunction

  function automatic void queue_startup(int index);
    if (index == 0) queue_access(1'b1, REG_RECLAIM, return_word(rnd_range(1, N_TOKENS - 1), rnd(4096)));
    else queue_access(1'b0, startup_addr(index), '0);
  endfunction

  task automatic startup_touch(input int index);
    queue_startup(index);
    wait_apb_idle();
  endtask

  // Token counts after a start-up with no Initiate, where every reclaim was refused or, from
  // crossing 1024, an unknown return.
  task automatic startup_counts(input int first_record);
    logic [31:0] free_count;
    logic [31:0] allocated;
    logic [31:0] unknown;
    logic [31:0] valid;
    longint      taken;
    taken = 0;
    for (int i = first_record; i < apb_log.size(); i++) begin
      if (apb_log[i].write && 32'(apb_log[i].addr) == REG_RECLAIM && !apb_log[i].err) taken++;
    end
    apb_read(REG_FREE_COUNT, free_count);
    apb_read(REG_ALLOCATED_COUNT, allocated);
    if (free_count != N_TOKENS - 1 || allocated != 1) begin
      fail($sformatf("FREE_COUNT %0d and ALLOCATED_COUNT %0d after the start-up reclaims, expected %0d and 1",
                     free_count, allocated, N_TOKENS - 1));
    end
    snapshot_now();
    apb_read(REG_RET_UNKNOWN + 4 * 3, unknown);
    apb_read(REG_RET_VALID + 4 * 3, valid);
    apb_touch(REG_RET_DUPLICATE + 4 * 3);
    apb_touch(REG_IRQ_STATUS);
    if (longint'(unknown) != taken || valid != 0) begin
      fail($sformatf("RET_UNKNOWN[3] %0d and RET_VALID[3] %0d, %0d reclaims taken from crossing %0d, each of a token never issued",
                     unknown, valid, taken, INIT_XINGS));
    end
  endtask

  task automatic startup_pass(input int pass);
    int first_record;
    int start_phase;
    if (pass > 0) begin
      release_apb = 1'b0;
      wait_cycles(int'(rnd(PHASES)));
      reset_hold = rnd_range(2, 6);
      while (rst_ni) @(negedge clk_i);
    end
    first_record = apb_log.size();

    // presented from the first cycle after the reset, before the lock
    apb_gap_pct = 0;
    queue_startup(pass % STARTUP_REGS);
    queue_access(1'b0, REG_ID, '0);
    queue_startup((pass + 3) % STARTUP_REGS);
    queue_startup((pass + 7) % STARTUP_REGS);
    queue_startup((pass + 5) % STARTUP_REGS);
    do begin
      @(negedge clk_i);
      #1;
    end while (!after_reset);
    if (!release_apb) fail("no APB access presented in the first cycle after the reset");
    startup_releases++;
    wait_lock();
    wait_apb_idle();
    forget_staging();

    // other pages are taken in the start-up interval
    apb_gap_pct = 30;
    apb_touch(REG_STATUS);
    apb_write(REG_IRQ_ENABLE, 0);
    apb_touch(REG_RESP_OCCUPANCY);
    apb_touch(REG_HIST_OCCUPANCY);
    write_factor(0, pass + 1);
    apb_touch(REG_FACTOR);

    // token and luminosity pages at random cycles of the start-up interval
    for (int i = 0; i < 12; i++) begin
      longint room;
      room = (longint'(INIT_XINGS) - 16 - q) * PHASES;
      if (room < 20) break;
      wait_cycles(rnd_range(20, room < 700 ? int'(room) : 700));
      startup_touch(int'(rnd(STARTUP_REGS)));
    end

    // Back to back from the end of crossing 1023. A refused access takes two cycles, so the
    // second of the burst is set up in crossing 1023 and completes in crossing 1024.
    apb_gap_pct = 0;
    wait_until_crossing(INIT_XINGS - 2);
    wait_apb_idle();
    start_phase = 3 + pass % 3;
    if (q >= longint'(INIT_XINGS) - 1) fail($sformatf("accesses of the start-up interval ran into crossing %0d", q));
    wait_crossing_phase(INIT_XINGS - 1, start_phase);
    queue_startup(pass % STARTUP_REGS);
    queue_startup((pass + 3) % STARTUP_REGS);
    for (int i = 0; i < 4; i++) queue_startup((pass + 5 + i) % STARTUP_REGS);
    wait_apb_idle();
    apb_gap_pct = 30;

    for (int i = first_record; i < apb_log.size(); i++) begin
      apb_done_t done;
      int        index;
      longint    offset;
      done = apb_log[i];
      if (!refused_until_running(done.addr)) continue;
      index = startup_index(done.addr);
      if (!done.locked) startup_before_lock++;
      else if (done.crossing < 0) startup_after_lock++;
      else if (done.crossing < longint'(INIT_XINGS) - 1) startup_in_interval++;
      if (index >= 0 && done.locked && done.crossing == INIT_XINGS - 1 && done.err) startup_refused_edge[index]++;
      if (index >= 0 && done.locked && done.crossing == INIT_XINGS && !done.err) startup_taken_edge[index]++;
      offset = longint'(PHASES) * (done.crossing - INIT_XINGS) + done.phase;
      if (done.locked && offset >= -4 && offset <= 3) begin
        if (done.err) startup_edge_refused[int'(offset) + 4]++;
        else startup_edge_taken[int'(offset) + 4]++;
      end
    end

    wait_crossings(4);
    startup_counts(first_record);
  endtask

  task automatic test_startup_access();
    string line;
    watchdog_cycles = 400000;
    apb_log_on = 1'b1;
    for (int pass = 0; pass < STARTUP_PASSES; pass++) startup_pass(pass);

    $display("FIGURE startup_access: %0d resets with an access in the first cycle after them, token and luminosity accesses before the lock %0d, from the lock to crossing 0 %0d, in crossings 0 to %0d %0d",
             startup_releases, startup_before_lock, startup_after_lock, INIT_XINGS - 2,
             startup_in_interval);
    line = "";
    for (int i = 0; i < STARTUP_REGS; i++) begin
      line = {line, $sformatf(" 0x%04h %0d/%0d", startup_addr(i), startup_refused_edge[i], startup_taken_edge[i])};
    end
    $display("FIGURE startup_access refused in crossing %0d / taken in crossing %0d:%s", INIT_XINGS - 1,
             INIT_XINGS, line);
    line = "";
    for (int i = 0; i < 8; i++) line = {line, $sformatf(" %0d/%0d", startup_edge_refused[i], startup_edge_taken[i])};
    $display("FIGURE startup_access refused/taken completions 4 cycles before to 3 after phase 0 of crossing %0d:%s",
             INIT_XINGS, line);

    if (startup_before_lock == 0) fail("no token or luminosity access completed before the lock");
    if (startup_in_interval == 0) fail("no token or luminosity access completed in the start-up interval");
    for (int i = 0; i < STARTUP_REGS; i++) begin
      if (startup_refused_edge[i] == 0 || startup_taken_edge[i] == 0) begin
        fail($sformatf("access to 0x%04h refused in crossing %0d %0d times and taken in crossing %0d %0d times, once each wanted",
                       startup_addr(i), INIT_XINGS - 1, startup_refused_edge[i], INIT_XINGS,
                       startup_taken_edge[i]));
      end
    end
    if (startup_edge_refused[0] + startup_edge_refused[1] + startup_edge_refused[2] + startup_edge_refused[3] == 0) begin
      fail($sformatf("no access refused in the last four cycles of crossing %0d", INIT_XINGS - 1));
    end
    if (startup_edge_taken[4] + startup_edge_taken[5] + startup_edge_taken[6] + startup_edge_taken[7] == 0) begin
      fail($sformatf("no access taken in the first four cycles of crossing %0d", INIT_XINGS));
    end
    drain_and_finish(0);
  endtask

  // DISPATCH
  initial begin
    #1;
    if (test_name == "lumi_swap_scrub") begin
      test_started = 1'b1;
      test_lumi_swap_scrub();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "startup_access") begin
      test_started = 1'b1;
      test_startup_access();
      finish_requested = 1'b1;
    end
  end
