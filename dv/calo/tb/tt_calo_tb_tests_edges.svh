  // ACCESSES PLACED IN ONE CYCLE
  longint placed_hits = 0;

  function automatic longint cycle_of(longint crossing, int ph);
    return crossing * PHASES + ph;
  endfunction

  // Sets up one access at the negedge that starts cycle `setup` and waits for its completion.
  task automatic access_from(bit write, int unsigned addr, int unsigned data, longint setup);
    int id;
    int gap;
    apb_idle();
    if (!(locked && q >= 0) || cycle_of(q, phase) >= setup - 1) begin
      fail($sformatf("access to %04h cannot be set up in cycle %0d of crossing %0d any more",
                     addr, setup % PHASES, setup / PHASES));
      return;
    end
    gap = apb_gap_pct;
    apb_gap_pct = 0;
    do @(posedge clk_i); while (cycle_of(q, phase) != setup - 1);
    id = write ? apb_write(addr, data) : apb_read(addr);
    while (apb_done_id < id) @(negedge clk_i);
    apb_gap_pct = gap;
  endtask

  // The wait is taken from a probe set up in the same phase two crossings earlier, so a wait
  // that depends on the phase still lands the access in its cycle. The probe of a write uses
  // probe_data, which must leave the block as it was.
  task automatic access_at(bit write, int unsigned addr, int unsigned data, int unsigned probe_data,
                           longint crossing, int ph, int known_wait = -1);
    longint target;
    longint setup;
    int     cycles;
    target = cycle_of(crossing, ph);
    cycles = known_wait;
    if (cycles < 0) begin
      cycles = access_wait_limit(write, 16'(addr), write ? 4'hF : 4'h0);
      access_from(write, addr, probe_data, target - 2 * PHASES - cycles);
      cycles = apb_last_wait;
    end
    setup = target - cycles;
    access_from(write, addr, data, setup);
    if (apb_last_crossing != crossing || apb_last_phase != ph) begin
      fail($sformatf("access to %04h meant for phase %0d of crossing %0d completed in phase %0d of crossing %0d",
                     addr, ph, crossing, apb_last_phase, apb_last_crossing));
    end else begin
      placed_hits++;
    end
  endtask

  function automatic void links_steady(int lead);
    links_on(0, lead);
    for (int r = 0; r < N_ETA; r++) link_lead[r] = lead;
  endfunction

  // REGISTER EDGES
  task automatic test_regs_edges();
    int     ids[$];
    longint c;
    longint either;
    int     irq_wait;
    payload_mode = PAYLOAD_RANDOM;
    early_frames = 1'b1;

    // requests written before crossing 0
    void'(apb_write(REG_EVT_RESET_VALUE, 32'h4321));
    ids.push_back(apb_write(REG_SWAP_AT, 0));  // late, but counted in no crossing
    ids.push_back(apb_write(REG_PTR_RESET_AT, 3));
    ids.push_back(apb_write(REG_SNAP_AT, 2));
    foreach (ids[i]) begin
      while (apb_done_id < ids[i]) @(negedge clk_i);
      if (apb_last_crossing >= 0) begin
        fail($sformatf("request write %0d before crossing 0 completed in crossing %0d", i,
                       apb_last_crossing));
      end
    end
    void'(apb_read(REG_XNUM));
    void'(apb_read(REG_XID));
    apb_idle();
    wait_crossing(0);
    void'(apb_read(REG_STATUS));
    void'(apb_read(REG_SWAP_AT));
    early_frames = 1'b0;
    void'(apb_write(REG_IRQ_ENABLE, 32'hFF));
    read_live();
    program_thresholds(1'b0);
    apb_idle();
    wait_crossing(6);
    read_live();
    swap_soon(4);
    apb_idle();

    // wrong-phase strobes in the start-up interval
    for (int p = 1; p < PHASES; p++) strobe_at(20, p);
    strobe_at(40, 4);
    strobe_at(INIT_XINGS - 1, 8);

    // the same in running crossings
    for (int p = 1; p < PHASES; p++) strobe_at(INIT_XINGS + 10, p);
    strobe_at(INIT_XINGS + 11, 8);
    strobe_at(INIT_XINGS + 12, 1);

    // Links stay off through the start-up interval, so the first running frame meets no tracked
    // offset unless one of the frames before crossing 0 was taken.
    wait_crossing(INIT_XINGS + 2);
    links_steady(2);
    wait_crossing(INIT_XINGS + 20);
    snapshot_and_read();

    // counter reads in the first cycles of a snapshot crossing, with the cycles around them
    either = apb_reads_either;
    for (int round = 0; round < 6; round++) begin
      int ph;
      int unsigned addr;
      longint s;
      s = q + 12;
      ph = (round < 4) ? round % 2 : (round == 4) ? 2 : 8;
      addr = (round % 2 == 0) ? REG_CROSSINGS_SENT : REG_TIMING_FAULTS;
      strobe_at(s - 3, 5);
      void'(apb_write(REG_SNAP_AT, 32'(s)));
      apb_idle();
      access_at(1'b0, addr, 0, 0, (round == 5) ? s - 1 : s, ph);
      void'(apb_read(addr));
      apb_idle();
    end
    if (apb_reads_either == either) fail("no counter read met a snapshot with two allowed values");

    // Request writes completed in the last cycle of crossing c for crossing c+1. The swap
    // changes the alignment latency, so a raise one crossing late shows in the frame IDs.
    void'(apb_write(REG_HT0, 255));
    void'(apb_write(REG_ALIGN_LATENCY, 6));
    void'(apb_write(REG_XID_LOAD_VALUE, 32'h5A5));
    void'(apb_write(REG_EVT_RESET_VALUE, 32'hBEEF));
    apb_idle();
    c = q + 6;
    access_at(1'b1, REG_SWAP_AT, 32'(c + 1), 32'(c + 5000), c, PHASES - 1);
    read_live();
    c = q + 6;
    access_at(1'b1, REG_SNAP_AT, 32'(c + 1), 32'(c + 5000), c, PHASES - 1);
    read_live();
    void'(apb_read(REG_CROSSINGS_SENT));
    c = q + 6;
    access_at(1'b1, REG_PTR_RESET_AT, 32'(c + 1), 32'(c + 5000), c, PHASES - 1);
    read_live();
    c = q + 6;
    access_at(1'b1, REG_XID_LOAD_AT, 32'(c + 1), 32'(c + 5000), c, PHASES - 1);
    read_live();
    wait_crossings(ALIGN_DEPTH + 4);

    // late requests: for the crossing of the write, and 2^31 ahead
    void'(apb_write(REG_HT0, 200));
    apb_idle();
    c = q + 6;
    access_at(1'b1, REG_SWAP_AT, 32'(c), 32'(c + 5000), c, PHASES - 1);
    wait_crossings(9);
    c = q;
    void'(apb_write(REG_SNAP_AT, 32'(c + 1) + 32'h8000_0000));
    void'(apb_write(REG_PTR_RESET_AT, 32'(c + 1) + 32'h7FFF_FFFF));  // not late, far ahead
    read_live();
    void'(apb_read(REG_PTR_RESET_AT));
    apb_idle();
    void'(apb_write(REG_PTR_RESET_AT, 32'(q + 3)));
    wait_crossings(4);
    read_live();

    // IRQ_STATUS cleared in the cycle that sets new bits of the same kind, and the cycle before
    irq_wait = -1;
    for (int round = 0; round < 4; round++) begin
      longint event_crossing;
      event_crossing = q + 4;
      strobe_at(event_crossing, 3);
      case (round)
        0: access_at(1'b1, REG_IRQ_STATUS, 32'h1, 0, event_crossing + 2, 0);
        1: access_at(1'b1, REG_IRQ_STATUS, 32'h1, 0, event_crossing + 1, PHASES - 1);
        2: access_at(1'b1, REG_IRQ_STATUS, 32'h1, 0, event_crossing + 2, 1);
        default: access_at(1'b1, REG_IRQ_STATUS, 32'hFF, 0, event_crossing + 2, 0);
      endcase
      if (round == 0) irq_wait = apb_last_wait;
      void'(apb_read(REG_IRQ_STATUS));
      apb_idle();
      wait_crossings(2);
      void'(apb_read(REG_IRQ_STATUS));
    end

    // a late request bit cleared as it is set
    c = q + 6;
    access_at(1'b1, REG_XID_LOAD_AT, 32'(c - 10), 32'(c + 5000), c, 4);
    access_at(1'b1, REG_IRQ_STATUS, 32'h2, 0, c + 2, 0, irq_wait);
    void'(apb_read(REG_IRQ_STATUS));
    wait_crossings(ALIGN_DEPTH + 4);
    snapshot_and_read();
    $display("FIGURE accesses placed in their cycle: %0d", placed_hits);
    end_test();
  endtask

  // REQUESTS BEFORE CROSSING 0
  // A request written before crossing 0 counts as written in crossing 0, so each one here is due
  // at crossing 1, whether its value is late (0, 0xFFFFFFFF) or not (1).
  localparam int unsigned EARLY_REGS[6] = '{
      REG_SWAP_AT, REG_SNAP_AT, REG_PTR_RESET_AT, REG_XID_LOAD_AT, REG_EVT_RESET_VALUE,
      REG_XID_LOAD_VALUE};
  localparam int unsigned EARLY_PENDING[4] = '{ST_SWAP_PENDING, ST_SNAP_PENDING, ST_PTR_PENDING,
                                               ST_XID_PENDING};
  localparam int unsigned EARLY_VALUE_EVT = 4;
  localparam int unsigned EARLY_VALUE_XID = 5;

  logic [31:0] early_value[6];  // last value written
  bit          early_written[6];
  bit          early_read_xid[4];  // crossings 0 to 3 with a read of XID
  bit          early_read_status[4];
  bit          early_read_xnum[4];
  int          early_read_wait;  // longest page-0 read wait of the round
  longint      early_checks = 0;

  function automatic logic [31:0] early_fill(int fill);
    case (fill)
      0: return 32'h0;
      1: return 32'hFFFF_FFFF;
      2: return 32'h1;
      default: begin
        int pick;
        pick = rnd(3);
        return (pick == 0) ? 32'h0 : (pick == 1) ? 32'hFFFF_FFFF : 32'h1;
      end
    endcase
  endfunction

  // Expected from the specification for a read completed in crossing c (-1 before crossing 0).
  function automatic logic [31:0] early_expected(int unsigned addr, longint c, bit was_locked);
    logic [31:0] value;
    value = '0;
    case (addr)
      REG_XNUM: if (c > 0) value = 32'(c);
      REG_XID: begin
        if (c >= 1) begin
          value[11:0] = early_value[EARLY_VALUE_XID][11:0] + 12'(c - 1);
          value[31:16] = early_value[EARLY_VALUE_EVT][15:0] + 16'(c - 1);
        end
      end
      REG_STATUS: begin
        value[ST_LOCKED] = was_locked;
        if (c >= 1) value[ST_STARTED] = 1'b1;
        else foreach (EARLY_PENDING[i]) value[EARLY_PENDING[i]] = early_written[i];
      end
      REG_EVT_RESET_VALUE: value = {16'h0, early_value[EARLY_VALUE_EVT][15:0]};
      REG_XID_LOAD_VALUE: value = {20'h0, early_value[EARLY_VALUE_XID][11:0]};
      REG_SWAP_AT: value = early_value[0];
      REG_SNAP_AT: value = early_value[1];
      REG_PTR_RESET_AT: value = early_value[2];
      REG_XID_LOAD_AT: value = early_value[3];
      default: ;  // IRQ_STATUS and LATE_REQUESTS stay zero in the start-up interval
    endcase
    return value;
  endfunction

  task automatic early_write(int index, logic [31:0] data);
    int id;
    id = apb_write(EARLY_REGS[index], data);
    while (apb_done_id < id) @(negedge clk_i);
    early_written[index] = 1'b1;
  endtask

  task automatic early_check(int unsigned addr);
    logic [31:0] value;
    logic [31:0] expected;
    longint      c;
    bit          was_locked;
    read_now(addr, value);
    c = apb_last_crossing;
    was_locked = lock_cycle >= 0 && apb_last_cycle > lock_cycle;
    expected = early_expected(addr, c, was_locked);
    early_checks++;
    if (apb_last_wait > early_read_wait) early_read_wait = apb_last_wait;
    if (apb_last_error || value !== expected) begin
      fail($sformatf("read of %04h completed in crossing %0d phase %0d: the specification gives %08h, seen %08h pslverr %b",
                     addr, c, apb_last_phase, expected, value, apb_last_error));
    end
    if (c >= 0 && c < 4) begin
      if (addr == REG_XID) early_read_xid[c] = 1'b1;
      if (addr == REG_STATUS) early_read_status[c] = 1'b1;
      if (addr == REG_XNUM) early_read_xnum[c] = 1'b1;
    end
  endtask

  // One reset: writes before the locking strobe, up to two between it and crossing 0, and reads
  // in crossings 0 to 3.
  task automatic early_round(int fill, bit first);
    int     order[6];
    int     late[$];
    int     page0_wait;
    int     room;
    int     delay;
    longint setup;
    int     id;

    // reset with the strobe held low
    apb_idle();
    if (!first) begin
      strobe_quiet_until = cycle_count + 3 + 60 + rnd(9);
      start_reset(rnd_range(1, 3));
      while (rst_ni) @(negedge clk_i);
      links_enabled = 1'b0;
    end
    apb_gap_pct = 0;
    foreach (early_written[i]) early_written[i] = 1'b0;
    foreach (early_read_xid[i]) begin
      early_read_xid[i] = 1'b0;
      early_read_status[i] = 1'b0;
      early_read_xnum[i] = 1'b0;
    end
    early_read_wait = 0;
    foreach (order[i]) order[i] = i;
    for (int i = 5; i > 0; i--) begin
      int j;
      int held;
      j = rnd(i + 1);
      held = order[i];
      order[i] = order[j];
      order[j] = held;
    end

    // before the locking strobe, some requests first with a far crossing
    early_value[EARLY_VALUE_EVT] = (fill < 3) ? early_fill(fill) : rnd32();
    early_value[EARLY_VALUE_XID] = (fill < 3) ? early_fill(fill) : rnd32();
    for (int k = 0; k < 4; k++) early_value[k] = early_fill(fill);
    page0_wait = 0;
    for (int k = 2; k < 6; k++) begin
      int i;
      i = order[k];
      if (i < 4 && chance(30)) early_write(i, 32'(rnd_range(2, 5000)));
      early_write(i, early_value[i]);
      if (apb_last_wait > page0_wait) page0_wait = apb_last_wait;
    end

    // The last write of a burst set up in cycle S completes in S + n(w+1) - 1, so n writes fit
    // in the eight cycles between the locking strobe and crossing 0 when n(w+1) <= 7.
    room = 7 / (page0_wait + 1);
    if (room == 0) begin
      fail($sformatf("a page-0 write takes %0d cycles, none fits before crossing 0", page0_wait));
      return;
    end
    late.push_back(order[0]);
    if (room >= 2 && chance(70)) late.push_back(order[1]);
    else early_write(order[1], early_value[order[1]]);
    foreach (late[i]) begin
      if (late[i] < 4 && chance(50)) early_write(late[i], 32'(rnd_range(2, 5000)));
    end
    early_check(REG_STATUS);
    early_check(REG_XNUM);
    early_check(REG_XID);
    if (lock_cycle >= 0) begin
      fail("the accesses before the locking strobe ran past it");
      return;
    end

    // after the locking strobe, before crossing 0
    while (lock_cycle < 0) @(posedge clk_i);
    delay = rnd(7 - late.size() * (page0_wait + 1) + 1);
    setup = lock_cycle + 2 + delay;
    while (cycle_count < setup - 1) @(posedge clk_i);
    foreach (late[i]) id = apb_write(EARLY_REGS[late[i]], early_value[late[i]]);
    while (apb_done_id < id) @(negedge clk_i);
    if (apb_last_crossing >= 0) begin
      fail($sformatf("the writes after the locking strobe completed in crossing %0d phase %0d",
                     apb_last_crossing, apb_last_phase));
      return;
    end
    foreach (late[i]) early_written[late[i]] = 1'b1;
    $display("EARLY fill %0d: %0d writes after the locking strobe, setup %0d cycles after it, last completed %0d cycles after it",
             fill, late.size(), setup - lock_cycle, apb_last_cycle - lock_cycle);

    // crossings 0 to 3
    // The delay before the reads is cut to the cycles left after three reads of w+1 cycles each,
    // w being the longest read wait of the round. A longer delay would push XNUM into the next
    // crossing.
    for (longint c = 0; c < 4; c++) begin
      int spare;
      wait_crossing(c);
      spare = PHASES - 1 - phase - 3 * (early_read_wait + 1);
      if (c >= 2 && spare > 0) repeat (rnd((spare < 2) ? spare + 1 : 3)) @(negedge clk_i);
      if (chance(50)) begin
        early_check(REG_XID);
        early_check(REG_STATUS);
      end else begin
        early_check(REG_STATUS);
        early_check(REG_XID);
      end
      early_check(REG_XNUM);
    end
    for (int c = 0; c < 4; c++) begin
      string missing;
      missing = "";
      if (!early_read_xid[c]) missing = {missing, " XID"};
      if (!early_read_status[c]) missing = {missing, " STATUS"};
      // three reads fit in a crossing only while the page-0 read wait is at most two cycles
      if (!early_read_xnum[c] && 3 * (early_read_wait + 1) <= PHASES) missing = {missing, " XNUM"};
      if (missing != "") begin
        fail($sformatf("no read of%s completed in crossing %0d, longest page-0 read wait %0d",
                       missing, c, early_read_wait));
      end
    end
    foreach (EARLY_REGS[i]) early_check(EARLY_REGS[i]);
    early_check(REG_IRQ_STATUS);
    early_check(REG_LATE_REQUESTS);
    apb_gap_pct = 20;
  endtask

  task automatic test_early_requests();
    payload_mode = PAYLOAD_RANDOM;
    strobe_quiet_until = 60 + rnd(9);
    for (int k = 0; k < 4; k++) early_round((int'(seed) + k) % 4, k == 0);
    if (error_count > 0) return;

    // the last round runs on
    links_on();
    void'(apb_write(REG_IRQ_ENABLE, 32'hFF));
    program_thresholds(1'b1);
    apb_idle();
    swap_soon();
    wait_crossing(INIT_XINGS + 20);
    for (int i = 0; i < 4; i++) request_crossing(q - 6 - i, q + i);
    snapshot_and_read();
    $display("FIGURE reads checked against the specification in crossings before 4: %0d",
             early_checks);
    end_test();
  endtask

  // ALIGNMENT LATENCY CHANGES
  // Link 0 moves its lead for the frames presented in crossing s. That is a slip unless the read
  // of s forgot the tracked offsets.
  task automatic lead_change_at(longint s);
    if (q > s - 1 || (q == s - 1 && phase >= 4)) begin
      fail($sformatf("lead change for crossing %0d set too late", s));
      return;
    end
    wait_crossing(s - 1);
    wait_phase(4);
    link_lead[0] = (link_lead[0] % ALIGN_DEPTH) + 1;
  endtask

  task automatic test_align_change();
    int latencies[$] = '{7, 2, 0, 4095, 4, 4};
    payload_mode = PAYLOAD_RANDOM;
    start_run();
    wait_crossing(INIT_XINGS + 20);

    // a latency change at a swap, with link 0 moving its lead at the same crossing
    foreach (latencies[i]) begin
      longint s;
      void'(apb_write(REG_ALIGN_LATENCY, latencies[i]));
      apb_idle();
      s = q + 3;
      void'(apb_write(REG_SWAP_AT, 32'(s)));
      for (int k = 0; k < 3; k++) request_crossing(s - 2 + k, s + 6 + k);
      lead_change_at(s);
      read_live();
      wait_crossings(rnd_range(12, 30));
    end
    snapshot_and_read();

    // a crossing-ID load and a latency change on one crossing
    for (int round = 0; round < 4; round++) begin
      longint s;
      logic [XID_BITS-1:0] next_local;
      logic [XID_BITS-1:0] latency;
      logic [XID_BITS-1:0] value;
      s = q + 4;
      next_local = local_id + XID_BITS'(s - q);
      case (round)
        0: begin
          latency = 12'(rnd(4096));
          value = 12'(rnd(4096));
        end
        1: begin  // the two cancel, so the aligned ID steps by one
          latency = latency_active + 12'd3;
          value = next_local + 12'd3;
        end
        2: begin  // a load of the ID it would have had
          latency = latency_active;
          value = next_local;
        end
        default: begin
          latency = 12'(rnd_range(0, 15));
          value = next_local - 12'd1;
        end
      endcase
      void'(apb_write(REG_ALIGN_LATENCY, 32'(latency)));
      void'(apb_write(REG_XID_LOAD_VALUE, 32'(value)));
      apb_idle();
      if (q + 2 >= s) begin
        fail("no time left to arm the load and the swap");
        return;
      end
      void'(apb_write(REG_SWAP_AT, 32'(s)));
      void'(apb_write(REG_XID_LOAD_AT, 32'(s)));
      apb_idle();
      lead_change_at(s);
      read_live();
      for (int k = 0; k < 3; k++) request_crossing(s - 1 + k, s + 6 + k);
      wait_crossings(rnd_range(12, 24));
    end

    // a load one crossing after a latency change
    void'(apb_write(REG_ALIGN_LATENCY, 5));
    void'(apb_write(REG_XID_LOAD_VALUE, rnd(4096)));
    apb_idle();
    void'(apb_write(REG_SWAP_AT, 32'(q + 3)));
    void'(apb_write(REG_XID_LOAD_AT, 32'(q + 4)));
    wait_crossings(ALIGN_DEPTH + 10);
    snapshot_and_read();
    $display("FIGURE accesses placed in their cycle: %0d", placed_hits);
    end_test();
  endtask

  // HOT-TOWER EDGES
  // With lead 1, the pattern set in crossing c is sent in c+1 and read for aligned crossing
  // c+2, so a script of aligned crossings is written two crossings ahead.
  localparam int unsigned HOT_A = 16 * 0 + 5;  // exactly HOT_LIMIT crossings
  localparam int unsigned HOT_B = 16 * 1 + 6;  // one more
  localparam int unsigned HOT_C = 16 * 2 + 7;  // clear in the cycle of the window end
  localparam int unsigned HOT_E = 16 * 3 + 8;  // hot in two windows in a row
  localparam int unsigned HOT_G = 16 * 5 + 10;  // newly hot in the second window

  function automatic bit hot_on(int unsigned tower, longint m);
    longint window;
    longint k;
    longint offset;
    window = longint'(1) << HOT_WINDOW_LOG2;
    if (m < INIT_XINGS) return 1'b0;
    k = (m - INIT_XINGS) / window;
    offset = (m - INIT_XINGS) % window;
    case (tower)
      HOT_A: return k == 0 && offset >= 40 && offset < 140;
      HOT_B: return k == 0 && offset >= 40 && offset < 141;
      HOT_C: return k == 0;
      HOT_E: return k <= 1;
      HOT_G: return k == 1 && offset >= 50 && offset < 200;
      default: return 1'b0;
    endcase
  endfunction

  task automatic hot_script();
    forever begin
      do @(posedge clk_i); while (!(locked && q >= 0 && phase == 4));
      for (int r = 0; r < N_ETA; r++) begin
        for (int c = 0; c < N_PHI; c++) begin
          int unsigned t;
          t = 16 * r + c;
          tower_pattern[r][c] = hot_on(t, q + 2) ? 8'd100 : 8'(rnd(100));
        end
      end
    end
  endtask

  task automatic hot_rules(int threshold, int limit, int auto_mask, longint at);
    void'(apb_write(REG_HOT_THRESHOLD, threshold));
    void'(apb_write(REG_HOT_LIMIT, limit));
    void'(apb_write(REG_HOT_CTRL, auto_mask));
    apb_idle();
    void'(apb_write(REG_SWAP_AT, 32'(at)));
    apb_idle();
  endtask

  task automatic read_hot();
    for (int r = 0; r < MAX_ETA; r++) begin
      void'(apb_read(REG_HOT + 4 * r));
      void'(apb_read(REG_AUTO_MASK + 4 * r));
    end
    void'(apb_read(REG_IRQ_STATUS));
    apb_idle();
  endtask

  task automatic test_hot_edges();
    longint window;
    longint last;
    window = longint'(1) << HOT_WINDOW_LOG2;
    if (HOT_WINDOW_LOG2 > 10 || N_ETA < 6) begin
      fail($sformatf("hot_edges needs HOT_WINDOW_LOG2 of 10 or less and six rows, not %0d and %0d",
                     HOT_WINDOW_LOG2, N_ETA));
      return;
    end
    payload_mode = PAYLOAD_PATTERN;
    clear_pattern();
    wait_crossing(0);
    links_steady(1);
    fork hot_script(); join_none
    void'(apb_write(REG_IRQ_ENABLE, 32'hFF));
    program_thresholds(1'b0);
    hot_rules(100, 100, 1, q + 4);

    // window 0: HOT_A reaches the limit, HOT_B passes it
    last = INIT_XINGS + window - 1;
    wait_crossing(last - 40);
    read_hot();
    wait_crossing(last - 6);
    access_at(1'b1, REG_AUTO_MASK + 4 * (HOT_C / 16), 32'hFFFF, 0, last + 1, PHASES - 1);
    wait_crossing(last + 3);
    read_hot();
    void'(apb_write(REG_AUTO_MASK + 4 * (HOT_E / 16), 32'hFFFF));
    read_hot();

    // window 1: HOT_E hot again, HOT_G newly hot and cleared in the cycle after the window end
    last = INIT_XINGS + 2 * window - 1;
    hot_rules(0, 255, 1, last + 1);  // window 2: every crossing counts
    wait_crossing(last - 6);
    access_at(1'b1, REG_AUTO_MASK + 4 * (HOT_G / 16), 32'hFFFF, 0, last + 2, 0);
    void'(apb_read(REG_AUTO_MASK + 4 * (HOT_G / 16)));
    read_hot();
    void'(apb_write(REG_AUTO_MASK + 4 * (HOT_E / 16), 32'hFFFF));
    read_hot();

    // window 2: every tower hot, HOT_B cleared in the cycle before the window end
    last = INIT_XINGS + 3 * window - 1;
    hot_rules(0, 256, 0, last + 1);  // window 3: count equal to the limit everywhere
    wait_crossing(last - 6);
    access_at(1'b1, REG_AUTO_MASK + 4 * (HOT_B / 16), 32'hFFFF, 0, last + 1, PHASES - 2);
    void'(apb_read(REG_AUTO_MASK + 4 * (HOT_B / 16)));
    read_hot();
    for (int r = 0; r < N_ETA; r++) void'(apb_write(REG_AUTO_MASK + 4 * r, 32'hFFFF));
    read_hot();

    // window 3: nothing hot
    last = INIT_XINGS + 4 * window - 1;
    wait_crossing(last + 4);
    read_hot();
    snapshot_and_read();
    $display("FIGURE accesses placed in their cycle: %0d", placed_hits);
    end_test();
  endtask

  // TABLE EDGES
  task automatic table_burst(int tower, int raw, int count, bit write);
    void'(apb_write(REG_TABLE_ADDR, 32'((tower << 8) | raw)));
    for (int i = 0; i < count; i++) begin
      if (write) void'(apb_write(REG_TABLE_DATA, rnd(256)));
      else void'(apb_read(REG_TABLE_DATA));
    end
    void'(apb_read(REG_TABLE_ADDR));
  endtask

  // Every TABLE_DATA access completes in the crossing after its software slot, so one completed
  // in crossing INIT_XINGS or earlier had its slot in the start-up interval and is refused.
  longint startup_slot_refusals = 0;
  longint startup_slot_taken = 0;

  function automatic void check_startup_slot();
    bit refuse;
    refuse = apb_last_crossing <= INIT_XINGS;
    if (apb_last_error !== refuse) begin
      fail($sformatf("TABLE_DATA access completed in crossing %0d phase %0d: pslverr %b, expected %b",
                     apb_last_crossing, apb_last_phase, apb_last_error, refuse));
    end
    if (apb_last_crossing == INIT_XINGS && refuse) startup_slot_refusals++;
    if (apb_last_crossing == INIT_XINGS + 1 && !refuse) startup_slot_taken++;
  endfunction

  task automatic startup_slots();
    int tower;
    int setup_phase;
    tower = rnd(16 * N_ETA);
    setup_phase = (seed == 1) ? PHASES - 2 : (seed == 2) ? PHASES - 1 : rnd(PHASES);
    void'(apb_write(REG_TABLE_ADDR, 32'((tower << 8) | rnd(256))));
    apb_idle();
    wait_crossing(INIT_XINGS - 3);
    access_from(chance(50), REG_TABLE_DATA, rnd(256), cycle_of(INIT_XINGS - 1, setup_phase));
    check_startup_slot();
    for (int i = 0; i < 4; i++) begin
      int id;
      id = chance(50) ? apb_write(REG_TABLE_DATA, rnd(256)) : apb_read(REG_TABLE_DATA);
      while (apb_done_id < id) @(negedge clk_i);
      check_startup_slot();
    end
    void'(apb_read(REG_TABLE_ADDR));
    apb_idle();
    $display("FIGURE TABLE_DATA setup at phase %0d of crossing %0d: refused in crossing %0d: %0d, taken in crossing %0d: %0d",
             setup_phase, INIT_XINGS - 1, INIT_XINGS, startup_slot_refusals, INIT_XINGS + 1,
             startup_slot_taken);

    // The slot is the ninth cycle of the crossing, so a setup in phase 8 of crossing 255 (seed 2)
    // has its first slot in crossing 256 and only the taken case is required of it.
    if (setup_phase < PHASES - 1 && startup_slot_refusals == 0) begin
      fail($sformatf("no TABLE_DATA access with its slot in crossing %0d was refused",
                     INIT_XINGS - 1));
    end
    if (startup_slot_taken == 0) begin
      fail($sformatf("no TABLE_DATA access with its slot in crossing %0d was taken", INIT_XINGS));
    end
  endtask

  task automatic test_table_edges();
    int     tower;
    int     row;
    int     column;
    longint s;
    payload_mode = PAYLOAD_RANDOM;
    wait_crossing(0);
    links_on();
    void'(apb_write(REG_IRQ_ENABLE, 32'hFF));
    program_thresholds(1'b0);
    apb_idle();

    // software slots on either side of the end of the start-up interval
    startup_slots();

    // before the first swap: raw-value wrap, read after write, the last towers
    wait_crossing(INIT_XINGS + 1);
    tower = rnd(16 * N_ETA);
    table_burst(tower, 253, 5, 1'b1);
    table_burst(tower, 253, 5, 1'b0);
    table_burst(16 * N_ETA - 1, 255, 2, 1'b1);
    table_burst(16 * N_ETA - 1, 255, 2, 1'b0);
    for (int i = 0; i < 4; i++) begin
      int raw;
      tower = rnd(16 * N_ETA);
      raw = rnd(256);
      table_burst(tower, raw, 1, 1'b1);
      table_burst(tower, raw, 1, 1'b0);
    end

    // tower indices at and beyond 16 N_ETA read zero and ignore writes
    if (N_ETA < MAX_ETA) begin
      table_burst(16 * N_ETA, 254, 3, 1'b1);
      table_burst(16 * N_ETA, 254, 3, 1'b0);
      table_burst(255, 255, 2, 1'b1);
      table_burst(255, 255, 2, 1'b0);
    end
    apb_idle();
    swap_soon();
    wait_crossings(12);

    // a refused write leaves TABLE_ADDR where it was
    tower = rnd(16 * N_ETA);
    table_burst(tower, 255, 1, 1'b1);
    table_burst(tower, 255, 2, 1'b0);
    table_burst(tower, 17, 3, 1'b1);
    if (N_ETA < MAX_ETA) table_burst(16 * N_ETA + rnd(16), 255, 2, 1'b1);
    apb_idle();

    // mask and load, then writes one per crossing across the swap that unmasks the tower
    for (int round = 0; round < 2; round++) begin
      tower = rnd(16 * N_ETA);
      row = tower / 16;
      column = tower % 16;
      void'(apb_write(REG_SW_MASK + 4 * row, 32'(1 << column)));
      apb_idle();
      swap_soon(2);
      wait_crossings(10);
      table_burst(tower, 250, 8, 1'b1);
      table_burst(tower, 250, 8, 1'b0);
      apb_idle();
      void'(apb_write(REG_SW_MASK + 4 * row, 0));
      apb_idle();
      s = q + 6;
      void'(apb_write(REG_SWAP_AT, 32'(s)));
      void'(apb_write(REG_TABLE_ADDR, 32'((tower << 8) | 40)));
      apb_idle();
      wait_crossing(s - 4 + round);
      while (q <= s + 2) begin
        void'(apb_write(REG_TABLE_DATA, rnd(256)));
        apb_idle();
      end
      void'(apb_read(REG_TABLE_ADDR));
      table_burst(tower, 40, 10, 1'b0);
      apb_idle();
      wait_crossings(8);
      for (int i = 0; i < 3; i++) request_crossing(q - 6 - i, q + i);
    end
    snapshot_and_read();
    $display("FIGURE accesses placed in their cycle: %0d", placed_hits);
    end_test();
  endtask

  // TRIGGER-WORD EDGES
  task automatic word_thresholds(int ht, int seed, int ct, int jp, int et0, int et1);
    for (int i = 0; i < 3; i++) begin
      void'(apb_write(REG_HT0 + 4 * i, ht));
      void'(apb_write(REG_CT0 + 4 * i, ct));
      void'(apb_write(REG_JP0 + 4 * i, jp));
    end
    void'(apb_write(REG_CLUSTER_SEED, seed));
    void'(apb_write(REG_ET0, et0));
    void'(apb_write(REG_ET0 + 4, et1));
    apb_idle();
    swap_soon(2);
    wait_crossings(3);
  endtask

  function automatic void fill_pattern(logic [7:0] value);
    for (int r = 0; r < N_ETA; r++) for (int c = 0; c < N_PHI; c++) tower_pattern[r][c] = value;
  endfunction

  function automatic void fill_block(int i, int j, logic [7:0] value);
    for (int r = 4 * i; r < 4 * i + 4; r++)
      for (int c = 4 * j; c < 4 * j + 4; c++) tower_pattern[r][c] = value;
  endfunction

  task automatic word_patterns();
    next_pattern();
    next_pattern();
    fill_pattern(8'd255);
    next_pattern();
    fill_pattern(8'd255);
    tower_pattern[rnd(N_ETA)][rnd(N_PHI)] = 8'd254;
    next_pattern();
    tower_pattern[rnd(N_ETA)][rnd(N_PHI)] = 8'd255;
    next_pattern();
    begin
      int r;
      int c;
      r = rnd(N_ETA - 1);
      c = rnd(N_PHI);
      tower_pattern[r][c] = 8'd255;
      tower_pattern[r+1][c] = 8'd255;
      tower_pattern[r][(c+1)%16] = 8'd255;
      tower_pattern[r+1][(c+1)%16] = 8'd255;
    end
    next_pattern();
    fill_block(0, 0, 8'd255);
    fill_block(1, 0, 8'd255);
    fill_block(0, 1, 8'd255);
    fill_block(1, 1, 8'd255);
    next_pattern();
    fill_block(N_ETA / 4 - 2, 3, 8'd255);
    fill_block(N_ETA / 4 - 1, 3, 8'd255);
    fill_block(N_ETA / 4 - 2, 0, 8'd255);
    fill_block(N_ETA / 4 - 1, 0, 8'd255);
    next_pattern();
  endtask

  // Patches tied for the largest sum: one tower in a block is shared by up to four patches,
  // two equal towers in blocks far apart, and equal blocks.
  task automatic tie_patterns();
    for (int i = 0; i < N_ETA / 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        next_pattern();
        tower_pattern[4*i+rnd(4)][4*j+rnd(4)] = 8'(rnd_range(1, 255));
      end
    end
    for (int trial = 0; trial < 12; trial++) begin
      logic [7:0] value;
      next_pattern();
      value = 8'(rnd_range(1, 255));
      tower_pattern[rnd(N_ETA)][rnd(N_PHI)] = value;
      tower_pattern[rnd(N_ETA)][rnd(N_PHI)] = value;
      if (trial % 3 == 0) tower_pattern[rnd(N_ETA)][rnd(N_PHI)] = value;
    end
    for (int trial = 0; trial < 6; trial++) begin
      logic [7:0] value;
      next_pattern();
      value = 8'(rnd_range(1, 255));
      fill_block(rnd(N_ETA / 4), rnd(4), value);
      fill_block(rnd(N_ETA / 4), rnd(4), value);
    end
  endtask

  task automatic test_words_edges();
    int full;
    int masked_row;
    int partial_row;
    full = 255 * 16 * N_ETA;
    payload_mode = PAYLOAD_PATTERN;
    clear_pattern();
    start_run();
    wait_crossing(INIT_XINGS + 4);

    // every threshold at zero
    word_thresholds(0, 0, 0, 0, 0, 0);
    word_patterns();
    tie_patterns();

    // every threshold at its register maximum
    word_thresholds(255, 1023, 1023, 16383, 65535, 65535);
    word_patterns();

    // at the largest reachable sums, and one above the total
    word_thresholds(255, 1020, 1020, 16320, full, full + 1);
    word_patterns();
    tie_patterns();

    // a link with all 16 towers masked, and one with 15
    masked_row = rnd(N_ETA);
    partial_row = (masked_row + 1 + rnd(N_ETA - 1)) % N_ETA;
    void'(apb_write(REG_SW_MASK + 4 * masked_row, 32'hFFFF));
    void'(apb_write(REG_SW_MASK + 4 * partial_row, 32'hFFFF & ~(1 << rnd(16))));
    word_thresholds(1, 1, 1, 1, 1, full - 255 * 16);
    word_patterns();
    for (int r = 0; r < N_ETA; r++) void'(apb_write(REG_SW_MASK + 4 * r, (r == N_ETA - 1) ? 32'hFFFF : 0));
    apb_idle();
    swap_soon(2);
    wait_crossings(3);
    word_patterns();
    snapshot_and_read();
    $display("FIGURE accesses placed in their cycle: %0d", placed_hits);
    end_test();
  endtask

  // REGISTER MAP OF PAGES 1 TO 4
  localparam int unsigned UNMAPPED_UNITS[8] = '{
      'h10C0, 'h1FFC, 'h2084, 'h2108, 'h20FC, 'h3008, 'h4008, 'h4FFC};
  localparam int unsigned READ_ONLY_UNITS[8] = '{
      REG_SLIPS, REG_MISSING + 4 * (MAX_ETA - 1), REG_HOT, REG_HOT_EVENTS, REG_CROSSINGS_SENT,
      REG_DROPPED, REG_RECORDS_OK, REG_RECORDS_NOT_HELD};

  // The model decides whether an access is refused, so the refusal count is checked to show
  // that it expected one.
  task automatic refused_access(bit write, int unsigned addr, int unsigned data);
    longint refused;
    int     id;
    refused = apb_refused;
    id = write ? apb_write(addr, data) : apb_read(addr);
    while (apb_done_id < id) @(negedge clk_i);
    if (apb_refused != refused + 1) begin
      fail($sformatf("APB %0s of %04h was not refused", write ? "write" : "read", addr));
    end
  endtask

  task automatic unit_refusals(int unsigned data);
    foreach (UNMAPPED_UNITS[i]) begin
      refused_access(1'b0, UNMAPPED_UNITS[i], 0);
      refused_access(1'b1, UNMAPPED_UNITS[i], data);
    end
    foreach (READ_ONLY_UNITS[i]) begin
      refused_access(1'b1, READ_ONLY_UNITS[i], data);
      void'(apb_read(READ_ONLY_UNITS[i]));
    end
    for (int r = 0; r < MAX_ETA; r += 5) refused_access(1'b1, REG_CRC_ERRORS + 4 * r, data);
    apb_idle();
  endtask

  // rows beyond N_ETA
  task automatic beyond_rows();
    logic [31:0] value;
    for (int r = N_ETA; r < MAX_ETA; r++) begin
      int unsigned rows[6] = '{REG_CRC_ERRORS, REG_SLIPS, REG_MISSING, REG_AUTO_MASK, REG_HOT,
                               REG_SW_MASK};
      void'(apb_write(REG_AUTO_MASK + 4 * r, 32'hFFFF));
      void'(apb_write(REG_SW_MASK + 4 * r, 32'hFFFF));
      foreach (rows[i]) begin
        read_now(rows[i] + 4 * r, value);
        if (value != 0) begin
          fail($sformatf("row %0d beyond N_ETA reads %08h at %04h", r, value, rows[i] + 4 * r));
        end
      end
    end
  endtask

  task automatic test_regmap();
    int     row;
    longint s;
    longint either;
    int unsigned counters[3];
    payload_mode = PAYLOAD_RANDOM;
    start_run();

    // refusals in the start-up interval
    unit_refusals(32'hFFFF_FFFF);
    beyond_rows();

    // faults on every link, so that a row beyond N_ETA folded onto a real one shows
    wait_crossing(INIT_XINGS + 4);
    for (int r = 0; r < N_ETA; r++) begin
      corrupt_pct[r] = 20;
      drop_pct[r] = 10;
      wrong_id_pct[r] = 10;
    end
    for (int i = 0; i < 4; i++) request_crossing(q - 2 - i, q + i);
    wait_crossings(20);
    snapshot_and_read();
    beyond_rows();

    // read-only writes of zero and of ones, then a snapshot that shows the live counters
    unit_refusals(0);
    unit_refusals(32'hFFFF_FFFF);
    beyond_rows();
    snapshot_and_read();
    for (int r = 0; r < N_ETA; r++) begin
      drop_pct[r] = 0;
      wrong_id_pct[r] = 0;
    end

    // counter reads in phases 0 and 1 of a snapshot crossing
    row = rnd(N_ETA);
    for (int r = 0; r < N_ETA; r++) corrupt_pct[r] = (r == row) ? 60 : 0;
    counters = '{REG_CRC_ERRORS + 4 * row, REG_RECORDS_OK, REG_CROSSINGS_SENT};
    foreach (counters[k]) begin
      for (int ph = 0; ph < 2; ph++) begin
        for (int i = 0; i < 3; i++) request_crossing(q - 6 - i, q + i);
        s = q + 12;
        void'(apb_write(REG_SNAP_AT, 32'(s)));
        apb_idle();
        either = apb_reads_either;
        access_at(1'b0, counters[k], 0, 0, s, ph);
        if (apb_reads_either != either + 1) begin
          fail($sformatf("read of %04h in phase %0d of snapshot crossing %0d met no two copies",
                         counters[k], ph, s));
        end
        void'(apb_read(counters[k]));
        apb_idle();
      end
    end
    corrupt_pct[row] = 0;
    wait_crossings(ALIGN_DEPTH + 4);
    snapshot_and_read();
    beyond_rows();
    $display("FIGURE accesses placed in their cycle: %0d", placed_hits);
    end_test();
  endtask
