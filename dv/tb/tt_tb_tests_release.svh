  // COMMON STEPS
  // Class k, or no class when k is negative, must win aligned crossing m. The slot shows whether
  // an Initiate was issued and the record notes carry its trigger word.
  function automatic void expect_winner(longint aligned, int k, string why);
    int found;
    found = -1;
    foreach (record_notes[i]) begin
      if (record_notes[i].crossing == aligned) begin
        found = record_notes[i].class_trigger ? record_notes[i].trigger_word : MINBIAS_ENTRY;
      end
    end
    if (k < 0) begin
      expect_slot(aligned + 4, CMD_IGNORE, why);
    end else begin
      expect_slot(aligned + 4, CMD_INITIATE, why);
      if (found != k) begin
        fail($sformatf("%s: record of aligned crossing %0d carries trigger word %0d, class %0d expected",
                       why, aligned, found, k));
      end
    end
  endfunction

  function automatic void fire_two(longint aligned, int first, int second);
    fire_at(aligned, first);
    fire_at(aligned, second);
  endfunction

  // A good frame presented in crossing at whose ID lies distance crossings after A(at), away from
  // the phase of the regular frame.
  function automatic void window_frame(longint at, int channel, int distance, logic [15:0] payload);
    logic [XID_BITS-1:0] id;
    id = future_aligned(at) + XID_BITS'(distance);
    post_link_event(at, channel, LINK_RAW, (link_phase[channel] + 4) % PHASES, make_frame(payload, id));
  endfunction

  // ALIGNMENT WINDOW AT FULL DEPTH
  // Channel c arrives c mod 4 crossings after its local crossing. With ALIGN_LATENCY equal to
  // ALIGN_DEPTH the frames of channel 0 wait the whole depth in their slots.
  task automatic test_align_window();
    longint base;
    longint at;
    longint crc_total;
    int     count;
    watchdog_cycles = 1500000;
    wait_lock();
    links_quiet();
    for (int c = 0; c < N_CHANNELS; c++) link_offset[c] = c % 4;
    configure_demand_classes(min_int(8, N_CLASSES));
    apb_write(REG_ALIGN_LATENCY, ALIGN_DEPTH);
    arm_swap_at_start();
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    gen_returns = 1'b1;
    keep_record_notes = 1'b1;
    run_crossings(8);
    if (latency_active != ALIGN_DEPTH) fail("ALIGN_LATENCY not taken from the first swap");

    // frames that wait ALIGN_DEPTH to ALIGN_DEPTH-3 crossings
    count = 16;
    base = q + ALIGN_DEPTH + 8;
    for (int i = 0; i < count; i++) fire_at(base + 2 * i, i % 4);
    wait_until_crossing(base + 2 * count + 8);
    for (longint m = base; m < base + 2 * count; m++) begin
      expect_winner(m, (m - base) % 2 == 0 ? int'(((m - base) / 2) % 4) : -1,
                    "frame inside the full window");
    end

    // Window edges: one past the depth, exactly the depth, and the slot being read. Only the
    // frame at the far edge may fire, in the crossing that reads it.
    at = q + 4;
    window_frame(at, 0, ALIGN_DEPTH + 1, demand_payload(0));
    window_frame(at + 6, 1, ALIGN_DEPTH, demand_payload(1));
    window_frame(at + 12, 2, 0, demand_payload(2));
    wait_until_crossing(at + ALIGN_DEPTH + 24);
    for (longint m = at - 2; m <= at + ALIGN_DEPTH + 16; m++) begin
      expect_winner(m, m == at + 6 + ALIGN_DEPTH ? 1 : -1, "window edges");
    end
    snapshot_now();
    read_link_counters(crc_total);

    // ALIGN_LATENCY one above the depth puts every frame of channel 0 outside the window
    apb_write(REG_ALIGN_LATENCY, ALIGN_DEPTH + 1);
    at = q + 6;
    request_at(REG_SWAP_AT, at);
    wait_until_crossing(at + 2);
    base = q + ALIGN_DEPTH + 10;
    for (int i = 0; i < 4; i++) fire_at(base + 2 * i, i % 2);
    wait_until_crossing(base + 16);
    for (int i = 0; i < 4; i++) begin
      expect_winner(base + 2 * i, i % 2 == 0 ? -1 : 1, "ALIGN_LATENCY one above the depth");
    end
    snapshot_now();
    read_link_counters(crc_total);

    // back to the full depth, and the links fire again
    apb_write(REG_ALIGN_LATENCY, ALIGN_DEPTH);
    swap_now();
    base = q + ALIGN_DEPTH + 10;
    for (int i = 0; i < 4; i++) fire_at(base + 2 * i, i);
    wait_until_crossing(base + 16);
    for (int i = 0; i < 4; i++) expect_winner(base + 2 * i, i, "ALIGN_LATENCY back at the depth");
    drain_and_finish(2);
  endtask

  // CLASS PRIORITY
  // Every class k matches demand_payload(k) on channel k mod N_CHANNELS, so two classes on
  // different channels can match one crossing.
  task automatic test_class_priority();
    logic [255:0] mask;
    logic [255:0] value;
    longint       base;
    int           first[$];
    int           second[$];
    int           winner[$];
    watchdog_cycles = 2500000;
    wait_lock();
    links_quiet();
    configure_demand_classes(N_CLASSES);
    arm_swap_at_start();
    rec_ready_pct = 100;
    ret_valid_pct = 100;
    gen_returns = 1'b1;
    keep_record_notes = 1'b1;
    run_crossings(8);

    // each class alone
    for (int k = 0; k < N_CLASSES; k++) begin
      first.push_back(k);
      second.push_back(-1);
      winner.push_back(k);
    end

    // neighbours across every lane group, and every class against the last one
    for (int k = 0; k + 1 < N_CLASSES; k++) begin
      first.push_back(k + 1);
      second.push_back(k);
      winner.push_back(k);
      if ((k % N_CHANNELS) != ((N_CLASSES - 1) % N_CHANNELS)) begin
        first.push_back(N_CLASSES - 1);
        second.push_back(k);
        winner.push_back(k);
      end
    end
    base = q + 8;
    foreach (first[i]) begin
      fire_at(base + 2 * i, first[i]);
      if (second[i] >= 0) fire_at(base + 2 * i, second[i]);
    end
    wait_until_crossing(base + 2 * first.size() + 10);
    foreach (first[i]) expect_winner(base + 2 * i, winner[i], "class priority");
    $display("FIGURE class priority: %0d crossings with one class, %0d with two", N_CLASSES,
             first.size() - N_CLASSES);

    // disabled classes at the start of two lane groups, and a class with factor 0
    pattern_class(0, 16'hFFFF, demand_payload(0), mask, value);
    write_class(0, mask, value, '0, 1'b0);
    pattern_class(8 % N_CHANNELS, 16'hFFFF, demand_payload(8), mask, value);
    write_class(8, mask, value, '0, 1'b0);
    write_factor(2, 0);
    swap_now();
    base = q + 8;
    fire_two(base, 1, 0);
    fire_two(base + 2, 9, 8);
    fire_two(base + 4, 3, 2);
    fire_at(base + 6, 2);
    fire_at(base + 8, 3);
    wait_until_crossing(base + 16);
    expect_winner(base, 1, "class 0 disabled");
    expect_winner(base + 2, 9, "class 8 disabled");
    expect_winner(base + 4, -1, "class 2 wins with factor 0");
    expect_winner(base + 6, -1, "class 2 alone with factor 0");
    expect_winner(base + 8, 3, "class 3 alone");

    // re-enabled at the next swap
    pattern_class(0, 16'hFFFF, demand_payload(0), mask, value);
    write_class(0, mask, value, '0, 1'b1);
    write_factor(2, 1);
    swap_now();
    base = q + 8;
    fire_two(base, 1, 0);
    fire_two(base + 2, 3, 2);
    wait_until_crossing(base + 10);
    expect_winner(base, 0, "class 0 enabled again");
    expect_winner(base + 2, 2, "class 2 with factor 1 again");

    // the last class reads every bit of the word, including the top bit of the last channel
    mask = '0;
    value = '0;
    for (int c = 0; c < N_CHANNELS; c++) begin
      mask[16*c+:16] = 16'hFFFF;
      value[16*c+:16] = 16'hC3C0 | 16'(c);
    end
    write_class(N_CLASSES - 1, mask, value, '0, 1'b1);
    swap_now();
    base = q + 10;
    for (int i = 0; i < 3; i++) begin
      for (int c = 0; c < N_CHANNELS; c++) begin
        logic [15:0] payload;
        payload = 16'hC3C0 | 16'(c);
        if (i == 1 && c == N_CHANNELS - 1) payload = payload ^ 16'h8000;
        if (i == 2 && c == 0) payload = payload ^ 16'h0001;
        post_link_event(arrival_of(base + 2 * i, c), c, LINK_PAYLOAD, 0, payload);
      end
    end
    wait_until_crossing(base + 12);
    expect_winner(base, N_CLASSES - 1, "class over the whole word");
    expect_winner(base + 2, -1, "whole word with its top bit flipped");
    expect_winner(base + 4, -1, "whole word with its bottom bit flipped");

    snapshot_now();
    read_all_counters();
    drain_and_finish(2);
  endtask

  // PRESCALE AGAINST DEADTIME AND WIDE FACTORS
  // Aligned crossings first to first+count-1 must Initiate exactly where every_nth divides
  // their distance from first+start, or never when every_nth is zero.
  function automatic void expect_pattern(longint first, int count, int start, int every_nth,
                                         string why);
    for (longint m = first; m < first + count; m++) begin
      bit due;
      due = every_nth > 0 && m >= first + start && (m - first - start) % every_nth == 0;
      expect_slot(m + 4, due ? CMD_INITIATE : CMD_IGNORE, why);
    end
  endfunction

  task automatic fire_run(input longint first, input int count, input int k);
    for (longint m = first; m < first + count; m++) fire_at(m, k);
  endtask

  task automatic test_prescale_limits();
    longint base;
    logic [47:0] wide;
    watchdog_cycles = 1500000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(8, N_CLASSES));
    write_factor(0, 2);
    apb_write(REG_MIN_GAP, 2);
    arm_swap_at_start();
    rec_ready_pct = 100;
    ret_valid_pct = 100;
    gen_returns = 1'b1;
    run_crossings(8);

    // Class 0 wins every crossing and passes every second win. The minimum gap vetoes every
    // second pass, and a vetoed pass still clears the counter, so one slot in four Initiates.
    base = q + 8;
    fire_run(base, 80, 0);
    wait_until_crossing(base + 88);
    expect_pattern(base, 80, 1, 4, "factor 2 with MIN_GAP 2");

    // factors with the top bit of the field, and with a bit beyond it
    apb_write(REG_MIN_GAP, 0);
    write_factor(0, 1);
    write_factor(1, 32'h0080_0002);
    write_factor(2, 32'h0100_0002);
    swap_now();
    base = q + 8;
    fire_run(base, 64, 1);
    fire_run(base + 70, 64, 2);
    wait_until_crossing(base + 140);
    expect_pattern(base, 64, 0, 0, "factor 0x800002");
    expect_pattern(base + 70, 64, 1, 2, "factor 0x1000002 taken as 2");

    // minimum bias with the top bit of its factor
    apb_write(REG_MINBIAS_FACTOR, 32'h0080_0003);
    swap_now();
    base = q + 4;
    wait_until_crossing(base + 110);
    expect_pattern(base, 100, 0, 0, "MINBIAS_FACTOR 0x800003");
    apb_write(REG_MINBIAS_FACTOR, 0);
    swap_now();

    snapshot_now();
    for (int k = 0; k < 3; k++) begin
      read_wide(REG_RAW + 8 * k, wide);
      read_wide(REG_ACCEPTED + 8 * k, wide);
    end
    read_wide(REG_MB_RAW, wide);
    apb_touch(REG_VETO_GAP);
    drain_and_finish(2);
  endtask

  // LUMINOSITY READS WHILE THE SCRUB RUNS
  // Bins are read from crossing s+4 of a luminosity swap for as long as STATUS shows the scrub,
  // while triggers run and the active table keeps taking every crossing.
  task automatic test_lumi_scrub_read();
    logic [31:0] status;
    logic [47:0] wide;
    longint      at;
    longint      started;
    longint      scrub_reads;
    longint      scrub_last;
    longint      waited;
    longint      initiates_before;
    longint      read_initiates;
    int          bin;
    watchdog_cycles = 2000000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(4, N_CLASSES));
    for (int k = 0; k < min_int(4, N_CLASSES); k++) demand_classes.push_back(k);
    for (int g = 0; g < N_BUSY_GROUPS; g++) apb_write(REG_GROUP_MASK + 4 * g, 32'h1 << g);
    arm_swap_at_start();
    payload_mode = PAYLOAD_DEMAND;
    demand_pct = 30;
    lumi_default_pol = -1;
    busy_random(5, 20);
    rec_ready_pct = 100;
    ret_valid_pct = 100;
    gen_returns = 1'b1;
    run_crossings(300);
    lumi_swap_now();

    // reads from s+4 for as long as the scrub runs
    lumi_default_pol = 5;
    scrub_reads = 0;
    scrub_last = -1;
    initiates_before = initiates_seen;
    for (int round = 0; round < 3; round++) begin
      wait_lumi_spacing(6);
      at = q + 6;
      request_at(REG_LUMI_SWAP_AT, at);
      wait_until_crossing(at + 4);
      bin = 0;
      do begin
        apb_read(REG_STATUS, status);
        if (!status[ST_LUMI_BUSY]) break;
        read_wide(REG_LUMI_BIN + 8 * (16 * (bin % 256) + (bin < 256 ? 5 : bin % 16)), wide);
        scrub_reads++;
        if (q - at > scrub_last) scrub_last = q - at;
        bin++;
      end while (q < at + 1100);
      if (status[ST_LUMI_BUSY]) fail($sformatf("STATUS shows the scrub of swap %0d after 1100 crossings", at));
      read_bins(5, 1);
      read_bins(16 * 1 + 5, 1);
    end

    read_initiates = initiates_seen - initiates_before;
    if (read_initiates == 0) fail("no Initiate while the luminosity table was read");

    // A swap request written while the scrub runs completes without waiting for it, and the
    // swap is held until 1024 crossings after the previous one.
    wait_lumi_spacing(6);
    at = q + 6;
    request_at(REG_LUMI_SWAP_AT, at);
    wait_until_crossing(at + 4);
    apb_read(REG_STATUS, status);
    started = cycle_count;
    request_at(REG_LUMI_SWAP_AT, q + 200);
    waited = cycle_count - started;
    $display("[%0t] LUMI_SWAP_AT written from crossing %0d of swap %0d took %0d cycles, scrub %0s at its start, raise expected at %0d",
             $time, q - at, at, waited, status[ST_LUMI_BUSY] ? "running" : "done", lumi_raise);
    wait_until_crossing(lumi_raise + 4);
    wait_status_clear(32'h1 << ST_LUMI_PENDING | 32'h1 << ST_LUMI_BUSY);
    read_bins(0, 32);
    $display("FIGURE luminosity reads during the scrub: %0d bins read from s+4 with STATUS showing the scrub, the last in s+%0d, %0d Initiates meanwhile",
             scrub_reads, scrub_last, read_initiates);
    if (scrub_reads == 0) fail("luminosity scrub ended before crossing s+4 of every swap, so no read met it");
    drain_and_finish(2);
  endtask

  // REGISTER MAP ERRORS
  longint map_reads = 0;
  longint map_refused_writes = 0;

  task automatic map_read(input int unsigned addr);
    logic [31:0] data;
    bit          err;
    apb_read_err(addr, data, err);
    map_reads++;
    if (err != ((addr & 3) != 0 || map_access(addr) == MAP_UNMAPPED)) begin
      fail($sformatf("read of 0x%04h ends with pslverr %0d, the register map gives %0d", addr, err,
                     (addr & 3) != 0 || map_access(addr) == MAP_UNMAPPED));
    end
  endtask

  // A write that the register map refuses, so it must end with pslverr and change nothing.
  task automatic map_refused_write(input int unsigned addr, input logic [31:0] data,
                                   input logic [3:0] strobe);
    bit err;
    apb_write_strobe(addr, data, strobe, err);
    map_refused_writes++;
    if (!err) fail($sformatf("write of %08h to 0x%04h with pstrb %b accepted", data, addr, strobe));
  endtask

  task automatic test_regmap();
    logic [255:0] mask;
    logic [255:0] value;
    logic [31:0]  data;
    int unsigned  addresses[$];
    int unsigned  odd[$];
    int unsigned  staging[$];
    longint       base;
    watchdog_cycles = 3000000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(8, N_CLASSES));
    arm_swap_at_start();
    rec_ready_pct = 100;
    ret_valid_pct = 100;
    gen_returns = 1'b1;
    run_crossings(4);
    link_payload[0] = demand_payload(0);
    apb_gap_pct = 0;

    // every word of pages 0 to 7 and every 16th of the luminosity pages
    for (int unsigned a = 0; a < 'h8000; a += 4) addresses.push_back(a);
    for (int unsigned a = 'h8000; a < 'h10000; a += 64) addresses.push_back(a);
    foreach (addresses[i]) map_read(addresses[i]);

    // addresses that are not a multiple of four, in every page
    for (int unsigned page = 0; page < 16; page++) begin
      for (int unsigned b = 1; b < 4; b++) begin
        odd.push_back(page * 'h1000 + b);
        odd.push_back(page * 'h1000 + 'h40 + b);
        odd.push_back(page * 'h1000 + 'h100 + b);
      end
      odd.push_back(page * 'h1000 + 'hFFF);
    end
    foreach (odd[i]) begin
      map_read(odd[i]);
      map_refused_write(odd[i], '1, 4'hF);
    end

    // writes to read-only and unmapped words, and writes with pstrb not all ones everywhere
    foreach (addresses[i]) begin
      if (map_access(addresses[i]) != MAP_WRITABLE) begin
        map_refused_write(addresses[i], '1, 4'hF);
      end else begin
        map_refused_write(addresses[i], '1, 4'(rnd_range(0, 14)));
      end
    end
    $display("FIGURE register map: %0d reads and %0d refused writes checked against the register map",
             map_reads, map_refused_writes);

    // the action mask is latched by the command read of another entry
    read_action(5);
    apb_touch(REG_ACTION_CMD + 8 * 6);
    apb_touch(REG_ACTION_MASK + 8 * 1);

    // staging bits beyond the build's word and fields read as zero
    for (int w = 0; w < 8; w++) begin
      staging.push_back(REG_STAGE_MASK + 4 * w);
      staging.push_back(REG_STAGE_VALUE + 4 * w);
    end
    staging.push_back(REG_STAGE_IDLE);
    staging.push_back(REG_STAGE_ENABLE);
    foreach (staging[i]) apb_write(staging[i], '1);
    foreach (staging[i]) apb_touch(staging[i]);
    forget_staging();

    // rows beyond the build's classes neither take a row nor alias onto one
    link_payload[0] = '0;
    if (N_CLASSES < MAX_CLASSES) begin
      pattern_class(1 % N_CHANNELS, 16'hFFFF, demand_payload(40), mask, value);
      write_class(N_CLASSES + 1, mask, value, '0, 1'b1);
      read_class(N_CLASSES + 1);
      read_class(1);
      swap_now();
      base = q + 8;
      post_link_event(arrival_of(base, 1 % N_CHANNELS), 1 % N_CHANNELS, LINK_PAYLOAD, 0,
                      demand_payload(40));
      wait_until_crossing(base + 6);
      expect_slot(base + 4, CMD_IGNORE, "payload of a row written beyond the classes");
    end

    // nothing refused has taken effect
    apb_gap_pct = 30;
    apb_touch(REG_STATUS);
    read_config();
    read_all_counters();
    swap_now();
    wait_crossings(50);
    drain_and_finish(2);
  endtask

  // RETURN ARBITER UNDER CONTENTION
  // Round-robin among the requesting sources lets at most one grant of every other source pass
  // a waiting one.
  bit     arbiter_watch = 1'b0;
  int     arbiter_passed[N_RETURN_PORTS];
  int     arbiter_worst = 0;
  longint arbiter_contended = 0;

  always @(posedge clk_i) begin
    if (arbiter_watch && rst_ni && locked && q >= longint'(INIT_XINGS)) begin
      logic [N_RETURN_PORTS-1:0] request;
      logic [N_RETURN_PORTS-1:0] grant;
      int                        grants;
      request = {psel_i && penable_i && pwrite_i && paddr_i == 16'(REG_RECLAIM) && pstrb_i == 4'hF,
                 ret_tvalid};
      grant = {request[3] && pready_o, ret_tvalid & ret_tready};
      grants = $countones(grant);
      if ($countones(request) > 1) arbiter_contended++;
      for (int s = 0; s < N_RETURN_PORTS; s++) begin
        if (!request[s] || grant[s]) begin
          arbiter_passed[s] = 0;
        end else begin
          arbiter_passed[s] += grants;
          if (arbiter_passed[s] > arbiter_worst) arbiter_worst = arbiter_passed[s];
          if (arbiter_passed[s] > N_RETURN_PORTS - 1) begin
            fail($sformatf("return source %0d passed by %0d grants of other sources while it waited",
                           s, arbiter_passed[s]));
            arbiter_passed[s] = 0;
          end
        end
      end
    end
  end

  // Keeps every return port and the reclaim register busy with unknown returns.
  task automatic return_flood(input longint stop_at);
    while (q < stop_at) begin
      if (ret_queue0.size() < 3) push_return(0, q, return_word(0, rnd(4096)));
      if (ret_queue1.size() < 3) push_return(1, q, return_word(0, rnd(4096)));
      if (ret_queue2.size() < 3) push_return(2, q, return_word(0, rnd(4096)));
      if (reclaim_queue.size() < 2) push_return(3, q, return_word(0, rnd(4096)));
      @(negedge clk_i);
    end
  endtask

  task automatic test_return_arbiter();
    longint stop_at;
    watchdog_cycles = 1500000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(8, N_CLASSES));
    arm_swap_at_start();
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    gen_returns = 1'b1;
    ret_delay_min = 2;
    ret_delay_max = 8;
    run_crossings(4);
    for (int s = 0; s < N_RETURN_PORTS; s++) arbiter_passed[s] = 0;
    arbiter_watch = 1'b1;
    apb_gap_pct = 0;

    // saturating triggers, their returns on random ports, and a flood on every source
    link_payload[0] = demand_payload(0);
    stop_at = q + 600;
    return_flood(stop_at);
    link_payload[0] = '0;
    apb_gap_pct = 30;
    wait_crossings(40);
    arbiter_watch = 1'b0;
    $display("FIGURE return arbiter: %0d cycles with two or more sources requesting, a waiting source passed by at most %0d grants of others",
             arbiter_contended, arbiter_worst);
    if (arbiter_contended == 0) fail("return sources never requested together");
    drain_and_finish(2);
  endtask

  // DISPATCH
  initial begin
    #1;
    if (test_name == "align_window") begin
      test_started = 1'b1;
      test_align_window();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "class_priority") begin
      test_started = 1'b1;
      test_class_priority();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "prescale_limits") begin
      test_started = 1'b1;
      test_prescale_limits();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "lumi_scrub_read") begin
      test_started = 1'b1;
      test_lumi_scrub_read();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "regmap") begin
      test_started = 1'b1;
      test_regmap();
      finish_requested = 1'b1;
    end
  end

  initial begin
    #1;
    if (test_name == "return_arbiter") begin
      test_started = 1'b1;
      test_return_arbiter();
      finish_requested = 1'b1;
    end
  end
