  // INTERRUPT CHECKS
  logic [31:0] irq_bits_done = '0;  // bits taken through a full case
  longint      irq_cases_done = 0;
  int unsigned case_counter = 0;
  longint      case_before = 0;

  task automatic irq_expect(input logic [31:0] required, input logic [31:0] allowed,
                            input string what);
    logic [31:0] data;
    apb_read(REG_IRQ_STATUS, data);
    if ((data & required) != required) begin
      fail($sformatf("%s: IRQ_STATUS %04h lacks bits %04h", what, data, required & ~data));
    end
    if ((data & ~(required | allowed)) != 0) begin
      fail($sformatf("%s: IRQ_STATUS %04h has unexpected bits %04h", what, data,
                     data & ~(required | allowed)));
    end
  endtask

  task automatic irq_line(input bit level, input string what);
    wait_cycles(3);
    if (irq_o !== level) fail($sformatf("%s: irq_o is %0b, expected %0b", what, irq_o, level));
  endtask

  // Sticky bits, gating by IRQ_ENABLE and W1C, starting with IRQ_ENABLE at zero. A quiet case
  // has no traffic that could raise another bit meanwhile.
  task automatic irq_case(input string what, input logic [31:0] required,
                          input logic [31:0] allowed, input bit quiet);
    irq_expect(required, allowed, what);
    irq_line(1'b0, {what, ", IRQ_ENABLE zero"});
    apb_write(REG_IRQ_ENABLE, required);
    irq_line(1'b1, {what, ", its bits enabled"});
    if (quiet) begin
      if ((allowed & ~required) != 0) apb_write(REG_IRQ_STATUS, allowed & ~required);
      apb_write(REG_IRQ_ENABLE, IRQ_ALL & ~required);
      irq_line(1'b0, {what, ", only the other bits enabled"});
      apb_write(REG_IRQ_ENABLE, required);
    end
    apb_write(REG_IRQ_STATUS, IRQ_ALL & ~required);
    irq_expect(required, quiet ? '0 : IRQ_ALL & ~required, {what, ", after W1C of the other bits"});
    irq_line(1'b1, {what, ", after W1C of the other bits"});
    apb_write(REG_IRQ_STATUS, required);
    irq_expect('0, quiet ? '0 : IRQ_ALL & ~required, {what, ", after W1C of its bits"});
    irq_line(1'b0, {what, ", after W1C of its bits"});
    apb_write(REG_IRQ_ENABLE, 0);
    irq_bits_done = irq_bits_done | required;
    irq_cases_done++;
  endtask

  // Requests three crossings ahead, so a held access never makes them late.
  task automatic request_soon(input int unsigned addr, output longint at);
    at = q + 3;
    request_at(addr, at);
  endtask

  task automatic swap_soon();
    longint at;
    wait_status_clear(32'h1 << ST_SWAP_PENDING | 32'h1 << ST_SWAP_BUSY);
    request_soon(REG_SWAP_AT, at);
    wait_until_crossing(at + 1);
    wait_status_clear(32'h1 << ST_SWAP_PENDING | 32'h1 << ST_SWAP_BUSY);
  endtask

  task automatic snapshot_soon();
    longint at;
    wait_status_clear(32'h1 << ST_SNAP_PENDING | 32'h1 << ST_SNAP_BUSY);
    request_soon(REG_SNAP_AT, at);
    wait_until_crossing(at + 4);
    wait_status_clear(32'h1 << ST_SNAP_PENDING | 32'h1 << ST_SNAP_BUSY);
  endtask

  task automatic lumi_swap_soon();
    longint at;
    wait_status_clear(32'h1 << ST_LUMI_PENDING | 32'h1 << ST_LUMI_BUSY);
    request_soon(REG_LUMI_SWAP_AT, at);
    wait_until_crossing(at + 4);
    wait_status_clear(32'h1 << ST_LUMI_PENDING | 32'h1 << ST_LUMI_BUSY);
  endtask

  task automatic counter_read(input int unsigned addr, output longint value);
    logic [31:0] data;
    snapshot_soon();
    apb_read(addr, data);
    value = longint'(data);
  endtask

  task automatic case_start(input int unsigned addr);
    case_counter = addr;
    counter_read(addr, case_before);
  endtask

  // The counter must have stepped by delta (at least delta when at_least is set).
  task automatic case_finish(input string what, input longint delta, input bit at_least,
                             input logic [31:0] required, input logic [31:0] allowed);
    longint after;
    wait_crossings(8);
    counter_read(case_counter, after);
    $display("[%0t] %s: counter 0x%04h %0d -> %0d", $time, what, case_counter, case_before, after);
    if (at_least ? after - case_before < delta : after - case_before != delta) begin
      fail($sformatf("%s: counter 0x%04h stepped by %0d, expected %s%0d", what, case_counter,
                     after - case_before, at_least ? "at least " : "", delta));
    end
    if (required != 0) begin
      irq_case(what, required, allowed, 1'b1);
    end else begin
      irq_expect('0, allowed, what);
      irq_line(1'b0, what);
    end
  endtask

  task automatic irq_poll(input int bit_index, input longint limit, input string what);
    logic [31:0] data;
    longint      start;
    start = q;
    do begin
      wait_crossings(20);
      apb_read(REG_IRQ_STATUS, data);
    end while (!data[bit_index] && q < start + limit);
    if (!data[bit_index]) fail($sformatf("%s: IRQ_STATUS bit %0d not set within %0d crossings", what,
                                         bit_index, limit));
  endtask

  // STATUS OF EVERY REQUEST
  task automatic status_requests();
    longint at;
    at = q + 30;
    request_at(REG_SWAP_AT, at);
    request_at(REG_SNAP_AT, at + 2);
    request_at(REG_LUMI_SWAP_AT, at + 4);
    apb_write(REG_EVT_RESET_VALUE, 32'h1234);
    request_at(REG_PTR_RESET_AT, at + 6);
    apb_write(REG_XID_LOAD_VALUE, 32'(future_local(at + 8)));
    request_at(REG_XID_LOAD_AT, at + 8);
    apb_touch(REG_STATUS);
    wait_until_crossing(at + 12);
    wait_status_clear(32'h00FC);
    apb_touch(REG_STATUS);
    lumi_swap_soon();
    apb_touch(REG_STATUS);
    for (int b = 0; b <= ST_LUMI_TABLE; b++) begin
      if (b == ST_SWAP_BUSY || b == ST_SNAP_BUSY || b == ST_LUMI_BUSY) continue;
      if (status_set_checks[b] == 0) fail($sformatf("STATUS bit %0d never checked set", b));
      if (b != ST_LOCKED && status_clear_checks[b] == 0) begin
        fail($sformatf("STATUS bit %0d never checked clear", b));
      end
    end
  endtask

  // FAULT CASES, ONE STICKY BIT EACH
  localparam int FAULT_CASES = 19;

  typedef struct {
    string       what;
    int unsigned counter;
    longint      delta;
    bit          at_least;
    logic [31:0] required;
    logic [31:0] allowed;
  } fault_case_t;

  logic [63:0] fault_word;  // Initiate a case keeps between its steps

  function automatic fault_case_t fault_case_of(int index);
    fault_case_t entry;
    int          channel;
    channel = 1 % N_CHANNELS;
    entry.delta = 1;
    entry.at_least = 1'b0;
    entry.allowed = '0;
    case (index)
      0: begin
        entry.what = "strobe in phase 4";
        entry.counter = REG_TIMING_FAULTS;
        entry.required = 32'h1 << IRQ_TIMING;
      end
      1: begin
        entry.what = "PTR_RESET_AT already past";
        entry.counter = REG_LATE_REQUESTS;
        entry.required = 32'h1 << IRQ_LATE;
      end
      2: begin
        entry.what = "extra frame with a bad CRC";
        entry.counter = REG_CRC_ERRORS + 4 * channel;
        entry.required = 32'h1 << IRQ_CRC;
      end
      3: begin
        entry.what = "second frame with one crossing ID";
        entry.counter = REG_SLIPS + 4 * channel;
        entry.required = 32'h1 << IRQ_SLIP;
      end
      4: begin
        entry.what = "dropped frame";
        entry.counter = REG_MISSING + 4 * channel;
        entry.required = 32'h1 << IRQ_MISSING;
      end
      5: begin
        entry.what = "busy glitch on partition 5";
        entry.counter = REG_GLITCHES + 4 * 5;
        entry.required = 32'h1 << IRQ_GLITCH;
      end
      6: begin
        entry.what = "return of token 0";
        entry.counter = REG_RET_UNKNOWN;
        entry.required = 32'h1 << IRQ_UNKNOWN_RET;
      end
      7: begin
        entry.what = "second return of a freed token";
        entry.counter = REG_RET_DUPLICATE + 4;
        entry.required = 32'h1 << IRQ_DUPLICATE_RET;
      end
      8: begin
        entry.what = "response with command 5";
        entry.counter = REG_RESP_BAD_CMD;
        entry.required = 32'h1 << IRQ_INVALID_RESP;
      end
      9: begin
        entry.what = "response for a token never issued";
        entry.counter = REG_RESP_BAD_TOKEN;
        entry.required = 32'h1 << IRQ_INVALID_RESP;
      end
      10: begin
        entry.what = "Initiate inside MIN_GAP";
        entry.counter = REG_VETO_GAP;
        entry.required = 32'h1 << IRQ_DEADTIME;
      end
      11: begin
        entry.what = "bucket 0 full";
        entry.counter = REG_VETO_BUCKET0;
        entry.required = 32'h1 << IRQ_DEADTIME;
      end
      12: begin
        entry.what = "bucket 1 full";
        entry.counter = REG_VETO_BUCKET1;
        entry.required = 32'h1 << IRQ_DEADTIME;
      end
      13: begin
        entry.what = "fourth Initiate in a row";
        entry.counter = REG_VETO_RUN;
        entry.required = 32'h1 << IRQ_DEADTIME;
      end
      14: begin
        entry.what = "response waiting behind two Initiates";
        entry.counter = REG_VETO_RESPONSE;
        entry.required = 32'h1 << IRQ_DEADTIME;
      end
      15: begin
        entry.what = "token pool empty";
        entry.counter = REG_VETO_TOKEN;
        entry.at_least = 1'b1;
        entry.required = 32'h1 << IRQ_TOKEN_VETO;
        entry.allowed = 32'h1 << IRQ_DEADTIME;
      end
      16: begin
        entry.what = "record stream stalled";
        entry.counter = REG_VETO_HISTORY;
        entry.at_least = 1'b1;
        entry.required = 32'h1 << IRQ_HISTORY_VETO;
        entry.allowed = 32'h1 << IRQ_DEADTIME;
      end
      17: begin
        entry.what = "token never returned";
        entry.counter = REG_STALE_FOUND;
        entry.required = 32'h1 << IRQ_STALE;
      end
      default: begin
        entry.what = "quiet traffic";
        entry.counter = REG_INITIATES;
        entry.delta = 0;
        entry.required = '0;
      end
    endcase
    return entry;
  endfunction

  // configuration a case needs before its counter is read
  task automatic fault_setup(input int index);
    case (index)
      7: begin
        single_initiate(1, fault_word);
        push_return(0, q + 1, return_word(token_of(fault_word), xid_of(fault_word)));
        wait_crossings(4);
      end
      10: apb_write(REG_MIN_GAP, 3);
      11: begin
        apb_write(REG_BUCKET0_SIZE, 1);
        apb_write(REG_BUCKET0_PERIOD, 1000);
      end
      12: begin
        apb_write(REG_BUCKET1_SIZE, 1);
        apb_write(REG_BUCKET1_PERIOD, 1000);
      end
      14: begin
        single_initiate(1, fault_word);
        wait_crossings(4);
      end
      17: apb_write(REG_AGE_LIMIT, 1);
      default: ;
    endcase
    if (index >= 10 && index <= 12 || index == 17) swap_soon();
  endtask

  task automatic fault_inject(input int index);
    logic [31:0] data;
    longint      at;
    int          channel;
    channel = 1 % N_CHANNELS;
    at = q + 10;
    case (index)
      0: strobe_wrong_phase = 4;
      1: request_at(REG_PTR_RESET_AT, q - 10);
      2: post_link_event(q + 2, channel, LINK_RAW, (link_phase[channel] + 4) % PHASES,
                         make_frame(16'h0, local_of(q)) ^ FRAME_BITS'(1));
      3: post_link_event(q + 2, channel, LINK_EXTRA, (link_phase[channel] + 4) % PHASES,
                         link_offset[channel]);
      4: post_link_event(q + 2, channel, LINK_DROP, 0, 0);
      5: begin
        // high, three cycles low, high again, with BUSY_HOLD 8
        busy_script.push_back(32'h1 << 5);
        for (int i = 0; i < 3; i++) busy_script.push_back('0);
        busy_script.push_back(32'h1 << 5);
      end
      6: push_return(0, q + 1, return_word(0, 0));
      7: push_return(1, q + 1, return_word(token_of(fault_word), xid_of(fault_word)));
      8: push_response(q + 1, make_word(5, 1, 32'h0000_00FF, 1, 0));
      9: push_response(q + 1, make_word(CMD_ACCEPT, 1, 32'h0000_00FF, N_TOKENS - 1, 0));
      10, 11, 12: begin
        fire_at(at, 0);
        fire_at(at + 2, 1);
        wait_until_crossing(at + 8);
        expect_slot(at + 4, CMD_INITIATE, "first Initiate");
        expect_slot(at + 6, CMD_IGNORE, "Initiate two slots later");
      end
      13: begin
        for (int i = 0; i < 4; i++) fire_at(at + i, i % N_CLASSES);
        wait_until_crossing(at + 10);
        expect_slot(at + 7, CMD_IGNORE, "fourth Initiate in a row");
      end
      14: begin
        fire_at(at - 2, 2 % N_CLASSES);
        fire_at(at - 1, 3 % N_CLASSES);
        fire_at(at, 0);
        push_response(at, make_word(CMD_ABORT, 5, 32'h5555_AAAA, token_of(fault_word),
                                     xid_of(fault_word)));
        wait_until_crossing(at + 8);
        expect_slot(at + 4, CMD_ABORT, "response behind two Initiates");
      end
      15: begin
        link_payload[0] = demand_payload(0);
        irq_poll(IRQ_TOKEN_VETO, (N_TOKENS * 3) / 2 + 200, "token pool empty");
        link_payload[0] = '0;
        wait_crossings(10);
      end
      16: begin
        rec_stall = 1'b1;
        link_payload[0] = demand_payload(0);
        irq_poll(IRQ_HISTORY_VETO, 400, "record stream stalled");
        link_payload[0] = '0;
        wait_crossings(10);
        rec_stall = 1'b0;
        wait_crossings(20);
      end
      17: begin
        single_initiate(2 % N_CLASSES, fault_word);
        irq_poll(IRQ_STALE, N_TOKENS + 4 * 256 + 200, "token never returned");
        apb_read(REG_STALE, data);
        if (!data[31] || data[23:12] != token_of(fault_word) || data[11:0] != xid_of(fault_word)) begin
          fail($sformatf("STALE reads %08h, token %0d with crossing ID %03h expected", data,
                         token_of(fault_word), xid_of(fault_word)));
        end
        apb_write(REG_RECLAIM, {8'b0, data[23:0]});
      end
      default: wait_crossings(40);
    endcase
    return_all_tokens(q + 1);
    if (index == 15) wait_crossings(N_TOKENS / 2 + 20);
  endtask

  task automatic fault_cleanup(input int index);
    case (index)
      10: apb_write(REG_MIN_GAP, 0);
      11: apb_write(REG_BUCKET0_PERIOD, 0);
      12: apb_write(REG_BUCKET1_PERIOD, 0);
      17: apb_write(REG_AGE_LIMIT, 0);
      default: ;
    endcase
    if (index >= 10 && index <= 12 || index == 17) swap_soon();
  endtask

  task automatic test_irq();
    int          order[$];
    fault_case_t entry;
    watchdog_cycles = 4000000;
    wait_lock();
    links_quiet();
    wait_crossings(2);
    apb_touch(REG_STATUS);
    configure_demand_classes(min_int(8, N_CLASSES));
    apb_write(REG_BUSY_HOLD, 8);
    arm_swap_at_start();
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    run_crossings(8);

    status_requests();
    apb_write(REG_IRQ_STATUS, IRQ_ALL);
    irq_expect('0, '0, "after W1C of every bit");

    // the quiet case first, then every fault
    order.push_back(FAULT_CASES - 1);
    for (int i = 0; i < FAULT_CASES - 1; i++) order.push_back(i);
    foreach (order[i]) begin
      entry = fault_case_of(order[i]);
      fault_setup(order[i]);
      case_start(entry.counter);
      fault_inject(order[i]);
      case_finish(entry.what, entry.delta, entry.at_least, entry.required, entry.allowed);
      fault_cleanup(order[i]);
    end

    $display("FIGURE IRQ_STATUS: %0d fault cases, bits %04h set, held against W1C of other bits, cleared by W1C and gating irq_o through IRQ_ENABLE",
             irq_cases_done, irq_bits_done);
    if ((irq_bits_done | (32'h1 << IRQ_HOT) | (32'h1 << IRQ_STUCK)) != IRQ_ALL) begin
      fail($sformatf("IRQ_STATUS bits %04h never taken through a case",
                     IRQ_ALL & ~(irq_bits_done | (32'h1 << IRQ_HOT) | (32'h1 << IRQ_STUCK))));
    end
    read_all_counters();
    drain_and_finish(2);
  endtask

  // BUSY GLITCHES AGAINST THE HOLD
  task automatic test_busy();
    int holds[$];
    int partitions[$];
    watchdog_cycles = 3000000;
    wait_lock();
    links_quiet();
    configure_demand_classes(min_int(8, N_CLASSES));
    for (int k = 0; k < min_int(8, N_CLASSES); k++) demand_classes.push_back(k);
    payload_mode = PAYLOAD_DEMAND;
    demand_pct = 40;
    apb_write(REG_MINBIAS_FACTOR, 3);
    apb_write(REG_BUSY_HOLD, 6);
    arm_swap_at_start();
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    gen_returns = 1'b1;
    ret_delay_min = 2;
    ret_delay_max = 30;

    // partitions 0 to 7 glitch all the time, 8 to 23 now and then, 24 to 31 never
    for (int p = 0; p < 24; p++) begin
      busy_pulse_mask[p] = 1'b1;
      busy_pause_pct[p] = p < 8 ? 3 : 40;
    end
    busy_pulse_max = 3;
    busy_gap_max = 10;
    run_crossings(50);

    holds = '{6, 0, 1, 3, 17, 40, 4, 64, 9};
    for (int p = 0; p < N_PARTITIONS; p++) partitions.push_back(p);
    foreach (holds[i]) begin
      busy_gap_max = holds[i] + 6;
      apb_write(REG_BUSY_HOLD, holds[i]);
      swap_now();
      wait_crossings(250);
      snapshot_now();
      foreach (partitions[p]) apb_touch(REG_GLITCHES + 4 * partitions[p]);
    end
    busy_pulse_mask = '0;
    demand_pct = 0;
    if (busy_initiates_held == 0) fail("no Initiate met a partition held busy by the filter");
    drain_and_finish(2);
  endtask

  // MINIMUM BIAS RATE
  task automatic minbias_counters();
    logic [47:0] raw;
    logic [47:0] accepted;
    snapshot_now();
    read_wide(REG_MB_RAW, raw);
    read_wide(REG_MB_ACCEPTED, accepted);
    $display("FIGURE minimum bias up to crossing %0d: factor %0d, MIN_GAP %0d, MB_RAW %0d (counted %0d), MB_ACCEPTED %0d (Initiates %0d)",
             last_snap_raised, spec_mb_factor, spec_gap_active, raw, spec_mb_raw_snap, accepted,
             snap_port_count[CMD_INITIATE]);
    if (longint'(raw) != spec_mb_raw_snap) fail($sformatf("MB_RAW %0d, %0d requests counted", raw,
                                                          spec_mb_raw_snap));
    if (longint'(accepted) != snap_port_count[CMD_INITIATE]) begin
      fail($sformatf("MB_ACCEPTED %0d, %0d Initiates seen before the snapshot", accepted,
                     snap_port_count[CMD_INITIATE]));
    end
  endtask

  task automatic minbias_phase(input int factor, input int gap, input int crossings);
    apb_write(REG_MINBIAS_FACTOR, factor);
    apb_write(REG_MIN_GAP, gap);
    swap_now();
    wait_crossings(crossings);
    minbias_counters();
  endtask

  task automatic test_minbias();
    int factors[$];
    int gaps[$];
    int lengths[$];
    watchdog_cycles = 2000000;
    wait_lock();
    links_quiet();
    write_action(MINBIAS_ENTRY, CMD_INITIATE, 7, 32'hFFFF_FFFF);
    apb_write(REG_MINBIAS_FACTOR, 7);
    arm_swap_at_start();
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    gen_returns = 1'b1;
    ret_delay_min = 2;
    ret_delay_max = 20;
    mb_slot_check = 1'b1;
    run_crossings(400);
    minbias_counters();

    // factor, MIN_GAP and length of each phase, with 20 after 200 lowered below the count
    factors = '{3, 1, 2, 1, 4, 200, 20, 0};
    gaps = '{0, 0, 2, 3, 1, 0, 0, 0};
    lengths = '{300, 200, 200, 200, 200, 50, 100, 100};
    foreach (factors[i]) minbias_phase(factors[i], gaps[i], lengths[i]);
    mb_slot_check = 1'b0;
    drain_and_finish(2);
  endtask
