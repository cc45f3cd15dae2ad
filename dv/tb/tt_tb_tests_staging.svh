  // ACTION-MASK STAGING
  logic [31:0] staging_mask = '0;
  logic [31:0] entry_mask[ACTION_ROWS];
  logic [7:0]  entry_command[ACTION_ROWS];
  int          staging_reads = 0;
  int          latch_reads = 0;

  // Reads that must be compared with the model and, where expected is given, with the
  // testbench's own value.
  task automatic compared_read(input int unsigned addr, input bit own, input logic [31:0] expected,
                               input string what, output logic [31:0] data);
    longint predicted;
    predicted = apb_reads_predicted;
    apb_read(addr, data);
    if (apb_reads_predicted != predicted + 1) begin
      fail($sformatf("%s: read of 0x%04h not compared with the model", what, addr));
    end
    if (own && data != expected) begin
      fail($sformatf("%s: 0x%04h reads %08h, expected %08h", what, addr, data, expected));
    end
  endtask

  // A new mask differs from the staging register and from every entry, so each case can tell
  // the entries apart.
  function automatic logic [31:0] fresh_mask();
    logic [31:0] mask;
    bit          used;
    do begin
      mask = rnd32();
      used = mask == staging_mask;
      foreach (entry_mask[e]) used |= mask == entry_mask[e];
    end while (used);
    return mask;
  endfunction

  task automatic mask_write(input int entry, input logic [31:0] mask);
    apb_write(REG_ACTION_MASK + 8 * entry, mask);
    staging_mask = mask;
  endtask

  task automatic command_write(input int entry, input logic [3:0] command, input logic [3:0] daq);
    bit legal;
    bit err;
    legal = command == CMD_IGNORE || command == CMD_INITIATE;
    apb_write_strobe(REG_ACTION_CMD + 8 * entry, {24'b0, daq, command}, 4'hF, err);
    if (err == legal) begin
      fail($sformatf("ACTION_CMD[%0d] = %0h%0h: pslverr %0d", entry, daq, command, err));
    end
    if (legal) begin
      entry_command[entry] = {daq, command};
      entry_mask[entry] = staging_mask;
    end
  endtask

  task automatic command_read(input int entry, input string what);
    logic [31:0] data;
    compared_read(REG_ACTION_CMD + 8 * entry, 1'b1, 32'(entry_command[entry]), what, data);
    staging_mask = entry_mask[entry];
    staging_reads++;
  endtask

  task automatic mask_read(input int entry, input string what);
    logic [31:0] data;
    compared_read(REG_ACTION_MASK + 8 * entry, 1'b1, staging_mask, what, data);
    staging_reads++;
  endtask

  task automatic staging_cases();
    int readback[$];

    // mask of one entry, command of another
    mask_write(1, fresh_mask());
    command_write(2, CMD_INITIATE, 4'd7);
    mask_read(40, "mask address of an unwritten entry after a mask write");
    command_read(1, "entry 1 after a command write of entry 2");
    mask_read(2, "mask address of entry 2 after the command read of entry 1");
    command_read(2, "entry 2 after the mask write of entry 1");
    mask_read(1, "mask address of entry 1 after the command read of entry 2");
    mask_write(MINBIAS_ENTRY, fresh_mask());
    command_write(63, CMD_IGNORE, 4'd5);
    command_read(63, "entry 63 after the mask write of entry 64");
    mask_read(64, "mask address of entry 64 after the command read of entry 63");

    // command read between the mask write and its command write
    mask_write(3, fresh_mask());
    command_read(0, "entry 0 between the mask and command writes of entry 3");
    command_write(3, CMD_INITIATE, 4'd9);
    command_read(3, "entry 3 after a command read of entry 0 between its writes");
    mask_read(3, "mask of entry 3 after a command read of entry 0 between its writes");
    mask_write(2, fresh_mask());
    command_read(2, "entry 2 between its own mask and command writes");
    command_write(2, CMD_INITIATE, 4'd6);
    command_read(2, "entry 2 after its own command read between its writes");
    mask_read(2, "mask of entry 2 after its own command read between its writes");

    // second mask write before the command write
    mask_write(1, fresh_mask());
    mask_write(17, fresh_mask());
    mask_read(1, "mask address of entry 1 after a mask write of entry 17");
    command_write(1, CMD_INITIATE, 4'd11);
    command_read(1, "entry 1 after two mask writes");
    mask_read(1, "mask of entry 1 after two mask writes");

    // a refused command write leaves the staging register
    mask_write(5, fresh_mask());
    command_write(5, CMD_ABORT, 4'd1);
    mask_read(5, "mask address of entry 5 after a refused command write");
    command_write(5, CMD_IGNORE, 4'd2);
    command_read(5, "entry 5 after a refused and a taken command write");
    mask_read(5, "mask of entry 5 after a refused and a taken command write");

    readback = '{0, 1, 2, 3, 5, 17, 40, 63, 64};
    foreach (readback[i]) begin
      command_read(readback[i], "entry read back");
      mask_read(readback[i], "entry mask read back");
    end
  endtask

  // The slot of a class carries the entry's DAQ command and mask, no partition being busy.
  task automatic staging_slots();
    logic [63:0] word;
    int          classes[$];
    classes = '{0, 1, 2, 3};
    foreach (classes[i]) begin
      int k;
      k = classes[i];
      single_initiate(k, word);
      if (word[59:56] != entry_command[k][7:4] || word[55:24] != entry_mask[k]) begin
        fail($sformatf("class %0d issued DAQ command %0h and mask %08h, entry %0d holds %0h and %08h", k,
                       word[59:56], word[55:24], k, entry_command[k][7:4], entry_mask[k]));
      end
    end
  endtask

  // HIGH-WORD LATCH
  // Bin 5 passes 2^32 and bin 6 stays below it, so a high-word read after the low word of the
  // other bin shows which latch answered. Polarization 5 carries every crossing but every 1024th.
  localparam longint LATCH_CROSSINGS = 66000;

  function automatic logic [3:0] latch_pol(longint crossing);
    return crossing % 1024 == 0 ? 4'd6 : 4'd5;
  endfunction

  function automatic logic [15:0] latch_lumi(longint crossing);
    return 16'hFFFF ^ 16'(crossing % 7);
  endfunction

  task automatic latch_read(input int unsigned addr, input bit own, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    compared_read(addr, own, expected, what, data);
    latch_reads++;
  endtask

  task automatic latch_cases(input longint sums[16]);
    int unsigned bin5;
    int unsigned bin6;
    int unsigned bin7;
    int unsigned bin600;
    int unsigned bin601;
    logic [31:0] high5;
    logic [31:0] high6;
    bin5 = REG_LUMI_BIN + 8 * 5;
    bin6 = REG_LUMI_BIN + 8 * 6;
    bin7 = REG_LUMI_BIN + 8 * 7;
    bin600 = REG_LUMI_BIN + 8 * 600;
    bin601 = REG_LUMI_BIN + 8 * 601;
    high5 = 32'(sums[5] >> 32);
    high6 = 32'(sums[6] >> 32);
    if (high5 == 0 || high5 == high6) begin
      fail($sformatf("LUMI_BIN[5] %012h and LUMI_BIN[6] %012h do not tell the latches apart",
                     sums[5], sums[6]));
    end

    latch_read(bin5, 1'b1, 32'(sums[5]), "LUMI_BIN[5] low word");
    latch_read(bin5 + 4, 1'b1, high5, "LUMI_BIN[5] high word");
    latch_read(bin6, 1'b1, 32'(sums[6]), "LUMI_BIN[6] low word");
    latch_read(bin6 + 4, 1'b1, high6, "LUMI_BIN[6] high word");

    // high words of other bins of the page
    latch_read(bin5, 1'b1, 32'(sums[5]), "LUMI_BIN[5] low word");
    latch_read(bin6 + 4, 1'b1, high5, "LUMI_BIN[6] high word after the low word of LUMI_BIN[5]");
    latch_read(bin7 + 4, 1'b1, high5, "LUMI_BIN[7] high word, second read of the latch");
    latch_read(bin6, 1'b1, 32'(sums[6]), "LUMI_BIN[6] low word");
    latch_read(bin5 + 4, 1'b1, high6, "LUMI_BIN[5] high word after the low word of LUMI_BIN[6]");

    // bins 600 and 601 are on the next page, INPUT_COUNT on page 7
    latch_read(bin5, 1'b1, 32'(sums[5]), "LUMI_BIN[5] low word");
    latch_read(bin600, 1'b1, 0, "LUMI_BIN[600] low word");
    latch_read(bin6 + 4, 1'b1, high5, "LUMI_BIN[6] high word after a low-word read on the next page");
    latch_read(bin5, 1'b1, 32'(sums[5]), "LUMI_BIN[5] low word");
    latch_read(bin601 + 4, 1'b1, 0, "LUMI_BIN[601] high word after a low-word read on the previous page");
    latch_read(REG_INPUT_COUNT, 1'b0, 0, "INPUT_COUNT[0] low word");
    latch_read(bin5, 1'b1, 32'(sums[5]), "LUMI_BIN[5] low word");
    latch_read(REG_INPUT_COUNT + 8 + 4, 1'b1, 0, "INPUT_COUNT[1] high word after a low-word read of page 8");
  endtask

  task automatic test_staging_latch();
    logic [255:0] mask;
    logic [255:0] value;
    longint       first;
    longint       last;
    longint       sums[16];
    int           classes[$];
    watchdog_cycles = 2000000;
    wait_lock();
    links_quiet();
    rec_ready_pct = 100;
    foreach (entry_mask[e]) begin
      entry_mask[e] = '0;
      entry_command[e] = '0;
    end

    // classes 0 to 3 on demand, entries with masks of their own
    classes = '{0, 1, 2, 3};
    foreach (classes[i]) begin
      int k;
      k = classes[i];
      pattern_class(k % N_CHANNELS, 16'hFFFF, demand_payload(k), mask, value);
      write_class(k, mask, value, '0, 1'b1);
      write_factor(k, 1);
      mask_write(k, fresh_mask());
      command_write(k, CMD_INITIATE, 4'(k + 1));
    end
    arm_swap_at_start();

    // luminosity from the first swap on, every bin in group 0
    first = INIT_XINGS + 8;
    last = first + LATCH_CROSSINGS;
    for (longint c = first - 4; c <= last + 8; c++) begin
      lumi_item_t item;
      item.lumi = latch_lumi(c);
      item.pol = latch_pol(c);
      lumi_plan[c] = item;
    end
    request_at(REG_LUMI_SWAP_AT, first);
    if (q >= first - 1) fail($sformatf("luminosity swap for crossing %0d written too late", first));
    run_crossings(20);

    staging_cases();
    swap_now();
    staging_slots();
    foreach (classes[i]) begin
      command_read(classes[i], "entry read back after the swap");
      mask_read(classes[i], "entry mask read back after the swap");
    end
    $display("FIGURE staging_latch: %0d action-table reads compared, staging register %08h", staging_reads,
             staging_mask);

    wait_until_crossing(first + 1100);
    wait_status_clear(32'h1 << ST_LUMI_PENDING | 32'h1 << ST_LUMI_BUSY);
    request_at(REG_LUMI_SWAP_AT, last);
    wait_until_crossing(last + 4);

    // aligned crossings first to last-1, sampled in port crossings first+1 to last
    for (int b = 0; b < 16; b++) sums[b] = 0;
    for (longint c = first + 1; c <= last; c++) sums[latch_pol(c)] += longint'(latch_lumi(c));
    latch_cases(sums);
    $display("FIGURE staging_latch: LUMI_BIN[5] %012h and LUMI_BIN[6] %012h over crossings %0d to %0d, %0d latch reads compared",
             sums[5], sums[6], first, last - 1, latch_reads);
    drain_and_finish(0);
  endtask

  // DISPATCH
  initial begin
    #1;
    if (test_name == "staging_latch") begin
      test_started = 1'b1;
      test_staging_latch();
      finish_requested = 1'b1;
    end
  end
