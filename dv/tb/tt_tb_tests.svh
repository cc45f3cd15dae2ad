  // COMMON STEPS
  task automatic arm_swap_at_start();
    request_at(REG_SWAP_AT, INIT_XINGS);
  endtask

  task automatic busy_random(input int start_permille, input int length_max);
    busy_random_mask = rnd32() | rnd32();
    busy_start_permille = start_permille;
    busy_len_min = 1;
    busy_len_max = length_max;
  endtask

  task automatic run_crossings(input longint count);
    wait_until_crossing(INIT_XINGS);
    wait_crossings(count);
  endtask

  function automatic int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  // CLASSES THAT FIRE ON DEMAND
  // Class k matches one payload on channel k mod N_CHANNELS, so links that carry zero fire nothing.
  function automatic logic [15:0] demand_payload(int k);
    return 16'hA000 + 16'(k);
  endfunction

  task automatic configure_demand_classes(input int count);
    logic [255:0] mask;
    logic [255:0] value;
    for (int k = 0; k < count; k++) begin
      pattern_class(k % N_CHANNELS, 16'hFFFF, demand_payload(k), mask, value);
      write_class(k, mask, value, '0, 1'b1);
      write_action(k, CMD_INITIATE, k % 16, 32'hFFFF_FFFF);
      write_factor(k, 1);
    end
    write_action(MINBIAS_ENTRY, CMD_INITIATE, 15, 32'h0F0F_F0F0);
  endtask

  task automatic links_quiet();
    links_clean();
    payload_mode = PAYLOAD_FIXED;
    for (int c = 0; c < N_CHANNELS; c++) link_payload[c] = '0;
  endtask

  // Aligned ID of a crossing not yet reached, with no ID load in between.
  function automatic logic [XID_BITS-1:0] future_aligned(longint crossing);
    return local_of(q) + XID_BITS'(crossing - q) - latency_active;
  endfunction

  function automatic logic [XID_BITS-1:0] future_local(longint crossing);
    return local_of(q) + XID_BITS'(crossing - q);
  endfunction

  // makes class k win aligned crossing m
  function automatic void fire_at(longint aligned, int k);
    int channel;
    channel = k % N_CHANNELS;
    post_link_event(arrival_of(aligned, channel), channel, LINK_PAYLOAD, 0, demand_payload(k));
  endfunction

  function automatic logic [3:0] slot_command(longint slot);
    return slot_log.exists(slot) ? slot_log[slot][63:60] : 4'hF;
  endfunction

  function automatic void expect_slot(longint slot, logic [3:0] command, string why);
    if (slot_command(slot) != command) begin
      fail($sformatf("%s: slot %0d carries command %0d, expected %0d", why, slot,
                     slot_command(slot), command));
    end
  endfunction

  function automatic bit return_seen(logic [31:0] data, longint crossing);
    foreach (return_log[i]) begin
      if (return_log[i].data[23:0] == data[23:0] && return_log[i].crossing == crossing) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Outstanding tokens the testbench has not returned yet.
  function automatic void return_all_tokens(longint at, int keep = 0);
    int count;
    count = 0;
    for (int t = 1; t < N_TOKENS; t++) begin
      if (token_out[t] && token_returned[t] < 0 && t != keep) begin
        push_return(int'(rnd(3)), at + count / 2, return_word(t, token_xid[t]));
        token_returned[t] = at;
        count++;
      end
    end
  endfunction

  task automatic stale_poller();
    logic [31:0] data;
    wait_until_crossing(INIT_XINGS);
    forever begin
      wait_crossings(150);
      for (int i = 0; i < STALE_DEPTH; i++) begin
        while (quiet_hold) @(negedge clk_i);
        apb_read(REG_STALE, data);
        if (!data[31]) break;
        stale_reclaimed++;
        while (quiet_hold) @(negedge clk_i);
        apb_write(REG_RECLAIM, {8'b0, data[23:0]});
      end
    end
  endtask

  task automatic response_flood(input longint stop_at, input logic [XID_BITS-1:0] token,
                                input logic [XID_BITS-1:0] xid);
    while (q < stop_at && flood_on) begin
      if (resp_queue.size() < 3) push_response(q, random_response(token, xid));
      wait_crossings(1);
    end
  endtask

  // one Initiate from class k, waited for, and its command word
  task automatic single_initiate(input int k, output logic [63:0] word);
    longint aligned;
    aligned = q + 8;
    fire_at(aligned, k);
    wait_until_crossing(aligned + 5);
    word = slot_log.exists(aligned + 4) ? slot_log[aligned+4] : '0;
    if (word[63:60] != CMD_INITIATE) begin
      fail($sformatf("class %0d fired at aligned crossing %0d gave no Initiate in slot %0d", k,
                     aligned, aligned + 4));
    end
  endtask

  // SMOKE
  task automatic test_smoke();
    logic [255:0] mask;
    logic [255:0] value;
    watchdog_cycles = 400000;
    wait_lock();
    links_clean();
    payload_mode = PAYLOAD_SPARSE;

    apb_touch(REG_ID);
    apb_touch(REG_PARAMS);
    apb_touch(REG_STATUS);
    read_config();

    // four classes with prescale 1 to 3 and a disabled fifth
    for (int k = 0; k < 4; k++) begin
      pattern_class(k % N_CHANNELS, 16'h0003 << (2 * k), 16'hFFFF, mask, value);
      write_class(k, mask, value, '0, 1'b1);
      write_action(k, CMD_INITIATE, k + 1, 32'hFFFF_FFFF >> k);
      write_factor(k, (k % 3) + 1);
    end
    pattern_class(0, 16'h8000, 16'h8000, mask, value);
    write_class(4, mask, value, '0, 1'b0);
    write_action(4, CMD_INITIATE, 5, 32'hFFFF_FFFF);
    write_factor(4, 1);
    read_class(1);
    read_action(1);

    // accesses that end with pslverr_o
    begin
      logic [31:0] data;
      bit          err;
      apb_read_err('h0020, data, err);
      apb_read_err('h6008, data, err);
      apb_write_strobe(REG_MIN_GAP, 32'h5, 4'b0011, err);
      apb_write_strobe(REG_ID, 32'h1, 4'hF, err);
      apb_write_strobe(REG_XNUM, 32'h1, 4'hF, err);
      apb_write_strobe(REG_ACTION_MASK + 8 * 5, 32'hFF, 4'hF, err);
      apb_write_strobe(REG_ACTION_CMD + 8 * 5, {28'b0, 4'(CMD_ABORT)}, 4'hF, err);
      read_action(5);
      apb_touch(REG_MIN_GAP);
    end
    arm_swap_at_start();

    run_crossings(200);
    gen_returns = 1'b1;
    gen_responses = 1'b1;
    resp_pct = 20;
    rec_ready_pct = 90;
    run_crossings(600);

    // second swap changes a factor and enables class 4
    write_factor(0, 2);
    write_class(4, mask, value, '0, 1'b1);
    swap_now();
    read_config();
    read_class(4);
    wait_crossings(600);
    drain_and_finish(3);
  endtask

  // RANDOM CLEAN TRAFFIC
  task automatic test_random();
    watchdog_cycles = 900000;
    wait_lock();
    links_clean();
    minbias_factor = rnd_range(20, 200);
    configure_random_run(4, 3, 3);
    configure_random_extras();
    arm_swap_at_start();
    busy_random(2, 30);
    glitch_permille = 1;
    streams_random();
    resp_pct = 30;
    run_crossings(1500);
    randomize_software_mask();
    wait_crossings(1500);
    drain_and_finish(3);
  endtask

  // CRC SWEEP
  // Every channel carries a corrupted frame in every crossing of the sweep, so no class may fire.
  task automatic test_crc();
    logic [255:0] mask;
    logic [255:0] value;
    longint       crc_total;
    longint       initiates_before;
    longint       sweep_first;
    longint       fired;
    int           pairs;
    watchdog_cycles = 2000000;
    wait_lock();
    links_clean();
    payload_mode = PAYLOAD_RANDOM;

    // two classes per channel on payload bit 0, one of which matches any payload
    pairs = min_int(N_CHANNELS, N_CLASSES / 2);
    for (int c = 0; c < pairs; c++) begin
      for (int v = 0; v < 2; v++) begin
        pattern_class(c, 16'h0001, 16'(v), mask, value);
        write_class(2 * c + v, mask, value, '0, 1'b1);
        write_action(2 * c + v, CMD_INITIATE, c % 16, 32'hFFFF_FFFF);
        write_factor(2 * c + v, 1);
      end
    end
    arm_swap_at_start();
    gen_returns = 1'b1;
    ret_valid_pct = 100;

    // good frames fire
    initiates_before = initiates_seen;
    run_crossings(60);
    if (initiates_seen == initiates_before) fail("classes of the CRC sweep do not fire on good frames");

    // every 1-, 2- and 3-bit error pattern of the 44-bit frame
    for (int i = 0; i < FRAME_BITS; i++) begin
      crc_patterns.push_back(FRAME_BITS'(1) << i);
      for (int j = i + 1; j < FRAME_BITS; j++) begin
        crc_patterns.push_back((FRAME_BITS'(1) << i) | (FRAME_BITS'(1) << j));
        for (int k = j + 1; k < FRAME_BITS; k++) begin
          crc_patterns.push_back((FRAME_BITS'(1) << i) | (FRAME_BITS'(1) << j) | (FRAME_BITS'(1) << k));
        end
      end
    end
    $display("CRC sweep of %0d error patterns starts at crossing %0d", crc_patterns.size(), q + 1);
    wait_crossings(1);
    sweep_first = q + 1;
    crc_sweep = 1'b1;
    while (crc_patterns.size() > 0) @(negedge clk_i);
    wait_crossings(1);
    crc_sweep = 1'b0;
    wait_crossings(20);

    // slots of aligned crossings whose frames were all corrupted
    fired = 0;
    for (longint m = sweep_first + latency_active; m + 4 <= crc_sweep_last + latency_active; m++) begin
      if (slot_command(m + 4) == CMD_INITIATE) fired++;
    end
    snapshot_now();
    read_link_counters(crc_total);
    $display("FIGURE CRC sweep: %0d corrupted frames injected, %0d counted in CRC_ERRORS, %0d Initiates in slots of corrupted crossings",
             crc_injected, crc_total, fired);
    if (crc_total != crc_injected) begin
      fail($sformatf("CRC_ERRORS count %0d, %0d corrupted frames injected", crc_total, crc_injected));
    end
    if (fired != 0) fail($sformatf("%0d Initiates from crossings with corrupted frames only", fired));

    initiates_before = initiates_seen;
    wait_crossings(60);
    if (initiates_seen == initiates_before) fail("classes do not fire again after the CRC sweep");
    drain_and_finish(3);
  endtask

  // LINK FAULTS
  task automatic test_links();
    longint base;
    int     c0;
    int     c1;
    int     c2;
    int     c3;
    watchdog_cycles = 1200000;
    wait_lock();
    links_clean();
    configure_random_run(3, 2, 2);
    arm_swap_at_start();
    streams_random();
    c0 = 0;
    c1 = 1 % N_CHANNELS;
    c2 = 2 % N_CHANNELS;
    c3 = 3 % N_CHANNELS;
    run_crossings(100);
    base = q + 10;

    // missing frames
    for (int i = 0; i < 6; i++) post_link_event(base + 3 * i, i % N_CHANNELS, LINK_DROP, 0, 0);

    // a second frame with the same ID, and frames outside the window
    post_link_event(base + 30, c1, LINK_EXTRA, (link_phase[c1] + 4) % PHASES, link_offset[c1]);
    post_link_event(base + 33, c2, LINK_EXTRA, (link_phase[c2] + 3) % PHASES, link_offset[c2] - 40);
    post_link_event(base + 36, c2, LINK_EXTRA, (link_phase[c2] + 5) % PHASES, link_offset[c2] + 100);
    post_link_event(base + 38, c3, LINK_RAW, (link_phase[c3] + 2) % PHASES,
                    make_frame(16'hFFFF, future_local(base + 38) - link_offset[c3] + 1));

    // one crossing late, back, one crossing early, back
    post_link_event(base + 40, c3, LINK_OFFSET, 0, link_offset[c3] + 1);
    post_link_event(base + 60, c3, LINK_OFFSET, 0, link_offset[c3]);
    post_link_event(base + 80, c0, LINK_OFFSET, 0, link_offset[c0] - 1);
    post_link_event(base + 100, c0, LINK_OFFSET, 0, link_offset[c0]);

    // a slip on one link while another drops frames
    post_link_event(base + 130, c1, LINK_OFFSET, 0, link_offset[c1] + 1);
    for (int i = 0; i < 7; i++) post_link_event(base + 127 + i, c2, LINK_DROP, 0, 0);
    post_link_event(base + 160, c1, LINK_OFFSET, 0, link_offset[c1]);

    // a frame moved to another phase
    post_link_event(base + 170, c0, LINK_PHASE, (link_phase[c0] + 7) % PHASES, 0);
    wait_until_crossing(base + 200);

    // random drops and strobe faults
    link_drop_permille = 30;
    strobe_extra_permille = 3;
    strobe_missing_permille = 5;
    wait_crossings(300);
    link_drop_permille = 0;
    strobe_extra_permille = 0;
    strobe_missing_permille = 0;
    $display("FIGURE strobe faults: %0d extra strobes, %0d missing strobes", strobe_extra_count,
             strobe_missing_count);
    wait_crossings(50);

    // alignment latency 4 to 6 and back, with the links two crossings later
    for (int step = 2; step >= -2; step -= 4) begin
      longint at;
      at = q + 8;
      apb_write(REG_ALIGN_LATENCY, latency_active + step);
      request_at(REG_SWAP_AT, at);
      for (int c = 0; c < N_CHANNELS; c++) post_link_event(at, c, LINK_OFFSET, 0, link_offset[c] + step);
      wait_until_crossing(at + 100);
    end
    drain_and_finish(2);
  endtask

  // RESET IN MID-TRAFFIC
  task automatic reset_with_attempts(input int hold);
    reset_hold = hold;
    while (rst_ni) @(negedge clk_i);

    // An APB access and a stream transfer are presented in the first cycle after the release.
    apb_gap_pct = 0;
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    push_response(-1, make_word(CMD_ACCEPT, 3, 32'h1234_5678, 5, 6));
    push_return(0, -1, return_word(7, 8));
    fork
      apb_write(REG_XID_LOAD_VALUE, 32'(rnd(4096)));
    join_none
    while (!rst_ni) @(negedge clk_i);
    @(negedge clk_i);
    if (!release_apb) fail("APB access not presented in the first cycle after the reset");
    if (!release_stream) fail("stream transfer not presented in the first cycle after the reset");
    apb_gap_pct = 30;
    forget_staging();
  endtask

  task automatic test_reset();
    watchdog_cycles = 1500000;
    wait_lock();
    links_clean();
    configure_random_run(3, 2, 2);
    arm_swap_at_start();
    busy_random(2, 20);
    streams_random();
    run_crossings(300 + rnd(50));

    // first reset, a few cycles at a random phase
    wait_cycles(rnd(PHASES));
    $display("[%0t] reset at phase %0d of crossing %0d", $time, phase, q);
    reset_with_attempts(rnd_range(2, 6));
    wait_lock();
    links_clean();
    streams_random();
    configure_random_run(3, 2, 2);
    request_at(REG_XID_LOAD_AT, 600);
    apb_write(REG_EVT_RESET_VALUE, rnd(65536));
    request_at(REG_PTR_RESET_AT, 700);
    arm_swap_at_start();
    run_crossings(200);

    // crossing-ID load under traffic
    apb_write(REG_XID_LOAD_VALUE, rnd(4096));
    request_at(REG_XID_LOAD_AT, q + 5);
    wait_crossings(200);

    // second reset, one cycle
    wait_cycles(rnd(PHASES));
    $display("[%0t] reset at phase %0d of crossing %0d", $time, phase, q);
    reset_with_attempts(1 + 1);
    wait_lock();
    links_clean();
    streams_random();
    configure_random_run(2, 1, 1);
    arm_swap_at_start();
    run_crossings(300);
    drain_and_finish(2);
  endtask

  // TOKEN RETURNS
  task automatic test_tokens();
    logic [63:0]         word;
    logic [31:0]         data;
    logic [XID_BITS-1:0] xid;
    longint              aligned;
    longint              at;
    int                  stale_wanted;
    int                  found;
    watchdog_cycles = 4000000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(8, N_CLASSES));
    apb_write(REG_AGE_LIMIT, 1);
    arm_swap_at_start();
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    run_crossings(4);

    // token 1 heads the free list after start-up, so its return can meet its issue
    aligned = q + 8;
    xid = future_aligned(aligned);
    fire_at(aligned, 0);
    push_return(0, aligned + 3, return_word(1, xid));
    wait_until_crossing(aligned + 6);
    expect_slot(aligned + 4, CMD_INITIATE, "first Initiate");
    if (token_of(slot_log[aligned+4]) != 1) fail("first token issued is not token 1");
    if (!return_seen(return_word(1, xid), aligned + 3)) begin
      fail($sformatf("return of token 1 not accepted in its issue crossing %0d", aligned + 3));
    end

    // duplicate of a freed token
    push_return(1, q + 2, return_word(1, xid));
    wait_crossings(6);

    // two returns of one token in one crossing
    single_initiate(1, word);
    push_return(0, q + 2, return_word(token_of(word), xid_of(word)));
    push_return(2, q + 2, return_word(token_of(word), xid_of(word)));
    wait_crossings(6);

    // unknown tokens
    push_return(0, q + 1, return_word(0, 0));
    push_return(1, q + 1, return_word(N_TOKENS - 1, 0));
    if (N_TOKENS < 4096) push_return(2, q + 1, return_word(N_TOKENS, 0));
    wait_crossings(6);

    // wrong crossing ID, then the right one
    single_initiate(2 % N_CLASSES, word);
    push_return(1, q + 1, return_word(token_of(word), xid_of(word) + 1));
    push_return(2, q + 3, return_word(token_of(word), xid_of(word)));
    wait_crossings(6);

    // a duplicate racing a reclaim
    for (int i = 0; i < 4; i++) begin
      single_initiate(3 % N_CLASSES, word);
      at = q + 2;
      push_return(int'(rnd(3)), at + i % 2, return_word(token_of(word), xid_of(word)));
      push_return(3, at, return_word(token_of(word), xid_of(word)));
      wait_crossings(6);
    end

    // response and return of one token in one crossing
    single_initiate(0, word);
    push_response(q + 2, make_word(CMD_ACCEPT, 1, 32'h00FF_00FF, token_of(word), xid_of(word)));
    push_return(0, q + 2, return_word(token_of(word), xid_of(word)));
    wait_crossings(10);

    // never returned, found by the age scan, reclaimed from STALE
    stale_wanted = 4;
    for (int i = 0; i < stale_wanted; i++) single_initiate(i % N_CLASSES, word);
    found = 0;
    at = q;
    while (found < stale_wanted && q < at + N_TOKENS + 4 * 256) begin
      wait_crossings(100);
      for (int i = 0; i < STALE_DEPTH; i++) begin
        apb_read(REG_STALE, data);
        if (!data[31]) break;
        found++;
        apb_write(REG_RECLAIM, {8'b0, data[23:0]});
      end
    end
    $display("FIGURE stale tokens found and reclaimed: %0d of %0d", found, stale_wanted);
    if (found < stale_wanted) fail($sformatf("only %0d of %0d stale tokens found", found, stale_wanted));

    // Abort then an immediate return, behind 40 queued entries
    begin
      logic [63:0] keeper;
      logic [63:0] target;
      longint      accepted;
      single_initiate(1, keeper);
      single_initiate(2 % N_CLASSES, target);
      link_payload[0] = demand_payload(0);
      gen_returns = 1'b1;
      ret_delay_min = 20;
      ret_delay_max = 40;
      flood_on = 1'b1;
      fork
        response_flood(q + 2000, token_of(keeper), xid_of(keeper));
      join_none
      at = q;
      while (last_ahead < 40 && q < at + 1000) wait_crossings(1);
      flood_on = 1'b0;
      wait_crossings(1);
      while (resp_queue.size() > 1) void'(resp_queue.pop_back());
      if (resp_queue.size() == 1 && !resp_showing) void'(resp_queue.pop_back());
      push_response(q + 1, make_word(CMD_ABORT, 2, 32'hFFFF_0000, token_of(target), xid_of(target)));
      accepted = q + 1;
      while (resp_queue.size() > 0) @(negedge clk_i);
      accepted = q;
      push_return(1, q, return_word(token_of(target), xid_of(target)));
      wait_crossings(2);
      $display("FIGURE Abort of token %0d accepted in crossing %0d with %0d entries ahead",
               token_of(target), accepted, last_ahead);
      if (last_ahead < 40) fail($sformatf("Abort queued behind %0d entries, 40 wanted", last_ahead));
      if (!return_seen(return_word(token_of(target), xid_of(target)), accepted) &&
          !return_seen(return_word(token_of(target), xid_of(target)), accepted + 1)) begin
        fail("return after the Abort not accepted at once");
      end
      link_payload[0] = '0;
      wait_crossings(300);
      push_return(0, q + 1, return_word(token_of(keeper), xid_of(keeper)));
    end

    // random returns with faults under saturating triggers
    link_payload[0] = demand_payload(0);
    busy_random(3, 20);
    streams_random();
    duplicate_pct = 10;
    unknown_pct = 5;
    wrong_xid_pct = 5;
    bad_response_pct = 10;
    reclaim_pct = 10;
    for (int i = 0; i < 3; i++) begin
      wait_crossings(500);
      quiet_point_check();
    end
    drain_and_finish(2);
  endtask

  // LONG RANDOM TOKEN RUN
  task automatic token_run(input longint crossings, input longint check_every);
    wait_lock();
    links_clean();
    payload_mode = PAYLOAD_SPARSE;
    minbias_factor = rnd_range(50, 300);
    configure_random_run(3, 2, 2);
    configure_random_extras();
    apb_write(REG_AGE_LIMIT, 2);
    arm_swap_at_start();
    busy_random(2, 20);
    streams_random();
    resp_pct = 30;
    ret_pct = 97;
    duplicate_pct = 10;
    unknown_pct = 5;
    wrong_xid_pct = 5;
    bad_response_pct = 10;
    reclaim_pct = 10;
    fork
      stale_poller();
    join_none
    run_crossings(0);
    for (longint done = 0; done < crossings; done += check_every) begin
      wait_crossings(check_every);
      quiet_point_check();
    end
    $display("FIGURE stale tokens reclaimed by the poller: %0d", stale_reclaimed);
    drain_and_finish(2);
  endtask

  task automatic test_token_random();
    watchdog_cycles = 2000000;
    token_run(4000, 800);
  endtask

  task automatic test_long();
    watchdog_cycles = 64'd12000000;
    token_run(1000000, 50000);
  endtask

  // RESPONSE BOUND
  task automatic test_resp_bound();
    logic [63:0] keeper;
    logic [31:0] occupancy;
    int          occupancy_max;
    longint      start;
    watchdog_cycles = 1500000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(8, N_CLASSES));
    arm_swap_at_start();
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    run_crossings(4);

    // one long-lived token takes every response
    single_initiate(1, keeper);
    gen_returns = 1'b1;
    ret_delay_min = 30;
    ret_delay_max = 60;

    // saturating triggers and a response in every crossing
    link_payload[0] = demand_payload(0);
    flood_on = 1'b1;
    fork
      response_flood(q + 3000, token_of(keeper), xid_of(keeper));
    join_none
    occupancy_max = 0;
    start = q;
    while (deepest_ahead < int'(RESP_DEPTH) - 8 && q < start + 1500) begin
      wait_crossings(10);
      apb_read(REG_RESP_OCCUPANCY, occupancy);
      if (occupancy > occupancy_max) occupancy_max = occupancy;
    end
    wait_crossings(40);
    apb_read(REG_RESP_OCCUPANCY, occupancy);
    if (occupancy > occupancy_max) occupancy_max = occupancy;
    flood_on = 1'b0;
    link_payload[0] = '0;

    // drain to empty
    start = q;
    do begin
      wait_crossings(10);
      apb_read(REG_RESP_OCCUPANCY, occupancy);
    end while (occupancy != 0 && q < start + 2000);
    $display("FIGURE response FIFO: RESP_OCCUPANCY up to %0d, deepest response had %0d entries ahead, back to %0d",
             occupancy_max, deepest_ahead, occupancy);
    if (deepest_ahead < int'(RESP_DEPTH) - 16) begin
      fail($sformatf("response FIFO reached %0d entries ahead, %0d wanted", deepest_ahead,
                     int'(RESP_DEPTH) - 16));
    end
    if (occupancy != 0) fail($sformatf("response FIFO does not drain, %0d entries", occupancy));
    return_all_tokens(q + 1);
    drain_and_finish(2);
  endtask

  // DEADTIME

  task automatic deadtime_phase(input string name, input int crossings);
    wait_crossings(crossings);
    snapshot_now();
    read_all_counters();
    $display("[%0t] deadtime phase %s done at crossing %0d", $time, name, q);
  endtask

  task automatic test_deadtime();
    logic [63:0] keeper;
    watchdog_cycles = 3000000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(8, N_CLASSES));
    arm_swap_at_start();
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    gen_returns = 1'b1;
    ret_delay_min = 5;
    ret_delay_max = 30;
    run_crossings(4);
    single_initiate(1, keeper);
    link_payload[0] = demand_payload(0);

    // run of four alone
    deadtime_phase("run of four", 200);

    // minimum gap alone
    apb_write(REG_MIN_GAP, 3);
    swap_now();
    gap_check_value = 3;
    gap_check_from = last_swap_raised + 8;
    deadtime_phase("minimum gap", 200);
    gap_check_value = 0;

    // bucket 0 alone
    apb_write(REG_MIN_GAP, 0);
    apb_write(REG_BUCKET0_SIZE, 3);
    apb_write(REG_BUCKET0_PERIOD, 20);
    swap_now();
    deadtime_phase("bucket 0", 300);

    // bucket 1 alone
    apb_write(REG_BUCKET0_PERIOD, 0);
    apb_write(REG_BUCKET1_SIZE, 5);
    apb_write(REG_BUCKET1_PERIOD, 7);
    swap_now();
    deadtime_phase("bucket 1", 300);

    // response rule alone
    apb_write(REG_BUCKET1_PERIOD, 0);
    swap_now();
    flood_on = 1'b1;
    fork
      response_flood(q + 200, token_of(keeper), xid_of(keeper));
    join_none
    deadtime_phase("response", 200);
    flood_on = 1'b0;

    // history credit alone
    rec_stall = 1'b1;
    deadtime_phase("history", 150);
    rec_stall = 1'b0;

    // token pool alone
    gen_returns = 1'b0;
    deadtime_phase("token", (N_TOKENS * 4) / 3 + 100);
    return_all_tokens(q + 1, token_of(keeper));
    gen_returns = 1'b1;
    wait_crossings(N_TOKENS / 2 + 50);

    // every rule together
    apb_write(REG_MIN_GAP, 2);
    apb_write(REG_BUCKET0_SIZE, 4);
    apb_write(REG_BUCKET0_PERIOD, 15);
    apb_write(REG_BUCKET1_SIZE, 6);
    apb_write(REG_BUCKET1_PERIOD, 9);
    swap_now();
    gap_check_value = 2;
    gap_check_from = last_swap_raised + 8;
    flood_on = 1'b1;
    fork
      response_flood(q + 600, token_of(keeper), xid_of(keeper));
    join_none
    rec_ready_pct = 30;
    deadtime_phase("together", 600);
    flood_on = 1'b0;
    gap_check_value = 0;
    link_payload[0] = '0;
    wait_crossings(20);
    return_all_tokens(q + 1);
    drain_and_finish(2);
  endtask

  // HISTORY WINDOWS
  task automatic history_windows(input int past, input int future, input int crossings);
    apb_write(REG_PAST_WINDOW, past);
    apb_write(REG_FUTURE_WINDOW, future);
    swap_now();
    wait_crossings(crossings);
  endtask

  task automatic test_history();
    watchdog_cycles = 3000000;
    wait_lock();
    links_clean();
    payload_mode = PAYLOAD_SPARSE;
    minbias_factor = 37;
    configure_random_run(3, 0, 0);
    arm_swap_at_start();
    streams_random();
    rec_ready_pct = 60;
    run_crossings(50);
    history_windows(0, 0, 150);
    history_windows(1, 1, 150);
    history_windows(2, 2, 150);
    history_windows(3, 3, 150);
    history_windows(0, 3, 150);
    history_windows(3, 0, 150);
    history_windows(2047, 2047, 2300);

    // stalled record stream
    history_windows(2, 3, 20);
    rec_stall = 1'b1;
    wait_crossings(300);
    rec_stall = 1'b0;
    wait_crossings(100);
    drain_and_finish(2047);
  endtask

  // LUMINOSITY
  task automatic read_bins(input int first, input int count);
    logic [47:0] wide;
    for (int b = first; b < first + count; b++) read_wide(REG_LUMI_BIN + 8 * b, wide);
  endtask

  function automatic void plan_pol(longint crossing, int pol);
    lumi_item_t item;
    item.lumi = 16'(rnd32());
    item.pol = 4'(pol);
    lumi_plan[crossing] = item;
  endfunction

  task automatic test_lumi();
    longint      at;
    logic [63:0] word;
    int          pattern[9];
    watchdog_cycles = 2000000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(4, N_CLASSES));
    for (int g = 0; g < N_BUSY_GROUPS; g++) apb_write(REG_GROUP_MASK + 4 * g, 32'h1 << g);
    arm_swap_at_start();
    lumi_default_pol = 0;
    rec_ready_pct = 100;
    gen_returns = 1'b1;
    run_crossings(8);

    // b,c,b and b,b,b
    at = q + 4;
    pattern = '{1, 2, 1, 3, 3, 3, 1, 2, 1};
    for (int i = 0; i < 9; i++) plan_pol(at + i, pattern[i]);
    for (int i = 0; i < 6; i++) plan_pol(at + 12 + i, 4 + i % 2);
    wait_until_crossing(at + 14);
    busy_force = 32'h0000_0008;
    wait_crossings(3);
    busy_force = '0;
    wait_crossings(5);
    lumi_swap_now();
    read_bins(0, 16);
    read_bins(16'h80, 16);

    // one bin across a swap
    wait_lumi_spacing(10);
    at = q + 10;
    for (int i = -3; i <= 4; i++) plan_pol(at + i, 5);
    request_at(REG_LUMI_SWAP_AT, at);
    wait_until_crossing(at + 8);
    wait_status_clear(32'h1 << ST_LUMI_PENDING | 32'h1 << ST_LUMI_BUSY);
    read_bins(5, 1);
    lumi_swap_now();
    read_bins(5, 1);

    // a bin idle for an interval and three swaps
    at = q + 4;
    for (int i = 0; i < 3; i++) plan_pol(at + 2 * i, 7);
    wait_until_crossing(at + 8);
    lumi_swap_now();
    read_bins(7, 1);
    for (int i = 0; i < 3; i++) begin
      wait_crossings(10);
      lumi_swap_now();
      read_bins(7, 1);
    end

    // snapshot, configuration swap and luminosity swap on a trigger crossing
    wait_lumi_spacing(16);
    at = q + 16;
    fire_at(at, 0);
    write_factor(1, 3);
    write_action(2 % N_CLASSES, CMD_INITIATE, 9, 32'h00FF_FF00);
    request_at(REG_SNAP_AT, at);
    request_at(REG_SWAP_AT, at);
    request_at(REG_LUMI_SWAP_AT, at);
    wait_until_crossing(at + 8);
    wait_status_clear(32'h3F << ST_SWAP_PENDING);
    expect_slot(at + 4, CMD_INITIATE, "trigger on the swap crossing");
    read_all_counters();
    read_bins(0, 8);

    // two swaps as close as software can request them
    request_at(REG_SWAP_AT, q + 1);
    request_at(REG_SWAP_AT, q + 1);
    request_at(REG_SNAP_AT, q + 1);
    request_at(REG_SNAP_AT, q + 1);
    request_at(REG_LUMI_SWAP_AT, q + 1);
    request_at(REG_LUMI_SWAP_AT, q + 1);
    wait_crossings(10);
    wait_status_clear(32'h3F << ST_SWAP_PENDING);
    read_all_counters();
    read_bins(0, 8);

    // random traffic into every bin
    lumi_default_pol = -1;
    busy_random(5, 20);
    wait_crossings(300);
    lumi_swap_now();
    read_bins(0, N_CLASSES);
    drain_and_finish(2);
  endtask

  // CORNER RULES
  task automatic test_corner();
    logic [63:0] word;
    longint      at;
    int          span;
    watchdog_cycles = 2000000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(4, N_CLASSES));
    arm_swap_at_start();
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    gen_returns = 1'b1;
    run_crossings(4);

    // old frames after a crossing-ID load are never read as valid
    link_payload[0] = demand_payload(0);
    for (int i = 0; i < 3; i++) begin
      int step;
      step = i == 0 ? -1 : (i == 1 ? 1 : ALIGN_DEPTH);
      at = q + 10;
      apb_write(REG_XID_LOAD_VALUE, 32'(future_local(at) + XID_BITS'(step)));
      request_at(REG_XID_LOAD_AT, at);
      wait_until_crossing(at + 12);
      span = latency_active - link_offset[0];
      for (longint m = at; m < at + span; m++) begin
        if (slot_command(m + 4) == CMD_INITIATE) begin
          fail($sformatf("slot %0d Initiates from aligned crossing %0d, whose frames predate the ID load at %0d",
                         m + 4, m, at));
        end
      end
      wait_crossings(20);
    end
    link_payload[0] = '0;

    // lowering a prescale factor takes effect at once
    write_factor(0, 1000);
    swap_now();
    link_payload[0] = demand_payload(0);
    wait_crossings(300);
    write_factor(0, 5);
    at = q + 6;
    request_at(REG_SWAP_AT, at);
    wait_until_crossing(at + 6);
    expect_slot(at + 3, CMD_IGNORE, "factor 1000 initiates_before the swap");
    expect_slot(at + 4, CMD_INITIATE, "factor lowered to 5 at the swap");
    link_payload[0] = '0;
    wait_crossings(10);

    // lowering the minimum-bias factor takes effect at once
    apb_write(REG_MINBIAS_FACTOR, 1000);
    swap_now();
    wait_crossings(300);
    apb_write(REG_MINBIAS_FACTOR, 10);
    at = q + 6;
    request_at(REG_SWAP_AT, at);
    wait_until_crossing(at + 6);
    expect_slot(at + 3, CMD_IGNORE, "minimum-bias factor 1000 initiates_before the swap");
    expect_slot(at + 4, CMD_INITIATE, "minimum-bias factor lowered to 10 at the swap");
    apb_write(REG_MINBIAS_FACTOR, 0);
    swap_now();

    // a response accepted with an empty FIFO, next slots free
    gen_returns = 1'b0;
    single_initiate(1, word);
    wait_crossings(6);
    at = q + 2;
    push_response(at, make_word(CMD_ACCEPT, 4, 32'hAAAA_5555, token_of(word), xid_of(word)));
    wait_until_crossing(at + 8);
    expect_slot(at + 2, CMD_ACCEPT, "response accepted with an empty FIFO");

    // the same with Initiates in the two slots after acceptance
    at = q + 10;
    fire_at(at - 2, 2 % N_CLASSES);
    fire_at(at - 1, 3 % N_CLASSES);
    push_response(at, make_word(CMD_ABORT, 5, 32'h5555_AAAA, token_of(word), xid_of(word)));
    wait_until_crossing(at + 8);
    expect_slot(at + 2, CMD_INITIATE, "Initiate two slots after acceptance");
    expect_slot(at + 3, CMD_INITIATE, "Initiate three slots after acceptance");
    expect_slot(at + 4, CMD_ABORT, "response behind two Initiates");
    return_all_tokens(q + 1);
    wait_crossings(20);

    // class and minimum bias both suppressed by busy in the same crossings
    apb_write(REG_MINBIAS_FACTOR, 1);
    swap_now();
    busy_force = '1;
    wait_crossings(4);
    at = q + 8;
    for (int i = 0; i < 4; i++) fire_at(at + 2 * i, 1);
    wait_until_crossing(at + 16);
    busy_force = '0;
    apb_write(REG_MINBIAS_FACTOR, 0);
    swap_now();
    snapshot_now();
    apb_touch(REG_CMD_COUNTERS + 4 * 13);
    drain_and_finish(2);
  endtask

  // RATE MONITORS
  task automatic read_rate_registers();
    logic [31:0] data;
    longint      crc_total;
    snapshot_now();
    read_link_counters(crc_total);
    apb_touch(REG_IRQ_STATUS);
  endtask

  task automatic test_rates();
    localparam logic [31:0] RATE_BITS = (32'h1 << IRQ_HOT) | (32'h1 << IRQ_STUCK);
    longint      window_end;
    longint      middle;
    logic [31:0] data;
    int          groups[$];
    watchdog_cycles = 2000000;
    wait_lock();
    links_clean();
    configure_random_run(3, 1, 1);
    apb_write(REG_HOT_THRESHOLD, 40000);
    apb_write(REG_LINK_CTRL, 3);
    apb_write(REG_NOFIRE + 4 * 3, 16'h0002);
    arm_swap_at_start();
    streams_random();
    link_force_one[0] = 16'h0001;
    link_force_zero[0] = 16'h0002;
    link_hot[0] = 16'h0004;
    link_hot[1 % N_CHANNELS] = link_hot[1 % N_CHANNELS] | 16'h8000;
    link_force_zero[2 % N_CHANNELS] = link_force_zero[2 % N_CHANNELS] | 16'h00F0;
    run_crossings(8);
    apb_write(REG_IRQ_STATUS, RATE_BITS);

    // first window
    window_end = INIT_XINGS + 65536;
    // Channel 3 carries no frame through the second window, whose other payloads are sparse.
    // Both start before the register reads, which take longer than 40 crossings at 16 channels.
    wait_until_crossing(window_end - 40);
    irq_expect('0, IRQ_ALL & ~RATE_BITS, "before the first window end");
    link_on[3] = 1'b0;
    payload_mode = PAYLOAD_SPARSE;
    read_rate_registers();
    wait_until_crossing(window_end + 20);
    read_rate_registers();
    irq_case("first window end", RATE_BITS, IRQ_ALL & ~RATE_BITS, 1'b0);

    // bit 0 no longer stuck, one automatic mask word cleared by software
    link_force_one[0] = '0;
    apb_read(REG_AUTO_MASK, data);
    apb_write(REG_AUTO_MASK, data & 32'h8000_0004);
    apb_touch(REG_AUTO_MASK);

    // NOFIRE[3] 0x0002 to 0x0001, HOT_THRESHOLD 32767 and LINK_CTRL 1 at the middle crossing s,
    // so bits 0 and 1 of channel 3 count 32768 each and are hot only if the swap is exact.
    middle = window_end + 32768;
    wait_until_crossing(middle - 60);
    apb_write(REG_NOFIRE + 4 * 3, 16'h0001);
    apb_write(REG_HOT_THRESHOLD, 32767);
    apb_write(REG_LINK_CTRL, 1);
    request_at(REG_SWAP_AT, middle);

    // second window
    window_end = window_end + 65536;
    wait_until_crossing(window_end + 20);
    read_rate_registers();
    apb_read(REG_HOT + 4, data);
    if (data[17:16] != 2'b11) fail($sformatf("HOT[1] %08h: bits 0 and 1 of channel 3 not hot", data));
    apb_read(REG_STUCK0 + 4, data);
    if (data[31:18] != '1) fail($sformatf("STUCK0[1] %08h: bits 2 to 15 of channel 3 not stuck at zero", data));
    apb_read(REG_AUTO_MASK + 4, data);
    if (data[17:16] != 2'b11 || data[31:18] != '0) begin
      fail($sformatf("AUTO_MASK[1] %08h: channel 3 should mask its hot bits 0 and 1 only", data));
    end
    irq_case("second window end", RATE_BITS, IRQ_ALL & ~RATE_BITS, 1'b0);
    link_on[3] = 1'b1;
    payload_mode = PAYLOAD_RANDOM;
    groups = '{1, 2, 15};
    require_shadow_groups(groups);
    drain_and_finish(1);
  endtask

  // DISPATCH
  // One process per test keeps each generated coroutine small enough to compile quickly.
  initial begin
    #1;
    if (test_name == "smoke") begin
      test_started = 1'b1;
      test_smoke();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "random") begin
      test_started = 1'b1;
      test_random();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "crc") begin
      test_started = 1'b1;
      test_crc();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "links") begin
      test_started = 1'b1;
      test_links();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "reset") begin
      test_started = 1'b1;
      test_reset();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "tokens") begin
      test_started = 1'b1;
      test_tokens();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "token_random") begin
      test_started = 1'b1;
      test_token_random();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "long") begin
      test_started = 1'b1;
      test_long();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "resp_bound") begin
      test_started = 1'b1;
      test_resp_bound();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "deadtime") begin
      test_started = 1'b1;
      test_deadtime();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "history") begin
      test_started = 1'b1;
      test_history();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "lumi") begin
      test_started = 1'b1;
      test_lumi();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "rates") begin
      test_started = 1'b1;
      test_rates();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "corner") begin
      test_started = 1'b1;
      test_corner();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "irq") begin
      test_started = 1'b1;
      test_irq();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "busy") begin
      test_started = 1'b1;
      test_busy();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "minbias") begin
      test_started = 1'b1;
      test_minbias();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "shadow") begin
      test_started = 1'b1;
      test_shadow();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "swaps") begin
      test_started = 1'b1;
      test_swaps();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "busy_reset") begin
      test_started = 1'b1;
      test_busy_reset();
      finish_requested = 1'b1;
    end
    if (test_name == "live_reads") begin
      test_started = 1'b1;
      test_live_reads();
      finish_requested = 1'b1;
    end
  end
