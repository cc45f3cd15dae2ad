  // BUSY LINES FROM RESET
  // Lines in early_busy are ORed onto busy_i in every cycle, also before crossing 0 where the
  // busy driver holds busy_i low.
  logic [N_PARTITIONS-1:0] early_busy = '0;

  localparam int BUSY_RESET_GROUPS = 6;

  typedef struct {
    logic [N_PARTITIONS-1:0] lines;
    longint                  release_at;  // port crossing whose phase below drops the lines
    int                      release_phase;
  } busy_group_t;

  busy_group_t busy_groups[BUSY_RESET_GROUPS];
  longint      busy_group_first_fire[BUSY_RESET_GROUPS];
  longint      busy_group_held[BUSY_RESET_GROUPS];  // running crossings held busy with the lines low

  task automatic early_busy_driver();
    forever begin
      @(negedge clk_i);
      #1;
      busy_i = busy_i | early_busy;
    end
  endtask

  task automatic busy_group_releases();
    while (!rst_ni) @(negedge clk_i);
    wait_cycles(int'(rnd(4)));
    if (locked && q >= 0) fail("group 0 released after crossing 0");
    early_busy = early_busy & ~busy_groups[0].lines;
    for (int g = 1; g < BUSY_RESET_GROUPS; g++) begin
      if (busy_groups[g].release_at < 0) continue;
      wait_until_crossing(busy_groups[g].release_at);
      while (phase != busy_groups[g].release_phase) @(negedge clk_i);
      early_busy = early_busy & ~busy_groups[g].lines;
    end
  endtask

  // Glitches on group 3: pulses far shorter apart than any hold in use.
  task automatic busy_group_pulses();
    wait_until_crossing(1100);
    for (int i = 0; i < 6; i++) begin
      busy_script.push_back(busy_groups[3].lines);
      busy_script.push_back(busy_groups[3].lines);
      wait_crossings(rnd_range(5, 15));
    end
  endtask


  task automatic test_busy_reset();
    logic [255:0] mask;
    logic [255:0] value;
    int unsigned  hold_first;
    int unsigned  hold_low;
    int unsigned  hold_high;
    watchdog_cycles = 1000000;

    // lines of each group, all high from reset
    for (int g = 0; g < BUSY_RESET_GROUPS; g++) begin
      busy_groups[g].lines = N_PARTITIONS'(32'hF << (4 * g));
      busy_groups[g].release_phase = int'(rnd(PHASES));
      busy_group_first_fire[g] = -1;
      busy_group_held[g] = 0;
    end
    busy_groups[0].release_at = -1;
    busy_groups[1].release_at = rnd_range(2, 40);
    busy_groups[2].release_at = rnd_range(300, 600);
    busy_groups[3].release_at = rnd_range(900, 1000);
    busy_groups[4].release_at = rnd_range(1030, 1090);
    busy_groups[5].release_at = -1;
    early_busy = busy_groups[0].lines | busy_groups[1].lines | busy_groups[2].lines |
                 busy_groups[3].lines | busy_groups[4].lines;
    fork
      early_busy_driver();
      busy_group_releases();
    join_none

    // The first hold runs out between crossings 1024 and 1300 for the lines released before
    // crossing 0, so their Initiates start where the low samples counted from reset say.
    hold_first = rnd_range(9400, 11500);
    hold_low = rnd_range(2000, 4000);
    hold_high = rnd_range(16000, 20000);
    wait_lock();
    apb_write(REG_BUSY_HOLD, hold_first);
    request_at(REG_SWAP_AT, 4);
    $display("busy_reset: holds %0d, %0d, %0d; releases at crossings %0d, %0d, %0d, %0d",
             hold_first, hold_low, hold_high, busy_groups[1].release_at,
             busy_groups[2].release_at, busy_groups[3].release_at, busy_groups[4].release_at);

    // class k needs the lines of group k idle, class 5 those of group 5, which never go high
    links_quiet();
    for (int k = 0; k < BUSY_RESET_GROUPS; k++) begin
      pattern_class(k % N_CHANNELS, 16'hFFFF, demand_payload(k), mask, value);
      write_class(k, mask, value, busy_groups[k].lines, 1'b1);
      write_action(k, CMD_INITIATE, k, 32'hFFFF_FFFF);
      write_factor(k, 1);
      demand_classes.push_back(k);
    end
    write_action(MINBIAS_ENTRY, CMD_INITIATE, 9, busy_groups[0].lines | busy_groups[1].lines);
    apb_write(REG_MINBIAS_FACTOR, 7);
    for (int g = 0; g < N_BUSY_GROUPS; g++) apb_write(REG_GROUP_MASK + 4 * g, 32'hF << (4 * (g % 6)));
    apb_write(REG_IRQ_ENABLE, IRQ_ALL);
    request_at(REG_SWAP_AT, 200);
    payload_mode = PAYLOAD_DEMAND;
    demand_pct = 40;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    gen_returns = 1'b1;
    ret_delay_min = 2;
    ret_delay_max = 30;
    keep_record_notes = 1'b1;

    fork
      busy_group_pulses();
    join_none

    // lower hold releases every line at once, a higher one holds the early lines busy again
    wait_until_crossing(1300);
    apb_write(REG_BUSY_HOLD, hold_low);
    swap_now();
    wait_until_crossing(1500);
    apb_write(REG_BUSY_HOLD, hold_high);
    swap_now();
    wait_until_crossing(2450);
    apb_write(REG_BUSY_HOLD, 0);
    swap_now();
    wait_until_crossing(2700);
    demand_pct = 0;
    busy_reset_checks();
    drain_and_finish(2);
  endtask

  // Every class Initiate against the testbench's own busy history, and coverage of the case.
  task automatic busy_reset_checks();
    foreach (record_notes[i]) begin
      longint                  crossing;
      int                      k;
      logic [N_PARTITIONS-1:0] busy;
      if (!record_notes[i].class_trigger) continue;
      crossing = record_notes[i].crossing;
      k = record_notes[i].trigger_word;
      if (k >= BUSY_RESET_GROUPS) continue;
      busy = spec_busy[int'(crossing % RING)];
      if ((busy & busy_groups[k].lines) != 0) begin
        fail($sformatf("class %0d fired in crossing %0d with its required-idle lines %08h busy", k,
                       crossing, busy & busy_groups[k].lines));
      end
      if (busy_group_first_fire[k] < 0) busy_group_first_fire[k] = crossing;
    end
    for (longint m = INIT_XINGS; m < 2700; m++) begin
      for (int g = 0; g < BUSY_RESET_GROUPS; g++) begin
        logic [N_PARTITIONS-1:0] lines;
        lines = busy_groups[g].lines;
        if ((spec_busy[int'(m % RING)] & lines) != 0 && (spec_busy_raw[int'(m % RING)] & lines) == 0) begin
          busy_group_held[g]++;
        end
      end
    end
    for (int g = 0; g < BUSY_RESET_GROUPS; g++) begin
      $display("FIGURE busy_reset group %0d: lines released %s, running crossings held busy with the lines low %0d, first class Initiate in crossing %0d",
               g, g == 0 ? "before crossing 0" : busy_groups[g].release_at < 0 ? "never (never high)" :
               $sformatf("in crossing %0d", busy_groups[g].release_at), busy_group_held[g],
               busy_group_first_fire[g]);
      if (busy_group_first_fire[g] < 0) fail($sformatf("class %0d never fired", g));
    end
    if (busy_group_held[0] == 0) fail("lines released before crossing 0 were never held busy by the hold");
  endtask

  // LIVE REGISTERS AT RANDOM CYCLES
  task automatic live_poller(input longint stop_at);
    logic [31:0] data;
    int unsigned live[$];
    live = '{REG_STATUS, REG_IRQ_STATUS, REG_XNUM, REG_XID, REG_FREE_COUNT, REG_ALLOCATED_COUNT,
             REG_RESP_OCCUPANCY, REG_HIST_OCCUPANCY};
    while (q < stop_at) begin
      apb_read(live[rnd(live.size())], data);
      if (chance(5)) apb_write(REG_IRQ_STATUS, rnd32());
      if (chance(2)) apb_write(REG_IRQ_ENABLE, rnd32());
      wait_cycles(rnd_range(1, 30));
    end
  endtask

  // Random traffic with faults, requests and reads of every live register in every phase.
  task automatic test_live_reads();
    watchdog_cycles = 900000;
    fork
      live_poller(3200);
    join_none
    wait_lock();
    links_clean();
    link_drop_permille = 3;
    minbias_factor = rnd_range(20, 200);
    configure_random_run(4, 3, 3);
    configure_random_extras();
    arm_swap_at_start();
    busy_random(2, 30);
    glitch_permille = 2;
    streams_random();
    resp_pct = 30;
    duplicate_pct = 3;
    unknown_pct = 3;
    bad_response_pct = 3;
    run_crossings(600);
    snapshot_now();
    lumi_swap_now();
    apb_write(REG_MIN_GAP, 2);
    swap_now();
    wait_crossings(600);
    request_at(REG_XID_LOAD_AT, q + 20);
    request_at(REG_PTR_RESET_AT, q + 30);
    wait_crossings(600);
    wait_until_crossing(3200);
    drain_and_finish(3);
  endtask
