  // RATE WINDOW ENDS
  // Channel 0 carries bits 11:8 at one and bits 15:12 at zero in every crossing, and classes 0
  // to 4 each read one of them. Bit 0 of channel 1 is held at zero through the first window
  // only. The last channel carries no frame, so its bits count its NOFIRE word exactly, and it
  // shares no mask word with channels 0 and 1.
  localparam longint RATE_WINDOW = 65536;
  localparam int     WINDOW_CLASSES = 5;
  localparam int     WINDOW_LAST_CHANNEL = N_CHANNELS - 1;
  localparam logic [15:0] WINDOW_NOFIRE_OLD = 16'h00FF;
  localparam logic [15:0] WINDOW_NOFIRE_NEW = 16'h0F0F;
  localparam int     WINDOW_HOT_THRESHOLD = 65534;
  localparam longint WINDOW_CHECK_SPAN = 400;  // crossings of class checks after the second end

  int window_fired[2][WINDOW_CLASSES];  // per class, before and after the second end

  function automatic longint window_last(int k);
    return longint'(INIT_XINGS) + RATE_WINDOW * longint'(k + 1) - 1;
  endfunction

  // Class k < 4 matches pattern k in bits 3:0 with bit 12+k low, and class 4 pattern 4 with
  // bit 8 high.
  task automatic window_classes();
    logic [255:0] mask;
    logic [255:0] value;
    for (int k = 0; k < WINDOW_CLASSES; k++) begin
      mask = '0;
      value = '0;
      mask[3:0] = 4'hF;
      value[3:0] = 4'(k);
      if (k < 4) begin
        mask[12+k] = 1'b1;
      end else begin
        mask[8] = 1'b1;
        value[8] = 1'b1;
      end
      write_class(k, mask, value, '0, 1'b1);
      write_action(k, CMD_INITIATE, k + 1, 32'hFFFF_FFFF);
      write_factor(k, 1);
    end
  endtask

  // 16-bit field of a channel in a page-1 flag or mask vector
  task automatic window_field(input int unsigned base, input int channel,
                              output logic [15:0] field);
    logic [31:0] data;
    apb_read(base + 4 * (channel / 2), data);
    field = data[16*(channel%2)+:16];
  endtask

  task automatic window_expect_field(input int unsigned base, input string name, input int channel,
                                     input logic [15:0] expected, input string what);
    logic [15:0] field;
    window_field(base, channel, field);
    if (field != expected) begin
      fail($sformatf("%s: %s of channel %0d reads %04h, expected %04h", what, name, channel, field,
                     expected));
    end
  endtask

  task automatic window_counters(output longint hot[N_CHANNELS], output longint stuck[N_CHANNELS]);
    logic [31:0] data;
    snapshot_now();
    for (int c = 0; c < N_CHANNELS; c++) begin
      apb_read(REG_HOT_EVENTS + 4 * c, data);
      hot[c] = longint'(data);
      apb_read(REG_STUCK_EVENTS + 4 * c, data);
      stuck[c] = longint'(data);
    end
  endtask

  function automatic void window_expect_step(input string name, input int channel,
                                             input longint old_count, input longint new_count,
                                             input longint delta, input string what);
    if (new_count - old_count != delta) begin
      fail($sformatf("%s: %s[%0d] stepped by %0d, expected %0d", what, name, channel,
                     new_count - old_count, delta));
    end
  endfunction

  // Completion of the latest access, which must lie in crossings first to last and phases
  // phase_min to phase_max.
  function automatic void window_expect_done(input string what, input longint first,
                                             input longint last, input int phase_min,
                                             input int phase_max);
    apb_done_t done;
    done = apb_log[$];
    $display("[%0t] %s: completed in crossing %0d phase %0d", $time, what, done.crossing,
             done.phase);
    if (done.crossing < first || done.crossing > last || done.phase < phase_min ||
        done.phase > phase_max) begin
      fail($sformatf("%s completed in crossing %0d phase %0d, outside crossings %0d to %0d, phases %0d to %0d",
                     what, done.crossing, done.phase, first, last, phase_min, phase_max));
    end
  endfunction

  task automatic window_wait(input longint crossing, input int at_phase);
    while (!(locked && (q > crossing || q == crossing && phase >= at_phase))) @(negedge clk_i);
  endtask

  // Clears bit b of a channel's automatic mask, with the write queued in the given crossing and
  // phase. The driver sets it up in the next cycle.
  task automatic window_clear(input int channel, input int b, input longint crossing,
                              input int at_phase);
    window_wait(crossing, at_phase);
    apb_write(REG_AUTO_MASK + 4 * (channel / 2), 32'h1 << (16 * (channel % 2) + b));
  endtask

  function automatic void window_count_fires(input longint first, input longint last,
                                             input int span);
    for (longint m = first; m <= last; m++) begin
      logic [63:0] word;
      int          daq;
      if (!slot_log.exists(m + 4)) continue;
      word = slot_log[m+4];
      daq = int'(word[59:56]);
      if (word[63:60] == CMD_INITIATE && daq >= 1 && daq <= WINDOW_CLASSES) begin
        window_fired[span][daq-1]++;
      end
    end
  endfunction

  task automatic test_rate_windows();
    localparam logic [31:0] RATE_BITS = (32'h1 << IRQ_HOT) | (32'h1 << IRQ_STUCK);
    longint      first_end;
    longint      second_end;
    longint      hot_before[N_CHANNELS];
    longint      stuck_before[N_CHANNELS];
    longint      hot_after[N_CHANNELS];
    longint      stuck_after[N_CHANNELS];
    logic [31:0] data;
    int          last;
    int          gap_saved;
    int          groups[$];
    last = WINDOW_LAST_CHANNEL;
    first_end = window_last(0);
    second_end = window_last(1);
    watchdog_cycles = 9 * (second_end + 5000);
    wait_lock();
    links_clean();
    link_on[last] = 1'b0;
    link_force_one[0] = 16'h0F00;
    link_force_zero[0] = 16'hF000;
    link_force_zero[1] = 16'h0001;
    window_classes();

    // HOT_THRESHOLD keeps its reset value through the first window
    apb_read(REG_HOT_THRESHOLD, data);
    if (data != 32'h1_0000) fail($sformatf("HOT_THRESHOLD reads %08h after reset", data));
    apb_write(REG_LINK_CTRL, 3);
    apb_write(REG_NOFIRE + 4 * last, 32'(WINDOW_NOFIRE_OLD));
    arm_swap_at_start();
    streams_random();
    apb_log_on = 1'b1;
    run_crossings(8);
    apb_write(REG_IRQ_STATUS, RATE_BITS);
    apb_write(REG_IRQ_ENABLE, RATE_BITS);
    window_counters(hot_before, stuck_before);

    // FIRST WINDOW END, THRESHOLD 0x10000 AND BOTH MASK ENABLES
    // Bits at one in all 65,536 crossings are stuck at one and must not be hot, so only the bits
    // stuck at zero are masked. The clear of bit 0 of channel 1 completes in phase 4 of the end
    // crossing, the latest phase we have seen a page-1 write complete in. Mask word 0 is read
    // only after the flags of the second window end, so a wrong result of this clear cannot end
    // the run before them.
    wait_until_crossing(first_end - 30);
    irq_expect('0, IRQ_ALL & ~RATE_BITS, "before the first window end");
    gap_saved = apb_gap_pct;
    apb_gap_pct = 0;
    window_clear(1, 0, first_end - 1, 7);
    window_expect_done("clear of bit 0 of channel 1", first_end, first_end, 4, 4);
    apb_gap_pct = gap_saved;
    link_force_zero[1] = '0;
    wait_until_crossing(first_end + 2);
    for (int w = 0; w < (WORD_BITS + 31) / 32; w++) begin
      apb_read(REG_HOT + 4 * w, data);
      if (data != 0) fail($sformatf("HOT[%0d] %08h at threshold 0x10000", w, data));
    end
    for (int c = 2; c < N_CHANNELS; c++) begin
      window_expect_field(REG_AUTO_MASK, "AUTO_MASK", c, c == last ? ~WINDOW_NOFIRE_OLD : 16'h0000,
                          "first window end");
    end
    window_expect_field(REG_STUCK1, "STUCK1", last, WINDOW_NOFIRE_OLD, "first window end");
    window_expect_field(REG_STUCK0, "STUCK0", last, ~WINDOW_NOFIRE_OLD, "first window end");
    window_expect_field(REG_STUCK1, "STUCK1", 0, 16'h0F00, "first window end");
    window_expect_field(REG_STUCK0, "STUCK0", 0, 16'hF000, "first window end");
    window_field(REG_STUCK0, 1, data[15:0]);
    if (!data[0]) begin
      fail($sformatf("first window end: STUCK0 of channel 1 reads %04h, bit 0 clear", data[15:0]));
    end
    window_counters(hot_after, stuck_after);
    window_expect_step("HOT_EVENTS", 0, hot_before[0], hot_after[0], 0, "first window end");
    window_expect_step("HOT_EVENTS", last, hot_before[last], hot_after[last], 0,
                       "first window end");
    window_expect_step("STUCK_EVENTS", 0, stuck_before[0], stuck_after[0], 8, "first window end");
    window_expect_step("STUCK_EVENTS", last, stuck_before[last], stuck_after[last], 16,
                       "first window end");
    irq_expect(32'h1 << IRQ_STUCK, IRQ_ALL & ~RATE_BITS, "first window end");
    apb_write(REG_IRQ_STATUS, RATE_BITS);
    hot_before = hot_after;
    stuck_before = stuck_after;

    // masks of channel 0 and of the last channel cleared for the second window
    apb_write(REG_AUTO_MASK, 32'h0000_FFFF);
    apb_write(REG_AUTO_MASK + 4 * (last / 2), 32'hFFFF << (16 * (last % 2)));
    window_expect_field(REG_AUTO_MASK, "AUTO_MASK", last, 16'h0000, "after its clear");

    // SWAP AT THE LAST CROSSING OF THE SECOND WINDOW
    // Against the old NOFIRE word the new one leaves bits 7:4 of the last channel at 65,535,
    // one over the threshold, and bits 11:8 at one. A swap a crossing early or late changes
    // both counts, and a late one also leaves the threshold at 0x10000 and LINK_CTRL at 3.
    wait_until_crossing(second_end - 200);
    apb_write(REG_HOT_THRESHOLD, WINDOW_HOT_THRESHOLD);
    window_expect_done("HOT_THRESHOLD write", first_end + 1, second_end - 1, 0, PHASES - 1);
    apb_write(REG_LINK_CTRL, 2);
    window_expect_done("LINK_CTRL write", first_end + 1, second_end - 1, 0, PHASES - 1);
    apb_write(REG_NOFIRE + 4 * last, 32'(WINDOW_NOFIRE_NEW));
    window_expect_done("NOFIRE write", first_end + 1, second_end - 1, 0, PHASES - 1);
    request_at(REG_SWAP_AT, second_end);
    window_expect_done("SWAP_AT write", first_end + 1, second_end - 1, 0, PHASES - 1);
    irq_expect('0, IRQ_ALL & ~RATE_BITS, "before the second window end");

    // AUTO_MASK CLEARS AROUND THE SECOND WINDOW END
    // Bits 15:12 of channel 0 are flagged stuck at zero again and masked by STUCK0_MASK_EN.
    // Bit 12 is cleared in the crossing before the end and stays masked. Bit 13 is cleared in
    // phase 1 of the end crossing, the earliest phase seen for a page-1 write, and bit 14 in the
    // crossing after, and both must come out clear. Every partition is held busy until mask
    // word 0 has been read, so no slot depends on these masks before the other flags of the
    // end are checked.
    wait_until_crossing(second_end - 30);
    busy_force = '1;
    gap_saved = apb_gap_pct;
    apb_gap_pct = 0;
    window_clear(0, 12, second_end - 2, 4);
    window_expect_done("clear of bit 12", second_end - 1, second_end - 1, 1, 1);
    window_clear(0, 13, second_end - 1, 4);
    window_expect_done("clear of bit 13", second_end, second_end, 1, 1);
    window_clear(0, 14, second_end, 4);
    window_expect_done("clear of bit 14", second_end + 1, second_end + 1, 1, 1);
    apb_gap_pct = gap_saved;

    // SECOND WINDOW END, THRESHOLD 65534 AND STUCK0_MASK_EN ALONE
    wait_until_crossing(second_end + 2);
    window_expect_field(REG_HOT, "HOT", last, 16'h00FF, "second window end");
    window_expect_field(REG_STUCK1, "STUCK1", last, 16'h000F, "second window end");
    window_expect_field(REG_STUCK0, "STUCK0", last, 16'hF000, "second window end");
    window_expect_field(REG_AUTO_MASK, "AUTO_MASK", last, 16'hF000, "second window end");
    window_expect_field(REG_HOT, "HOT", 0, 16'h0F00, "second window end");
    window_counters(hot_after, stuck_after);
    window_expect_step("HOT_EVENTS", 0, hot_before[0], hot_after[0], 4, "second window end");
    window_expect_step("HOT_EVENTS", last, hot_before[last], hot_after[last], 8,
                       "second window end");
    window_expect_step("STUCK_EVENTS", 0, stuck_before[0], stuck_after[0], 0, "second window end");
    window_expect_step("STUCK_EVENTS", last, stuck_before[last], stuck_after[last], 0,
                       "second window end");
    irq_expect(32'h1 << IRQ_HOT, IRQ_ALL & ~RATE_BITS, "second window end");

    // clears at both window ends
    window_expect_field(REG_AUTO_MASK, "AUTO_MASK", 0, 16'h9000, "second window end");
    window_expect_field(REG_AUTO_MASK, "AUTO_MASK", 1, 16'h0000, "clear in the first end crossing");
    busy_force = '0;

    // CLASSES UNDER THE NEW MASKS
    // Masks set at the end apply from its next crossing, so classes 0 and 3 never fire again.
    wait_until_crossing(second_end + WINDOW_CHECK_SPAN + 8);
    window_count_fires(first_end + 1, second_end, 0);
    window_count_fires(second_end + 1, second_end + WINDOW_CHECK_SPAN, 1);
    for (int k = 0; k < WINDOW_CLASSES; k++) begin
      bit masked;
      masked = k == 0 || k == 3;
      $display("FIGURE rate_windows: class %0d fired %0d times in the second window and %0d times in the %0d crossings after its end (%0s)",
               k, window_fired[0][k], window_fired[1][k], WINDOW_CHECK_SPAN,
               masked ? "masked" : "not masked");
      if (window_fired[0][k] == 0) fail($sformatf("class %0d never fired in the second window", k));
      if (masked && window_fired[1][k] != 0) begin
        fail($sformatf("class %0d fired %0d times after the second window end with its bit masked",
                       k, window_fired[1][k]));
      end
      if (!masked && window_fired[1][k] == 0) begin
        fail($sformatf("class %0d never fired after the second window end with its bit not masked",
                       k));
      end
    end
    groups = '{1, 2, 15};
    require_shadow_groups(groups);
    drain_and_finish(0);
  endtask

  initial begin
    #1;
    if (test_name == "rate_windows") begin
      test_started = 1'b1;
      test_rate_windows();
      finish_requested = 1'b1;
    end
  end
