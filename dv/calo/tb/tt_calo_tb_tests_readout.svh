  // READOUT BY AGE
  // With the FIFO empty and no record held, a request accepted in crossing a is read in a+1,
  // so a request for crossing t accepted in t+age-1 is read at age `age`.
  task automatic test_readout_age();
    longint t;
    payload_mode = PAYLOAD_RANDOM;
    start_run();

    // right after reset: accepted in the first running crossing, for crossings of the start-up
    // interval and for the first running ones
    for (int i = 0; i < 4; i++) request_crossing(INIT_XINGS - 4 + 2 * i, INIT_XINGS - 20, 1'b1);
    wait_crossing(INIT_XINGS + 2);
    drain_records();

    // crossings still in the pipeline, ages 0 to 6
    for (int age = 0; age <= 6; age++) begin
      t = q + 2;
      request_crossing(t, t + age - 1, 1'b1);
      drain_records();
    end

    // ages RING_DEPTH-10 to RING_DEPTH+4, one request per crossing
    wait_crossing(INIT_XINGS + RING_DEPTH - 15);
    for (int sweep = 0; sweep < 3; sweep++) begin
      t = q - RING_DEPTH + 20 + sweep * 5;
      for (int age = RING_DEPTH - 10; age <= RING_DEPTH + 4; age++) begin
        request_crossing(t, t + age - 1, 1'b1);
      end
      drain_records(RING_DEPTH);
    end
    snapshot_and_read();
    end_test();
  endtask

  // READOUT RATE
  task automatic test_readout_rate();
    payload_mode = PAYLOAD_SPARSE;
    start_run();
    wait_crossing(INIT_XINGS + RING_DEPTH + 8);

    // one request per crossing with random backpressure, then long stalls
    for (int stage = 0; stage < 3; stage++) begin
      rec_ready_pct = (stage == 0) ? 100 : (stage == 1) ? 60 : 85;
      req_valid_pct = (stage == 1) ? 70 : 100;
      rec_long_stall_pct = (stage == 2) ? 4 : 0;
      for (int i = 0; i < 150; i++) begin
        longint t;
        t = q + i - rnd_range(5, RING_DEPTH - 1);
        if (chance(15)) t = q + i - RING_DEPTH + rnd_range(-2, 2);
        request_crossing(t, q + i, 1'b1);
      end
      wait_crossings(150);
      rec_long_stall_pct = 0;
      drain_records(400);
      read_live();
    end
    rec_ready_pct = 100;
    req_valid_pct = 100;

    // twenty requests in one crossing, filling the FIFO
    for (int i = 0; i < 20; i++) request_crossing(q - RING_DEPTH + 25 + i, q, 1'b1);
    drain_records(400);
    snapshot_and_read();
    end_test();
  endtask

  // POINTER RESET BETWEEN A CROSSING AND ITS REQUEST
  task automatic test_readout_ptr();
    payload_mode = PAYLOAD_RANDOM;
    start_run();
    wait_crossing(INIT_XINGS + RING_DEPTH);
    for (int round = 0; round < 4; round++) begin
      longint at;
      int     address;
      address = int'(event_address);
      case (round)
        0: void'(apb_write(REG_EVT_RESET_VALUE, 32'(16'(address + RING_DEPTH / 2))));
        1: void'(apb_write(REG_EVT_RESET_VALUE, 32'(16'(address - 20))));
        2: void'(apb_write(REG_EVT_RESET_VALUE, 32'(16'(address + RING_DEPTH))));
        default: void'(apb_write(REG_EVT_RESET_VALUE, rnd(65536)));
      endcase
      apb_idle();
      at = q + 3;
      void'(apb_write(REG_PTR_RESET_AT, 32'(at)));
      apb_idle();
      wait_crossing(at + 8);

      // the crossings before the reset, the ones whose slots the new addresses reach, and the
      // ones after it
      for (int i = 0; i < 24; i++) request_crossing(at - 30 + i, q + i / 2);
      for (int i = 0; i < 16; i++) request_crossing(at - RING_DEPTH / 2 - 4 + i, q + 12 + i / 2);
      for (int i = 0; i < 6; i++) request_crossing(at + i, q + 20 + i);
      drain_records(400);
      wait_crossings(rnd_range(2, 40));
    end
    snapshot_and_read();
    end_test();
  endtask

  // RESET IN MID-RECORD
  task automatic test_readout_reset();
    payload_mode = PAYLOAD_RANDOM;
    start_run();
    for (int round = 0; round < 4; round++) begin
      longint limit;
      wait_crossing(INIT_XINGS + 10);
      rec_ready_pct = 40;
      for (int i = 0; i < 8; i++) request_crossing(q - 6 - i, q + i / 3);
      limit = q + 60;
      while (!(m_axis_rec_tvalid_o && beats_left > 0 && beats_left < 7) && q < limit) begin
        @(negedge clk_i);
      end
      if (q >= limit) fail("no record reached its tower beats");
      repeat (rnd(3)) @(negedge clk_i);
      start_reset(rnd_range(1, 3));
      while (rst_ni) @(negedge clk_i);
      links_enabled = 1'b0;
      req_queue.delete();
      rec_ready_pct = 100;
      void'(apb_read(REG_RECORDS_OK));
      wait_crossing(0);
      links_on();
      void'(apb_write(REG_IRQ_ENABLE, 32'hFF));
      program_thresholds(1'b0);
      apb_idle();
      swap_soon();
    end
    wait_crossing(INIT_XINGS + 10);
    for (int i = 0; i < 4; i++) request_crossing(q - 6 - i, q + i);
    drain_records();
    snapshot_and_read();
    end_test();
  endtask
