  // LONGEST ACCESS WAITS
  // Luminosity swaps are spaced a little over 1024 crossings apart, so that a STATUS read after
  // each scrub's bound still falls before the next raise.
  localparam longint WORST_SWAP_GAP = 1060;
  localparam int     WORST_SCRUBS = 5;
  localparam int     WORST_READ_SPACING = 16;  // cycles, one bin read at most while the scrub runs
  localparam int     WORST_RECLAIM_ROUNDS = 80;
  localparam int     WORST_RECLAIMS_PER_ROUND = 3;
  localparam int     WORST_FULL = RESP_DEPTH - 8;  // entries that count as a nearly full FIFO
  localparam int     WORST_OLD_BIN = 5;  // hit in the second interval only

  localparam int ORDER_UP = 0;
  localparam int ORDER_DOWN = 1;
  localparam int ORDER_RANDOM = 2;
  localparam int ORDER_OLD_BIN = 3;  // every other read of WORST_OLD_BIN
  localparam int ORDER_NONE = 4;  // STATUS reads alone

  bit          worst_watch = 1'b0;
  logic [3:0]  worst_pol_log[longint];  // polarization of each running aligned crossing
  logic [15:0] worst_lumi_log[longint];
  longint      worst_raises[$];
  longint      worst_bins_zero = 0;  // reads of bins not hit, checked for zero
  longint      worst_bins_sum = 0;  // reads of hit bins, checked against the driven sum
  longint      worst_scrub_longest = -1;  // first cycle seen clear, from phase 0 of the raise
  longint      worst_scrub_busy_last = -1;
  longint      worst_scrub_longest_at = -1;

  // LUMINOSITY INPUTS FROM THE PORTS
  // GROUP_MASK keeps its reset value 0, so the bin is the polarization.
  always @(posedge clk_i) begin
    if (worst_watch && rst_ni && locked && phase == 0 && q >= longint'(INIT_XINGS) + 1) begin
      worst_pol_log[q-1] = polarization_i;
      worst_lumi_log[q-1] = lumi_i;
    end
  end

  function automatic int worst_bin_of(logic [15:0] addr);
    return int'((32'(addr) - REG_LUMI_BIN) / 8);
  endfunction

  function automatic bit worst_bin_low(apb_done_t done);
    return !done.write && !done.err && 32'(done.addr) >= REG_LUMI_BIN && done.addr[2:0] == 3'd0;
  endfunction

  function automatic longint worst_cycle(apb_done_t done, longint raise);
    return longint'(PHASES) * (done.crossing - raise) + longint'(done.phase);
  endfunction

  // Bins hit by the aligned crossings from..to-1, and the sum of one bin.
  function automatic int worst_bins_hit(longint from, longint to);
    bit hit[4096];
    int count;
    count = 0;
    for (longint m = from; m < to; m++) begin
      if (worst_pol_log.exists(m) && !hit[worst_pol_log[m]]) begin
        hit[worst_pol_log[m]] = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  function automatic longint worst_bin_sum(int bin_index, longint from, longint to, output bit hit);
    longint sum;
    sum = 0;
    hit = 1'b0;
    for (longint m = from; m < to; m++) begin
      if (worst_pol_log.exists(m) && int'(worst_pol_log[m]) == bin_index) begin
        sum += longint'(worst_lumi_log[m]);
        hit = 1'b1;
      end
    end
    return sum;
  endfunction

  // POLARIZATION PLAN
  // Changed in phase 4 of each raise crossing, so the crossing before the raise, sampled at its
  // phase 0, still belongs to the old interval.
  task automatic worst_polarization();
    int plan[WORST_SCRUBS];
    plan = '{WORST_OLD_BIN, 9, 12, 3, -1};
    lumi_default_pol = plan[0];
    for (int k = 1; k < WORST_SCRUBS; k++) begin
      wait_crossing_phase(INIT_XINGS + WORST_SWAP_GAP * k, 4);
      lumi_default_pol = plan[k];
    end
  endtask

  // BIN READS BACK TO BACK
  // Three accesses stay queued, so the driver sets each one up in the cycle after the one before
  // completes. Every fourth read goes to the spot bin, when there is one.
  task automatic worst_bin_burst(input longint stop_at, input int order, input int spot,
                                 input bit with_status);
    int sweep;
    int bin_index;
    int count;
    sweep = order == ORDER_DOWN ? 0 : 4095;
    count = 0;
    while (q < stop_at) begin
      while (apb_queue.size() < 3) begin
        case (order)
          ORDER_UP: sweep = (sweep + 1) % 4096;
          ORDER_DOWN: sweep = (sweep + 4095) % 4096;
          ORDER_OLD_BIN: sweep = count % 2 == 1 ? int'(rnd(4096)) : WORST_OLD_BIN;
          default: sweep = int'(rnd(4096));
        endcase
        bin_index = (spot >= 0 && count % 4 == 3) ? spot : sweep;
        if (order != ORDER_NONE) queue_access(1'b0, REG_LUMI_BIN + 8 * bin_index, '0);
        if (with_status) queue_access(1'b0, REG_STATUS, '0);
        count++;
      end
      @(negedge clk_i);
    end
    wait_apb_idle();
  endtask

  // ONE SCRUB
  // The bins of the frozen table are checked here against the driven inputs, and the model
  // compares every read as well.
  task automatic worst_scrub(input int index, input int order, input int spot, input bit with_status);
    longint      raise;
    longint      previous;
    longint      next_raise;
    int          first;
    int          stale;
    longint      reads;
    longint      reads_busy;
    int          longest;
    longint      last_read;
    longint      throttled_last;
    int          closest;
    longint      busy_last;
    longint      clear_first;
    bit          cleared;
    logic [31:0] data;
    string       name;
    raise = INIT_XINGS + WORST_SWAP_GAP * index;
    previous = index == 0 ? 0 : worst_raises[$];
    next_raise = raise + WORST_SWAP_GAP;
    name = $sformatf("swap at %0d", raise);

    if (index == 0) begin
      request_at(REG_LUMI_SWAP_AT, raise);
    end else begin
      wait_apb_idle();
      apb_write(REG_LUMI_SWAP_AT, 32'(raise));
    end
    if (!lumi_pending || lumi_raise != raise) begin
      fail($sformatf("%s: the testbench tracks no luminosity swap at crossing %0d", name, raise));
    end
    worst_raises.push_back(raise);

    // back to back from the crossing before the raise to the scrub's bound
    wait_crossing_phase(raise - 1, 5);
    first = apb_log.size();
    worst_bin_burst(raise + LUMI_BUSY_XINGS, order, spot, with_status);
    apb_read(REG_STATUS, data);
    if (apb_log[$].crossing >= next_raise - 1) begin
      fail($sformatf("%s: STATUS read after the bound completed in crossing %0d, too close to the next raise",
                     name, apb_log[$].crossing));
    end

    stale = 4096 - worst_bins_hit(previous, raise);
    reads = 0;
    reads_busy = 0;
    longest = 0;
    last_read = -1;
    throttled_last = -1;
    closest = -1;
    busy_last = -1;
    clear_first = -1;
    cleared = 1'b0;
    for (int i = first; i < apb_log.size(); i++) begin
      apb_done_t done;
      longint    at;
      done = apb_log[i];
      at = worst_cycle(done, raise);
      if (worst_bin_low(done) && done.crossing >= raise) begin
        reads++;
        if (done.wait_cycles > longest) longest = done.wait_cycles;
        if (last_read >= 0 && at - last_read >= WORST_READ_SPACING) throttled_last = at;
        last_read = at;

        // values of the table frozen at the raise
        if (done.crossing >= raise + 4) begin
          bit     hit;
          longint sum;
          sum = worst_bin_sum(worst_bin_of(done.addr), previous, raise, hit);
          if (hit) worst_bins_sum++;
          else worst_bins_zero++;
          if (done.data != 32'(sum)) begin
            fail($sformatf("%s: LUMI_BIN[%0d] low word in crossing %0d reads %08h, the crossings %0d to %0d drove %0s%012h",
                           name, worst_bin_of(done.addr), done.crossing, done.data, previous,
                           raise - 1, hit ? "" : "no hit, ", sum));
          end
        end
      end

      // scrub from STATUS bit 7, which reads one in crossings r to r+3 whatever the scrub
      if (!done.write && !done.err && 32'(done.addr) == REG_STATUS && done.crossing >= raise + 4) begin
        if (done.data[ST_LUMI_BUSY]) begin
          busy_last = at;
          if (cleared) begin
            fail($sformatf("%s: STATUS shows the scrub again in crossing %0d phase %0d after it read clear",
                           name, done.crossing, done.phase));
          end
          if (done.crossing >= raise + LUMI_BUSY_XINGS) begin
            fail($sformatf("%s: STATUS shows the scrub in crossing %0d phase %0d, it must end before crossing %0d",
                           name, done.crossing, done.phase, raise + LUMI_BUSY_XINGS));
          end
        end else if (!cleared) begin
          cleared = 1'b1;
          clear_first = at;
        end
      end
    end

    // reads that met the scrub, and their closest spacing there
    last_read = -1;
    for (int i = first; i < apb_log.size(); i++) begin
      longint at;
      at = worst_cycle(apb_log[i], raise);
      if (!worst_bin_low(apb_log[i]) || apb_log[i].crossing < raise + 4 || at > busy_last) continue;
      reads_busy++;
      if (last_read >= 0 && (closest < 0 || at - last_read < closest)) closest = int'(at - last_read);
      last_read = at;
    end

    if (!cleared) fail($sformatf("%s: no STATUS read from crossing %0d on showed the scrub ended", name, raise + 4));
    if (reads == 0 && order != ORDER_NONE) fail($sformatf("%s: no LUMI_BIN read completed from the raise on", name));
    if (with_status && order != ORDER_NONE && reads_busy == 0) fail($sformatf("%s: no LUMI_BIN read completed while STATUS showed the scrub", name));

    $display("FIGURE wait_worst scrub %0d: swap at %0d, %0d stale bins in the frozen table, %0d LUMI_BIN low-word reads from the raise, longest %0d cycles, %0s",
             index, raise, stale, reads, longest, order == ORDER_NONE ? "STATUS reads alone" :
             with_status ? "each followed by a STATUS read" : "back to back");
    if (order == ORDER_NONE) begin
      $display("FIGURE wait_worst scrub %0d: STATUS shows the scrub at cycle %0d and clear at cycle %0d from phase 0 of the raise (bound %0d cycles)",
               index, busy_last, clear_first, longint'(PHASES) * LUMI_BUSY_XINGS);
    end else if (with_status) begin
      $display("FIGURE wait_worst scrub %0d: STATUS shows the scrub at cycle %0d and clear at cycle %0d from phase 0 of the raise (bound %0d cycles), %0d reads completed while it showed, closest two %0d cycles apart, last read spaced %0d or more cycles from the one before at cycle %0d",
               index, busy_last, clear_first, longint'(PHASES) * LUMI_BUSY_XINGS, reads_busy, closest,
               WORST_READ_SPACING, throttled_last);
      if (order != ORDER_NONE && clear_first > worst_scrub_longest) begin
        worst_scrub_longest = clear_first;
        worst_scrub_busy_last = busy_last;
        worst_scrub_longest_at = raise;
      end
    end else begin
      $display("FIGURE wait_worst scrub %0d: STATUS read after the bound clear at cycle %0d from phase 0 of the raise (bound %0d cycles), last read spaced %0d or more cycles from the one before at cycle %0d",
               index, clear_first, longint'(PHASES) * LUMI_BUSY_XINGS, WORST_READ_SPACING, throttled_last);
    end
  endtask

  // RECLAIM AGAINST A FULL RESPONSE FIFO
  int     worst_reclaims = 0;
  int     worst_reclaims_full = 0;  // written with WORST_FULL or more entries
  int     worst_reclaim_longest = 0;
  int     worst_reclaim_occupancy = -1;  // before the longest
  int     worst_occupancy_max = 0;

  int     worst_taken[$];  // tokens reclaimed in the current round
  bit     worst_port_flood = 1'b0;
  int     worst_reclaim_half[2];  // longest wait without and with the port flood

  // An unknown return on every port that has no return due, so every port requests.
  function automatic bit worst_port_idle(ref stream_item_t queue[$]);
    return queue.size() == 0 || queue[0].at > q;
  endfunction

  task automatic worst_return_flood();
    while (flood_on) begin
      if (worst_port_flood) begin
        if (worst_port_idle(ret_queue0)) push_return(0, q, return_word(unknown_token(), rnd(4096)));
        if (worst_port_idle(ret_queue1)) push_return(1, q, return_word(unknown_token(), rnd(4096)));
        if (worst_port_idle(ret_queue2)) push_return(2, q, return_word(unknown_token(), rnd(4096)));
      end
      @(negedge clk_i);
    end
  endtask

  // A recent token that the testbench has not returned, else one never issued.
  function automatic logic [31:0] worst_reclaim_word(int keeper);
    int candidates[$];
    int token;
    for (int t = 1; t < N_TOKENS; t++) begin
      bit used;
      used = 1'b0;
      foreach (worst_taken[i]) if (worst_taken[i] == t) used = 1'b1;
      if (token_out[t] && token_returned[t] < 0 && t != keeper && !used) candidates.push_back(t);
    end
    if (candidates.size() == 0 || chance(20)) return return_word(unknown_token(), rnd(4096));
    token = candidates[rnd(candidates.size())];
    worst_taken.push_back(token);
    return return_word(token, token_xid[token]);
  endfunction

  task automatic worst_reclaim();
    logic [63:0] keeper;
    logic [31:0] occupancy;
    int          polls;
    configure_demand_classes(min_int(8, N_CLASSES));
    swap_now();
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;

    // one long-lived token takes every response
    single_initiate(1, keeper);
    gen_returns = 1'b1;
    ret_delay_min = 30;
    ret_delay_max = 60;
    duplicate_pct = 50;
    unknown_pct = 30;

    // saturating triggers, a response offered in every crossing and returns on every port
    link_payload[0] = demand_payload(0);
    flood_on = 1'b1;
    fork
      response_flood(q + 5000, token_of(keeper), xid_of(keeper));
      worst_return_flood();
    join_none
    polls = 0;
    do begin
      wait_crossings(5);
      apb_read(REG_RESP_OCCUPANCY, occupancy);
      polls++;
    end while (occupancy < WORST_FULL && polls < 200);

    for (int round = 0; round < WORST_RECLAIM_ROUNDS; round++) begin
      int first;
      apb_read(REG_RESP_OCCUPANCY, occupancy);
      if (int'(occupancy) > worst_occupancy_max) worst_occupancy_max = int'(occupancy);
      worst_port_flood = round >= WORST_RECLAIM_ROUNDS / 2;
      first = apb_log.size();
      worst_taken.delete();
      for (int i = 0; i < WORST_RECLAIMS_PER_ROUND; i++) begin
        queue_access(1'b1, REG_RECLAIM, worst_reclaim_word(int'(token_of(keeper))));
      end
      wait_apb_idle();
      for (int i = first; i < apb_log.size(); i++) begin
        if (!apb_log[i].write || 32'(apb_log[i].addr) != REG_RECLAIM) continue;
        worst_reclaims++;
        if (int'(occupancy) >= WORST_FULL) worst_reclaims_full++;
        if (apb_log[i].wait_cycles > worst_reclaim_half[worst_port_flood]) begin
          worst_reclaim_half[worst_port_flood] = apb_log[i].wait_cycles;
        end
        if (apb_log[i].wait_cycles > worst_reclaim_longest) begin
          worst_reclaim_longest = apb_log[i].wait_cycles;
          worst_reclaim_occupancy = int'(occupancy);
        end
      end
      wait_cycles(int'(rnd(PHASES)));
    end
    $display("FIGURE wait_worst RECLAIM: %0d writes, %0d of them right after RESP_OCCUPANCY read %0d or more, RESP_OCCUPANCY up to %0d, longest wait %0d cycles with %0d entries read before it (bound %0d)",
             worst_reclaims, worst_reclaims_full, WORST_FULL, worst_occupancy_max,
             worst_reclaim_longest, worst_reclaim_occupancy, access_wait_limit(1'b1, 16'(REG_RECLAIM)));
    $display("FIGURE wait_worst RECLAIM: longest wait %0d cycles with returns of the traffic alone, %0d with every return port requesting",
             worst_reclaim_half[0], worst_reclaim_half[1]);
    if (worst_reclaims_full == 0) begin
      fail($sformatf("no RECLAIM written with %0d or more entries in the response FIFO, at most %0d seen",
                     WORST_FULL, worst_occupancy_max));
    end

    flood_on = 1'b0;
    worst_port_flood = 1'b0;
    link_payload[0] = '0;
    duplicate_pct = 0;
    unknown_pct = 0;

    // The returns queued behind the full FIFO are taken about one per crossing, more than the
    // drain at the end of the test allows.
    busy_force = '1;
    worst_drain_returns();
    busy_force = '0;
  endtask

  function automatic int worst_returns_queued();
    return ret_queue0.size() + ret_queue1.size() + ret_queue2.size() + resp_queue.size();
  endfunction

  task automatic worst_drain_returns();
    longint start;
    longint progress;
    int     left;
    start = q;
    progress = q;
    left = worst_returns_queued();
    $display("[%0t] %0d returns and responses queued at crossing %0d", $time, left, q);
    while (worst_returns_queued() > 0) begin
      wait_crossings(10);
      if (worst_returns_queued() < left) begin
        left = worst_returns_queued();
        progress = q;
      end
      if (q > progress + 400) begin
        fail($sformatf("%0d returns and responses still queued, none taken in 400 crossings", left));
        break;
      end
    end
    $display("[%0t] returns and responses taken in %0d crossings", $time, q - start);
  endtask

  // LONGEST WAIT OF EACH KIND
  function automatic void worst_wait_figures();
    string names[4];
    int    longest[4];
    int    count[4];
    int    limit[4];
    names = '{"LUMI_BIN low-word read", "STATUS read", "RECLAIM write", "RESP_OCCUPANCY read"};
    for (int k = 0; k < 4; k++) begin
      longest[k] = 0;
      count[k] = 0;
      limit[k] = -1;
    end
    foreach (apb_log[i]) begin
      int kind;
      kind = -1;
      if (apb_log[i].err || !apb_log[i].locked || apb_log[i].crossing < longint'(INIT_XINGS)) continue;
      if (worst_bin_low(apb_log[i])) kind = 0;
      else if (!apb_log[i].write && 32'(apb_log[i].addr) == REG_STATUS) kind = 1;
      else if (apb_log[i].write && 32'(apb_log[i].addr) == REG_RECLAIM) kind = 2;
      else if (!apb_log[i].write && 32'(apb_log[i].addr) == REG_RESP_OCCUPANCY) kind = 3;
      if (kind < 0) continue;
      count[kind]++;
      if (apb_log[i].wait_cycles > longest[kind]) longest[kind] = apb_log[i].wait_cycles;
      limit[kind] = access_wait_limit(apb_log[i].write, apb_log[i].addr);
    end
    for (int k = 0; k < 4; k++) begin
      $display("FIGURE wait_worst longest wait of %0d %0ss: %0d cycles, limit %0d", count[k], names[k],
               longest[k], limit[k]);
    end
  endfunction

  task automatic test_wait_worst();
    watchdog_cycles = 400000;
    worst_watch = 1'b1;
    apb_log_on = 1'b1;
    wait_lock();
    links_quiet();
    fork
      worst_polarization();
    join_none
    apb_gap_pct = 0;

    // first swap at the first running crossing, so no bin of the frozen table was hit
    worst_scrub(0, ORDER_UP, -1, 1'b0);
    worst_scrub(1, ORDER_RANDOM, WORST_OLD_BIN, 1'b1);
    worst_scrub(2, ORDER_DOWN, 9, 1'b0);
    worst_scrub(3, ORDER_OLD_BIN, 12, 1'b0);

    // the same scrub with no bin read, for comparison
    worst_scrub(4, ORDER_NONE, -1, 1'b1);
    $display("FIGURE wait_worst longest scrub timed by STATUS: swap at %0d, shown at cycle %0d and clear at cycle %0d from phase 0 of the raise, bound %0d cycles (before crossing r+%0d); %0d bins read as zero and %0d as driven sums",
             worst_scrub_longest_at, worst_scrub_busy_last, worst_scrub_longest,
             longint'(PHASES) * LUMI_BUSY_XINGS, LUMI_BUSY_XINGS, worst_bins_zero, worst_bins_sum);

    worst_reclaim();
    worst_wait_figures();
    apb_gap_pct = 30;
    return_all_tokens(q + 1);
    drain_and_finish(2);
  endtask

  // DISPATCH
  initial begin
    #1;
    if (test_name == "wait_worst") begin
      test_started = 1'b1;
      test_wait_worst();
      finish_requested = 1'b1;
    end
  end
