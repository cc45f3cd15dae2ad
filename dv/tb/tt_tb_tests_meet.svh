  // CASES REACHED
  longint hits_at_issue = 0;
  longint hits_double = 0;
  longint hits_race = 0;
  longint hits_race_reclaim_first = 0;
  longint hits_response_return = 0;
  longint hits_marker = 0;
  longint hits_stale = 0;
  longint hits_copy_waits = 0;
  longint action_copy_waits = 0;
  longint action_copy_longest = 0;
  longint hits_copy_longest = 0;

  // COMMON STEPS
  // Demand classes, one luminosity group per partition, and the given AGE_LIMIT from the start.
  task automatic meet_setup(input int unsigned age_limit);
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(8, N_CLASSES));
    for (int g = 0; g < N_BUSY_GROUPS; g++) apb_write(REG_GROUP_MASK + 4 * g, 32'h1 << g);
    apb_write(REG_AGE_LIMIT, age_limit);
    arm_swap_at_start();
    lumi_default_pol = 0;
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    run_crossings(4);
  endtask

  function automatic int returns_in(logic [31:0] data, longint crossing);
    int count;
    count = 0;
    foreach (return_log[i]) begin
      if (return_log[i].data[23:0] == data[23:0] && return_log[i].crossing == crossing) count++;
    end
    return count;
  endfunction

  function automatic int first_return_source(logic [31:0] data, longint crossing);
    foreach (return_log[i]) begin
      if (return_log[i].data[23:0] == data[23:0] && return_log[i].crossing == crossing) begin
        return return_log[i].source;
      end
    end
    return -1;
  endfunction

  // First scan of a token after its issue crossing that finds it older than the limit.
  function automatic longint first_stale_scan(int unsigned token, longint issued,
                                              int unsigned limit);
    longint crossing;
    crossing = issued;
    while (crossing % N_TOKENS != token ||
           (((crossing >> 8) - (issued >> 8)) & 64'hFFFF) <= limit) begin
      crossing++;
    end
    return crossing;
  endfunction

  task automatic return_some(input longint at, input int count);
    int done;
    done = 0;
    for (int t = 1; t < N_TOKENS && done < count; t++) begin
      if (token_out[t] && token_returned[t] < 0) begin
        push_return(int'(rnd(3)), at + done / 2, return_word(t, token_xid[t]));
        token_returned[t] = at;
        done++;
      end
    end
    if (done < count) fail($sformatf("only %0d of %0d outstanding tokens to return", done, count));
  endtask

  // A full pool returns at two tokens per crossing, longer than the drain at the end allows.
  task automatic wait_returns_taken();
    longint start;
    start = q;
    while (ret_queue0.size() + ret_queue1.size() + ret_queue2.size() > 0 &&
           q < start + N_TOKENS + 200) begin
      wait_crossings(16);
    end
  endtask

  task automatic read_stale_all(output int unsigned found[$]);
    logic [31:0] data;
    found.delete();
    for (int i = 0; i <= STALE_DEPTH; i++) begin
      apb_read(REG_STALE, data);
      if (!data[31]) break;
      found.push_back(data[23:12]);
    end
  endtask

  task automatic read_veto_counters();
    for (int a = REG_VETO_TOKEN; a <= REG_VETO_RESPONSE; a += 4) apb_touch(a);
    apb_touch(REG_INITIATES);
  endtask

  // RETURN IN THE ISSUE CROSSING
  // Tokens leave the free list as 1, 2, 3 and so on until it wraps, so the test knows the token
  // of the next Initiate before it is issued in port crossing m+3.
  task automatic meet_return_at_issue(input int source);
    longint              aligned;
    int unsigned         token;
    logic [XID_BITS-1:0] xid;
    logic [31:0]         data;
    if (initiates_seen + 1 >= N_TOKENS) begin
      fail("return at issue: the free list has wrapped");
      return;
    end
    aligned = q + 8;
    token = int'(initiates_seen + 1);
    xid = future_aligned(aligned);
    data = return_word(token, xid);
    fire_at(aligned, source % min_int(8, N_CLASSES));
    push_return(source, aligned + 3, data);
    wait_until_crossing(aligned + 6);
    expect_slot(aligned + 4, CMD_INITIATE, "Initiate met by its return");
    if (slot_log.exists(aligned + 4) && token_of(slot_log[aligned+4]) != token) begin
      fail($sformatf("slot %0d issues token %0d, the free list order gives %0d", aligned + 4,
                     token_of(slot_log[aligned+4]), token));
    end
    if (return_seen(data, aligned + 3)) begin
      hits_at_issue++;
    end else begin
      fail($sformatf("return of token %0d not accepted in its issue crossing %0d", token,
                     aligned + 3));
    end
  endtask

  // TWO RETURNS OF ONE TOKEN
  task automatic meet_double_return(input int first, input int second);
    logic [63:0] word;
    logic [31:0] data;
    longint      at;
    single_initiate(1, word);
    data = return_word(token_of(word), xid_of(word));
    at = q + 2;
    push_return(first, at, data);
    push_return(second, at, data);
    wait_crossings(6);
    if (returns_in(data, at) == 2) begin
      hits_double++;
    end else begin
      fail($sformatf("two returns of token %0d not both accepted in crossing %0d",
                     token_of(word), at));
    end
  endtask

  // RETURN RACING A RECLAIM
  // The reclaim is written from this task with no APB gap, so its place in the crossing is known.
  task automatic meet_reclaim_race(input bit reclaim_first, input int source);
    logic [63:0] word;
    logic [31:0] data;
    longint      at;
    int          saved_gap;
    single_initiate(2 % N_CLASSES, word);
    data = return_word(token_of(word), xid_of(word));
    saved_gap = apb_gap_pct;
    apb_gap_pct = 0;
    at = q + 3;
    if (!reclaim_first) push_return(source, at, data);
    wait_until_crossing(at);
    if (!reclaim_first) wait_cycles(1);
    apb_write(REG_RECLAIM, data);
    if (reclaim_first) push_return(source, q, data);
    wait_crossings(6);
    apb_gap_pct = saved_gap;
    if (returns_in(data, at) == 2) begin
      hits_race++;
      if (first_return_source(data, at) == 3) hits_race_reclaim_first++;
    end
  endtask

  // RESPONSE AND RETURN IN ONE CROSSING
  task automatic meet_response_return(input int unsigned command);
    logic [63:0] word;
    logic [31:0] data;
    longint      at;
    single_initiate(0, word);
    data = return_word(token_of(word), xid_of(word));
    at = q + 2;
    push_response(at, make_word(command, 3, 32'h0F0F_3C3C, token_of(word), xid_of(word)));
    push_return(int'(rnd(3)), at, data);
    wait_until_crossing(at + 1);
    if (resp_queue.size() == 0 && return_seen(data, at)) begin
      hits_response_return++;
    end else begin
      fail($sformatf("response and return of token %0d not both accepted in crossing %0d",
                     token_of(word), at));
    end
    wait_crossings(8);
  endtask

  // ABORT THEN RETURN WITH RESPONSES QUEUED
  // Saturating triggers leave one slot in three for responses, so the keeper's responses queue up
  // ahead of the Abort, and the return right behind the Abort gets a marker.
  task automatic meet_abort_marker();
    logic [63:0] keeper;
    logic [63:0] target;
    logic [31:0] data;
    longint      at;
    int          ahead;
    single_initiate(1, keeper);
    single_initiate(2 % N_CLASSES, target);
    link_payload[0] = demand_payload(0);
    wait_crossings(4);
    at = q + 1;
    for (int i = 0; i < 4; i++) begin
      push_response(at + i, make_word(CMD_ACCEPT, i, rnd32(), token_of(keeper), xid_of(keeper)));
    end
    push_response(at + 4, make_word(CMD_ABORT, 6, 32'hFFFF_0000, token_of(target), xid_of(target)));
    data = return_word(token_of(target), xid_of(target));
    push_return(0, at + 4, data);
    wait_until_crossing(at + 6);
    ahead = last_ahead;
    link_payload[0] = '0;
    if (ahead >= 1 && return_seen(data, at + 4)) begin
      hits_marker++;
    end else begin
      fail($sformatf("Abort of token %0d with %0d entries ahead, its return %0saccepted in crossing %0d",
                     token_of(target), ahead, return_seen(data, at + 4) ? "" : "not ", at + 4));
    end
    apb_touch(REG_RESP_OCCUPANCY);
    apb_touch(REG_ALLOCATED_COUNT);
    wait_crossings(40);
    push_return(1, q + 1, return_word(token_of(keeper), xid_of(keeper)));
    return_all_tokens(q + 2, token_of(keeper));
    wait_crossings(20);
  endtask

  // STALE SCAN AND RETURN OF ONE TOKEN
  // The first token's return is processed in its scan crossing, ahead of the scan, and the second
  // token's one crossing after its scan.
  task automatic meet_stale_return(input int unsigned limit);
    logic [63:0] first;
    logic [63:0] second;
    logic [31:0] data_first;
    logic [31:0] data_second;
    longint      scan_first;
    longint      scan_second;
    int unsigned found[$];
    bit          first_found;
    bit          second_found;
    single_initiate(3 % N_CLASSES, first);
    single_initiate(0, second);
    scan_first = first_stale_scan(token_of(first), token_issue[token_of(first)] - 1, limit);
    scan_second = first_stale_scan(token_of(second), token_issue[token_of(second)] - 1, limit);
    data_first = return_word(token_of(first), xid_of(first));
    data_second = return_word(token_of(second), xid_of(second));
    push_return(0, scan_first - 1, data_first);
    push_return(1, scan_second, data_second);
    token_returned[token_of(first)] = scan_first - 1;
    token_returned[token_of(second)] = scan_second;
    $display("[%0t] stale scans of tokens %0d and %0d due in crossings %0d and %0d", $time,
             token_of(first), token_of(second), scan_first, scan_second);
    wait_until_crossing((scan_first > scan_second ? scan_first : scan_second) + 4);
    if (return_seen(data_first, scan_first - 1)) begin
      hits_stale++;
    end else begin
      fail($sformatf("return of token %0d not accepted in crossing %0d, before its scan",
                     token_of(first), scan_first - 1));
    end
    if (!return_seen(data_second, scan_second)) begin
      fail($sformatf("return of token %0d not accepted in its scan crossing %0d",
                     token_of(second), scan_second));
    end
    read_stale_all(found);
    first_found = 1'b0;
    second_found = 1'b0;
    foreach (found[i]) begin
      if (found[i] == token_of(first)) first_found = 1'b1;
      if (found[i] == token_of(second)) second_found = 1'b1;
    end
    if (first_found) fail($sformatf("token %0d marked stale after its return", token_of(first)));
    if (!second_found) fail($sformatf("token %0d not marked stale by its scan", token_of(second)));
  endtask

  // REQUESTS ON A TRIGGER CROSSING
  // Class 0 fires in crossings s-1 and s. A swap at s gives class 0 a new DAQ command and mask.
  task automatic meet_flag_on_trigger(input bit swap, input bit snapshot, input bit lumi_swap);
    longint at;
    if (lumi_swap) wait_lumi_spacing(16);
    at = q + 16;
    fire_at(at - 1, 0);
    fire_at(at, 0);
    fire_at(at + 2, 1);
    if (swap) write_action(0, CMD_INITIATE, 11, 32'h00FF_FF00);
    if (swap) request_at(REG_SWAP_AT, at);
    if (snapshot) request_at(REG_SNAP_AT, at);
    if (lumi_swap) request_at(REG_LUMI_SWAP_AT, at);
    wait_until_crossing(at + 8);
    wait_status_clear(32'h3F << ST_SWAP_PENDING);
    expect_slot(at + 3, CMD_INITIATE, "trigger before the flagged crossing");
    expect_slot(at + 4, CMD_INITIATE, "trigger on the flagged crossing");
    if (swap && slot_log.exists(at + 4) && slot_log.exists(at + 3)) begin
      if (slot_log[at+4][59:56] != 4'd11 || slot_log[at+4][55:24] != 32'h00FF_FF00) begin
        fail($sformatf("slot %0d of swap crossing %0d does not use the new action entry: %016h",
                       at + 4, at, slot_log[at+4]));
      end
      if (slot_log[at+3][59:56] != 4'd0 || slot_log[at+3][55:24] != 32'hFFFF_FFFF) begin
        fail($sformatf("slot %0d before swap crossing %0d does not use the old action entry: %016h",
                       at + 3, at, slot_log[at+3]));
      end
    end
    if (snapshot) begin
      read_veto_counters();
      for (int k = 0; k < 2; k++) begin
        logic [47:0] wide;
        read_wide(REG_RAW + 8 * k, wide);
        read_wide(REG_ACCEPTED + 8 * k, wide);
        read_wide(REG_INPUT_COUNT + 8 * k, wide);
      end
      apb_touch(REG_CMD_COUNTERS + 4);
      apb_touch(REG_CMD_COUNTERS + 8);
      apb_touch(REG_RECORDS_SENT);
    end
    if (lumi_swap) read_bins(0, 16);
    if (swap) begin
      write_action(0, CMD_INITIATE, 0, 32'hFFFF_FFFF);
      swap_now();
      read_action(0);
    end
    return_all_tokens(q + 1);
    wait_crossings(10);
  endtask

  // ONE LUMINOSITY BIN IN CONSECUTIVE CROSSINGS
  task automatic meet_lumi_bins();
    longint at;
    int     pattern[10];
    at = q + 6;
    pattern = '{3, 3, 5, 3, 3, 3, 6, 6, 5, 6};
    for (int i = 0; i < 10; i++) plan_pol(at + i, pattern[i]);
    wait_until_crossing(at + 14);
    lumi_swap_now();
    read_bins(0, 16);
    wait_crossings(20);
    lumi_swap_now();
    read_bins(0, 16);
  endtask

  // CLASS TABLE ACCESS DURING THE BANK COPY
  // Row reads and writes run back to back from the crossing before the swap until STATUS shows
  // the swap done. The row write copies class 1 into the last class, which class 1 outranks.
  task automatic meet_copy_access();
    logic [31:0] status;
    longint      at;
    longint      started;
    longint      waited;
    int          polls;
    write_factor(3 % N_CLASSES, 2);
    at = q + 8;
    request_at(REG_SWAP_AT, at);
    wait_until_crossing(at - 1);
    polls = 0;
    do begin
      started = cycle_count;
      apb_write(REG_ROW_READ, 32'(1));
      waited = cycle_count - started;
      if (waited > hits_copy_longest) hits_copy_longest = waited;
      if (waited > 8) hits_copy_waits++;
      apb_touch(REG_STAGE_MASK + 4 * ((1 % N_CHANNELS) / 2));
      started = cycle_count;
      apb_write(REG_ROW_WRITE, 32'(N_CLASSES - 1));
      waited = cycle_count - started;
      if (waited > hits_copy_longest) hits_copy_longest = waited;
      if (waited > 8) hits_copy_waits++;
      apb_read(REG_STATUS, status);
      polls++;
    end while ((q <= at + 1 || status[ST_SWAP_PENDING] || status[ST_SWAP_BUSY]) && polls < 400);
    forget_staging();
    if (polls >= 400) fail("configuration swap still busy after 400 row accesses");
    $display("[%0t] class table accesses around swap %0d: %0d rounds, %0d waited over 8 cycles, longest %0d cycles",
             $time, at, polls, hits_copy_waits, hits_copy_longest);
    read_class(N_CLASSES - 1);
    read_class(1);
    swap_now();
    read_class(N_CLASSES - 1);
    write_factor(3 % N_CLASSES, 1);
    swap_now();
  endtask

  // One row access per swap, started at every phase of the crossings around the raise, so that
  // some access meets the start of the bank copy whenever it begins.
  task automatic copy_sweep(input int unsigned row_register);
    int saved_gap;
    saved_gap = apb_gap_pct;
    apb_gap_pct = 0;
    for (int offset = -1; offset <= 1; offset++) begin
      for (int p = 0; p < PHASES; p++) begin
        longint at;
        longint started;
        longint waited;
        at = q + 6;
        request_at(REG_SWAP_AT, at);
        wait_until_crossing(at + offset);
        while (phase != p) @(negedge clk_i);
        started = cycle_count;
        apb_write(row_register, 32'(row_register == REG_ROW_READ ? 1 : N_CLASSES - 1));
        waited = cycle_count - started;
        if (waited > hits_copy_longest) hits_copy_longest = waited;
        if (waited > 8) hits_copy_waits++;
        wait_status_clear(32'h1 << ST_SWAP_PENDING | 32'h1 << ST_SWAP_BUSY);
      end
    end
    apb_gap_pct = saved_gap;
    forget_staging();
    read_class(N_CLASSES - 1);
  endtask

  // ACTION TABLE ACCESS DURING THE BANK COPY
  // Action-table reads run back to back from the raise of a swap until STATUS shows the copy
  // done, so the reads that meet the copy wait for it.
  task automatic meet_action_copy();
    logic [31:0] status;
    logic [31:0] data;
    longint      at;
    longint      started;
    longint      waited;
    int          polls;
    int          entry;
    at = q + 6;
    request_at(REG_SWAP_AT, at);
    wait_until_crossing(at);
    polls = 0;
    entry = 0;
    do begin
      started = cycle_count;
      apb_read(REG_ACTION_CMD + 8 * entry, data);
      waited = cycle_count - started;
      if (waited > action_copy_longest) action_copy_longest = waited;
      if (waited > 8) action_copy_waits++;
      apb_read(REG_ACTION_MASK + 8 * entry, data);
      entry = (entry + 1) % ACTION_ROWS;
      apb_read(REG_STATUS, status);
      polls++;
    end while ((status[ST_SWAP_PENDING] || status[ST_SWAP_BUSY]) && polls < 400);
    if (polls >= 400) fail("action-table copy still busy after 400 reads");
    $display("FIGURE action table reads around swap %0d: %0d rounds, %0d waited over 8 cycles, longest %0d cycles",
             at, polls, action_copy_waits, action_copy_longest);
  endtask

  // REQUESTS THAT MEET
  task automatic test_meet();
    int unsigned limit;
    watchdog_cycles = 2000000;
    limit = 1;
    meet_setup(limit);

    // returns in the issue crossing, from every port
    for (int s = 0; s < 3; s++) meet_return_at_issue(s);
    wait_crossings(4);

    // two returns of one token in one crossing
    meet_double_return(0, 2);
    meet_double_return(1, 1);
    meet_double_return(2, 0);

    // a port return and a reclaim of one token, each one first
    for (int i = 0; i < 6; i++) meet_reclaim_race(i % 2 == 1, i % 3);
    $display("FIGURE return racing a reclaim: %0d of 6 in one crossing, %0d of them with the reclaim first",
             hits_race, hits_race_reclaim_first);
    if (hits_race == 0) fail("no return met a reclaim of its token in one crossing");
    if (hits_race_reclaim_first == 0 || hits_race_reclaim_first == hits_race) begin
      fail("return racing a reclaim not seen in both orders");
    end

    // response and return of one token in one crossing
    meet_response_return(CMD_ACCEPT);
    meet_response_return(CMD_ABORT);

    // Abort then return behind queued responses
    meet_abort_marker();

    // stale scan and return in one crossing
    meet_stale_return(limit);

    // configuration swap, snapshot and luminosity swap on trigger crossings
    meet_flag_on_trigger(1'b1, 1'b0, 1'b0);
    meet_flag_on_trigger(1'b0, 1'b1, 1'b0);
    meet_flag_on_trigger(1'b0, 1'b0, 1'b1);
    meet_flag_on_trigger(1'b1, 1'b1, 1'b1);

    // luminosity bins hit in consecutive crossings
    meet_lumi_bins();

    // class table accesses while the bank copy runs
    meet_copy_access();
    copy_sweep(REG_ROW_WRITE);
    copy_sweep(REG_ROW_READ);
    meet_action_copy();
    $display("FIGURE requests that meet: %0d returns at issue, %0d double returns, %0d reclaim races, %0d response and return, %0d markers behind an Abort, %0d returns ahead of a stale scan, %0d class table accesses around a swap that waited over 8 cycles (longest %0d cycles)",
             hits_at_issue, hits_double, hits_race, hits_response_return, hits_marker, hits_stale,
             hits_copy_waits, hits_copy_longest);
    return_all_tokens(q + 1);
    drain_and_finish(2);
  endtask

  // LIMITS
  // Twenty tokens that are never returned age past AGE_LIMIT 1. The first scan pass fills the
  // stale FIFO with sixteen, the next pass finds the other four again with the FIFO still full,
  // and the pass after draining marks them.
  task automatic limit_stale_fifo();
    longint      base;
    longint      scan[$];
    longint      last_scan;
    longint      found_count;
    int unsigned tokens[$];
    int unsigned found[$];
    int          count;
    count = STALE_DEPTH + 4;
    base = q + 8;
    for (int i = 0; i < count; i++) fire_at(base + 2 * i, i % min_int(8, N_CLASSES));
    wait_until_crossing(base + 2 * count + 6);
    for (int i = 0; i < count; i++) begin
      longint slot;
      slot = base + 2 * i + 4;
      expect_slot(slot, CMD_INITIATE, "token for the stale FIFO");
      if (slot_log.exists(slot)) begin
        tokens.push_back(token_of(slot_log[slot]));
        scan.push_back(first_stale_scan(token_of(slot_log[slot]), slot - 1, 1));
      end
    end
    if (tokens.size() != count) return;
    last_scan = 0;
    foreach (scan[i]) if (scan[i] > last_scan) last_scan = scan[i];

    // first pass fills the FIFO, the pass after finds the rest again
    wait_until_crossing(last_scan + 2);
    counter_read(REG_STALE_FOUND, found_count);
    if (found_count != STALE_DEPTH) begin
      fail($sformatf("STALE_FOUND %0d after the first pass over %0d stale tokens", found_count,
                     count));
    end
    wait_until_crossing(last_scan + N_TOKENS + 2);
    counter_read(REG_STALE_FOUND, found_count);
    if (found_count != STALE_DEPTH) begin
      fail($sformatf("STALE_FOUND %0d after a second pass with the stale FIFO full", found_count));
    end
    $display("[%0t] stale FIFO full since crossing %0d, scanned again by crossing %0d", $time,
             last_scan, last_scan + N_TOKENS);

    // drained, then the next pass marks the other four
    read_stale_all(found);
    if (found.size() != STALE_DEPTH) begin
      fail($sformatf("%0d STALE entries read from a full stale FIFO", found.size()));
    end
    foreach (found[i]) begin
      int hits[$];
      hits = tokens.find_index(x) with (x == found[i]);
      if (hits.size() != 1) fail($sformatf("STALE returns token %0d, never made stale", found[i]));
    end
    wait_crossings(N_TOKENS + 4);
    counter_read(REG_STALE_FOUND, found_count);
    if (found_count != count) begin
      fail($sformatf("STALE_FOUND %0d after the drained FIFO took the rest, %0d expected",
                     found_count, count));
    end
    begin
      int unsigned rest[$];
      read_stale_all(rest);
      if (rest.size() != count - STALE_DEPTH) begin
        fail($sformatf("%0d STALE entries after the drain, %0d expected", rest.size(),
                       count - STALE_DEPTH));
      end
      foreach (rest[i]) found.push_back(rest[i]);
    end
    $display("FIGURE stale FIFO: %0d tokens made stale, %0d read back, STALE_FOUND %0d", count,
             found.size(), found_count);

    // reclaimed from the STALE words
    foreach (tokens[i]) begin
      int unsigned token;
      token = tokens[i];
      apb_write(REG_RECLAIM, {8'b0, 12'(token), 12'(token_xid[token])});
    end
    wait_crossings(10);
  endtask

  // Veto counters read through a snapshot, with the crossing of the snapshot.
  task automatic veto_snapshot(output longint at, output longint token_vetoes,
                               output longint history_vetoes, output longint bucket_vetoes,
                               output longint gap_vetoes);
    logic [31:0] data;
    snapshot_now();
    at = last_snap_raised;
    apb_read(REG_VETO_TOKEN, data);
    token_vetoes = longint'(data);
    apb_read(REG_VETO_HISTORY, data);
    history_vetoes = longint'(data);
    apb_read(REG_VETO_BUCKET0, data);
    bucket_vetoes = longint'(data);
    apb_read(REG_VETO_GAP, data);
    gap_vetoes = longint'(data);
    read_veto_counters();
  endtask

  task automatic test_limits();
    longint start;
    longint issued_before;
    longint at[2];
    longint token_vetoes[2];
    longint history_vetoes[2];
    longint bucket_vetoes[2];
    longint gap_vetoes[2];
    watchdog_cycles = 4000000;
    meet_setup(1);

    // full stale FIFO
    limit_stale_fifo();
    apb_write(REG_AGE_LIMIT, 0);
    swap_now();

    // empty free list with class 0 winning every crossing
    link_payload[0] = demand_payload(0);
    start = q;
    while (model_free != 0 && q < start + 2 * N_TOKENS) wait_crossings(16);
    if (model_free != 0) fail($sformatf("free list not empty after %0d crossings", q - start));
    wait_crossings(8);
    veto_snapshot(at[0], token_vetoes[0], history_vetoes[0], bucket_vetoes[0], gap_vetoes[0]);
    wait_crossings(20);
    veto_snapshot(at[1], token_vetoes[1], history_vetoes[1], bucket_vetoes[1], gap_vetoes[1]);
    if (token_vetoes[1] - token_vetoes[0] != at[1] - at[0]) begin
      fail($sformatf("VETO_TOKEN stepped by %0d over snapshots %0d to %0d with a trigger in every crossing",
                     token_vetoes[1] - token_vetoes[0], at[0], at[1]));
    end

    // Stalled records, bucket 0 of size 64 that leaks once in 65535 crossings, and a minimum gap.
    // Each of the 64 returned tokens is issued again, after which the free list, the history
    // credit and the bucket block every crossing's Initiate together.
    rec_stall = 1'b1;
    wait_crossings(4);
    apb_write(REG_BUCKET0_SIZE, 64);
    apb_write(REG_BUCKET0_PERIOD, 32'hFFFF);
    apb_write(REG_MIN_GAP, 1);
    swap_now();
    issued_before = initiates_seen;
    return_some(q + 1, 64);
    start = q;
    while (initiates_seen < issued_before + 64 && q < start + 600) wait_crossings(4);
    if (initiates_seen != issued_before + 64) begin
      fail($sformatf("%0d Initiates after 64 returns with the record stream stalled",
                     initiates_seen - issued_before));
    end
    wait_crossings(8);
    apb_touch(REG_HIST_OCCUPANCY);
    apb_touch(REG_FREE_COUNT);
    apb_touch(REG_ALLOCATED_COUNT);
    veto_snapshot(at[0], token_vetoes[0], history_vetoes[0], bucket_vetoes[0], gap_vetoes[0]);
    wait_crossings(24);
    veto_snapshot(at[1], token_vetoes[1], history_vetoes[1], bucket_vetoes[1], gap_vetoes[1]);
    $display("FIGURE all vetoes: over aligned crossings %0d to %0d VETO_TOKEN stepped %0d, VETO_HISTORY %0d, VETO_BUCKET0 %0d, VETO_GAP %0d",
             at[0], at[1] - 1, token_vetoes[1] - token_vetoes[0],
             history_vetoes[1] - history_vetoes[0], bucket_vetoes[1] - bucket_vetoes[0],
             gap_vetoes[1] - gap_vetoes[0]);
    if (token_vetoes[1] - token_vetoes[0] != at[1] - at[0] ||
        history_vetoes[1] - history_vetoes[0] != at[1] - at[0] ||
        bucket_vetoes[1] - bucket_vetoes[0] != at[1] - at[0]) begin
      fail($sformatf("token, history and bucket 0 vetoes stepped %0d, %0d and %0d times in %0d crossings with a trigger",
                     token_vetoes[1] - token_vetoes[0], history_vetoes[1] - history_vetoes[0],
                     bucket_vetoes[1] - bucket_vetoes[0], at[1] - at[0]));
    end
    if (initiates_seen != issued_before + 64) fail("Initiate issued with every rule blocking");

    // released
    link_payload[0] = '0;
    apb_write(REG_BUCKET0_PERIOD, 0);
    apb_write(REG_MIN_GAP, 0);
    swap_now();
    rec_stall = 1'b0;
    return_all_tokens(q + 1);
    wait_returns_taken();
    drain_and_finish(2);
  endtask

  // SHADOW REGISTER READ-BACK
  // Every register gets a distinct value with bits beyond its field set, all are written before
  // any is read so that a decode aliasing shows, and the second round runs in reverse order.
  function automatic logic [31:0] readback_value(int round, int index);
    return {16'(rnd32()) | 16'h8000, 16'(32'h1357 * (index + 1) + 32'h0F0F * round)};
  endfunction

  task automatic readback_round(input int round);
    logic [31:0] nofire[MAX_CHANNELS];
    logic [31:0] data;
    int          order[$];
    for (int c = 0; c < MAX_CHANNELS; c++) order.push_back(c);
    if (round % 2 == 1) order.reverse();

    // every NOFIRE, then the other shadow and request-free RW registers
    foreach (order[i]) begin
      nofire[order[i]] = readback_value(round, order[i]);
      apb_write(REG_NOFIRE + 4 * order[i], nofire[order[i]]);
    end
    apb_write(REG_ALIGN_LATENCY, 32'hFFFF_F000 | 32'(latency_shadow));
    for (int a = REG_HOT_THRESHOLD; a <= REG_AGE_LIMIT; a += 4) begin
      apb_write(a, readback_value(round, 16 + (a - REG_HOT_THRESHOLD) / 4));
    end
    for (int g = 0; g < N_BUSY_GROUPS; g++) apb_write(REG_GROUP_MASK + 4 * g, readback_value(round, 40 + g));
    apb_write(REG_EVT_RESET_VALUE, readback_value(round, 50));
    apb_write(REG_XID_LOAD_VALUE, readback_value(round, 51));
    for (int w = 0; w < 8; w++) apb_write(REG_SW_MASK + 4 * w, readback_value(round, 52 + w));
    for (int k = 0; k < MAX_CLASSES; k++) apb_write(REG_FACTOR + 4 * k, readback_value(round, 60 + k));
    for (int e = 0; e <= MINBIAS_ENTRY; e++) begin
      write_action(e, (e + round) % 2 == 0 ? CMD_IGNORE : CMD_INITIATE, (e + round) % 16,
                   readback_value(round, 130 + e));
    end

    // read back, NOFIRE also against the register map
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      logic [31:0] expected;
      apb_read(REG_NOFIRE + 4 * c, data);
      expected = c < N_CHANNELS ? {16'b0, nofire[c][15:0]} : '0;
      if (data != expected) begin
        fail($sformatf("NOFIRE[%0d] reads %08h after writing %08h, the register map gives %08h", c,
                       data, nofire[c], expected));
      end
    end
    read_config();
    for (int w = 0; w < 8; w++) apb_touch(REG_SW_MASK + 4 * w);
    for (int k = 0; k < MAX_CLASSES; k++) apb_touch(REG_FACTOR + 4 * k);
    for (int e = 0; e <= MINBIAS_ENTRY; e++) read_action(e);
  endtask

  task automatic test_nofire_readback();
    watchdog_cycles = 1000000;
    wait_lock();
    links_quiet();

    // during start-up, then across a swap, then again after it
    readback_round(0);
    readback_round(1);
    arm_swap_at_start();
    run_crossings(4);
    wait_status_clear(32'h1 << ST_SWAP_PENDING | 32'h1 << ST_SWAP_BUSY);
    read_config();
    readback_round(2);
    swap_now();
    read_config();
    readback_round(3);
    wait_crossings(20);
    drain_and_finish(2);
  endtask

  // AGE SCAN WITH A WRAPPED WINDOW
  // Early in a run the coarse crossing number q >> 8 is below AGE_LIMIT, so the age wraps modulo
  // 65,536. Tokens are issued at several coarse times and never returned, and STALE is read
  // often, so the model sees every marking in the crossing it happens.
  int unsigned age_limit_shadow = 0;
  int unsigned age_limit_active = 0;
  longint      age_limit_from = -1;  // port crossing s+3 of the latest swap
  int unsigned age_limit_next = 0;
  bit          age_watch = 1'b0;
  longint      age_scans_wrapped = 0;
  longint      age_scans_equal = 0;
  longint      age_scans_above = 0;
  longint      age_found = 0;

  // scans of outstanding tokens, by how the coarse crossing number compares with AGE_LIMIT
  initial begin
    forever begin
      @(negedge clk_i);
      if (age_watch && locked && phase == 1 && q >= longint'(INIT_XINGS)) begin
        int unsigned token;
        longint      now;
        if (age_limit_from >= 0 && q >= age_limit_from) begin
          age_limit_active = age_limit_next;
          age_limit_from = -1;
        end
        token = int'(q % N_TOKENS);
        now = (q >> 8) & 64'hFFFF;
        if (token != 0 && token_out[token] && token_returned[token] < 0 && age_limit_active != 0) begin
          if (now < age_limit_active) age_scans_wrapped++;
          else if (now == age_limit_active) age_scans_equal++;
          else age_scans_above++;
        end
      end
    end
  end

  task automatic age_swap(input int unsigned limit);
    apb_write(REG_AGE_LIMIT, limit);
    swap_now();
    age_limit_next = limit;
    age_limit_from = last_swap_raised + 3;
  endtask

  task automatic age_poll(input longint stop_at);
    int unsigned found[$];
    while (q < stop_at) begin
      wait_crossings(N_TOKENS >= 1024 ? 96 : 24);
      read_stale_all(found);
      foreach (found[i]) begin
        age_found++;
        if (!token_out[found[i]] || token_returned[found[i]] >= 0) begin
          fail($sformatf("STALE returns token %0d, which is not outstanding", found[i]));
        end
      end
    end
  endtask

  task automatic test_age_wrap();
    logic [63:0] word;
    longint      pass_first;
    longint      units;
    int unsigned limit;
    watchdog_cycles = 6000000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(8, N_CLASSES));

    // The first running pass scans at coarse time pass_first >> 8 and the next one a pass
    // later, so the first limit is above the coarse time of the first pass and equal to it at
    // the second.
    pass_first = ((INIT_XINGS + N_TOKENS - 1) / N_TOKENS) * N_TOKENS;
    units = N_TOKENS / 256;
    limit = int'((pass_first >> 8) + units);
    apb_write(REG_AGE_LIMIT, limit);
    age_limit_next = limit;
    age_limit_from = INIT_XINGS + 3;
    arm_swap_at_start();
    rec_ready_pct = 100;
    age_watch = 1'b1;
    run_crossings(2);

    // tokens at three coarse times of the first units of the run
    for (int i = 0; i < 3; i++) single_initiate(i, word);
    wait_until_crossing(INIT_XINGS + 256 + 8);
    for (int i = 0; i < 3; i++) single_initiate(i + 3, word);
    wait_until_crossing(INIT_XINGS + 512 + 8);
    for (int i = 0; i < 2; i++) single_initiate(i, word);

    // two tokens issued in the crossings that scan them, just after a coarse boundary
    for (int i = 0; i < 2; i++) begin
      int unsigned token;
      longint      issue;
      token = int'(initiates_seen + 1);
      issue = q + 12;
      while (issue % N_TOKENS != token) issue++;
      fire_at(issue - 3, i);
      wait_until_crossing(issue + 2);
      expect_slot(issue + 1, CMD_INITIATE, "token issued in its scan crossing");
      if (slot_log.exists(issue + 1) && token_of(slot_log[issue+1]) != token) begin
        fail($sformatf("slot %0d issues token %0d, the free list order gives %0d", issue + 1,
                       token_of(slot_log[issue+1]), token));
      end
    end

    // until the oldest tokens, issued at coarse time 4, pass the limit
    age_poll((((4 + limit + 1) * 256 + N_TOKENS - 1) / N_TOKENS) * N_TOKENS + N_TOKENS + 64);

    // a second limit above the coarse time, with new tokens, then one far above it
    age_swap(int'(((q >> 8) & 16'hFFFF) + 2 * units + 1));
    for (int i = 0; i < 3; i++) single_initiate(i, word);
    age_poll(q + 2 * N_TOKENS + 256);
    age_swap(16'hFFFF);
    age_poll(q + N_TOKENS + 64);
    age_swap(16'h8000 + int'((q >> 8) & 16'hFFFF));
    age_poll(q + N_TOKENS + 64);

    // then one that marks every token left
    age_swap(1);
    age_poll(q + N_TOKENS + 64);
    $display("FIGURE age scan: %0d scans of outstanding tokens with q >> 8 below AGE_LIMIT, %0d equal to it, %0d above it, %0d stale tokens read",
             age_scans_wrapped, age_scans_equal, age_scans_above, age_found);
    if (age_scans_wrapped == 0 || age_scans_equal == 0 || age_found == 0) begin
      fail("age scan cases not reached");
    end
    age_watch = 1'b0;
    snapshot_now();
    apb_touch(REG_STALE_FOUND);
    return_all_tokens(q + 1);
    drain_and_finish(2);
  endtask

  // DISPATCH
  initial begin
    #1;
    if (test_name == "meet") begin
      test_started = 1'b1;
      test_meet();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "limits") begin
      test_started = 1'b1;
      test_limits();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "nofire_readback") begin
      test_started = 1'b1;
      test_nofire_readback();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "age_wrap") begin
      test_started = 1'b1;
      test_age_wrap();
      finish_requested = 1'b1;
    end
  end
