  // LINK DRIVER
  localparam int unsigned LINK_NORMAL = 0;
  localparam int unsigned LINK_DROP = 1;  // no frame this crossing
  localparam int unsigned LINK_CORRUPT = 2;  // XOR value into the frame
  localparam int unsigned LINK_EXTRA = 3;  // extra frame, value is its arrival offset
  localparam int unsigned LINK_OFFSET = 4;  // new arrival offset from this crossing on
  localparam int unsigned LINK_RAW = 5;  // raw 44-bit frame in value
  localparam int unsigned LINK_PHASE = 6;  // new frame phase from this crossing on
  localparam int unsigned LINK_PAYLOAD = 7;  // payload of this crossing's regular frame

  localparam int unsigned PAYLOAD_RANDOM = 0;
  localparam int unsigned PAYLOAD_FIXED = 1;
  localparam int unsigned PAYLOAD_SPARSE = 2;  // each bit set with probability 1/4
  localparam int unsigned PAYLOAD_DEMAND = 3;  // payload of a listed class, or zero

  typedef struct {
    longint at;
    int     channel;
    int     kind;
    int     phase;
    longint value;
  } link_event_t;

  bit                    links_enabled = 1'b0;
  bit                    link_on[N_CHANNELS];
  int                    link_offset[N_CHANNELS];
  int                    link_phase[N_CHANNELS];
  logic [15:0]           link_payload[N_CHANNELS];
  logic [15:0]           link_hot[N_CHANNELS];  // bits set in three crossings of four
  logic [15:0]           link_force_one[N_CHANNELS];
  logic [15:0]           link_force_zero[N_CHANNELS];
  int                    payload_mode = PAYLOAD_RANDOM;
  int                    demand_pct = 0;
  int                    demand_classes[$];
  int                    demand_banks = 0;  // bank payloads when not zero
  int                    link_drop_permille = 0;
  link_event_t           link_events[$];
  logic [FRAME_BITS-1:0] plan_frame[N_CHANNELS][PHASES];
  bit                    plan_valid[N_CHANNELS][PHASES];

  // Free-running links number their frames from the experiment crossing number, which counts
  // strobes from time zero and keeps counting through a block reset, instead of from the
  // block's expected local crossing ID.
  bit                    link_free_running = 1'b0;
  longint                link_crossing = 0;  // of the cycle being driven

  // Every frame of the CRC sweep carries one pattern from this list.
  bit                    crc_sweep = 1'b0;
  logic [FRAME_BITS-1:0] crc_patterns[$];
  longint                crc_injected = 0;
  longint                crc_sweep_last = -1;  // last crossing with an injected frame

  // BUSY DRIVER
  logic [N_PARTITIONS-1:0] busy_random_mask = '0;
  int                      busy_start_permille = 0;
  int                      busy_len_min = 1;
  int                      busy_len_max = 20;
  int                      glitch_permille = 0;
  logic [N_PARTITIONS-1:0] busy_force = '0;
  logic [N_PARTITIONS-1:0] busy_script[$];  // one value per cycle, ORed in
  int                      busy_left[N_PARTITIONS];

  // Pulses of 1 to busy_pulse_max cycles with gaps of 1 to busy_gap_max cycles, so most gaps
  // are shorter than the hold, and an occasional long pause that lets the line go idle.
  logic [N_PARTITIONS-1:0] busy_pulse_mask = '0;
  int                      busy_pulse_max = 3;
  int                      busy_gap_max = 8;
  int                      busy_pause_pct[N_PARTITIONS];
  int                      busy_high_left[N_PARTITIONS];
  int                      busy_low_left[N_PARTITIONS];

  // LUMINOSITY DRIVER
  typedef struct {
    logic [LUMI_BITS-1:0] lumi;
    logic [POL_BITS-1:0]  pol;
  } lumi_item_t;

  lumi_item_t lumi_plan[longint];  // by port crossing
  int         lumi_default_pol = -1;  // random when negative

  // STROBE FAULTS
  int strobe_extra_permille = 0;
  int strobe_missing_permille = 0;
  longint strobe_extra_count = 0;
  longint strobe_missing_count = 0;
  int     strobe_wrong_phase = -1;  // one strobe in this phase
  longint strobe_wrong_count = 0;

  // STREAMS
  typedef struct {
    longint      at;
    logic [63:0] data;
  } stream_item_t;

  stream_item_t resp_queue[$];
  stream_item_t ret_queue0[$];
  stream_item_t ret_queue1[$];
  stream_item_t ret_queue2[$];
  stream_item_t reclaim_queue[$];
  int           resp_valid_pct = 50;
  int           ret_valid_pct = 50;
  bit           resp_showing = 1'b0;
  bit [2:0]     ret_showing = '0;
  int           rec_ready_pct = 100;
  bit           rec_stall = 1'b0;

  // APB DRIVER
  localparam int unsigned APB_IDLE = 0;
  localparam int unsigned APB_SETUP = 1;
  localparam int unsigned APB_ACCESS = 2;

  typedef struct {
    int          id;
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_req_t;

  apb_req_t    apb_queue[$];
  int          apb_next_id = 0;
  int          apb_completions = 0;
  logic [31:0] apb_result_data[int];
  bit          apb_result_err[int];
  bit          apb_result_aborted[int];
  int          apb_state = APB_IDLE;
  bit          apb_completed = 1'b0;
  int          apb_wait = 0;  // access cycles with pready_o low
  bit          apb_wait_reported = 1'b0;
  int          apb_gap_pct = 30;
  longint      apb_setup_crossing = -1;  // of the latest access
  bit          strobe_hold = 1'b0;  // no strobe while set
  logic [3:0]  apb_setup_strb = 4'hF;  // of the latest access

  // what the first cycle after a reset presented
  bit          release_apb = 1'b0;
  bit          release_stream = 1'b0;

  // REGISTER MAP
  localparam int unsigned MAP_UNMAPPED = 0;
  localparam int unsigned MAP_READ_ONLY = 1;
  localparam int unsigned MAP_WRITABLE = 2;

  function automatic bit in_range(int unsigned offset, int unsigned first, int unsigned last);
    return offset >= first && offset <= last;
  endfunction

  // Access class of an aligned address, from the register map alone. Sizes are those of the
  // register map, which keeps every register of absent channels and classes mapped.
  function automatic int unsigned map_access(int unsigned addr);
    int unsigned offset;
    offset = addr & 'hFFF;
    case (addr >> 12)
      0: begin
        if (offset == 'h010 || offset == 'h014 || in_range(offset, 'h040, 'h058) ||
            in_range(offset, 'h100, 'h138) || in_range(offset, 'h140, 'h17C) ||
            in_range(offset, 'h180, 'h19C)) begin
          return MAP_WRITABLE;
        end
        if (offset == 'h000 || offset == 'h004 || offset == 'h00C || offset == 'h018 ||
            offset == 'h01C || offset == 'h060 || offset == 'h064) begin
          return MAP_READ_ONLY;
        end
        return MAP_UNMAPPED;
      end
      1: begin
        if (in_range(offset, 'h000, 'h03C)) return MAP_WRITABLE;
        if (in_range(offset, 'h040, 'h09C) || in_range(offset, 'h100, 'h23C)) return MAP_READ_ONLY;
        return MAP_UNMAPPED;
      end
      2: begin
        if (in_range(offset, 'h000, 'h044) || offset == 'h080 || offset == 'h084) return MAP_WRITABLE;
        if (in_range(offset, 'h100, 'h17C)) return MAP_READ_ONLY;
        return MAP_UNMAPPED;
      end
      3: begin
        if (in_range(offset, 'h000, 'h0FC)) return MAP_WRITABLE;
        if (in_range(offset, 'h100, 'h50C)) return MAP_READ_ONLY;
        return MAP_UNMAPPED;
      end
      4: begin
        if (offset == 'h000) return MAP_WRITABLE;
        if (in_range(offset, 'h004, 'h00C) || in_range(offset, 'h100, 'h10C) ||
            in_range(offset, 'h120, 'h12C) || in_range(offset, 'h140, 'h14C) || offset == 'h160) begin
          return MAP_READ_ONLY;
        end
        return MAP_UNMAPPED;
      end
      5: begin
        if (offset < 8 * ACTION_ROWS) return MAP_WRITABLE;
        if (in_range(offset, 'h400, 'h434) || offset == 'h440) return MAP_READ_ONLY;
        return MAP_UNMAPPED;
      end
      6: return offset <= 'h004 ? MAP_READ_ONLY : MAP_UNMAPPED;
      7: return offset <= 'h1FC ? MAP_READ_ONLY : MAP_UNMAPPED;
      default: return MAP_READ_ONLY;
    endcase
  endfunction

  // ACCESS WAITS
  // Longest wait of each kind of access, in cycles from its setup cycle to its completing cycle,
  // from the table of section "Access waits" of the interface specification.
  localparam int unsigned REFUSED_WAIT = 2;  // refused before any unit sees it
  localparam int unsigned PAGE0_READ_WAIT = 5;
  localparam int unsigned PAGE0_WRITE_WAIT = 7;
  localparam int unsigned LINK_WAIT = 10;
  localparam int unsigned STAGING_WAIT = 17;  // behind a row request
  localparam int unsigned GLITCHES_WAIT = 19;  // behind a row request, then the counter RAM slot
  localparam int unsigned ROW_READ_WAIT = 24;  // behind a row request, then a class RAM slot no bank flip takes
  localparam int unsigned PRESCALE_WAIT = 4;
  localparam int unsigned TOKEN_WAIT = 7;
  localparam int unsigned COUNTER_WAIT = 5;  // command counters and RESP_OCCUPANCY
  localparam int unsigned HISTORY_WAIT = 6;
  localparam int unsigned LUMI_WAIT = 4;  // INPUT_COUNT and LUMI_BIN high words
  localparam int unsigned CLASS_INIT_WAIT = 18;  // class page in the start-up interval
  localparam int unsigned PRESCALE_INIT_WAIT = 66;
  localparam int unsigned ACTION_INIT_WAIT = 134;

  // An unmapped word of pages 1 to 7 is refused by its unit within the longest wait of its page.
  // The bound follows the cycle it is asked for, so a token or luminosity access that completes
  // from crossing 1024 on gets the bound of a taken access.
  function automatic int access_wait_limit(bit write, logic [15:0] addr, logic [3:0] strb = 4'hF);
    int unsigned word;
    int          limit;
    bit          startup;
    word = 32'(addr);

    // Signed compare, because q reads -1 until crossing 0 and INIT_XINGS is unsigned.
    startup = q < longint'(INIT_XINGS);

    // refused in the register block
    if (addr[1:0] != 2'd0 || (write && strb != 4'hF)) return REFUSED_WAIT;
    if (startup && refused_until_running(addr)) return REFUSED_WAIT;

    case (addr[15:12])
      4'd0: begin
        int unsigned access;
        access = map_access(word);
        if (access == MAP_UNMAPPED || (write && access == MAP_READ_ONLY)) limit = REFUSED_WAIT;
        else if (!write) limit = PAGE0_READ_WAIT;
        else if (word == REG_SWAP_AT || word == REG_SNAP_AT || word >= REG_ALIGN_LATENCY)
          limit = APB_WAIT_LIMIT;
        else limit = PAGE0_WRITE_WAIT;
      end
      4'd1: limit = LINK_WAIT;
      4'd2: begin
        if (word <= REG_STAGE_ENABLE) limit = STAGING_WAIT;
        else if (word == REG_ROW_WRITE) limit = write ? APB_WAIT_LIMIT : STAGING_WAIT;
        else if (word == REG_ROW_READ) limit = ROW_READ_WAIT;
        else if (word >= REG_GLITCHES && word < REG_GLITCHES + 4 * N_PARTITIONS)
          limit = write ? STAGING_WAIT : GLITCHES_WAIT;
        else limit = APB_WAIT_LIMIT;
        if (startup && limit < CLASS_INIT_WAIT) limit = CLASS_INIT_WAIT;
      end
      4'd3: begin
        if (word < REG_RAW) limit = write ? APB_WAIT_LIMIT : PRESCALE_WAIT;
        else if (word < REG_MB_RAW)
          limit = (!write && addr[2:0] == 3'd0) ? APB_WAIT_LIMIT : PRESCALE_WAIT;
        else if (word < REG_MB_ACCEPTED + 8) limit = PRESCALE_WAIT;
        else limit = APB_WAIT_LIMIT;
        if (startup && limit < PRESCALE_INIT_WAIT) limit = PRESCALE_INIT_WAIT;
      end
      4'd4: begin
        if (write && word == REG_RECLAIM) limit = APB_WAIT_LIMIT;
        else if (map_access(word) != MAP_UNMAPPED) limit = TOKEN_WAIT;
        else limit = APB_WAIT_LIMIT;
      end
      4'd5: begin
        if (word >= REG_CMD_COUNTERS && word < REG_CMD_COUNTERS + 4 * N_CMD_COUNTERS)
          limit = COUNTER_WAIT;
        else if (word == REG_RESP_OCCUPANCY) limit = COUNTER_WAIT;
        else limit = APB_WAIT_LIMIT;
        if (startup && limit < ACTION_INIT_WAIT) limit = ACTION_INIT_WAIT;
      end
      4'd6: limit = HISTORY_WAIT;
      4'd7: limit = LUMI_WAIT;
      default: limit = (addr[2:0] == 3'd0) ? LUMI_BIN_WAIT : LUMI_WAIT;
    endcase
    return limit;
  endfunction

  int          wait_longest = 0;
  logic [15:0] wait_longest_addr = '0;
  bit          wait_longest_write = 1'b0;
  longint      wait_checks = 0;
  int          wait_longest_of_limit[int];  // by the limit of the access
  longint      wait_count_of_limit[int];
  longint      startup_refusals = 0;  // token and luminosity accesses refused before crossing 1024

  function automatic void check_access_wait(bit write, logic [15:0] addr, int cycles);
    int limit;
    wait_checks++;
    if (cycles > wait_longest) begin
      wait_longest = cycles;
      wait_longest_addr = addr;
      wait_longest_write = write;
    end
    limit = access_wait_limit(write, addr, apb_setup_strb);
    if (!wait_longest_of_limit.exists(limit)) begin
      wait_longest_of_limit[limit] = 0;
      wait_count_of_limit[limit] = 0;
    end
    wait_count_of_limit[limit]++;
    if (cycles > wait_longest_of_limit[limit]) wait_longest_of_limit[limit] = cycles;
    if (cycles > limit) begin
      fail($sformatf("APB %0s of 0x%04h completed %0d cycles after its setup, its limit is %0d",
                     write ? "write" : "read", addr, cycles, limit));
    end
  endfunction

  function automatic void print_wait_figure();
    string line;
    line = "";
    foreach (wait_longest_of_limit[limit]) begin
      line = {line, $sformatf(" %0d/%0d (%0d)", wait_longest_of_limit[limit], limit,
                              wait_count_of_limit[limit])};
    end
    $display("FIGURE APB waits: %0d accesses checked against their limit, longest %0d cycles from setup to completion (%0s of 0x%04h), %0d token or luminosity accesses refused before crossing %0d",
             wait_checks, wait_longest, wait_longest_write ? "write" : "read", wait_longest_addr,
             startup_refusals, INIT_XINGS);
    $display("FIGURE APB waits by limit, longest/limit (accesses):%0s", line);
  endfunction

  // RESET CONTROL
  function automatic void on_reset_assert();
    reset_count++;
    locked = 1'b0;
    q = -1;
    phase = 0;
    links_enabled = links_enabled && link_free_running;
    link_events.delete();
    resp_queue.delete();
    ret_queue0.delete();
    ret_queue1.delete();
    ret_queue2.delete();
    reclaim_queue.delete();
    busy_script.delete();
    lumi_plan.delete();
    resp_showing = 1'b0;
    ret_showing = '0;
    if (apb_state != APB_IDLE && apb_queue.size() > 0) begin
      apb_result_aborted[apb_queue[0].id] = 1'b1;
      apb_result_err[apb_queue[0].id] = 1'b0;
      apb_result_data[apb_queue[0].id] = '0;
      void'(apb_queue.pop_front());
      apb_completions++;
    end
    apb_state = APB_IDLE;
    apb_completed = 1'b0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    scoreboard_reset();
  endfunction

  function automatic void on_reset_release();
    if (verbose) $display("[%0t] reset released", $time);
    tt_model_init(N_CHANNELS, N_CLASSES, N_TOKENS, ALIGN_DEPTH);
    latency_active = 12'd4;
    latency_shadow = 12'd4;
    xid_load_value = '0;
    evt_reset_value = '0;
    swap_pending = 1'b0;
    xid_pending = 1'b0;
    ptr_pending = 1'b0;
    snap_pending = 1'b0;
    snap_capture_at = -1;
    last_swap_raised = -1;
    spec_reset();
    after_reset = 1'b1;
  endfunction

  // CROSSING START
  function automatic void start_crossing();
    logic [XID_BITS-1:0] local_now;
    logic [EVT_BITS-1:0] event_now;
    int unsigned         index;
    bit                  swap_now;
    bit                  snap_now;
    bit                  lumi_now;
    bit                  xid_now;
    bit                  ptr_now;
    index = int'(q % RING);
    if (q == 0) begin
      local_now = '0;
      event_now = '0;
    end else begin
      local_now = local_id[int'((q - 1) % RING)] + 1'b1;
      event_now = event_addr[int'((q - 1) % RING)] + 1'b1;
    end
    swap_now = swap_pending && q >= swap_raise;
    snap_now = snap_pending && q >= snap_raise;
    lumi_now = lumi_pending && q >= lumi_raise;
    xid_now = xid_pending && q >= xid_raise;
    ptr_now = ptr_pending && q >= ptr_raise;
    if (swap_now) begin
      latency_active = latency_shadow;
      swap_pending = 1'b0;
      swaps_raised++;
      swap_raise_log.push_back(q);
      last_swap_raised = q;
    end
    if (q == snap_capture_at) capture_records();
    if (q == snap_capture_at + 1) capture_commands();
    if (snap_now) begin
      snap_pending = 1'b0;
      snap_capture_at = q + 3;
    end
    if (lumi_now) lumi_pending = 1'b0;
    if (xid_now) begin
      local_now = xid_load_value;
      xid_pending = 1'b0;
    end
    if (ptr_now) begin
      event_now = evt_reset_value;
      ptr_pending = 1'b0;
    end
    local_id[index] = local_now;
    event_addr[index] = event_now;
    aligned_id[index] = local_now - latency_active;
    spec_crossing_start(swap_now, snap_now, lumi_now, ptr_now, xid_now);
    plan_links();
  endfunction

  // events are kept in crossing order
  function automatic void post_link_event(longint at, int channel, int kind, int at_phase,
                                          longint value);
    link_event_t event_new;
    int          position;
    event_new.at = at;
    event_new.channel = channel;
    event_new.kind = kind;
    event_new.phase = at_phase;
    event_new.value = value;
    position = link_events.size();
    while (position > 0 && link_events[position-1].at > at) position--;
    link_events.insert(position, event_new);
  endfunction

  // Port crossing that carries the frame of aligned crossing m on a channel, with no ID jump between.
  function automatic longint arrival_of(longint aligned, int channel);
    return aligned - longint'(latency_active) + longint'(link_offset[channel]);
  endfunction

  function automatic logic [XID_BITS-1:0] local_of(longint crossing);
    return local_id[int'(crossing % RING)];
  endfunction

  function automatic logic [XID_BITS-1:0] aligned_of(longint crossing);
    return aligned_id[int'(crossing % RING)];
  endfunction

  // ID the links give the frames of the current crossing before the arrival offset
  function automatic logic [XID_BITS-1:0] link_base_id();
    return link_free_running ? XID_BITS'(link_crossing) : local_of(q);
  endfunction

  // LINK PLAN OF ONE CROSSING
  function automatic logic [15:0] next_payload(int channel);
    logic [15:0] payload;
    case (payload_mode)
      PAYLOAD_FIXED: payload = link_payload[channel];
      PAYLOAD_SPARSE: payload = 16'(rnd32() & rnd32());
      PAYLOAD_DEMAND: begin
        int candidates[$];
        payload = '0;
        if (chance(demand_pct)) begin
          foreach (demand_classes[i]) begin
            if (demand_classes[i] % N_CHANNELS == channel) candidates.push_back(demand_classes[i]);
          end
          if (candidates.size() > 0) begin
            int k;
            k = candidates[rnd(candidates.size())];
            payload = demand_banks > 0 ? bank_payload(int'(rnd(demand_banks)), k) : demand_payload(k);
          end
        end
      end
      default: payload = 16'(rnd32());
    endcase
    payload = payload | (link_hot[channel] & 16'(rnd32() | rnd32()));
    return (payload | link_force_one[channel]) & ~link_force_zero[channel];
  endfunction

  function automatic void place_frame(int channel, int at_phase, logic [FRAME_BITS-1:0] frame);
    plan_valid[channel][at_phase] = 1'b1;
    plan_frame[channel][at_phase] = frame;
  endfunction

  function automatic void plan_links();
    bit                    drop[N_CHANNELS];
    logic [FRAME_BITS-1:0] corrupt[N_CHANNELS];
    bit                    payload_set[N_CHANNELS];
    logic [15:0]           payload[N_CHANNELS];
    logic [XID_BITS-1:0]   frame_id;
    for (int c = 0; c < N_CHANNELS; c++) begin
      drop[c] = 1'b0;
      corrupt[c] = '0;
      payload_set[c] = 1'b0;
      payload[c] = '0;
      for (int p = 0; p < PHASES; p++) plan_valid[c][p] = 1'b0;
    end
    if (!links_enabled) begin
      link_events.delete();
      return;
    end

    // events due in this crossing
    while (link_events.size() > 0 && link_events[0].at <= q) begin
      link_event_t event_now;
      event_now = link_events.pop_front();
      if (event_now.at < q) continue;
      case (event_now.kind)
        LINK_DROP: drop[event_now.channel] = 1'b1;
        LINK_CORRUPT: corrupt[event_now.channel] = FRAME_BITS'(event_now.value);
        LINK_OFFSET: link_offset[event_now.channel] = int'(event_now.value);
        LINK_PHASE: link_phase[event_now.channel] = event_now.phase;
        LINK_PAYLOAD: begin
          payload_set[event_now.channel] = 1'b1;
          payload[event_now.channel] = 16'(event_now.value);
        end
        LINK_EXTRA: begin
          frame_id = link_base_id() - XID_BITS'(event_now.value);
          place_frame(event_now.channel, event_now.phase,
                      make_frame(next_payload(event_now.channel), frame_id));
        end
        LINK_RAW: place_frame(event_now.channel, event_now.phase, FRAME_BITS'(event_now.value));
        default: ;
      endcase
    end

    // regular frames
    for (int c = 0; c < N_CHANNELS; c++) begin
      logic [FRAME_BITS-1:0] frame;
      if (!link_on[c] || drop[c]) continue;
      if (link_drop_permille > 0 && chance_permille(link_drop_permille)) continue;
      frame_id = link_base_id() - XID_BITS'(link_offset[c]);
      frame = make_frame(payload_set[c] ? payload[c] : next_payload(c), frame_id) ^ corrupt[c];
      if (crc_sweep && crc_patterns.size() > 0) begin
        frame = frame ^ crc_patterns.pop_front();
        crc_injected++;
        crc_sweep_last = q;
        if (frame_good(frame)) fail("CRC sweep produced a frame with a good CRC");
      end
      place_frame(c, link_phase[c], frame);
    end
  endfunction

  // BUSY OF ONE CYCLE
  function automatic logic [N_PARTITIONS-1:0] next_busy();
    logic [N_PARTITIONS-1:0] value;
    value = busy_force;
    if (busy_script.size() > 0) value = value | busy_script.pop_front();
    for (int p = 0; p < N_PARTITIONS; p++) begin
      if (!busy_random_mask[p]) continue;
      if (busy_left[p] > 0) begin
        busy_left[p]--;
        value[p] = 1'b1;
      end else if (busy_start_permille > 0 && chance_permille(busy_start_permille)) begin
        busy_left[p] = rnd_range(busy_len_min, busy_len_max) - 1;
        value[p] = 1'b1;
      end else if (glitch_permille > 0 && chance_permille(glitch_permille)) begin
        value[p] = 1'b1;
      end
    end
    for (int p = 0; p < N_PARTITIONS; p++) begin
      if (!busy_pulse_mask[p]) continue;
      if (busy_high_left[p] > 0) begin
        busy_high_left[p]--;
        value[p] = 1'b1;
      end else if (busy_low_left[p] > 0) begin
        busy_low_left[p]--;
      end else begin
        value[p] = 1'b1;
        busy_high_left[p] = rnd_range(1, busy_pulse_max) - 1;
        busy_low_left[p] = chance(busy_pause_pct[p]) ? rnd_range(50, 400) : rnd_range(1, busy_gap_max);
      end
    end
    return value;
  endfunction

  // STREAM DRIVERS
  function automatic bit item_due(stream_item_t item);
    return item.at <= q;
  endfunction

  function automatic void drive_streams();
    if (!resp_showing && resp_queue.size() > 0 && item_due(resp_queue[0]) &&
        chance(resp_valid_pct)) begin
      resp_showing = 1'b1;
    end
    s_axis_resp_tvalid_i = resp_showing;
    s_axis_resp_tdata_i = resp_showing ? resp_queue[0].data : {rnd32(), rnd32()};

    if (!ret_showing[0] && ret_queue0.size() > 0 && item_due(ret_queue0[0]) &&
        chance(ret_valid_pct)) begin
      ret_showing[0] = 1'b1;
    end
    if (!ret_showing[1] && ret_queue1.size() > 0 && item_due(ret_queue1[0]) &&
        chance(ret_valid_pct)) begin
      ret_showing[1] = 1'b1;
    end
    if (!ret_showing[2] && ret_queue2.size() > 0 && item_due(ret_queue2[0]) &&
        chance(ret_valid_pct)) begin
      ret_showing[2] = 1'b1;
    end
    ret_tvalid = ret_showing;
    ret_tdata[0] = ret_showing[0] ? ret_queue0[0].data[31:0] : rnd32();
    ret_tdata[1] = ret_showing[1] ? ret_queue1[0].data[31:0] : rnd32();
    ret_tdata[2] = ret_showing[2] ? ret_queue2[0].data[31:0] : rnd32();

    m_axis_tt_tready_i = !rec_stall && chance(rec_ready_pct);
  endfunction

  // A head that is shown on the bus must stay first until it is taken.
  function automatic void push_sorted(ref stream_item_t queue[$], input stream_item_t item,
                                      input bit head_shown);
    int position;
    position = queue.size();
    while (position > 0 && queue[position-1].at > item.at) position--;
    if (position == 0 && head_shown && queue.size() > 0) position = 1;
    queue.insert(position, item);
  endfunction

  function automatic void push_return(int source, longint at, logic [31:0] data);
    stream_item_t item;
    item.at = at;
    item.data = {32'b0, data};
    case (source)
      0: push_sorted(ret_queue0, item, ret_showing[0]);
      1: push_sorted(ret_queue1, item, ret_showing[1]);
      2: push_sorted(ret_queue2, item, ret_showing[2]);
      default: push_sorted(reclaim_queue, item, 1'b0);
    endcase
  endfunction

  function automatic void push_response(longint at, logic [63:0] data);
    stream_item_t item;
    item.at = at;
    item.data = data;
    push_sorted(resp_queue, item, resp_showing);
  endfunction

  // APB DRIVER
  function automatic void apb_setup();
    apb_req_t request;
    request = apb_queue[0];
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = request.write;
    paddr_i = request.addr;
    pwdata_i = request.write ? request.data : rnd32();
    pstrb_i = request.write ? request.strb : 4'(rnd(16));
    pprot_i = 3'(rnd(8));
    apb_state = APB_SETUP;
    apb_wait = 0;
    apb_wait_reported = 1'b0;
    apb_setup_crossing = q;
    apb_setup_strb = request.strb;
  endfunction

  function automatic void drive_apb();
    case (apb_state)
      APB_SETUP: begin
        penable_i = 1'b1;
        apb_state = APB_ACCESS;
      end
      APB_ACCESS: begin
        if (apb_completed) begin
          apb_completed = 1'b0;
          apb_state = APB_IDLE;
          if (apb_queue.size() > 0 && !chance(apb_gap_pct)) begin
            apb_setup();
            return;
          end
        end else begin
          int limit;
          apb_wait++;
          limit = access_wait_limit(apb_queue[0].write, apb_queue[0].addr, apb_setup_strb);
          if (apb_wait >= limit && !apb_wait_reported) begin
            fail($sformatf("APB %0s of 0x%04h not completed %0d cycles after its setup, its limit is %0d",
                           apb_queue[0].write ? "write" : "read", apb_queue[0].addr, apb_wait,
                           limit));
            apb_wait_reported = 1'b1;
          end
          return;
        end
      end
      default: begin
        if (apb_queue.size() > 0 && !chance(apb_gap_pct)) begin
          apb_setup();
          return;
        end
      end
    endcase
    if (apb_state == APB_IDLE) begin
      psel_i = 1'b0;
      penable_i = 1'b0;
      pwrite_i = 1'(rnd(2));
      paddr_i = 16'(rnd32());
      pwdata_i = rnd32();
    end
  endfunction

  // EVERY CYCLE, AT THE FALLING EDGE
  always @(negedge clk_i) begin
    if (reset_hold > 0) begin
      if (rst_ni) begin
        rst_ni = 1'b0;
        on_reset_assert();
      end
      reset_hold--;
    end else if (!rst_ni) begin
      rst_ni = 1'b1;
      on_reset_release();
    end else begin
      after_reset = 1'b0;
    end

    // timebase
    if (strobe_count == PHASES - 1) link_crossing++;
    if (locked) begin
      if (phase == PHASES - 1) begin
        phase = 0;
        q++;
        start_crossing();
      end else begin
        phase++;
      end
    end
    strobe_count = (strobe_count == PHASES - 1) ? 0 : strobe_count + 1;
    bc_strobe_i = (strobe_count == 0) && !strobe_hold;
    if (locked && q >= 1) begin
      if (strobe_count == 0 && strobe_missing_permille > 0 &&
          chance_permille(strobe_missing_permille)) begin
        bc_strobe_i = 1'b0;
        strobe_missing_count++;
      end
      if (strobe_count != 0 && strobe_extra_permille > 0 &&
          chance_permille(strobe_extra_permille)) begin
        bc_strobe_i = 1'b1;
        strobe_extra_count++;
      end
      if (strobe_wrong_phase > 0 && strobe_count == strobe_wrong_phase) begin
        bc_strobe_i = 1'b1;
        strobe_wrong_phase = -1;
        strobe_wrong_count++;
      end
    end

    // inputs of the cycle
    if (rst_ni && locked && q >= 0) begin
      for (int c = 0; c < N_CHANNELS; c++) begin
        link_valid_i[c] = plan_valid[c][phase];
        link_frame_i[c] = plan_valid[c][phase] ? plan_frame[c][phase] : FRAME_BITS'({rnd32(), rnd32()});
      end
      busy_i = next_busy();
      if (phase == 0) begin
        if (lumi_plan.exists(q)) begin
          lumi_i = lumi_plan[q].lumi;
          polarization_i = lumi_plan[q].pol;
          lumi_plan.delete(q);
        end else begin
          lumi_i = 16'(rnd32());
          polarization_i = lumi_default_pol < 0 ? 4'(rnd(16)) : 4'(lumi_default_pol);
        end
      end else begin
        lumi_i = 16'(rnd32());
        polarization_i = 4'(rnd(16));
      end
    end else begin
      link_valid_i = '0;
      busy_i = '0;
    end

    if (rst_ni) begin
      drive_streams();
      drive_apb();
      if (after_reset) begin
        release_apb = psel_i;
        release_stream = s_axis_resp_tvalid_i && ret_tvalid[0];
      end
    end else begin
      s_axis_resp_tvalid_i = 1'b0;
      ret_tvalid = '0;
      m_axis_tt_tready_i = 1'b0;
      psel_i = 1'b0;
      penable_i = 1'b0;
    end
  end
