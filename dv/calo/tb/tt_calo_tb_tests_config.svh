  // MASKS AND HOT TOWERS
  // Window k ends at aligned crossing 256+kW+W-1 and its flags land at phase 0 of port crossing
  // w+2. The automatic-mask clears are written back to back around that cycle, one cycle later
  // in every window, so one of them meets the window end.
  task automatic test_masks_hot();
    longint window;
    int     hot_towers[$];
    window = longint'(1) << HOT_WINDOW_LOG2;
    if (HOT_WINDOW_LOG2 > 10) begin
      fail($sformatf("masks_hot runs five windows and needs HOT_WINDOW_LOG2 of 10 or less, not %0d",
                     HOT_WINDOW_LOG2));
      return;
    end
    payload_mode = PAYLOAD_PATTERN;
    clear_pattern();
    start_run();
    void'(apb_write(REG_HOT_THRESHOLD, 100));
    void'(apb_write(REG_HOT_LIMIT, 32'(window / 2)));
    void'(apb_write(REG_HOT_CTRL, 1));
    void'(apb_write(REG_SW_MASK + 4, 32'h8001));
    void'(apb_write(REG_SW_MASK + 4 * (N_ETA - 1), 32'hFFFF));
    apb_idle();
    swap_soon();

    for (int k = 0; k < 5; k++) begin
      longint last;
      last = INIT_XINGS + k * window + window - 1;
      hot_towers.delete();
      for (int i = 0; i < 4; i++) hot_towers.push_back(rnd(16 * N_ETA));
      if (k == 2) hot_towers.push_back(16 + 0);  // masked by software

      while (q < last - 6) begin
        wait_crossings(1);
        for (int r = 0; r < N_ETA; r++)
          for (int c = 0; c < N_PHI; c++) tower_pattern[r][c] = 8'(rnd(60));
        foreach (hot_towers[i]) begin
          if (chance(80)) tower_pattern[hot_towers[i]/16][hot_towers[i]%16] = 8'(rnd_range(100, 255));
        end
      end

      // change the rules for the next window
      if (k == 1) void'(apb_write(REG_HOT_CTRL, 0));
      if (k == 2) void'(apb_write(REG_HOT_CTRL, 1));
      if (k == 3) void'(apb_write(REG_SW_MASK + 4, 0));
      apb_idle();
      swap_soon(2);

      // One clear is set up so that it completes at phase 8 of w+1, or a cycle either side,
      // using the wait of the previous clear. A burst of clears follows.
      wait_crossing(last + 1);
      apb_gap_pct = 0;
      if (clear_wait >= 0) begin
        int setup_phase;
        setup_phase = PHASES - 1 - clear_wait + ((k == 2) ? -1 : (k == 4) ? 1 : 0);
        if (setup_phase >= 1 && setup_phase < PHASES) begin
          do @(posedge clk_i); while (phase != setup_phase - 1);
          void'(apb_write(REG_AUTO_MASK + 4 * (hot_towers[0] / 16), 32'hFFFF));
          apb_idle();
        end
      end
      for (int i = 0; i < 6; i++) void'(apb_write(REG_AUTO_MASK + 4 * (hot_towers[0] / 16), 32'hFFFF));
      void'(apb_read(REG_AUTO_MASK + 4 * (hot_towers[0] / 16)));
      apb_idle();
      apb_gap_pct = 20;
      for (int r = 0; r < MAX_ETA; r++) begin
        void'(apb_read(REG_HOT + 4 * r));
        void'(apb_read(REG_AUTO_MASK + 4 * r));
      end
      void'(apb_read(REG_IRQ_STATUS));
      if (k == 3) begin
        for (int r = 0; r < N_ETA; r++) void'(apb_write(REG_AUTO_MASK + 4 * r, 32'hFFFF));
      end
    end
    if (clear_meets == 0) fail("no automatic-mask clear met a window end");
    snapshot_and_read();
    end_test();
  endtask

  // LOOK-UP TABLES
  function automatic void load_table(int tower, int first, int count);
    void'(apb_write(REG_TABLE_ADDR, 32'((tower << 8) | first)));
    for (int i = 0; i < count; i++) void'(apb_write(REG_TABLE_DATA, rnd(256)));
    void'(apb_write(REG_TABLE_ADDR, 32'((tower << 8) | first)));
    for (int i = 0; i < 4; i++) void'(apb_read(REG_TABLE_DATA));
    void'(apb_read(REG_TABLE_ADDR));
  endfunction

  task automatic test_tables();
    int tower;
    int row;
    int column;
    payload_mode = PAYLOAD_RANDOM;
    wait_crossing(0);
    links_on();
    void'(apb_write(REG_IRQ_ENABLE, 32'hFF));
    program_thresholds(1'b0);

    // refused in the start-up interval
    load_table(5, 0, 3);
    apb_idle();

    // before the first swap every table can be written
    wait_crossing(INIT_XINGS + 1);
    load_table(0, 0, 256);
    load_table(16 * N_ETA - 1, 0, 256);
    for (int i = 0; i < 10; i++) load_table(rnd(16 * N_ETA), rnd(256), 20);
    load_table(255, 250, 10);
    if (N_ETA < MAX_ETA) load_table(16 * N_ETA, 0, 3);  // beyond the grid
    apb_idle();
    swap_soon();
    wait_crossings(12);

    // refused for an unmasked tower once started
    tower = rnd(16 * N_ETA);
    load_table(tower, 0, 5);
    apb_idle();

    // mask, swap, load, unmask, swap
    for (int round = 0; round < 3; round++) begin
      tower = rnd(16 * N_ETA);
      row = tower / 16;
      column = tower % 16;
      void'(apb_write(REG_SW_MASK + 4 * row, 32'(1 << column)));
      apb_idle();
      swap_soon(2);
      wait_crossings(10);
      load_table(tower, 0, 256);
      apb_idle();
      void'(apb_write(REG_SW_MASK + 4 * row, 0));
      apb_idle();
      swap_soon(4);

      // writes that meet the unmasking swap
      void'(apb_write(REG_TABLE_ADDR, 32'(tower << 8)));
      for (int i = 0; i < 12; i++) void'(apb_write(REG_TABLE_DATA, rnd(256)));
      apb_idle();
      wait_crossings(10);
      for (int i = 0; i < 4; i++) request_crossing(q - 6 - i, q + i);
    end
    snapshot_and_read();
    end_test();
  endtask

  // OUTPUT DELAY
  task automatic test_delay();
    int delays[$] = '{3, 10, 4, 31, 0, 1, 0, 20, 19, 5};
    payload_mode = PAYLOAD_RANDOM;
    start_run(1'b1);
    wait_crossing(INIT_XINGS + 10);
    foreach (delays[i]) begin
      void'(apb_write(REG_OUT_DELAY, delays[i]));
      apb_idle();
      swap_soon(2);
      wait_crossings(rnd_range(9, 45));
      if (i % 3 == 2) read_live();
    end

    // two swaps less than eight crossings apart
    void'(apb_write(REG_OUT_DELAY, 7));
    apb_idle();
    swap_soon(2);
    wait_crossings(4);
    void'(apb_write(REG_OUT_DELAY, 2));
    apb_idle();
    swap_soon(1);
    wait_crossings(50);
    snapshot_and_read();
    end_test();
  endtask

  // SWAP, SNAPSHOT AND POINTER RESET ON ONE CROSSING
  task automatic test_live_swap();
    payload_mode = PAYLOAD_RANDOM;
    rec_ready_pct = 80;
    start_run(1'b1);
    wait_crossing(INIT_XINGS + 20);
    for (int round = 0; round < 5; round++) begin
      longint at;
      program_thresholds(1'b1);
      void'(apb_write(REG_OUT_DELAY, rnd(6)));
      void'(apb_write(REG_EVT_RESET_VALUE, rnd(65536)));
      apb_idle();
      at = q + 3;
      void'(apb_write(REG_SWAP_AT, 32'(at)));
      void'(apb_write(REG_SNAP_AT, 32'(at)));
      void'(apb_write(REG_PTR_RESET_AT, 32'(at)));
      for (int i = 0; i < 8; i++) request_crossing(at - 8 + i, at - 3 + i);
      wait_crossing(at);
      read_live();
      void'(apb_read(REG_CROSSINGS_SENT));
      void'(apb_read(REG_MISSING));
      void'(apb_read(REG_RECORDS_OK));
      wait_crossings(12);
      for (int i = 0; i < 4; i++) request_crossing(at + i, q + i);
      wait_crossings(rnd_range(10, 30));
    end

    // a crossing-ID load on a live crossing empties every slot once
    void'(apb_write(REG_XID_LOAD_VALUE, rnd(4096)));
    apb_idle();
    void'(apb_write(REG_XID_LOAD_AT, 32'(q + 3)));
    wait_crossings(30);
    snapshot_and_read();
    end_test();
  endtask
