  // APB ACCESS TASKS
  task automatic apb_access(input bit write, input int unsigned addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    apb_req_t request;
    int       id;
    id = apb_next_id++;
    request.id = id;
    request.write = write;
    request.addr = 16'(addr);
    request.data = data;
    request.strb = strb;
    apb_queue.push_back(request);
    while (apb_completions <= id) @(negedge clk_i);
    rdata = apb_result_data[id];
    err = apb_result_err[id];
    apb_result_data.delete(id);
    apb_result_err.delete(id);
    apb_result_aborted.delete(id);
  endtask

  task automatic apb_write(input int unsigned addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          err;
    apb_access(1'b1, addr, data, 4'hF, rdata, err);
  endtask

  task automatic apb_write_strobe(input int unsigned addr, input logic [31:0] data,
                                  input logic [3:0] strb, output bit err);
    logic [31:0] rdata;
    apb_access(1'b1, addr, data, strb, rdata, err);
  endtask

  task automatic apb_read(input int unsigned addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, '0, 4'hF, data, err);
  endtask

  task automatic apb_read_err(input int unsigned addr, output logic [31:0] data, output bit err);
    apb_access(1'b0, addr, '0, 4'hF, data, err);
  endtask

  task automatic apb_touch(input int unsigned addr);
    logic [31:0] data;
    apb_read(addr, data);
  endtask

  task automatic read_wide(input int unsigned addr, output logic [47:0] value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(addr, low);
    apb_read(addr + 4, high);
    value = {high[15:0], low};
  endtask

  // WAITING
  task automatic wait_crossings(input longint count);
    longint target;
    while (!(locked && q >= 0)) @(negedge clk_i);
    target = q + count;
    while (q < target) @(negedge clk_i);
  endtask

  task automatic wait_until_crossing(input longint crossing);
    while (!(locked && q >= crossing)) @(negedge clk_i);
  endtask

  task automatic wait_phase(input int at_phase);
    @(negedge clk_i);
    while (!(locked && q >= 0 && phase == at_phase)) @(negedge clk_i);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic wait_lock();
    while (!(locked && q >= 0)) @(negedge clk_i);
  endtask

  // CLASS AND ACTION TABLES
  logic [255:0] staged_mask = '0;
  logic [255:0] staged_value = '0;
  logic [31:0]  staged_idle = '0;
  bit           staged_enable = 1'b0;
  bit           staged_unknown = 1'b1;

  task automatic stage_word(input int unsigned addr, input logic [31:0] old_value,
                            input logic [31:0] new_value, input bit force_write);
    if (force_write || old_value != new_value) apb_write(addr, new_value);
  endtask

  // Only staging words that differ from the last row are written, to save start-up time.
  task automatic write_class(input int k, input logic [255:0] mask, input logic [255:0] value,
                             input logic [31:0] idle, input bit enable);
    for (int w = 0; w < 8; w++) begin
      stage_word(REG_STAGE_MASK + 4 * w, staged_mask[32*w+:32], mask[32*w+:32], staged_unknown);
      stage_word(REG_STAGE_VALUE + 4 * w, staged_value[32*w+:32], value[32*w+:32], staged_unknown);
    end
    stage_word(REG_STAGE_IDLE, staged_idle, idle, staged_unknown);
    stage_word(REG_STAGE_ENABLE, 32'(staged_enable), 32'(enable), staged_unknown);
    staged_unknown = 1'b0;
    staged_mask = mask;
    staged_value = value;
    staged_idle = idle;
    staged_enable = enable;
    apb_write(REG_ROW_WRITE, 32'(k));
  endtask

  task automatic forget_staging();
    staged_unknown = 1'b1;
  endtask

  // Reads a row back into the staging registers and compares through the model.
  task automatic read_class(input int k);
    apb_write(REG_ROW_READ, 32'(k));
    for (int w = 0; w < 8; w++) begin
      apb_touch(REG_STAGE_MASK + 4 * w);
      apb_touch(REG_STAGE_VALUE + 4 * w);
    end
    apb_touch(REG_STAGE_IDLE);
    apb_touch(REG_STAGE_ENABLE);
    forget_staging();
  endtask

  task automatic write_action(input int entry, input int unsigned command, input int unsigned daq,
                              input logic [31:0] mask);
    apb_write(REG_ACTION_MASK + 8 * entry, mask);
    apb_write(REG_ACTION_CMD + 8 * entry, {24'b0, 4'(daq), 4'(command)});
  endtask

  task automatic read_action(input int entry);
    apb_touch(REG_ACTION_CMD + 8 * entry);
    apb_touch(REG_ACTION_MASK + 8 * entry);
  endtask

  task automatic write_factor(input int k, input int unsigned factor);
    apb_write(REG_FACTOR + 4 * k, factor);
  endtask

  // A class that matches one pattern on one channel.
  function automatic void pattern_class(input int channel, input logic [15:0] bits,
                                        input logic [15:0] pattern, output logic [255:0] mask,
                                        output logic [255:0] value);
    mask = '0;
    value = '0;
    mask[16*channel+:16] = bits;
    value[16*channel+:16] = pattern & bits;
  endfunction

  function automatic void random_class(output logic [255:0] mask, output logic [255:0] value,
                                       output logic [31:0] idle);
    int channels;
    mask = '0;
    value = '0;
    channels = rnd_range(1, 2);
    for (int i = 0; i < channels; i++) begin
      int channel;
      int bits;
      channel = int'(rnd(N_CHANNELS));
      bits = rnd_range(2, 5);
      for (int b = 0; b < bits; b++) begin
        int position;
        position = 16 * channel + int'(rnd(16));
        mask[position] = 1'b1;
        value[position] = 1'(rnd(2));
      end
    end
    // bits past the build's word must be ignored
    if (WORD_BITS < 256 && chance(10)) begin
      mask[WORD_BITS+int'(rnd(256-WORD_BITS))] = 1'b1;
    end
    idle = chance(20) ? (32'b1 << rnd(32)) : '0;
  endfunction

  // REQUESTS
  task automatic request_at(input int unsigned addr, input longint crossing);
    apb_write(addr, 32'(crossing));
  endtask

  function automatic longint later_of(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Crossing from which none of the bits may read one: the raise of each request still
  // pending, then the busy bounds after it.
  function automatic longint status_clear_by(logic [31:0] bits);
    longint by;
    by = q;
    if (bits[ST_SWAP_PENDING] && swap_pending) by = later_of(by, swap_raise);
    if (bits[ST_SWAP_BUSY]) by = later_of(by, (swap_pending ? swap_raise : last_swap_raised) + SWAP_BUSY_XINGS);
    if (bits[ST_SNAP_PENDING] && snap_pending) by = later_of(by, snap_raise);
    if (bits[ST_SNAP_BUSY]) by = later_of(by, (snap_pending ? snap_raise : last_snap_raised) + SWAP_BUSY_XINGS);
    if (bits[ST_LUMI_PENDING] && lumi_pending) by = later_of(by, lumi_raise);
    if (bits[ST_LUMI_BUSY]) by = later_of(by, (lumi_pending ? lumi_raise : last_lumi_raised) + LUMI_BUSY_XINGS);
    if (bits[ST_PTR_PENDING] && ptr_pending) by = later_of(by, ptr_raise);
    if (bits[ST_XID_PENDING] && xid_pending) by = later_of(by, xid_raise);
    return by;
  endfunction

  task automatic wait_status_clear(input logic [31:0] bits);
    logic [31:0] status;
    do begin
      apb_read(REG_STATUS, status);
      if ((status & bits) != 0 && q > status_clear_by(bits)) begin
        fail($sformatf("STATUS bits %08h still set in crossing %0d, clear from crossing %0d on: %08h",
                       bits, q, status_clear_by(bits), status));
        return;
      end
    end while ((status & bits) != 0);
  endtask

  // Waits until a luminosity swap requested this many crossings ahead is not held back by the
  // previous one.
  task automatic wait_lumi_spacing(input longint ahead);
    if (lumi_swaps_raised > 0) wait_until_crossing(last_lumi_raised + LUMI_SWAP_SPACING - ahead);
  endtask

  // configuration swap as soon as software can have it
  task automatic swap_now();
    request_at(REG_SWAP_AT, q + 1);
    while (swap_pending) @(negedge clk_i);
    wait_status_clear(32'h1 << ST_SWAP_PENDING | 32'h1 << ST_SWAP_BUSY);
  endtask

  task automatic snapshot_now();
    request_at(REG_SNAP_AT, q + 1);
    wait_crossings(5);
    wait_status_clear(32'h1 << ST_SNAP_PENDING | 32'h1 << ST_SNAP_BUSY);
  endtask

  task automatic lumi_swap_now();
    request_at(REG_LUMI_SWAP_AT, q + 1);
    wait_crossings(5);
    wait_status_clear(32'h1 << ST_LUMI_PENDING | 32'h1 << ST_LUMI_BUSY);
  endtask

  // COUNTER READBACK
  task automatic read_link_counters(output longint crc_total);
    logic [31:0] data;
    crc_total = 0;
    for (int c = 0; c < N_CHANNELS; c++) begin
      apb_read(REG_CRC_ERRORS + 4 * c, data);
      crc_total += data;
      apb_touch(REG_SLIPS + 4 * c);
      apb_touch(REG_MISSING + 4 * c);
      apb_touch(REG_HOT_EVENTS + 4 * c);
      apb_touch(REG_STUCK_EVENTS + 4 * c);
    end
    for (int w = 0; w < (WORD_BITS + 31) / 32; w++) begin
      apb_touch(REG_SW_MASK + 4 * w);
      apb_touch(REG_AUTO_MASK + 4 * w);
      apb_touch(REG_HOT + 4 * w);
      apb_touch(REG_STUCK1 + 4 * w);
      apb_touch(REG_STUCK0 + 4 * w);
    end
  endtask

  task automatic read_all_counters();
    logic [47:0] wide;
    longint      crc_total;
    apb_touch(REG_IRQ_STATUS);
    apb_touch(REG_TIMING_FAULTS);
    apb_touch(REG_LATE_REQUESTS);
    read_link_counters(crc_total);
    for (int p = 0; p < N_PARTITIONS; p++) apb_touch(REG_GLITCHES + 4 * p);
    for (int k = 0; k < N_CLASSES; k++) begin
      read_wide(REG_RAW + 8 * k, wide);
      read_wide(REG_ACCEPTED + 8 * k, wide);
      read_wide(REG_INPUT_COUNT + 8 * k, wide);
    end
    read_wide(REG_MB_RAW, wide);
    read_wide(REG_MB_ACCEPTED, wide);
    for (int s = 0; s < N_RETURN_PORTS; s++) begin
      apb_touch(REG_RET_VALID + 4 * s);
      apb_touch(REG_RET_UNKNOWN + 4 * s);
      apb_touch(REG_RET_DUPLICATE + 4 * s);
    end
    apb_touch(REG_STALE_FOUND);
    for (int i = 0; i < N_CMD_COUNTERS; i++) apb_touch(REG_CMD_COUNTERS + 4 * i);
    apb_touch(REG_RECORDS_SENT);
  endtask

  task automatic read_config();
    apb_touch(REG_ID);
    apb_touch(REG_PARAMS);
    apb_touch(REG_IRQ_ENABLE);
    apb_touch(REG_EVT_RESET_VALUE);
    apb_touch(REG_XID_LOAD_VALUE);
    for (int a = REG_ALIGN_LATENCY; a <= REG_AGE_LIMIT; a += 4) apb_touch(a);
    for (int c = 0; c < N_CHANNELS; c++) apb_touch(REG_NOFIRE + 4 * c);
    for (int g = 0; g < N_BUSY_GROUPS; g++) apb_touch(REG_GROUP_MASK + 4 * g);
  endtask

  // TOKEN CONSERVATION AT A QUIET POINT
  // All partitions are held busy so no Initiate is issued, and the streams drain first.
  // quiet_hold keeps the stale poller's reclaims away from the two count reads.
  bit quiet_hold = 1'b0;

  task automatic quiet_point_check();
    logic [N_PARTITIONS-1:0] saved_force;
    logic [31:0]             free_count;
    logic [31:0]             allocated;
    logic [31:0]             occupancy;
    int                      polls;
    saved_force = busy_force;
    busy_force = '1;
    quiet_hold = 1'b1;
    wait_crossings(6);
    polls = 0;
    while (resp_queue.size() > 0 || ret_queue0.size() > 0 || ret_queue1.size() > 0 ||
           ret_queue2.size() > 0 || reclaim_queue.size() > 0) begin
      wait_crossings(4);
      polls++;
      if (polls > 2000) begin
        fail("return and response queues do not drain at a quiet point");
        break;
      end
    end
    wait_crossings(4);
    polls = 0;
    do begin
      apb_read(REG_RESP_OCCUPANCY, occupancy);
      polls++;
      if (polls > 400) begin
        fail($sformatf("response FIFO still holds %0d entries at a quiet point", occupancy));
        break;
      end
      if (occupancy != 0) wait_crossings(2);
    end while (occupancy != 0);
    wait_crossings(3);
    apb_read(REG_FREE_COUNT, free_count);
    apb_read(REG_ALLOCATED_COUNT, allocated);
    conservation_checks++;
    if (free_count + allocated != N_TOKENS) begin
      fail($sformatf("FREE_COUNT %0d + ALLOCATED_COUNT %0d is not %0d", free_count, allocated,
                     N_TOKENS));
    end
    free_count_checks++;
    if (longint'(free_count) != model_free) begin
      fail($sformatf("FREE_COUNT %0d at a quiet point, model %0d", free_count, model_free));
    end
    $display("[%0t] quiet point at crossing %0d: free %0d, allocated %0d, model free %0d", $time,
             q, free_count, allocated, model_free);
    busy_force = saved_force;
    quiet_hold = 1'b0;
  endtask

  // TRAFFIC
  bit gen_returns = 1'b0;
  int ret_pct = 100;
  int ret_delay_min = 2;
  int ret_delay_max = 40;
  int reclaim_pct = 0;
  bit gen_responses = 1'b0;
  int resp_pct = 25;
  int resp_delay_min = 0;
  int resp_delay_max = 6;
  int duplicate_pct = 0;
  int unknown_pct = 0;
  int bad_response_pct = 0;
  int wrong_xid_pct = 0;
  bit token_known[N_TOKENS];

  function automatic logic [63:0] random_response(int unsigned token, int unsigned xid);
    int unsigned command;
    command = chance(50) ? CMD_ABORT : CMD_ACCEPT;
    return make_word(command, rnd(16), rnd32(), token, xid);
  endfunction

  function automatic logic [31:0] return_word(int unsigned token, int unsigned xid);
    return {8'(rnd(256)), 12'(token), 12'(xid)};
  endfunction

  function automatic int unsigned unknown_token();
    int unsigned token;
    if (N_TOKENS < 4096 && chance(30)) return N_TOKENS + rnd(4096 - N_TOKENS);
    token = rnd(N_TOKENS);
    if (token != 0 && !token_known[token]) return token;
    return 0;
  endfunction

  function automatic void on_initiate(longint slot, logic [63:0] word);
    int unsigned token;
    int unsigned xid;
    longint      return_at;
    token = token_of(word);
    xid = xid_of(word);
    if (token < N_TOKENS) token_known[token] = 1'b1;
    return_at = slot + rnd_range(ret_delay_min, ret_delay_max);
    if (gen_responses && chance(resp_pct)) begin
      push_response(slot + rnd_range(resp_delay_min, resp_delay_max), random_response(token, xid));
    end
    if (gen_returns && chance(ret_pct)) begin
      int source;
      source = (reclaim_pct > 0 && chance(reclaim_pct)) ? 3 : int'(rnd(3));
      push_return(source, return_at, return_word(token, xid));
      if (duplicate_pct > 0 && chance(duplicate_pct)) begin
        push_return(int'(rnd(3)), return_at + rnd_range(0, 4), return_word(token, xid));
      end
    end
    if (unknown_pct > 0 && chance(unknown_pct)) begin
      push_return(int'(rnd(3)), slot + rnd(10), return_word(unknown_token(), rnd(4096)));
    end
    if (wrong_xid_pct > 0 && chance(wrong_xid_pct)) begin
      push_return(int'(rnd(3)), slot + rnd(10), return_word(token, (xid + 1 + rnd(4095)) % 4096));
    end
    if (bad_response_pct > 0 && chance(bad_response_pct)) begin
      logic [63:0] response;
      response = random_response(token, xid);
      case (rnd(3))
        0: response[63:60] = chance(50) ? 4'(rnd(2)) : 4'(4 + rnd(12));
        1: response[11:0] = 12'(xid + 1 + rnd(4095));
        default: response[23:12] = 12'(unknown_token());
      endcase
      push_response(slot + rnd(6), response);
    end
  endfunction

  // Software reclaims run in their own process and share the APB driver with the test.
  task automatic reclaim_process();
    forever begin
      while (!(locked && reclaim_queue.size() > 0 && reclaim_queue[0].at <= q)) @(negedge clk_i);
      begin
        stream_item_t item;
        item = reclaim_queue.pop_front();
        apb_write(REG_RECLAIM, item.data[31:0]);
      end
    end
  endtask

  // STANDARD CONFIGURATION
  int unsigned minbias_factor = 0;

  task automatic configure_random_run(input int factor_max, input int past_max, input int future_max);
    logic [255:0] mask;
    logic [255:0] value;
    logic [31:0]  idle;
    for (int k = 0; k < N_CLASSES; k++) begin
      random_class(mask, value, idle);
      write_class(k, mask, value, idle, !chance(10));
    end
    for (int e = 0; e < N_CLASSES; e++) begin
      write_action(e, chance(90) ? CMD_INITIATE : CMD_IGNORE, rnd(16),
                   chance(80) ? 32'hFFFF_FFFF : rnd32() | rnd32());
      write_factor(e, rnd_range(1, factor_max));
    end
    write_action(MINBIAS_ENTRY, CMD_INITIATE, rnd(16), 32'hFFFF_FFFF);
    apb_write(REG_MINBIAS_FACTOR, minbias_factor);
    apb_write(REG_INTERACTION_LO, rnd32() & rnd32());
    apb_write(REG_INTERACTION_HI, rnd32() & rnd32());
    apb_write(REG_PAST_WINDOW, rnd_range(0, past_max));
    apb_write(REG_FUTURE_WINDOW, rnd_range(0, future_max));
    for (int c = 0; c < N_CHANNELS; c++) apb_write(REG_NOFIRE + 4 * c, 16'(rnd32()));
    for (int g = 0; g < N_BUSY_GROUPS; g++) apb_write(REG_GROUP_MASK + 4 * g, rnd32() & rnd32());
  endtask

  // deadtime, busy filter and software masks for the random runs
  task automatic configure_random_extras();
    apb_write(REG_BUSY_HOLD, chance(60) ? rnd_range(1, 12) : 0);
    apb_write(REG_MIN_GAP, chance(30) ? rnd_range(1, 3) : 0);
    if (chance(30)) begin
      apb_write(REG_BUCKET0_SIZE, rnd_range(2, 6));
      apb_write(REG_BUCKET0_PERIOD, rnd_range(5, 30));
    end
    if (chance(30)) begin
      apb_write(REG_BUCKET1_SIZE, rnd_range(4, 12));
      apb_write(REG_BUCKET1_PERIOD, rnd_range(2, 10));
    end
    randomize_software_mask();
  endtask

  task automatic randomize_software_mask();
    for (int w = 0; w < WORD_BITS / 32; w++) begin
      apb_write(REG_SW_MASK + 4 * w, chance(50) ? rnd32() & rnd32() & rnd32() : '0);
    end
  endtask

  // links on every channel with a fixed arrival offset inside the alignment window
  task automatic links_clean();
    for (int c = 0; c < N_CHANNELS; c++) begin
      link_on[c] = 1'b1;
      link_offset[c] = rnd_range(0, 3);
      link_phase[c] = int'(rnd(PHASES));
      link_payload[c] = '0;
      link_hot[c] = '0;
      link_force_one[c] = '0;
      link_force_zero[c] = '0;
    end
    payload_mode = PAYLOAD_RANDOM;
    link_drop_permille = 0;
    links_enabled = 1'b1;
  endtask

  task automatic streams_random();
    resp_valid_pct = 60;
    ret_valid_pct = 60;
    rec_ready_pct = 70;
    gen_returns = 1'b1;
    gen_responses = 1'b1;
  endtask

  // Ends the traffic: no new Initiate, streams drained, records taken, counters compared.
  // The window is the longest future window still in use, so every record can close.
  task automatic drain_and_finish(input int window);
    longint start;
    busy_force = '1;
    rec_stall = 1'b0;
    rec_ready_pct = 100;
    wait_crossings(12);
    start = q;
    while (resp_queue.size() > 0 || ret_queue0.size() > 0 || ret_queue1.size() > 0 ||
           ret_queue2.size() > 0 || reclaim_queue.size() > 0 || expected_records.size() > 0 ||
           initiates.size() > 0) begin
      wait_crossings(4);
      if (q > start + window + 2000) begin
        fail("traffic does not drain");
        break;
      end
    end
    wait_crossings(8);
    if (expected_records.size() != 0) fail($sformatf("%0d records never taken", expected_records.size()));
    if (records_unmatched.size() != 0 || initiates.size() != 0) begin
      fail($sformatf("%0d Initiates without a record, %0d records without an Initiate",
                     initiates.size(), records_unmatched.size()));
    end
    quiet_point_check();
    snapshot_now();
    read_all_counters();
  endtask
