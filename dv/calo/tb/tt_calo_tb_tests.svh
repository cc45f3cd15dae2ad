  // TEST STEPS
  task automatic wait_crossing(longint n);
    while (!(locked && q >= n)) @(negedge clk_i);
  endtask

  task automatic wait_crossings(int n);
    longint target;
    wait_crossing(0);
    target = q + n;
    wait_crossing(target);
  endtask

  task automatic wait_phase(int p);
    do @(negedge clk_i); while (!(locked && q >= 0 && phase == p));
  endtask

  task automatic apb_idle();
    while (apb_queue.size() > 0) @(negedge clk_i);
  endtask

  // Data of a read completed by the design, for the test's own decisions only.
  task automatic read_now(int unsigned addr, output logic [31:0] value);
    int id;
    id = apb_read(addr);
    while (apb_done_id < id) @(negedge clk_i);
    value = apb_last_data;
  endtask

  function automatic void links_on(int fixed_phase = -2, int lead = 0);
    for (int r = 0; r < N_ETA; r++) begin
      link_on[r] = 1'b1;
      link_lead[r] = (lead > 0) ? lead : rnd_range(1, (ALIGN_DEPTH < 3) ? ALIGN_DEPTH : 3);
      if (fixed_phase == -2) link_phase[r] = rnd(PHASES);
      else link_phase[r] = fixed_phase;
      drop_pct[r] = 0;
      corrupt_pct[r] = 0;
      wrong_id_pct[r] = 0;
      second_pct[r] = 0;
    end
    links_enabled = 1'b1;
  endfunction

  function automatic void program_thresholds(bit random);
    if (random) begin
      for (int i = 0; i < 3; i++) begin
        void'(apb_write(REG_HT0 + 4 * i, rnd(256)));
        void'(apb_write(REG_CT0 + 4 * i, rnd(1024)));
        void'(apb_write(REG_JP0 + 4 * i, chance(50) ? rnd(4096) : rnd(16384)));
      end
      void'(apb_write(REG_CLUSTER_SEED, chance(30) ? 0 : rnd(512)));
      void'(apb_write(REG_ET0, chance(50) ? rnd(8192) : rnd(65536)));
      void'(apb_write(REG_ET0 + 4, rnd(65536)));
    end else begin
      void'(apb_write(REG_HT0, 20));
      void'(apb_write(REG_HT0 + 4, 120));
      void'(apb_write(REG_HT0 + 8, 250));
      void'(apb_write(REG_CLUSTER_SEED, 30));
      void'(apb_write(REG_CT0, 30));
      void'(apb_write(REG_CT0 + 4, 150));
      void'(apb_write(REG_CT0 + 8, 400));
      void'(apb_write(REG_JP0, 200));
      void'(apb_write(REG_JP0 + 4, 800));
      void'(apb_write(REG_JP0 + 8, 3000));
      void'(apb_write(REG_ET0, 1000));
      void'(apb_write(REG_ET0 + 4, 8000));
    end
  endfunction

  function automatic void swap_soon(int ahead = 3);
    void'(apb_write(REG_SWAP_AT, 32'(q + ahead)));
  endfunction

  function automatic void read_live();
    void'(apb_read(REG_STATUS));
    void'(apb_read(REG_IRQ_STATUS));
    void'(apb_read(REG_XNUM));
    void'(apb_read(REG_XID));
  endfunction

  // Counters read their snapshot copies, so a snapshot goes first.
  task automatic snapshot_and_read();
    longint at;
    at = q + 3;
    void'(apb_write(REG_SNAP_AT, 32'(at)));
    apb_idle();
    wait_crossing(at + 1);
    void'(apb_read(REG_TIMING_FAULTS));
    void'(apb_read(REG_LATE_REQUESTS));
    for (int r = 0; r < MAX_ETA; r++) begin
      void'(apb_read(REG_CRC_ERRORS + 4 * r));
      void'(apb_read(REG_SLIPS + 4 * r));
      void'(apb_read(REG_MISSING + 4 * r));
    end
    void'(apb_read(REG_HOT_EVENTS));
    void'(apb_read(REG_CROSSINGS_SENT));
    void'(apb_read(REG_DROPPED));
    void'(apb_read(REG_RECORDS_OK));
    void'(apb_read(REG_RECORDS_NOT_HELD));
    read_live();
    apb_idle();
  endtask

  // A request for aligned crossing t. A crossing not yet started is given the address it will
  // have without a pointer reset.
  function automatic void request_crossing(longint t, longint at, bit reach = 1'b0);
    logic [EVT_BITS-1:0] address;
    if (t > q) address = event_address + EVT_BITS'(t - q);
    else if (t >= 0 && q - t < HISTORY) address = event_log[t%HISTORY];
    else address = EVT_BITS'(rnd32());
    request_at(at, address, rnd(256), reach ? t : -1);
  endfunction

  task automatic drain_records(int crossings = 200);
    longint limit;
    limit = q + crossings;
    while ((readouts.size() > 0 || req_queue.size() > 0) && q < limit) @(negedge clk_i);
    if (readouts.size() > 0 || req_queue.size() > 0) begin
      fail($sformatf("%0d requests still unanswered after %0d crossings",
                     readouts.size() + req_queue.size(), crossings));
    end
  endtask

  task automatic end_test();
    apb_idle();
    drain_records();
    wait_crossings(2);
    test_done = 1'b1;
    finish_requested = 1'b1;
  endtask

  // Common start: links on, thresholds set and swapped in before the start-up interval ends.
  task automatic start_run(bit random_thresholds = 1'b0, int fixed_phase = -2);
    wait_crossing(0);
    links_on(fixed_phase);
    void'(apb_read(REG_ID));
    void'(apb_read(REG_PARAMS));
    read_live();
    void'(apb_write(REG_IRQ_ENABLE, 32'hFF));
    program_thresholds(random_thresholds);
    apb_idle();
    swap_soon();
  endtask

  // Refused accesses: unmapped, misaligned, partial strobes and read-only registers, and rows
  // beyond the build's N_ETA.
  function automatic void refused_accesses();
    void'(apb_read(32'h0008));
    void'(apb_read(32'h0048));
    void'(apb_read(32'h0FFC));
    void'(apb_read(32'h5000));
    void'(apb_read(32'h0002));
    void'(apb_write(32'h2101, 32'h1));
    void'(apb_write(REG_IRQ_ENABLE, 32'h0F, 4'h3));
    void'(apb_write(REG_ID, 32'h1));
    void'(apb_write(REG_CRC_ERRORS, 32'h1));
    void'(apb_write(REG_HOT_EVENTS, 32'h1));
    void'(apb_write(REG_CROSSINGS_SENT, 32'h1));
    void'(apb_write(REG_SW_MASK + 4 * (MAX_ETA - 1), 32'hFFFF));
    void'(apb_read(REG_SW_MASK + 4 * (MAX_ETA - 1)));
    void'(apb_read(REG_MISSING + 4 * (MAX_ETA - 1)));
    void'(apb_read(REG_IRQ_ENABLE));
  endfunction

  // SMOKE
  task automatic test_smoke();
    payload_mode = PAYLOAD_SPARSE;
    start_run();
    refused_accesses();
    wait_crossing(INIT_XINGS + 30);
    refused_accesses();
    read_live();
    for (int i = 0; i < 6; i++) request_crossing(q - 10 - 3 * i, q + i);
    wait_crossing(INIT_XINGS + 80);
    snapshot_and_read();
    end_test();
  endtask

  // RANDOM ENERGY
  task automatic test_random_energy();
    payload_mode = PAYLOAD_RANDOM;
    start_run(1'b1);
    wait_crossing(INIT_XINGS);
    for (int round = 0; round < 12; round++) begin
      case (round % 4)
        0: payload_mode = PAYLOAD_RANDOM;
        1: payload_mode = PAYLOAD_FULL;
        2: payload_mode = PAYLOAD_SPARSE;
        default: payload_mode = chance(50) ? PAYLOAD_FULL : PAYLOAD_RANDOM;
      endcase
      program_thresholds(1'b1);
      apb_idle();
      swap_soon();
      for (int i = 0; i < 4; i++) request_crossing(q - 6 - rnd(40), q + i);
      wait_crossings(30);
      read_live();
    end
    snapshot_and_read();
    end_test();
  endtask

  // EDGES
  function automatic void clear_pattern();
    for (int r = 0; r < N_ETA; r++) for (int c = 0; c < N_PHI; c++) tower_pattern[r][c] = '0;
  endfunction

  task automatic next_pattern();
    wait_crossings(1);
    clear_pattern();
  endtask

  task automatic test_edges();
    payload_mode = PAYLOAD_PATTERN;
    clear_pattern();
    start_run();
    void'(apb_write(REG_CLUSTER_SEED, 1));
    void'(apb_write(REG_CT0, 1));
    void'(apb_write(REG_CT0 + 4, 40));
    void'(apb_write(REG_CT0 + 8, 200));
    void'(apb_write(REG_JP0, 1));
    void'(apb_write(REG_JP0 + 4, 100));
    void'(apb_write(REG_JP0 + 8, 400));
    apb_idle();
    swap_soon();
    wait_crossing(INIT_XINGS - 2);

    // one tower at every position, corners and the column wrap included
    for (int r = 0; r < N_ETA; r++) begin
      for (int c = 0; c < N_PHI; c++) begin
        next_pattern();
        tower_pattern[r][c] = 8'(rnd_range(1, 255));
      end
    end

    // two towers of one value across the column wrap and across rows
    for (int r = 0; r < N_ETA; r++) begin
      next_pattern();
      tower_pattern[r][15] = 8'd90;
      tower_pattern[r][0] = 8'd90;
      next_pattern();
      tower_pattern[r][0] = 8'd70;
      if (r + 1 < N_ETA) tower_pattern[r+1][0] = 8'd70;
      next_pattern();
      tower_pattern[r][15] = 8'd70;
      tower_pattern[(r+2)%N_ETA][15] = 8'd70;
    end

    // ties between neighbouring clusters, every relative position
    for (int dr = -1; dr <= 1; dr++) begin
      for (int dc = -1; dc <= 1; dc++) begin
        for (int trial = 0; trial < 6; trial++) begin
          int r;
          int c;
          next_pattern();
          r = rnd_range(1, N_ETA - 3);
          c = (trial == 0) ? 15 : (trial == 1) ? 0 : rnd(16);
          tower_pattern[r][c] = 8'd50;
          tower_pattern[r+dr+1][(c+dc+17)%16] = 8'd50;
        end
      end
    end

    // rows of equal sums, alone and with rows around them
    for (int r = 0; r < N_ETA - 1; r++) begin
      next_pattern();
      for (int c = 0; c < N_PHI; c++) begin
        tower_pattern[r][c] = 8'd20;
        tower_pattern[r+1][c] = 8'd20;
      end
      next_pattern();
      for (int c = 0; c < N_PHI; c++) tower_pattern[r][c] = 8'd33;
      if (r > 0) tower_pattern[r-1][rnd(16)] = 8'(rnd(256));
    end

    // block edges and the patch wrap
    for (int i = 0; i < N_ETA / 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        next_pattern();
        for (int r = 4 * i; r < 4 * i + 4; r++)
          for (int c = 4 * j; c < 4 * j + 4; c++) tower_pattern[r][c] = 8'd255;
        next_pattern();
        tower_pattern[4*i][4*j] = 8'd100;
        tower_pattern[(4*i+4)%N_ETA][(4*j+15)%16] = 8'd100;
      end
    end

    // the whole grid at 255, and single rows and columns
    next_pattern();
    for (int r = 0; r < N_ETA; r++) for (int c = 0; c < N_PHI; c++) tower_pattern[r][c] = 8'd255;
    for (int c = 0; c < N_PHI; c++) begin
      next_pattern();
      for (int r = 0; r < N_ETA; r++) tower_pattern[r][c] = 8'd200;
    end
    next_pattern();
    wait_crossings(8);
    snapshot_and_read();
    end_test();
  endtask

  // LINK FAULTS
  task automatic test_link_faults();
    payload_mode = PAYLOAD_RANDOM;
    start_run();
    wait_crossing(INIT_XINGS + 6);

    // one to three flipped bits on every link in turn, then on every link at once
    for (int r = 0; r < N_ETA; r++) begin
      corrupt_pct[r] = 60;
      wait_crossings(12);
      corrupt_pct[r] = 0;
    end
    for (int r = 0; r < N_ETA; r++) corrupt_pct[r] = 25;
    wait_crossings(60);
    for (int r = 0; r < N_ETA; r++) corrupt_pct[r] = 0;
    snapshot_and_read();

    // wrong IDs and missing frames
    for (int r = 0; r < N_ETA; r++) begin
      wrong_id_pct[r] = (r % 2 == 0) ? 15 : 0;
      drop_pct[r] = (r % 3 == 0) ? 20 : 3;
    end
    wait_crossings(80);
    for (int r = 0; r < N_ETA; r++) begin
      wrong_id_pct[r] = 0;
      drop_pct[r] = 0;
    end
    wait_crossings(ALIGN_DEPTH + 4);

    // a link that stops and comes back
    link_on[0] = 1'b0;
    wait_crossings(10);
    link_on[0] = 1'b1;
    wait_crossings(20);
    snapshot_and_read();
    end_test();
  endtask

  // PHASES
  // A frame with lead 1 sent at phase 6 to 8 arrives on time for the next crossing's read.
  task automatic test_phases();
    payload_mode = PAYLOAD_RANDOM;
    start_run(1'b0, 0);
    wait_crossing(INIT_XINGS + 4);
    for (int p = 0; p < PHASES; p++) begin
      for (int r = 0; r < N_ETA; r++) begin
        link_phase[r] = (p + r) % PHASES;
        link_lead[r] = 1 + (r % 2);
      end
      wait_crossings(10);
    end
    for (int p = 6; p < PHASES; p++) begin
      for (int r = 0; r < N_ETA; r++) begin
        link_phase[r] = p;
        link_lead[r] = 1;
      end
      wait_crossings(12);
    end
    snapshot_and_read();

    // jitter: a new phase every crossing, with strobes in wrong phases and strobes left out
    wrong_strobe_pct = 10;
    missing_strobe_pct = 5;
    for (int r = 0; r < N_ETA; r++) begin
      link_phase[r] = -1;
      link_lead[r] = 1 + rnd((ALIGN_DEPTH < 3) ? ALIGN_DEPTH : 3);
    end
    wait_crossings(100);
    for (int r = 0; r < N_ETA; r++) link_lead[r] = 1;
    wait_crossings(ALIGN_DEPTH + 60);
    wrong_strobe_pct = 0;
    missing_strobe_pct = 0;
    snapshot_and_read();
    end_test();
  endtask

  // SLIP AND DROP
  task automatic test_slip_drop();
    payload_mode = PAYLOAD_RANDOM;
    start_run();
    wait_crossing(INIT_XINGS + 4);
    link_lead[0] = 2;
    drop_pct[1] = 30;
    second_pct[2] = 40;
    for (int step = 0; step < 12; step++) begin
      // a slip on link 0 by one crossing either way, or a jump outside the window
      case (rnd(3))
        0: link_lead[0] = (link_lead[0] < ALIGN_DEPTH) ? link_lead[0] + 1 : link_lead[0] - 1;
        1: link_lead[0] = (link_lead[0] > 1) ? link_lead[0] - 1 : link_lead[0] + 1;
        default: link_lead[0] = chance(50) ? 0 : ALIGN_DEPTH + 1 + rnd(8);
      endcase
      wait_crossings(rnd_range(2, 12));
      if (link_lead[0] < 1 || link_lead[0] > ALIGN_DEPTH) link_lead[0] = 1;
      wait_crossings(rnd_range(2, 8));
    end
    link_lead[0] = 1;
    drop_pct[1] = 0;
    second_pct[2] = 0;
    for (int r = 3; r < N_ETA; r++) second_pct[r] = 10;
    wait_crossings(60);
    for (int r = 3; r < N_ETA; r++) second_pct[r] = 0;
    wait_crossings(20);
    snapshot_and_read();
    end_test();
  endtask

  // RESET IN TRAFFIC
  task automatic test_reset_traffic();
    payload_mode = PAYLOAD_RANDOM;
    rec_ready_pct = 60;
    start_run();
    wait_crossing(INIT_XINGS + 20);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 6; i++) request_crossing(q - 8 - i, q + i / 2);
      wait_crossings(2);
      wait_phase(rnd(PHASES));
      repeat (rnd(5)) @(negedge clk_i);
      start_reset(rnd_range(1, 4));
      while (rst_ni) @(negedge clk_i);
      links_enabled = 1'b0;
      req_queue.delete();

      // an access set up in the first cycle after the reset ends
      void'(apb_read(REG_STATUS));
      void'(apb_write(REG_IRQ_ENABLE, 32'hFF));
      void'(apb_read(REG_XNUM));
      while (!(locked && q >= 0)) @(negedge clk_i);
      links_on();
      program_thresholds(1'b1);
      void'(apb_read(REG_TABLE_DATA));
      apb_idle();
      swap_soon();
      wait_crossing(INIT_XINGS + 12 + 10 * round);
    end
    snapshot_and_read();
    end_test();
  endtask

  // RESET AT EVERY PHASE
  // The reset is asserted at the falling edge that starts the cycle of phase `first` and held
  // for one to three cycles, with traffic, requests and a slow record sink.
  task automatic test_reset_phases();
    payload_mode = PAYLOAD_RANDOM;
    rec_ready_pct = 60;
    start_run();
    for (int length = 1; length <= 3; length++) begin
      for (int first = 0; first < PHASES; first++) begin
        wait_crossing(INIT_XINGS + 8);
        for (int i = 0; i < 4; i++) request_crossing(q - 8 - i, q + i / 2);
        read_live();
        wait_crossings(2);
        do @(posedge clk_i); while (phase != (first + PHASES - 1) % PHASES);
        $display("RESET round: first phase %0d, %0d cycles", first, length);
        start_reset(length);
        while (rst_ni) @(negedge clk_i);
        links_enabled = 1'b0;
        req_queue.delete();
        void'(apb_read(REG_STATUS));
        wait_crossing(0);
        links_on();
        void'(apb_write(REG_IRQ_ENABLE, 32'hFF));
        program_thresholds(1'b1);
        apb_idle();
        swap_soon();
      end
    end
    wait_crossing(INIT_XINGS + 12);
    snapshot_and_read();
    end_test();
  endtask

  // DISPATCH
  task automatic run_test();
    case (test_name)
      "smoke": begin test_started = 1'b1; fork test_smoke(); join_none end
      "random_energy": begin test_started = 1'b1; fork test_random_energy(); join_none end
      "edges": begin test_started = 1'b1; fork test_edges(); join_none end
      "link_faults": begin test_started = 1'b1; fork test_link_faults(); join_none end
      "phases": begin test_started = 1'b1; fork test_phases(); join_none end
      "slip_drop": begin test_started = 1'b1; fork test_slip_drop(); join_none end
      "reset_traffic": begin test_started = 1'b1; fork test_reset_traffic(); join_none end
      "reset_phases": begin test_started = 1'b1; fork test_reset_phases(); join_none end
      "masks_hot": begin test_started = 1'b1; fork test_masks_hot(); join_none end
      "tables": begin test_started = 1'b1; fork test_tables(); join_none end
      "delay": begin test_started = 1'b1; fork test_delay(); join_none end
      "live_swap": begin test_started = 1'b1; fork test_live_swap(); join_none end
      "readout_age": begin test_started = 1'b1; fork test_readout_age(); join_none end
      "readout_rate": begin test_started = 1'b1; fork test_readout_rate(); join_none end
      "readout_ptr": begin test_started = 1'b1; fork test_readout_ptr(); join_none end
      "readout_reset": begin test_started = 1'b1; fork test_readout_reset(); join_none end
      "regs_edges": begin test_started = 1'b1; fork test_regs_edges(); join_none end
      "early_requests": begin test_started = 1'b1; fork test_early_requests(); join_none end
      "align_change": begin test_started = 1'b1; fork test_align_change(); join_none end
      "hot_edges": begin test_started = 1'b1; fork test_hot_edges(); join_none end
      "table_edges": begin test_started = 1'b1; fork test_table_edges(); join_none end
      "words_edges": begin test_started = 1'b1; fork test_words_edges(); join_none end
      "regmap": begin test_started = 1'b1; fork test_regmap(); join_none end
      default: ;
    endcase
  endtask
