  // CLASS BANKS
  // Class k of bank b matches the payload {b+1, k} on channel k mod N_CHANNELS.
  function automatic logic [15:0] bank_payload(int bank, int k);
    return 16'((bank + 1) << 12) + 16'(k);
  endfunction

  task automatic write_bank(input int bank, input int first, input int count);
    logic [255:0] mask;
    logic [255:0] value;
    for (int k = first; k < first + count && k < N_CLASSES; k++) begin
      pattern_class(k % N_CHANNELS, 16'hFFFF, bank_payload(bank, k), mask, value);
      write_class(k, mask, value, '0, 1'b1);
      write_action(k, CMD_INITIATE, (k + 5 * bank) % 16, 32'hFFFF_FFFF >> bank);
      write_factor(k, bank == 2 && k % 3 == 0 ? 2 : 1);
    end
  endtask

  function automatic void fire_bank_at(longint aligned, int bank, int k);
    int channel;
    channel = k % N_CHANNELS;
    post_link_event(arrival_of(aligned, channel), channel, LINK_PAYLOAD, 0, bank_payload(bank, k));
  endfunction

  task automatic wait_swaps(input longint count, input string what);
    longint start;
    start = q;
    while (swaps_raised < count && q < start + 1000) wait_crossings(1);
    if (swaps_raised < count) fail($sformatf("%s: swap not raised within 1000 crossings", what));
  endtask

  // SHADOW REGISTERS ACROSS A SWAP
  // Triggers run in every crossing, so the model compares the old values up to s-1 and the new
  // ones from s.
  task automatic shadow_swap();
    longint at;
    at = q + 10;
    request_at(REG_SWAP_AT, at);
    wait_until_crossing(at + 40);
    wait_status_clear(32'h1 << ST_SWAP_PENDING | 32'h1 << ST_SWAP_BUSY);
  endtask

  // AGE_LIMIT 0 to 1 at s, with the keeper's scan in port crossing s+offset.
  task automatic age_limit_case(input logic [63:0] keeper, input int offset);
    logic [31:0] data;
    longint      at;
    int unsigned token;
    token = token_of(keeper);
    at = q + 10;
    while ((at + offset) % N_TOKENS != token) at++;
    apb_write(REG_AGE_LIMIT, 1);
    request_at(REG_SWAP_AT, at);
    wait_until_crossing(at + 8);
    apb_read(REG_STALE, data);
    if (offset < 3 && data[31]) begin
      fail($sformatf("STALE %08h: the scan in crossing s+%0d found a token under the new AGE_LIMIT",
                     data, offset));
    end
    if (offset >= 3 && (!data[31] || data[23:12] != token)) begin
      fail($sformatf("STALE %08h: the scan of token %0d in crossing s+%0d did not find it", data,
                     token, offset));
    end
    if (data[31]) apb_write(REG_RECLAIM, {8'b0, data[23:0]});
    apb_write(REG_AGE_LIMIT, 0);
    shadow_swap();
  endtask

  task automatic test_shadow();
    logic [63:0]  keeper;
    longint       keeper_at;
    logic [255:0] mask;
    logic [255:0] value;
    int           count;
    int           groups[$];
    watchdog_cycles = 5000000;
    wait_lock();
    links_quiet();
    count = min_int(8, N_CLASSES);
    configure_demand_classes(count);
    for (int k = 0; k < count; k++) demand_classes.push_back(k);
    if (N_CLASSES > 40) begin
      for (int k = 40; k < 48; k++) begin
        pattern_class(k % N_CHANNELS, 16'hFFFF, demand_payload(k), mask, value);
        write_class(k, mask, value, '0, 1'b1);
        write_action(k, CMD_INITIATE, k % 16, 32'hFFFF_FFFF);
        write_factor(k, 1);
        demand_classes.push_back(k);
      end
    end
    apb_write(REG_PAST_WINDOW, 2);
    apb_write(REG_FUTURE_WINDOW, 2);
    apb_write(REG_INTERACTION_LO, 32'h0000_000F);
    for (int g = 0; g < N_BUSY_GROUPS; g++) apb_write(REG_GROUP_MASK + 4 * g, 32'h1 << g);
    arm_swap_at_start();
    lumi_default_pol = 0;
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 80;
    run_crossings(4);

    // the keeper is never returned, for the AGE_LIMIT cases
    single_initiate(1, keeper);
    keeper_at = q;
    gen_returns = 1'b1;
    ret_delay_min = 2;
    ret_delay_max = 30;
    gen_responses = 1'b1;
    resp_pct = 20;
    payload_mode = PAYLOAD_DEMAND;
    demand_pct = 30;
    busy_random(3, 12);
    glitch_permille = 2;
    wait_crossings(50);

    // deadtime
    apb_write(REG_MIN_GAP, 2);
    shadow_swap();
    apb_write(REG_BUCKET0_SIZE, 3);
    apb_write(REG_BUCKET0_PERIOD, 12);
    shadow_swap();
    apb_write(REG_BUCKET1_SIZE, 5);
    apb_write(REG_BUCKET1_PERIOD, 6);
    shadow_swap();
    apb_write(REG_MIN_GAP, 0);
    apb_write(REG_BUCKET0_PERIOD, 0);
    apb_write(REG_BUCKET1_PERIOD, 0);
    shadow_swap();

    // minimum bias, interactions and windows
    apb_write(REG_MINBIAS_FACTOR, 4);
    shadow_swap();
    apb_write(REG_INTERACTION_LO, 32'h0000_00F0);
    apb_write(REG_INTERACTION_HI, 32'h0000_FF00);
    shadow_swap();
    apb_write(REG_PAST_WINDOW, 5);
    apb_write(REG_FUTURE_WINDOW, 4);
    shadow_swap();

    // busy filter
    apb_write(REG_BUSY_HOLD, 9);
    shadow_swap();

    // tables
    for (int k = 0; k < count; k++) write_factor(k, 2 + k % 3);
    shadow_swap();
    pattern_class(2 % N_CHANNELS, 16'hFFFF, demand_payload(2), mask, value);
    write_class(1, mask, value, '0, 1'b1);
    shadow_swap();
    write_action(0, CMD_INITIATE, 9, 32'h00FF_FF00);
    write_action(MINBIAS_ENTRY, CMD_INITIATE, 3, 32'hF0F0_0F0F);
    shadow_swap();

    // group masks, read in a table frozen across their swap
    lumi_swap_soon();
    for (int g = 0; g < N_BUSY_GROUPS; g++) apb_write(REG_GROUP_MASK + 4 * g, 32'h100 << g);
    shadow_swap();
    lumi_swap_soon();
    for (int group = 0; group < 256; group++) read_bins(16 * group, 1);

    // alignment latency up and back, with the links following
    for (int step = 2; step >= -2; step -= 4) begin
      longint at;
      at = q + 10;
      apb_write(REG_ALIGN_LATENCY, latency_active + step);
      request_at(REG_SWAP_AT, at);
      for (int c = 0; c < N_CHANNELS; c++) post_link_event(at, c, LINK_OFFSET, 0, link_offset[c] + step);
      wait_until_crossing(at + 40);
    end

    // AGE_LIMIT applies to the scans of s+3 and later
    wait_until_crossing(keeper_at + 3 * 256);
    age_limit_case(keeper, 2);
    age_limit_case(keeper, 3);

    payload_mode = PAYLOAD_FIXED;
    groups = '{0, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 16, 17, 18, 19};
    require_shadow_groups(groups);
    drain_and_finish(5);
  endtask

  // CONFIGURATION SWAPS AS CLOSE AS SOFTWARE CAN REQUEST THEM
  longint swap_pairs = 0;
  longint closest_pair = -1;

  // Bank a is written and swapped in, then bank b rows are written and a second swap requested
  // at once. The variants move the bank b writes against the first raise.
  task automatic swap_pair(input int variant, input int bank_a, input int bank_b);
    longint count_before;
    longint first;
    longint second;
    longint at;
    int     rows_first;
    int     rows_b;
    string  what;
    count_before = swaps_raised;
    rows_first = variant == 3 ? N_CLASSES / 2 : N_CLASSES;
    case (variant)
      0: begin
        what = "whole tables between the swaps";
        rows_b = N_CLASSES;
      end
      1: begin
        what = "one row between the swaps";
        rows_b = 1;
      end
      2: begin
        what = "second request right after the first raise";
        rows_b = 0;
      end
      3: begin
        what = "rows written while the first swap is raised";
        rows_b = 4;
      end
      default: begin
        what = "rows written in the raise crossing";
        rows_b = 2;
      end
    endcase

    write_bank(bank_a, 0, rows_first);
    at = q + (variant >= 3 ? variant - 1 : 1);
    request_at(REG_SWAP_AT, at);
    if (variant < 3) wait_swaps(count_before + 1, what);
    if (variant == 4) wait_until_crossing(at);
    write_bank(bank_a, rows_first, N_CLASSES - rows_first);
    write_bank(bank_b, 0, rows_b);
    request_at(REG_SWAP_AT, q + 1);

    wait_swaps(count_before + 2, what);
    first = swap_raise_log[count_before];
    second = swap_raise_log[count_before+1];
    swap_pairs++;
    if (closest_pair < 0 || second - first < closest_pair) closest_pair = second - first;
    $display("[%0t] swap pair (%s): raised at crossings %0d and %0d", $time, what, first, second);
    wait_crossings(80);
    read_class(0);
    read_class(N_CLASSES - 1);
    read_action(0);
  endtask

  // RAW AND ACCEPTED READ IN CROSSING s+4
  typedef struct {
    int     k;
    longint at;
    longint raw;
    longint accepted;
  } snap_read_t;

  snap_read_t snap_reads[$];
  longint     snap_reads_in_s4 = 0;
  longint     snap_reads_issued_s4 = 0;
  longint     snap_reads_first = -1;  // earliest completion of a first read, crossings after s
  longint     snap_reads_last = 0;
  longint     snap_reads_latest = 0;

  task automatic snapshot_read_class(input int k, input bit accepted_first);
    logic [47:0] raw;
    logic [47:0] accepted;
    logic [31:0] low;
    logic [31:0] high;
    snap_read_t  entry;
    longint      at;
    longint      done;
    longint      issued;
    wait_status_clear(32'h1 << ST_SNAP_PENDING | 32'h1 << ST_SNAP_BUSY);
    at = q + 6;
    request_at(REG_SNAP_AT, at);
    fire_bank_at(at, 0, k);
    wait_until_crossing(at + 4);
    if (accepted_first) begin
      apb_read(REG_ACCEPTED + 8 * k, low);
      done = q;
      issued = apb_setup_crossing;
      apb_read(REG_ACCEPTED + 8 * k + 4, high);
      accepted = {high[15:0], low};
      read_wide(REG_RAW + 8 * k, raw);
    end else begin
      apb_read(REG_RAW + 8 * k, low);
      done = q;
      issued = apb_setup_crossing;
      apb_read(REG_RAW + 8 * k + 4, high);
      raw = {high[15:0], low};
      read_wide(REG_ACCEPTED + 8 * k, accepted);
    end
    if (issued == at + 4) snap_reads_issued_s4++;
    if (done == at + 4) snap_reads_in_s4++;
    if (snap_reads_first < 0 || done - at < snap_reads_first) snap_reads_first = done - at;
    if (done - at > snap_reads_last) snap_reads_last = done - at;
    if (q - at > snap_reads_latest) snap_reads_latest = q - at;
    entry.k = k;
    entry.at = at;
    entry.raw = longint'(raw);
    entry.accepted = longint'(accepted);
    snap_reads.push_back(entry);
  endtask

  task automatic test_swaps();
    logic [63:0] word;
    longint      at;
    int          triggered;
    int          variants[$];
    int          banks[$];
    int          reads[$];
    watchdog_cycles = 5000000;
    wait_lock();
    links_quiet();
    keep_record_notes = 1'b1;
    write_bank(0, 0, N_CLASSES);
    write_action(MINBIAS_ENTRY, CMD_INITIATE, 15, 32'h0F0F_F0F0);
    apb_write(REG_MINBIAS_FACTOR, 13);
    arm_swap_at_start();
    for (int k = 0; k < N_CLASSES; k++) demand_classes.push_back(k);
    payload_mode = PAYLOAD_DEMAND;
    demand_banks = 3;
    demand_pct = 50;
    ret_valid_pct = 100;
    rec_ready_pct = 90;
    gen_returns = 1'b1;
    ret_delay_min = 2;
    ret_delay_max = 20;
    run_crossings(100);

    // swap pairs with a different class bank on each side
    for (int v = 0; v < 5; v++) begin
      variants.push_back(v);
      banks.push_back((v + 1) % 3);
    end
    foreach (variants[i]) swap_pair(variants[i], banks[i], (banks[i] + 1) % 3);
    $display("FIGURE configuration swap pairs: %0d, closest pair %0d crossings apart", swap_pairs,
             closest_pair);

    // snapshot and configuration swap on one trigger crossing
    write_bank(0, 0, N_CLASSES);
    swap_now();
    demand_pct = 0;
    wait_crossings(10);
    at = q + 12;
    fire_bank_at(at, 0, 0);
    write_action(0, CMD_INITIATE, 12, 32'h0FF0_0FF0);
    request_at(REG_SNAP_AT, at);
    request_at(REG_SWAP_AT, at);
    wait_until_crossing(at + 1);
    demand_pct = 50;
    wait_until_crossing(at + 6);
    expect_slot(at + 4, CMD_INITIATE, "trigger on the swap and snapshot crossing");
    word = slot_log.exists(at + 4) ? slot_log[at+4] : '0;
    if (word[59:56] != 12) begin
      fail($sformatf("slot %0d of the swap crossing carries DAQ command %0d, the new entry has 12",
                     at + 4, word[59:56]));
    end
    wait_status_clear(32'h3F << ST_SWAP_PENDING);
    read_all_counters();

    // RAW and ACCEPTED of every class, read from s+4 under heavy triggering
    demand_pct = 70;
    apb_gap_pct = 0;
    for (int i = 0; i < 2 * N_CLASSES; i++) reads.push_back(i);
    foreach (reads[i]) snapshot_read_class(reads[i] / 2, 1'(reads[i] % 2));
    apb_gap_pct = 30;
    demand_pct = 0;
    drain_and_finish(2);

    // ACCEPTED against the records of the crossings before each snapshot
    triggered = 0;
    foreach (snap_reads[i]) begin
      longint counted;
      counted = class_initiates_before(snap_reads[i].k, snap_reads[i].at);
      if (counted > 0) triggered++;
      if (snap_reads[i].accepted != counted) begin
        fail($sformatf("ACCEPTED[%0d] of the snapshot at %0d reads %0d, %0d records of class %0d before it",
                       snap_reads[i].k, snap_reads[i].at, snap_reads[i].accepted, counted,
                       snap_reads[i].k));
      end
      if (snap_reads[i].raw < snap_reads[i].accepted) begin
        fail($sformatf("RAW[%0d] %0d below ACCEPTED %0d in the snapshot at %0d", snap_reads[i].k,
                       snap_reads[i].raw, snap_reads[i].accepted, snap_reads[i].at));
      end
    end
    $display("FIGURE snapshot reads: %0d RAW/ACCEPTED pairs (%0d of classes that had triggered), first read issued in s+4 for %0d, completed in s+%0d to s+%0d (%0d in s+4), last read by s+%0d",
             snap_reads.size(), triggered, snap_reads_issued_s4, snap_reads_first, snap_reads_last,
             snap_reads_in_s4, snap_reads_latest);
    if (snap_reads_issued_s4 != snap_reads.size()) begin
      fail($sformatf("only %0d of %0d first reads issued in crossing s+4", snap_reads_issued_s4,
                     snap_reads.size()));
    end
    if (triggered == 0) fail("no class triggered count_before its snapshot");
  endtask
