  // RULE EDGES
  localparam int EDGE_WRITE0 = 0;  // page-0 write
  localparam int EDGE_READ4 = 1;  // page-4 read
  localparam int EDGE_KINDS = 2;
  localparam int EDGE_STALE_TOKENS = STALE_DEPTH + 4;
  localparam longint EDGE_LINKS_AT = INIT_XINGS + 8;  // links start carrying frames
  localparam logic [11:0] EDGE_EARLY_ID = 12'h800;  // far from any offset the links use
  localparam int EDGE_WRITE_SLOT_END = 4;  // last phase of the page-0 write slot

  int     edge_wait[EDGE_KINDS][PHASES];  // cycles from setup to completion, by setup phase
  longint edge_early_frames = 0;
  longint edge_early_unlocked = 0;  // of them before the locking strobe
  longint edge_cases = 0;
  string  edge_reached = "";

  function automatic string edge_kind_name(int kind);
    case (kind)
      EDGE_WRITE0: return "page-0 write";
      default: return "page-4 read";
    endcase
  endfunction

  function automatic void edge_note(string what);
    edge_cases++;
    edge_reached = {edge_reached, "\n  ", what};
  endfunction

  // FRAMES BEFORE CROSSING 0
  // Every even channel presents a good frame in every cycle from the reset release to the last
  // cycle before crossing 0. The block must ignore them, so the first frame of a running
  // crossing sets the tracked offset without a slip.
  task automatic edge_frames_before_start();
    @(negedge clk_i);
    while (!rst_ni) @(negedge clk_i);
    forever begin
      #1;
      if (locked && q >= 0) break;
      for (int c = 0; c < N_CHANNELS; c += 2) begin
        link_valid_i[c] = 1'b1;
        link_frame_i[c] = make_frame(demand_payload(c), EDGE_EARLY_ID + 12'(c));
      end
      edge_early_frames++;
      if (!locked) edge_early_unlocked++;
      @(negedge clk_i);
    end
  endtask

  // ACCESS TIMING
  // The wait of an access depends on the phase of its setup cycle only. Each kind is measured
  // once per setup phase, and every placed access is checked against its target afterwards.
  task automatic edge_calibrate(input int kind, input int unsigned addr, input logic [31:0] data);
    apb_done_t done;
    string     line;
    int        setup;
    for (int p = 0; p < PHASES; p++) edge_wait[kind][p] = -1;
    for (int p = 0; p < PHASES; p++) begin
      wait_crossing_phase(q + 1, (p + PHASES - 1) % PHASES);
      queue_access(kind == EDGE_WRITE0, addr, data);
      wait_apb_idle();
      done = apb_log[$];
      setup = int'((longint'(PHASES) * done.crossing + done.phase - done.wait_cycles) % PHASES);
      edge_wait[kind][setup] = done.wait_cycles;
    end
    line = "";
    for (int p = 0; p < PHASES; p++) begin
      line = {line, $sformatf(" %0d", edge_wait[kind][p])};
    end
    $display("FIGURE rule_edges %s of 0x%04h, cycles from setup to completion by setup phase 0 to 8:%s",
             edge_kind_name(kind), addr, line);
  endtask

  function automatic bit edge_phase_reachable(int kind, int at_phase);
    for (int p = 0; p < PHASES; p++) begin
      if (edge_wait[kind][p] > 0 && (p + edge_wait[kind][p]) % PHASES == at_phase) return 1'b1;
    end
    return 1'b0;
  endfunction

  // shortest wait that completes in the phase, or -1
  function automatic int edge_wait_for(int kind, int at_phase);
    int cycles;
    cycles = -1;
    for (int p = 0; p < PHASES; p++) begin
      if (edge_wait[kind][p] > 0 && (p + edge_wait[kind][p]) % PHASES == at_phase &&
          (cycles < 0 || edge_wait[kind][p] < cycles)) begin
        cycles = edge_wait[kind][p];
      end
    end
    return cycles;
  endfunction

  function automatic int edge_first_phase(int kind);
    for (int p = 0; p < PHASES; p++) if (edge_phase_reachable(kind, p)) return p;
    return -1;
  endfunction

  function automatic int edge_last_phase(int kind);
    for (int p = PHASES - 1; p >= 0; p--) if (edge_phase_reachable(kind, p)) return p;
    return -1;
  endfunction

  // Waits for the cycle before the setup that completes an access in the given phase of the
  // given crossing, so that the next access queued is set up in the following cycle.
  task automatic edge_wait_setup(input int kind, input longint crossing, input int at_phase,
                                 input string what, output bit ok);
    longint setup;
    int     wait_cycles;
    ok = 1'b0;
    wait_cycles = edge_wait_for(kind, at_phase);
    if (wait_cycles < 0) begin
      fail($sformatf("%s: no %s completes in phase %0d", what, edge_kind_name(kind), at_phase));
      return;
    end
    setup = longint'(PHASES) * crossing + at_phase - wait_cycles;
    @(negedge clk_i);
    #1;
    if (cycle_now() > setup - 1) begin
      fail($sformatf("%s: setup cycle for crossing %0d phase %0d already passed", what, crossing,
                     at_phase));
      return;
    end
    while (cycle_now() < setup - 1) begin
      @(negedge clk_i);
      #1;
    end
    ok = 1'b1;
  endtask

  function automatic void edge_expect_done(apb_done_t done, longint crossing, int at_phase,
                                           string what);
    string access;
    string needed;
    if (done.write) access = "write";
    else access = "read";
    needed = "";
    if (at_phase >= 0) needed = $sformatf(" phase %0d", at_phase);
    if (done.crossing != crossing || (at_phase >= 0 && done.phase != at_phase)) begin
      fail($sformatf("%s: %s of 0x%04h completed in crossing %0d phase %0d, the case needs crossing %0d%s",
                     what, access, done.addr, done.crossing, done.phase, crossing, needed));
    end
  endfunction

  // Completes one access in the given phase of the given crossing, or fails.
  task automatic edge_place(input int kind, input int unsigned addr, input logic [31:0] data,
                            input longint crossing, input int at_phase, input string what,
                            output apb_done_t done);
    bit ok;
    done.crossing = -1;
    done.data = '0;
    edge_wait_setup(kind, crossing, at_phase, what, ok);
    if (!ok) return;
    queue_access(kind == EDGE_WRITE0, addr, data);
    wait_apb_idle();
    done = apb_log[$];
    edge_expect_done(done, crossing, at_phase, what);
  endtask

  // XID READ
  // The local ID or the event address of a crossing at or after s, from the value taken at s.
  task automatic edge_check_xid(input bit local_field, input longint s, input logic [15:0] expected,
                                input string what);
    logic [31:0] data;
    longint      at;
    logic [15:0] seen;
    logic [15:0] due;
    string       field;
    if (local_field) field = "local crossing ID";
    else field = "event address";
    wait_until_crossing(s);
    apb_read(REG_XID, data);
    at = apb_log[$].crossing;
    seen = local_field ? {4'b0, data[11:0]} : data[31:16];
    due = local_field ? {4'b0, 12'(expected + 16'(at - s))} : expected + 16'(at - s);
    if (seen != due) begin
      fail($sformatf("%s: XID %08h in crossing %0d, %s %04h expected", what, data, at, field,
                     due));
    end
  endtask

  // VALUE WRITES AROUND A RAISE
  // A pointer reset or ID load raised at s takes the value of the last write completed before
  // s. Page-0 writes complete in the write slot only, so its last phase in s-1 is the latest
  // write that counts, and one in the first phase of s must not count.
  task automatic edge_value_writes();
    apb_done_t   done;
    int unsigned value_addr;
    int unsigned request_addr;
    logic [15:0] old_value;
    logic [15:0] new_value;
    longint      s;
    bit          local_field;
    bit          in_raise;
    int          at_phase;
    string       name;
    if (edge_last_phase(EDGE_WRITE0) < EDGE_WRITE_SLOT_END) begin
      fail($sformatf("no page-0 write completes in phase %0d", EDGE_WRITE_SLOT_END));
    end
    for (int i = 0; i < 4; i++) begin
      local_field = i % 2 == 1;
      in_raise = i >= 2;
      if (local_field) name = "XID_LOAD_VALUE";
      else name = "EVT_RESET_VALUE";
      value_addr = local_field ? REG_XID_LOAD_VALUE : REG_EVT_RESET_VALUE;
      request_addr = local_field ? REG_XID_LOAD_AT : REG_PTR_RESET_AT;
      old_value = local_field ? 16'(12'h350 + 12'(i)) : 16'h5A00 + 16'(i);
      new_value = local_field ? 16'(12'hC70 + 12'(i)) : 16'hE100 + 16'(i);
      at_phase = in_raise ? edge_first_phase(EDGE_WRITE0) : edge_last_phase(EDGE_WRITE0);
      apb_write(value_addr, 32'(old_value));
      s = q + 6;
      apb_write(request_addr, 32'(s));
      edge_place(EDGE_WRITE0, value_addr, 32'(new_value), in_raise ? s : s - 1, at_phase,
                 $sformatf("%s raised at %0d", name, s), done);
      edge_check_xid(local_field, s, in_raise ? old_value : new_value,
                     $sformatf("%s written in crossing %0d phase %0d, raise at %0d", name,
                               done.crossing, done.phase, s));
      edge_note($sformatf("%s = %04h completed in crossing %0d phase %0d, raise at %0d takes %04h",
                          name, new_value, done.crossing, done.phase, s,
                          in_raise ? old_value : new_value));
      wait_crossings(2);
    end
  endtask

  // ID LOADS WITH AND WITHOUT A JUMP
  // Channel i moves one crossing earlier with its first frame of the load crossing s. A load to
  // the value L would have had keeps A(m) = A(m-1)+1, so no slot is flushed and the tracked
  // offset stays, which makes the move one slip and one missing frame. A load five ahead
  // flushes the frames presented before s, 4 - o crossings per channel with the latency at 4
  // and the arrival offset o, one more on the moved channel, and the move counts no slip.
  task automatic edge_link_counts(output longint missing, output longint slips);
    logic [31:0] data;
    missing = 0;
    slips = 0;
    snapshot_soon();
    for (int c = 0; c < N_CHANNELS; c++) begin
      apb_read(REG_MISSING + 4 * c, data);
      missing += longint'(data);
      apb_read(REG_SLIPS + 4 * c, data);
      slips += longint'(data);
    end
  endtask

  task automatic edge_id_loads();
    longint      missing[2];
    longint      slips[2];
    longint      missing_due;
    longint      slips_due;
    longint      s;
    logic [11:0] value;
    string       how;
    if (latency_active != 12'd4) fail($sformatf("ID loads need ALIGN_LATENCY 4, it is %0d", latency_active));
    for (int i = 0; i < 2; i++) begin
      if (i == 0) how = "the value L would have had";
      else how = "a jump of 5";
      missing_due = 1;
      slips_due = i == 0 ? 1 : 0;
      if (i == 1) for (int c = 0; c < N_CHANNELS; c++) missing_due += 4 - link_offset[c];
      edge_link_counts(missing[0], slips[0]);
      s = q + 6;
      value = future_local(s) + 12'(5 * i);
      apb_write(REG_XID_LOAD_VALUE, 32'(value));
      apb_write(REG_XID_LOAD_AT, 32'(s));
      post_link_event(s, i, LINK_OFFSET, 0, link_offset[i] - 1);
      edge_check_xid(1'b1, s, 16'(value), $sformatf("ID load to %03h at %0d", value, s));
      wait_until_crossing(s + 6);
      edge_link_counts(missing[1], slips[1]);
      if (missing[1] - missing[0] != missing_due || slips[1] - slips[0] != slips_due) begin
        fail($sformatf("ID load to %03h at %0d (%s) with channel %0d one crossing earlier: MISSING stepped by %0d and SLIPS by %0d, expected %0d and %0d",
                       value, s, how, i, missing[1] - missing[0], slips[1] - slips[0],
                       missing_due, slips_due));
      end
      edge_note($sformatf("ID load to %03h at %0d (%s) with channel %0d one crossing earlier: MISSING +%0d, SLIPS +%0d",
                          value, s, how, i, missing[1] - missing[0], slips[1] - slips[0]));
    end
  endtask

  // LATE REQUEST REPLACED
  // Both writes complete in crossing c, back to back from its first write phase, so the late
  // one would be raised at c+1 had it stayed.
  task automatic edge_late_replaced();
    apb_done_t   done[2];
    bit          ok;
    longint      c;
    longint      late_before;
    longint      late_after;
    logic [11:0] value;
    logic [31:0] data;
    counter_read(REG_LATE_REQUESTS, late_before);
    apb_write(REG_IRQ_STATUS, 32'h1 << IRQ_LATE);
    c = q + 4;
    value = future_local(c + 8) + 12'h2A5;
    apb_write(REG_XID_LOAD_VALUE, 32'(value));
    edge_wait_setup(EDGE_WRITE0, c, edge_first_phase(EDGE_WRITE0), "late XID_LOAD_AT", ok);
    if (!ok) return;
    queue_access(1'b1, REG_XID_LOAD_AT, 32'(c));
    queue_access(1'b1, REG_XID_LOAD_AT, 32'(c + 8));
    wait_apb_idle();
    done[0] = apb_log[apb_log.size()-2];
    done[1] = apb_log[apb_log.size()-1];
    edge_expect_done(done[0], c, edge_first_phase(EDGE_WRITE0), "late XID_LOAD_AT");
    edge_expect_done(done[1], c, -1, "XID_LOAD_AT replacing a late write");
    edge_check_xid(1'b1, c + 1, 16'(future_local(c + 1)), "late XID_LOAD_AT replaced in its crossing");
    apb_read(REG_STATUS, data);
    if (!data[ST_XID_PENDING]) fail($sformatf("STATUS %08h: replaced ID load not pending", data));
    edge_check_xid(1'b1, c + 8, 16'(value), "XID_LOAD_AT replacing a late write");
    wait_crossings(3);
    irq_expect(32'h1 << IRQ_LATE, IRQ_ALL, "late XID_LOAD_AT replaced");
    counter_read(REG_LATE_REQUESTS, late_after);
    if (late_after - late_before != 1) begin
      fail($sformatf("LATE_REQUESTS stepped by %0d for one late write", late_after - late_before));
    end
    edge_note($sformatf("late XID_LOAD_AT in phase %0d replaced in phase %0d of crossing %0d, load at %0d, LATE_REQUESTS +%0d",
                        done[0].phase, done[1].phase, c, c + 8, late_after - late_before));
  endtask

  // IRQ_ENABLE BEYOND BIT 14
  task automatic edge_irq_enable();
    logic [31:0] written[2];
    logic [31:0] data;
    written = '{32'hFFFF_FFFF, 32'hFFFF_8000};
    foreach (written[i]) begin
      apb_write(REG_IRQ_ENABLE, written[i]);
      apb_read(REG_IRQ_ENABLE, data);
      if (data != (written[i] & IRQ_ALL)) begin
        fail($sformatf("IRQ_ENABLE written %08h reads %08h", written[i], data));
      end
      edge_note($sformatf("IRQ_ENABLE written %08h reads %08h", written[i], data));
    end
    wait_cycles(3);
    if (irq_o !== 1'b0) fail("irq_o high with only IRQ_ENABLE bits 31:15 set");
    apb_write(REG_IRQ_ENABLE, 0);
  endtask

  // FULL STALE FIFO AND A READ IN THE SCAN CROSSING
  // Twenty tokens come due on consecutive scans, T[0] to T[19]. The first sixteen fill the
  // FIFO, and reads placed late in T[16] and T[18] make room for those two tokens only. The
  // read behind T[19] comes a crossing late, so T[17] and T[19] stay unmarked.
  task automatic edge_stale();
    apb_done_t   done;
    longint      base;
    longint      due[$];
    int unsigned tokens[$];
    int unsigned expected[$];
    int unsigned found[$];
    longint      found_before;
    longint      found_after;
    longint      read_at[3];
    int          read_phase[3];
    logic [31:0] data;
    int          late_phase;
    bit          same;
    late_phase = edge_phase_reachable(EDGE_READ4, 8) ? 8 : 7;
    counter_read(REG_STALE_FOUND, found_before);
    while (q % 256 != 8) wait_crossings(1);
    base = q + 8;
    for (int i = 0; i < EDGE_STALE_TOKENS; i++) fire_at(base + 2 * i, i % min_int(8, N_CLASSES));
    wait_until_crossing(base + 2 * EDGE_STALE_TOKENS + 6);
    for (int i = 0; i < EDGE_STALE_TOKENS; i++) begin
      longint slot;
      slot = base + 2 * i + 4;
      expect_slot(slot, CMD_INITIATE, "token for the stale FIFO");
      if (!slot_log.exists(slot)) return;
      tokens.push_back(token_of(slot_log[slot]));
      due.push_back(first_stale_scan(token_of(slot_log[slot]), slot - 1, 1));
      if (i > 0 && due[i] != due[0] + i) begin
        fail($sformatf("stale scans not consecutive: token %0d due at %0d, token %0d at %0d",
                       tokens[0], due[0], tokens[i], due[i]));
        return;
      end
    end

    read_at = '{due[16], due[18], due[19] + 1};
    read_phase = '{late_phase, 7, edge_first_phase(EDGE_READ4)};
    foreach (read_at[i]) begin
      edge_place(EDGE_READ4, REG_STALE, '0, read_at[i], read_phase[i],
                 $sformatf("STALE read %0d of the full FIFO", i), done);
      if (done.data != {8'h80, 12'(tokens[i]), token_xid[tokens[i]]}) begin
        fail($sformatf("STALE read in crossing %0d phase %0d returns %08h, token %0d expected",
                       done.crossing, done.phase, done.data, tokens[i]));
      end
    end
    for (int i = 3; i <= 16; i++) expected.push_back(tokens[i]);
    expected.push_back(tokens[18]);

    wait_crossings(2);
    for (int i = 0; i <= STALE_DEPTH; i++) begin
      apb_read(REG_STALE, data);
      if (!data[31]) break;
      found.push_back(data[23:12]);
    end
    same = found.size() == expected.size();
    foreach (found[i]) if (same && found[i] != expected[i]) same = 1'b0;
    if (!same) begin
      string line;
      line = "";
      foreach (found[i]) line = {line, $sformatf(" %0d", found[i])};
      fail($sformatf("STALE entries after the reads in crossings %0d, %0d and %0d:%s, expected tokens %0d to %0d and %0d",
                     read_at[0], read_at[1], read_at[2], line, tokens[3], tokens[16], tokens[18]));
    end
    counter_read(REG_STALE_FOUND, found_after);
    if (found_after - found_before != 18) begin
      fail($sformatf("STALE_FOUND stepped by %0d, 18 expected (tokens %0d and %0d found with the FIFO full)",
                     found_after - found_before, tokens[17], tokens[19]));
    end
    edge_note($sformatf("STALE read in phase %0d of scan crossing %0d, no read in %0d, phase 7 of %0d, phase %0d of %0d: STALE_FOUND +%0d",
                        read_phase[0], due[16], due[17], due[18], read_phase[2], read_at[2],
                        found_after - found_before));
  endtask

  // TEST
  task automatic test_rule_edges();
    longint      missing;
    longint      slips;
    watchdog_cycles = 2000000;
    apb_log_on = 1'b1;
    apb_gap_pct = 0;
    links_quiet();
    for (int c = 0; c < N_CHANNELS; c++) begin
      link_on[c] = 1'b0;
      link_offset[c] = 1 + c % 3;
    end
    fork
      edge_frames_before_start();
    join_none
    wait_lock();
    configure_demand_classes(min_int(8, N_CLASSES));
    apb_write(REG_AGE_LIMIT, 1);
    arm_swap_at_start();

    // no slip from the frames before crossing 0
    wait_until_crossing(EDGE_LINKS_AT - 1);
    for (int c = 0; c < N_CHANNELS; c++) link_on[c] = 1'b1;
    wait_until_crossing(EDGE_LINKS_AT + 8);
    edge_link_counts(missing, slips);
    if (edge_early_frames == 0) fail("no frame presented before crossing 0");
    if (slips != 0) begin
      fail($sformatf("SLIPS %0d after %0d cycles of frames before crossing 0 and clean links from crossing %0d",
                     slips, edge_early_frames, EDGE_LINKS_AT));
    end
    edge_note($sformatf("frames before crossing 0 in %0d cycles on the even channels (%0d before the lock), SLIPS %0d after the first running frames",
                        edge_early_frames, edge_early_unlocked, slips));

    edge_calibrate(EDGE_WRITE0, REG_EVT_RESET_VALUE, 32'(evt_reset_value));
    edge_calibrate(EDGE_READ4, REG_FREE_COUNT, '0);

    edge_stale();
    edge_value_writes();
    edge_id_loads();
    edge_late_replaced();
    edge_irq_enable();

    $display("FIGURE rule_edges cases reached: %0d%s", edge_cases, edge_reached);
    apb_gap_pct = 30;
    return_all_tokens(q + 1);
    drain_and_finish(0);
  endtask

  initial begin
    #1;
    if (test_name == "rule_edges") begin
      test_started = 1'b1;
      test_rule_edges();
      finish_requested = 1'b1;
    end
  end
