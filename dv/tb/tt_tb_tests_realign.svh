  // REALIGNMENT AFTER A BLOCK RESET
  // The free-running links keep counting through the reset but present no frame until crossing 0
  // of the new lock. A frame between the release and crossing 0 lies in no crossing, and what it
  // does to the slots and offsets is not specified, so that window is not driven or compared.
  localparam logic [31:0] REALIGN_IRQ = (32'h1 << IRQ_SLIP) | (32'h1 << IRQ_MISSING);

  int unsigned realign_slips[N_CHANNELS];
  int unsigned realign_missing[N_CHANNELS];
  longint      realign_steps_checked = 0;  // SLIPS and MISSING steps against the link numbering
  longint      realign_quiet_slots = 0;  // slots of misaligned crossings checked for no Initiate

  // experiment crossing ID of a port crossing
  function automatic logic [XID_BITS-1:0] link_id_at(longint crossing);
    return XID_BITS'(link_crossing + (crossing - q));
  endfunction

  // Slot distance of a channel's frames while the local ID follows the links.
  function automatic int realign_distance(int channel);
    return int'(latency_active) - link_offset[channel];
  endfunction

  // Offsets 1 and 2 keep every frame inside a window of depth 4 after a shift by one crossing
  // either way.
  task automatic realign_links();
    for (int c = 0; c < N_CHANNELS; c++) begin
      link_on[c] = 1'b1;
      link_offset[c] = rnd_range(1, 2);
      link_phase[c] = int'(rnd(PHASES));
      link_hot[c] = '0;
      link_force_one[c] = '0;
      link_force_zero[c] = '0;
    end
    link_drop_permille = 0;
    payload_mode = PAYLOAD_DEMAND;
    demand_pct = 40;
    link_free_running = 1'b1;
    links_enabled = 1'b1;
  endtask

  // Demand classes, with every no-fire word equal to the payload of a class on its channel, so
  // a placeholder read as a valid frame would fire that class.
  task automatic realign_configure();
    int count;
    count = min_int(N_CLASSES, 2 * N_CHANNELS);
    configure_demand_classes(count);
    if (demand_classes.size() == 0) begin
      for (int k = 0; k < count; k++) demand_classes.push_back(k);
    end
    for (int c = 0; c < N_CHANNELS; c++) apb_write(REG_NOFIRE + 4 * c, demand_payload(c));
    apb_write(REG_IRQ_ENABLE, REALIGN_IRQ);
    arm_swap_at_start();
    gen_returns = 1'b1;
    gen_responses = 1'b1;
    resp_pct = 15;
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 90;
  endtask

  // crossing-ID load to the links' ID of crossing at
  task automatic realign_load(input longint at);
    apb_write(REG_XID_LOAD_VALUE, 32'(link_id_at(at)));
    request_at(REG_XID_LOAD_AT, at);
  endtask

  // Snapshot at crossing at, then its SLIPS and MISSING against the ones read before.
  task automatic realign_snapshot(input longint at, input string why, input int slips_expected,
                                  input int missing_expected[N_CHANNELS]);
    logic [31:0] slips;
    logic [31:0] missing;
    request_at(REG_SNAP_AT, at);
    wait_until_crossing(at + 4);
    wait_status_clear(32'h1 << ST_SNAP_PENDING | 32'h1 << ST_SNAP_BUSY);
    for (int c = 0; c < N_CHANNELS; c++) begin
      apb_read(REG_SLIPS + 4 * c, slips);
      apb_read(REG_MISSING + 4 * c, missing);
      if (slips_expected >= 0) realign_steps_checked++;
      if (missing_expected[c] >= 0) realign_steps_checked++;
      if (slips_expected >= 0 && slips - realign_slips[c] != slips_expected) begin
        fail($sformatf("%s: SLIPS[%0d] stepped by %0d, expected %0d", why, c,
                       slips - realign_slips[c], slips_expected));
      end
      if (missing_expected[c] >= 0 && missing - realign_missing[c] != missing_expected[c]) begin
        fail($sformatf("%s: MISSING[%0d] stepped by %0d, expected %0d", why, c,
                       missing - realign_missing[c], missing_expected[c]));
      end
      realign_slips[c] = slips;
      realign_missing[c] = missing;
    end
  endtask

  function automatic void realign_no_initiate(longint first, longint last, string why);
    for (longint m = first; m <= last; m++) begin
      realign_quiet_slots++;
      if (slot_command(m + 4) == CMD_INITIATE) begin
        fail($sformatf("%s: slot %0d Initiates for aligned crossing %0d", why, m + 4, m));
      end
    end
  endfunction

  task automatic realign_reset();
    wait_cycles(rnd(PHASES));
    $display("[%0t] block reset at phase %0d of crossing %0d, experiment crossing %0d", $time,
             phase, q, link_crossing);
    reset_hold = rnd_range(2, 6);
    while (rst_ni) @(negedge clk_i);
    while (!rst_ni) @(negedge clk_i);
    forget_staging();
    wait_lock();
  endtask

  // Reset, misaligned running crossings, realigning load and, when shift is not zero, every link
  // moving by shift crossings after the load.
  task automatic realign_cycle(input int shift);
    longint first;
    longint at;
    longint initiates_before;
    int     missing[N_CHANNELS];
    int     smallest;
    realign_reset();

    // the new local ID must leave every frame outside the window
    for (int c = 0; c < N_CHANNELS; c++) begin
      int distance;
      distance = int'(XID_BITS'(link_id_at(q) - local_of(q) + XID_BITS'(realign_distance(c))));
      if (distance >= 1 && distance <= ALIGN_DEPTH) begin
        fail($sformatf("channel %0d frames land %0d crossings ahead after the reset, inside the window",
                       c, distance));
      end
    end
    realign_configure();

    // misaligned: every frame a slip, every slot a placeholder, nothing fires
    first = q + 4 > longint'(INIT_XINGS) + 10 ? q + 4 : INIT_XINGS + 10;
    for (int c = 0; c < N_CHANNELS; c++) begin
      realign_slips[c] = 0;
      realign_missing[c] = 0;
      missing[c] = int'(first - INIT_XINGS);
    end
    realign_snapshot(first, "misaligned running crossings", int'(first - INIT_XINGS), missing);
    wait_crossings(40);
    apb_write(REG_IRQ_STATUS, IRQ_ALL);
    at = q + 30;
    realign_load(at);
    for (int c = 0; c < N_CHANNELS; c++) missing[c] = int'(at - first);
    realign_snapshot(at, "misaligned crossings up to the load", int'(at - first), missing);
    apb_touch(REG_IRQ_STATUS);
    apb_touch(REG_XID);

    // realigned: the slots of crossings the frames cannot reach yet are the only misses
    smallest = ALIGN_DEPTH;
    for (int c = 0; c < N_CHANNELS; c++) begin
      missing[c] = realign_distance(c);
      if (missing[c] < smallest) smallest = missing[c];
    end
    initiates_before = initiates_seen;
    wait_crossings(20);
    apb_write(REG_IRQ_STATUS, IRQ_ALL);
    realign_snapshot(at + 100, "after the realigning load", 0, missing);
    realign_no_initiate(INIT_XINGS, at + smallest - 1, "frames out of the window");
    if (initiates_seen == initiates_before) fail("no class fires after the realigning load");
    begin
      logic [31:0] status;
      apb_read(REG_IRQ_STATUS, status);
      if ((status & REALIGN_IRQ) != 0) begin
        fail($sformatf("IRQ_STATUS %08h sets slip or missing after the realigned links settled",
                       status));
      end
    end
    if (shift == 0) return;

    // every link one crossing late or early, counted once and absorbed
    at = q + 20;
    for (int c = 0; c < N_CHANNELS; c++) post_link_event(at, c, LINK_OFFSET, 0, link_offset[c] - shift);
    for (int c = 0; c < N_CHANNELS; c++) missing[c] = 0;
    realign_snapshot(at, "before the link shift", 0, missing);
    for (int c = 0; c < N_CHANNELS; c++) missing[c] = shift > 0 ? 1 : 0;
    initiates_before = initiates_seen;
    realign_snapshot(at + 80, $sformatf("links moved by %0d crossing", shift), 1, missing);
    if (initiates_seen == initiates_before) fail("no class fires after the link shift");
    apb_touch(REG_IRQ_STATUS);
  endtask

  task automatic test_realign();
    longint initiates_before;
    int     missing[N_CHANNELS];
    watchdog_cycles = 2000000;

    // links 1000 crossings ahead of the block, aligned in the start-up interval
    wait_lock();
    link_crossing = q + 1000;
    realign_links();
    realign_load(200);
    realign_configure();
    initiates_before = initiates_seen;
    run_crossings(300);
    if (initiates_seen == initiates_before) fail("no class fires on the aligned links");
    for (int c = 0; c < N_CHANNELS; c++) missing[c] = 0;
    realign_snapshot(q + 2, "aligned links", 0, missing);
    apb_touch(REG_XID);
    wait_crossings(50);

    // a plain realignment, then one crossing late and one crossing early
    realign_cycle(0);
    wait_crossings(50);
    realign_cycle(-1);
    wait_crossings(50);
    realign_cycle(1);
    wait_crossings(50);
    drain_and_finish(2);
    $display("FIGURE realignment: %0d SLIPS and MISSING steps compared with the link numbering, %0d slots of misaligned crossings without Initiate",
             realign_steps_checked, realign_quiet_slots);
    if (realign_steps_checked == 0 || realign_quiet_slots == 0) fail("realignment checks never ran");
  endtask

  // DISPATCH
  initial begin
    #1;
    if (test_name == "realign") begin
      test_started = 1'b1;
      test_realign();
      finish_requested = 1'b1;
    end
  end
