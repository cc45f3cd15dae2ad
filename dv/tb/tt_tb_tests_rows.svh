  // CLASS ROWS NEVER WRITTEN SINCE RESET
  localparam int ROW_WORDS = 18;  // 8 mask, 8 value, idle, enable

  int          rows_count = N_CLASSES;  // a variable, so the row loops are not unrolled
  logic [31:0] rows_shadow[N_CLASSES][ROW_WORDS];  // expected ROW_READ result
  bit          rows_staged[N_CLASSES];  // shadow row written since reset
  bit          rows_live[N_CLASSES];  // a written row reached the active bank since reset
  int unsigned rows_registers[$];
  longint      rows_reads_checked = 0;
  longint      rows_blank_checked = 0;
  longint      rows_counts_checked = 0;
  longint      rows_slots_checked = 0;

  function automatic int unsigned rows_register(int i);
    if (i < 8) return REG_STAGE_MASK + 4 * i;
    if (i < 16) return REG_STAGE_VALUE + 4 * (i - 8);
    if (i == 16) return REG_STAGE_IDLE;
    return REG_STAGE_ENABLE;
  endfunction

  // bits of staging word i that exist in this build
  function automatic logic [31:0] rows_width(int i);
    int low;
    if (i == 17) return 32'h1;
    if (i == 16) return '1;
    low = 32 * (i % 8);
    if (WORD_BITS >= low + 32) return '1;
    if (WORD_BITS <= low) return '0;
    return (32'h1 << (WORD_BITS - low)) - 1;
  endfunction

  function automatic void rows_forget();
    for (int k = 0; k < N_CLASSES; k++) begin
      for (int i = 0; i < ROW_WORDS; i++) rows_shadow[k][i] = '0;
      rows_staged[k] = 1'b0;
      rows_live[k] = 1'b0;
    end
  endfunction

  task automatic rows_write(input int k, input logic [255:0] mask, input logic [255:0] value,
                            input logic [31:0] idle, input bit enable);
    forget_staging();
    write_class(k, mask, value, idle, enable);
    for (int w = 0; w < 8; w++) begin
      rows_shadow[k][w] = mask[32*w+:32] & rows_width(w);
      rows_shadow[k][w+8] = value[32*w+:32] & rows_width(w + 8);
    end
    rows_shadow[k][16] = idle;
    rows_shadow[k][17] = 32'(enable);
    rows_staged[k] = 1'b1;
  endtask

  task automatic rows_swap();
    swap_now();
    for (int k = 0; k < N_CLASSES; k++) rows_live[k] = rows_live[k] || rows_staged[k];
  endtask

  // The staging row is filled first, so that a ROW_READ which loads nothing is seen.
  task automatic rows_check(input int k, input string why);
    logic [31:0] data;
    bit          blank;
    foreach (rows_registers[i]) begin
      apb_write(rows_registers[i], 32'h5A3C_96E1 + 32'(i) * 32'h0101_0101);
    end
    apb_write(REG_ROW_READ, 32'(k));
    blank = !rows_staged[k];
    foreach (rows_registers[i]) begin
      apb_read(rows_registers[i], data);
      rows_reads_checked++;
      if (blank) rows_blank_checked++;
      if (data != rows_shadow[k][i]) begin
        fail($sformatf("%s: class %0d%s, staging 0x%04h reads %08h after ROW_READ, expected %08h",
                       why, k, blank ? " (never written)" : "", rows_registers[i], data,
                       rows_shadow[k][i]));
      end
    end
    forget_staging();
  endtask

  task automatic rows_sweep(input string why);
    for (int k = 0; k < rows_count; k++) rows_check(k, why);
  endtask

  // A blank class matches every running crossing and never fires, so INPUT_COUNT of a snapshot
  // at s is s - INIT_XINGS and RAW is zero.
  task automatic rows_counts(input string why, output logic [47:0] raw_first);
    logic [47:0] input_count;
    logic [47:0] raw;
    longint      at;
    at = q + 8;
    request_at(REG_SNAP_AT, at);
    wait_until_crossing(at + 4);
    wait_status_clear(32'h1 << ST_SNAP_PENDING | 32'h1 << ST_SNAP_BUSY);
    for (int k = 0; k < rows_count; k++) begin
      read_wide(REG_INPUT_COUNT + 8 * k, input_count);
      read_wide(REG_RAW + 8 * k, raw);
      if (k == 0) raw_first = raw;
      if (rows_live[k]) continue;
      rows_counts_checked++;
      if (input_count != 48'(at - INIT_XINGS) || raw != '0) begin
        fail($sformatf("%s: class %0d not written since reset has INPUT_COUNT %0d and RAW %0d in the snapshot at %0d, expected %0d and 0",
                       why, k, input_count, raw, at, at - INIT_XINGS));
      end
    end
  endtask

  task automatic rows_reset();
    wait_cycles(rnd(PHASES));
    $display("[%0t] block reset at phase %0d of crossing %0d", $time, phase, q);
    reset_hold = rnd_range(2, 6);
    while (rst_ni) @(negedge clk_i);
    while (!rst_ni) @(negedge clk_i);
    forget_staging();
    rows_forget();
    wait_lock();
  endtask

  task automatic test_blank_rows();
    logic [255:0] mask;
    logic [255:0] value;
    logic [47:0]  raw_first;
    int           half;
    watchdog_cycles = 1500000;
    half = N_CLASSES / 2;
    for (int i = 0; i < ROW_WORDS; i++) rows_registers.push_back(rows_register(i));
    rows_forget();
    wait_lock();
    links_quiet();

    // after power-up, before and after a swap
    rows_sweep("after power-up");
    arm_swap_at_start();
    run_crossings(20);
    wait_status_clear(32'h1 << ST_SWAP_PENDING | 32'h1 << ST_SWAP_BUSY);
    rows_sweep("after the first swap");
    rows_counts("blank table", raw_first);

    // rows in the active bank, then rewritten or written into the shadow bank only
    pattern_class(0, 16'hFFFF, 16'h0000, mask, value);
    rows_write(0, mask, value, '0, 1'b1);
    pattern_class(half % N_CHANNELS, 16'hF0F0, 16'h1010, mask, value);
    rows_write(half, mask, value, 32'hFFFF_0000, 1'b0);
    pattern_class(2 % N_CHANNELS, 16'h0F0F, 16'h0000, mask, value);
    rows_write(2, mask, value, '0, 1'b1);
    pattern_class((half + 3) % N_CHANNELS, 16'hFFFF, 16'h1234, mask, value);
    rows_write(half + 3, mask, value, 32'h0000_00FF, 1'b1);
    rows_swap();
    pattern_class(1 % N_CHANNELS, 16'h00FF, 16'h0012, mask, value);
    rows_write(0, mask, value, 32'h0000_0100, 1'b1);
    pattern_class(half % N_CHANNELS, 16'hFFFF, 16'h0000, mask, value);
    rows_write(half, mask, value, '0, 1'b1);
    pattern_class(5 % N_CHANNELS, 16'hFFFF, 16'h0000, mask, value);
    rows_write(5, mask, value, '0, 1'b1);
    // every bit of the word, and one past it where the build is narrower
    mask = '0;
    mask[WORD_BITS-1:0] = '1;
    if (WORD_BITS < 256) mask[WORD_BITS] = 1'b1;
    rows_write(N_CLASSES - 1, mask, '0, '1, 1'b1);
    rows_sweep("before the reset");
    wait_crossings(50);
    rows_counts("before the reset", raw_first);
    if (raw_first == '0) fail("class 0 never won before the reset, so a stale row could not be seen");

    // block reset, then every row blank again
    rows_reset();
    links_quiet();
    rows_sweep("after the reset");
    for (int k = 0; k < rows_count; k++) begin
      write_action(k, CMD_INITIATE, 1, 32'hFFFF_FFFF);
      write_factor(k, 1);
    end
    arm_swap_at_start();
    run_crossings(20);
    wait_status_clear(32'h1 << ST_SWAP_PENDING | 32'h1 << ST_SWAP_BUSY);
    rows_sweep("after the reset and a swap");
    wait_crossings(100);
    rows_counts("after the reset", raw_first);

    // no class may fire in any running crossing since the reset
    for (longint slot = INIT_XINGS + 4; slot < q; slot++) begin
      rows_slots_checked++;
      if (slot_command(slot) != CMD_IGNORE) begin
        fail($sformatf("slot %0d carries command %0d after the reset, expected Ignore", slot,
                       slot_command(slot)));
      end
    end

    $display("FIGURE blank rows: %0d staging reads after ROW_READ, %0d of them of rows never written, %0d class counts of blank rows, %0d slots without Initiate after the reset",
             rows_reads_checked, rows_blank_checked, rows_counts_checked, rows_slots_checked);
    drain_and_finish(0);
  endtask

  initial begin
    #1;
    if (test_name == "blank_rows") begin
      test_started = 1'b1;
      test_blank_rows();
      finish_requested = 1'b1;
    end
  end
