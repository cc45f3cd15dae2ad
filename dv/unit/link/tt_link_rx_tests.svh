  // DUT WORDS KEPT FOR DIRECTED CHECKS
  bit          capture;
  tt_aligned_t dut_aligned[int unsigned];

  always @(posedge clk) begin
    if (rst_n && capture && cur_valid && cur_phase == 0 && cur_q > 0) dut_aligned[cur_q-1] = aligned_o;
  end

  function automatic tt_aligned_t seen(int unsigned m);
    if (!dut_aligned.exists(m)) begin
      fail($sformatf("no captured word of crossing %0d", m));
      return '0;
    end
    return dut_aligned[m];
  endfunction

  task automatic start_sources(int unsigned first_lead);
    wait_xing(RUN_XING - 40);
    all_sources(1, first_lead);
  endtask

  task automatic expect_counters(bit [15:0] base, int unsigned want[NCH], string what);
    bit [31:0] value;
    for (int c = 0; c < NCH; c++) begin
      read_value(base + 16'(4 * c), value);
      expect_eq(value, want[c], $sformatf("%s[%0d]", what, c));
    end
  endtask

  function automatic tt_cfg_link_t random_nofire(tt_cfg_link_t cfg);
    for (int c = 0; c < MAX_CHANNELS; c++) cfg.nofire[c] = 16'($urandom);
    return cfg;
  endfunction

  // RANDOM TRAFFIC, CALLED AT THE START OF EVERY CROSSING
  function automatic void random_crossing();
    int unsigned q = cur_q;
    if (q < RUN_XING - 40) return;

    if (chance(5)) begin
      bit [31:0] data = $urandom;
      if (chance(30)) data = 32'h1 << rand_below(32);
      if (chance(20)) data = '0;
      void'(bus_post(KIND_CHECKED, 1, ADDR_SW_MASK + 16'(4 * rand_below(8)), data));
    end
    if (chance(1)) void'(bus_post(KIND_CHECKED, 1, ADDR_AUTO_MASK + 16'(4 * rand_below(8)), $urandom));
    if (chance(4)) void'(bus_post(KIND_CHECKED, 0, ADDR_SW_MASK + 16'(4 * rand_below(8)), '0));

    // Configuration swaps, one at a time
    if (q > last_swap_q + 8 && chance(2)) begin
      tt_cfg_link_t cfg = random_nofire(cfg_i);
      int unsigned s = q + 1 + rand_below(3);
      if (chance(30)) begin
        bit [11:0] new_latency = 12'(2 + rand_below(8));
        int        delta = int'(new_latency) - int'(cfg.align_latency);
        cfg.align_latency = new_latency;
        latency_changes[s] = new_latency;
        for (int c = 0; c < NCH; c++) begin
          int next_lead = lead[c] + delta;
          if (next_lead < 1) next_lead = 1;
          if (next_lead > DEPTH) next_lead = DEPTH;
          source_event(s, c, EVENT_LEAD, next_lead);
        end
      end
      swap_config(cfg, s);
      last_swap_q = s;
    end

    // Crossing-ID loads, followed by the links
    if (q > RUN_XING && chance(1)) xid_loads[q+2] = 12'($urandom);

    // Channels that stop for a while
    if (chance(2)) begin
      int unsigned c = rand_below(NCH);
      source_event(q + 1, c, EVENT_OFF);
      source_event(q + 2 + rand_below(6), c, EVENT_ON);
    end

    // Snapshots and counter reads
    if (q >= next_snap_q && bus_q.size() == 0) begin
      snap_marks[q+2] = 1;
      counter_reads_at[q+4] = 1;
      next_snap_q = q + 100 + rand_below(200);
    end
    if (counter_reads_at.exists(q)) begin
      post_counter_reads();
      counter_reads_at.delete(q);
    end
  endfunction

  // WINDOW, DUPLICATE FRAMES AND OFFSET CHANGES
  task automatic test_window();
    int unsigned t0 = RUN_XING + 20;
    int unsigned slips_want[NCH];
    int unsigned missing_want[NCH];
    max_cycles = longint'(RUN_XING + 800) * PHASES;
    foreach (slips_want[c]) begin
      slips_want[c] = 0;
      missing_want[c] = 0;
    end
    boot();
    start_sources(2);

    for (int i = 0; i < 6; i++) begin
      int unsigned t = t0 + 14 * i;
      int unsigned c = i % NCH;
      case (i)
        0: begin
          // One crossing later, then back
          source_event(t, c, EVENT_SKIP);
          source_event(t + 1, c, EVENT_LEAD, 1);
          source_event(t + 6, c, EVENT_EXTRA, 2);
          source_event(t + 7, c, EVENT_LEAD, 2);
          slips_want[c] += 2;
        end
        1: begin
          // One crossing earlier, then back
          source_event(t, c, EVENT_EXTRA, 3);
          source_event(t + 1, c, EVENT_LEAD, 3);
          source_event(t + 6, c, EVENT_SKIP);
          source_event(t + 7, c, EVENT_LEAD, 2);
          slips_want[c] += 2;
        end
        2: begin
          source_event(t, c, EVENT_DUP);
          slips_want[c] += 1;
        end
        3: begin
          // Too early for the window, the next regular frame restores the offset
          source_event(t, c, EVENT_EXTRA, DEPTH + 1);
          slips_want[c] += 2;
        end
        4: begin
          // The ID being read in this crossing is already outside
          source_event(t, c, EVENT_EXTRA, 0);
          slips_want[c] += 2;
        end
        default: begin
          source_event(t, c, EVENT_LEAD, DEPTH + 1);
          source_event(t + 3, c, EVENT_LEAD, 2);
          slips_want[c] += 4;
          missing_want[c] += 3;
        end
      endcase
    end
    wait_xing(t0 + 14 * 6 + 10);
    snapshot_check();
    expect_counters(ADDR_SLIPS, slips_want, "SLIPS");
    expect_counters(ADDR_MISSING, missing_want, "MISSING");

    // A jump to the far edge of the window and back, checked against the reference only
    source_event(cur_q + 2, 0, EVENT_LEAD, DEPTH);
    source_event(cur_q + 8, 0, EVENT_LEAD, 2);
    wait_xing(cur_q + 20);
    snapshot_check();
  endtask

  // EVERY 1-, 2- AND 3-BIT ERROR
  task automatic test_crc();
    bit [31:0] value;
    longint    total;
    for (int i = 0; i < 44; i++) begin
      bad_patterns.push_back(44'd1 << i);
      for (int j = i + 1; j < 44; j++) begin
        bad_patterns.push_back((44'd1 << i) | (44'd1 << j));
        for (int k = j + 1; k < 44; k++) bad_patterns.push_back((44'd1 << i) | (44'd1 << j) | (44'd1 << k));
      end
    end
    expect_eq(bad_patterns.size(), 14234, "error patterns");
    max_cycles = longint'(RUN_XING + 600 + 14234 / (NCH * 7)) * PHASES;
    boot();
    even_only = 1;
    start_sources(DEPTH);
    wait_xing(RUN_XING + 1);
    extra_bad = 8;
    while (bad_patterns.size() > 0) @(posedge clk);
    extra_bad = 0;
    wait_xing(cur_q + DEPTH + 4);
    snapshot_check();
    total = 0;
    for (int c = 0; c < NCH; c++) begin
      read_value(ADDR_CRC_ERRORS + 16'(4 * c), value);
      total += value;
      read_value(ADDR_SLIPS + 16'(4 * c), value);
      expect_eq(value, 0, $sformatf("SLIPS[%0d]", c));
    end
    expect_eq(bad_sent, 14234, "bad frames sent");
    expect_eq(total, 14234, "CRC errors counted");
    expect_eq(odd_valid_reads, 0, "valid channels read for IDs that only had bad frames");
  endtask

  // MISSING FRAMES AND THE NO-FIRE WORD
  task automatic test_missing();
    tt_cfg_link_t cfg;
    int unsigned  want[NCH];
    int unsigned  t0 = RUN_XING + 20;
    int unsigned  t1;
    bit    [15:0] old_nofire;
    bit    [15:0] new_nofire;
    max_cycles = longint'(RUN_XING + 800) * PHASES;
    boot();
    capture = 1;
    wait_xing(800);
    cfg = random_nofire(reset_config());
    swap_config(cfg, 805);
    start_sources(2);

    for (int c = 0; c < NCH; c++) begin
      want[c] = 1 + c;
      source_event(t0 + 5 * c, c, EVENT_OFF);
      source_event(t0 + 5 * c + want[c], c, EVENT_ON);
    end
    wait_xing(t0 + 5 * NCH + 25);
    for (int c = 0; c < NCH; c++) begin
      int unsigned first = t0 + 5 * c + 2;
      for (int m = first; m < first + want[c]; m++) begin
        tt_aligned_t word = seen(m);
        if (word.chan_valid[c]) fail($sformatf("channel %0d valid in crossing %0d without a frame", c, m));
        expect_eq(word.word[16*c+:16], cfg.nofire[c], $sformatf("no-fire word of channel %0d", c));
      end
      if (!seen(first + want[c]).chan_valid[c]) fail($sformatf("channel %0d not valid again", c));
    end
    snapshot_check();
    expect_counters(ADDR_MISSING, want, "MISSING");

    // A new no-fire word written early applies from its swap crossing
    t1 = cur_q + 2;
    old_nofire = cfg.nofire[0];
    cfg.nofire[0] = ~old_nofire;
    new_nofire = cfg.nofire[0];
    cfg_i = cfg;
    swap_marks[t1+6] = 1;
    source_event(t1 + 2, 0, EVENT_OFF);
    source_event(t1 + 10, 0, EVENT_ON);
    wait_xing(t1 + 16);
    for (int m = t1 + 4; m < t1 + 12; m++) begin
      expect_eq(seen(m).word[15:0], (m < t1 + 6) ? old_nofire : new_nofire,
                $sformatf("no-fire word of crossing %0d", m));
    end
    snapshot_check();
  endtask

  // FLUSH WHEN THE ALIGNED ID JUMPS
  task automatic test_flush();
    int unsigned  j1 = RUN_XING + 20;
    int unsigned  j2 = j1 + 30;
    int unsigned  j3 = j2 + 30;
    int unsigned  want[NCH];
    int unsigned  zero[NCH];
    tt_cfg_link_t cfg;
    max_cycles = longint'(RUN_XING + 600) * PHASES;
    boot();
    capture = 1;
    start_sources(2);

    // Crossing-ID load that puts old frames under the new IDs' slots
    xid_loads[j1] = 12'(j1 + DEPTH);

    // Alignment latency 4 to 6 and back; the links keep their delay to the local ID
    cfg = reset_config();
    cfg.align_latency = 6;
    wait_xing(j2 - 6);
    swap_config(cfg, j2);
    latency_changes[j2] = 6;
    for (int c = 0; c < NCH; c++) source_event(j2, c, EVENT_LEAD, 4);
    wait_xing(j3 - 6);
    cfg.align_latency = 4;
    swap_config(cfg, j3);
    latency_changes[j3] = 4;
    for (int c = 0; c < NCH; c++) source_event(j3, c, EVENT_LEAD, 2);
    wait_xing(j3 + 20);

    for (int m = j1 - 3; m < j3 + 10; m++) begin
      bit flushed = (m >= j1 && m < j1 + 2) || (m >= j2 && m < j2 + 4) || (m >= j3 && m < j3 + 2);
      tt_aligned_t word = seen(m);
      if (flushed && word.chan_valid != 0) fail($sformatf("frame before the jump read as valid in crossing %0d", m));
      if (!flushed && word.chan_valid != {NCH{1'b1}}) fail($sformatf("channels missing in crossing %0d", m));
    end
    foreach (want[c]) begin
      want[c] = 8;
      zero[c] = 0;
    end
    snapshot_check();
    expect_counters(ADDR_MISSING, want, "MISSING");
    expect_counters(ADDR_SLIPS, zero, "SLIPS");
  endtask

  // ALIGNMENT LATENCY AND CROSSING-ID LOAD THAT KEEP THE ALIGNED ID CONTINUOUS
  task automatic test_offset();
    int unsigned  j1 = RUN_XING + 20;
    int unsigned  j2 = j1 + 30;
    int unsigned  want_slips[NCH];
    int unsigned  want_missing[NCH];
    tt_cfg_link_t cfg;
    max_cycles = longint'(RUN_XING + 600) * PHASES;
    boot();
    capture = 1;
    start_sources(2);

    // Latency 4 to 5 with the local ID two ahead: the links keep their delay to the local ID,
    // so one ID is never sent and no offset changes
    cfg = reset_config();
    cfg.align_latency = 5;
    wait_xing(j1 - 6);
    swap_config(cfg, j1);
    latency_changes[j1] = 5;
    xid_loads[j1] = 12'(j1 + 1);
    for (int c = 0; c < NCH; c++) source_event(j1, c, EVENT_LEAD, 3);

    // Back to 4 with the local ID repeated: one ID arrives twice
    wait_xing(j2 - 6);
    cfg.align_latency = 4;
    swap_config(cfg, j2);
    latency_changes[j2] = 4;
    xid_loads[j2] = 12'(j2);
    for (int c = 0; c < NCH; c++) source_event(j2, c, EVENT_LEAD, 2);
    wait_xing(j2 + 20);

    for (int m = j1 - 3; m < j2 + 10; m++) begin
      if (seen(m).marker.xid_jump) fail($sformatf("aligned ID not continuous in crossing %0d", m));
    end
    foreach (want_slips[c]) begin
      want_slips[c] = 1;
      want_missing[c] = 1;
    end
    snapshot_check();
    expect_counters(ADDR_SLIPS, want_slips, "SLIPS");
    expect_counters(ADDR_MISSING, want_missing, "MISSING");
  endtask

  // SOFTWARE MASKS AND THE MASKED-BIT VECTOR
  task automatic test_mask();
    bit [31:0]   value;
    bit          err;
    int          id;
    int unsigned done_q;
    max_cycles = longint'(RUN_XING + 800) * PHASES;
    boot();
    capture = 1;
    wait_xing(800);
    swap_config(random_nofire(reset_config()), 805);
    start_sources(2);
    wait_xing(RUN_XING + 2);

    // Mask change at a known crossing
    bus_write(ADDR_SW_MASK, 32'h0, err);
    wait_xing(cur_q + 3);
    id = bus_post(KIND_CHECKED, 1, ADDR_SW_MASK, 32'hFFFF_FFFF);
    bus_wait(id, value, err);
    done_q = cur_q;
    wait_xing(done_q + 3);
    expect_eq(seen(done_q).masked[31:0], 0, "masked bits in the crossing of the write");
    expect_eq(seen(done_q + 1).masked[31:0], 32'hFFFF_FFFF, "masked bits in the next crossing");
    expect_eq(seen(done_q + 1).word[31:0], 0, "masked word bits");
    bus_write(ADDR_SW_MASK, 32'h0, err);

    // Random masks at random phases, with channels stopping
    for (int k = 0; k < 250; k++) begin
      if (chance(40)) begin
        bit [31:0] data = $urandom;
        if (chance(30)) data = 32'h1 << rand_below(32);
        void'(bus_post(KIND_CHECKED, 1, ADDR_SW_MASK + 16'(4 * rand_below(8)), data));
      end
      if (chance(10)) void'(bus_post(KIND_CHECKED, 0, ADDR_SW_MASK + 16'(4 * rand_below(8)), '0));
      if (chance(5)) void'(bus_post(KIND_CHECKED, 1, ADDR_AUTO_MASK + 16'(4 * rand_below(8)), $urandom));
      if (chance(3)) begin
        int unsigned c = rand_below(NCH);
        source_event(cur_q + 1, c, EVENT_OFF);
        source_event(cur_q + 2 + rand_below(5), c, EVENT_ON);
      end
      wait_xing(cur_q + 1, rand_below(PHASES));
    end
    bus_idle();
    post_vector_reads();
    bus_idle();
  endtask

  // REGISTER MAP OF PAGE 1
  task automatic test_regs();
    bit [31:0] value;
    bit        err;
    bit [15:0] read_only[8];
    bit [15:0] unmapped[6];
    max_cycles = longint'(RUN_XING + 400) * PHASES;
    boot();
    wait_xing(20);
    post_vector_reads();
    post_counter_reads();
    bus_idle();
    for (int w = 0; w < 8; w++) void'(bus_post(KIND_CHECKED, 1, ADDR_SW_MASK + 16'(4 * w), $urandom));
    post_vector_reads();
    bus_idle();
    read_only = '{ADDR_HOT, ADDR_STUCK1 + 16'hC, ADDR_STUCK0 + 16'h1C, ADDR_CRC_ERRORS,
                  ADDR_SLIPS + 16'h14, ADDR_MISSING + 16'h3C, ADDR_HOT_EVENTS + 16'h8,
                  ADDR_STUCK_EVENTS + 16'h24};
    foreach (read_only[i]) begin
      bus_write(read_only[i], 32'hFFFF_FFFF, err);
      expect_eq(err, 1, $sformatf("err of a write to read-only 0x%04h", read_only[i]));
    end
    unmapped = '{16'h10A0, 16'h10FC, 16'h1240, 16'h1300, 16'h1800, 16'h1FFC};
    foreach (unmapped[i]) begin
      bus_read(unmapped[i], value, err);
      expect_eq(err, 1, $sformatf("err of a read of 0x%04h", unmapped[i]));
      bus_write(unmapped[i], 32'hFFFF_FFFF, err);
      expect_eq(err, 1, $sformatf("err of a write to 0x%04h", unmapped[i]));
    end
    post_vector_reads();
    post_counter_reads();
    bus_idle();
  endtask

  // COUNTERS AT SNAPSHOT BOUNDARIES WITH FAULTS IN EVERY CROSSING
  task automatic test_snapshot();
    max_cycles = longint'(RUN_XING + 1200) * PHASES;
    boot();
    start_sources(2);
    crc_percent = 40;
    dup_percent = 10;
    drop_percent = 10;
    move_percent = 5;
    far_percent = 5;
    wait_xing(RUN_XING + 5);
    for (int k = 0; k < 6; k++) begin
      wait_xing(cur_q + 10 + rand_below(40));
      snapshot_check();
    end
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset();
    bus_op_t op;
    bit [31:0] value;
    bit        err;
    int        id;
    max_cycles = longint'(2 * RUN_XING + 500) * PHASES;
    boot();
    start_sources(2);
    crc_percent = 10;
    dup_percent = 5;
    move_percent = 2;
    wait_xing(RUN_XING + 5);
    for (int w = 0; w < 8; w++) void'(bus_post(KIND_CHECKED, 1, ADDR_SW_MASK + 16'(4 * w), $urandom));
    snapshot_check();
    wait_xing(cur_q + 30, rand_below(PHASES));

    op = '{kind: KIND_CHECKED, write: 0, addr: ADDR_SW_MASK, wdata: '0, id: bus_next_id++};
    id = op.id;
    post_reset_ops.push_back(op);
    post_reset_ops.push_back('{kind: KIND_CHECKED, write: 0, addr: ADDR_CRC_ERRORS, wdata: '0,
                               id: bus_next_id++});
    reset_hold = 3;
    wait_cycles(2);
    bus_wait(id, value, err);
    expect_eq(err, 0, "err of a read in the first cycle after reset");
    bus_idle();
    wait_xing(RUN_XING + 60);
    snapshot_check();
    post_vector_reads();
    bus_idle();
  endtask

  // ONE FULL RATE WINDOW WITH HOT AND STUCK BITS
  task automatic test_rate_window();
    tt_cfg_link_t cfg;
    int unsigned  last = NCH - 1;
    int unsigned  window_end = RUN_XING + 65535;
    int unsigned  hot_want[NCH];
    int unsigned  stuck_want[NCH];
    bit    [31:0] value;
    bit           err;
    int           id;
    int unsigned  done_q;
    max_cycles = longint'(RUN_XING + 65536 + 800) * PHASES;
    boot();
    capture = 0;
    payload_mode = 1;
    for (int c = 0; c < NCH; c++) begin
      for (int b = 0; b < 16; b++) one_percent[c][b] = 50;
      hot_want[c] = 0;
      stuck_want[c] = 0;
    end
    one_percent[0][0] = 75;
    one_percent[0][1] = 100;
    one_percent[0][2] = 0;
    one_percent[1][15] = 100;
    hot_want[0] = 2;
    stuck_want[0] = 2;
    hot_want[1] = 1;
    stuck_want[1] = 1;
    hot_want[last] = 8;
    stuck_want[last] = 16;

    wait_xing(800);
    cfg = reset_config();
    cfg.hot_threshold = 40000;
    cfg.auto_mask_en = 1;
    cfg.stuck0_mask_en = 1;
    cfg.nofire[last] = 16'hA5A5;
    swap_config(cfg, 805);
    start_sources(2);
    source_on[last] = 0;

    wait_xing(window_end - 5);
    capture = 1;
    wait_xing(window_end + 4);
    if (model.window_ends != 1) fail("reference saw no window end");
    if (seen(window_end).masked != 0) fail("masked bits in the last crossing of the window");
    if (seen(window_end + 1).masked[2:0] != 3'b111) fail("hot and stuck bits of channel 0 not masked in the next window");
    post_vector_reads();
    bus_idle();

    // Software clears an automatic mask bit
    id = bus_post(KIND_CHECKED, 1, ADDR_AUTO_MASK, 32'h1);
    bus_wait(id, value, err);
    done_q = cur_q;
    wait_xing(done_q + 3);
    expect_eq(seen(done_q).masked[0], 1, "automatic mask bit in the crossing of the clear");
    expect_eq(seen(done_q + 1).masked[0], 0, "automatic mask bit after the clear");
    post_vector_reads();
    bus_idle();

    snapshot_check();
    expect_counters(ADDR_HOT_EVENTS, hot_want, "HOT_EVENTS");
    expect_counters(ADDR_STUCK_EVENTS, stuck_want, "STUCK_EVENTS");
    read_value(ADDR_HOT, value);
    expect_eq(value[2:0], 3'b011, "HOT[0] bits 2 to 0");
    read_value(ADDR_STUCK1, value);
    expect_eq(value[15:0], 16'h0002, "STUCK1[0] channel 0");
    read_value(ADDR_STUCK0, value);
    expect_eq(value[15:0], 16'h0004, "STUCK0[0] channel 0");
  endtask

  // LONG RANDOM RUN
  task automatic test_random();
    int unsigned length = 3000;
    max_cycles = longint'(RUN_XING + length + 600) * PHASES;
    boot();
    wait_xing(800);
    swap_config(random_nofire(reset_config()), 805);
    last_swap_q = 805;
    next_snap_q = RUN_XING + 50;
    start_sources(1 + rand_below(DEPTH));
    for (int c = 0; c < NCH; c++) lead[c] = 1 + rand_below(DEPTH);
    crc_percent = 5 + rand_below(20);
    dup_percent = rand_below(6);
    drop_percent = rand_below(6);
    move_percent = rand_below(4);
    far_percent = rand_below(4);
    random_traffic = 1;
    wait_xing(RUN_XING + length);
    random_traffic = 0;
    bus_idle();
    snapshot_check();
    post_vector_reads();
    bus_idle();
  endtask

  task automatic run_test(string name);
    capture = 0;
    case (name)
      "window": test_window();
      "crc": test_crc();
      "missing": test_missing();
      "flush": test_flush();
      "offset": test_offset();
      "mask": test_mask();
      "regs": test_regs();
      "snapshot": test_snapshot();
      "reset": test_reset();
      "rate_window": test_rate_window();
      "random": test_random();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
