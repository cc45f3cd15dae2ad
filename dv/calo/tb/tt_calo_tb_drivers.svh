  // LINK DRIVER
  localparam int unsigned PAYLOAD_RANDOM = 0;
  localparam int unsigned PAYLOAD_SPARSE = 1;  // one tower in eight set
  localparam int unsigned PAYLOAD_FULL = 2;  // 255 everywhere
  localparam int unsigned PAYLOAD_PATTERN = 3;  // tower_pattern

  bit           links_enabled = 1'b0;
  bit           link_on[N_ETA];
  int           link_lead[N_ETA];  // frame ID less A(c) of its crossing
  int           link_phase[N_ETA];  // fixed phase, or -1 for a random phase every crossing
  int           payload_mode = PAYLOAD_RANDOM;
  logic [7:0]   tower_pattern[N_ETA][N_PHI];
  int           drop_pct[N_ETA];  // no frame
  int           corrupt_pct[N_ETA];  // one to three flipped bits
  int           wrong_id_pct[N_ETA];  // ID moved off the link's offset for one frame
  int           second_pct[N_ETA];  // a second frame in the crossing
  logic [155:0] plan_frame[N_ETA][PHASES];
  bit           plan_valid[N_ETA][PHASES];
  longint       frames_sent = 0;
  longint       frames_corrupted = 0;

  // STROBE FAULTS
  int     wrong_strobe_pct = 0;  // extra strobe in a random phase, per crossing
  int     missing_strobe_pct = 0;  // phase-0 strobe left out, per crossing
  longint wrong_strobes = 0;
  longint missing_strobes = 0;

  typedef struct {
    longint crossing;
    int     phase;
  } strobe_slot_t;

  strobe_slot_t forced_strobes[$];  // extra strobes in chosen cycles, in time order
  longint       strobe_quiet_until = -1;  // no strobe up to this cycle while unlocked
  bit           early_frames = 1'b0;  // good frames on every link before crossing 0

  // REQUEST STREAM
  typedef struct {
    longint      at;  // earliest crossing
    logic [31:0] data;
    longint      target;  // crossing of the address for the reach rule, or -1
  } request_item_t;

  request_item_t req_queue[$];
  bit            req_showing = 1'b0;
  int            req_valid_pct = 100;

  // RECORD SINK
  int     rec_ready_pct = 100;
  longint rec_stall_until = -1;  // tready low up to this crossing
  int     rec_long_stall_pct = 0;  // chance per crossing of a stall of 3 to 40 crossings

  // APB REQUESTER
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
  int          apb_done_id = -1;  // latest completed or aborted access
  logic [31:0] apb_last_data = '0;
  int          apb_state = APB_IDLE;
  longint      apb_setup_cycle = 0;
  int          apb_gap_pct = 20;
  int          apb_last_wait = 0;  // of the latest completed access
  int          apb_last_phase = -1;
  longint      apb_last_crossing = -1;

  // STIMULUS CALLS
  function automatic int apb_write(int unsigned addr, int unsigned data, logic [3:0] strb = 4'hF);
    apb_req_t item;
    item.id = apb_next_id++;
    item.write = 1'b1;
    item.addr = 16'(addr);
    item.data = data;
    item.strb = strb;
    apb_queue.push_back(item);
    return item.id;
  endfunction

  function automatic int apb_read(int unsigned addr);
    apb_req_t item;
    item.id = apb_next_id++;
    item.write = 1'b0;
    item.addr = 16'(addr);
    item.data = '0;
    item.strb = 4'h0;
    apb_queue.push_back(item);
    return item.id;
  endfunction

  function automatic void request_at(longint at, int unsigned event_address, int unsigned tag,
                                     longint target = -1);
    request_item_t item;
    item.at = at;
    item.data = {8'(rnd(256)), 8'(tag), 16'(event_address)};
    item.target = target;
    req_queue.push_back(item);
  endfunction

  function automatic void strobe_at(longint crossing, int phase);
    strobe_slot_t slot;
    slot.crossing = crossing;
    slot.phase = phase;
    forced_strobes.push_back(slot);
  endfunction

  // CROSSING START
  // The requests raised here use the writes completed before this crossing, which the monitor
  // has seen at the rising edges before this falling edge.
  function automatic bit raise_due(ref request_track_t track, input bit spaced);
    if (!track.pending || q < track.due) return 1'b0;
    if (spaced && track.last_raise >= 0 && q < track.last_raise + SWAP_SPACING) return 1'b0;
    track.pending = 1'b0;
    track.last_raise = q;
    return 1'b1;
  endfunction

  function automatic void start_crossing();
    if (raise_due(swap_track, 1'b1)) begin
      latency_active = latency_shadow;
      delay_active = delay_shadow;
    end
    if (q == 0) begin
      local_id = '0;
      event_address = '0;
    end else begin
      local_id = local_id + 1'b1;
      event_address = event_address + 1'b1;
    end
    if (raise_due(xid_track, 1'b0)) local_id = xid_load_value;
    if (raise_due(ptr_track, 1'b0)) event_address = evt_reset_value;
    aligned_log[q%HISTORY] = local_id - latency_active;
    event_log[q%HISTORY] = event_address;
    delay_log[q%HISTORY] = delay_active;
    plan_links();
  endfunction

  function automatic bit faulty(int pct);
    return pct > 0 && chance(pct);
  endfunction

  function automatic logic [127:0] make_payload(int r);
    logic [127:0] payload;
    for (int c = 0; c < N_PHI; c++) begin
      case (payload_mode)
        PAYLOAD_SPARSE: payload[8*c+:8] = chance(12) ? 8'(rnd(256)) : 8'd0;
        PAYLOAD_FULL: payload[8*c+:8] = 8'hFF;
        PAYLOAD_PATTERN: payload[8*c+:8] = tower_pattern[r][c];
        default: payload[8*c+:8] = 8'(rnd(256));
      endcase
    end
    return payload;
  endfunction

  function automatic logic [155:0] corrupt(logic [155:0] frame);
    int bits;
    int position[3];
    bits = rnd_range(1, 3);
    for (int i = 0; i < bits; i++) begin
      bit fresh;
      do begin
        position[i] = rnd(156);
        fresh = 1'b1;
        for (int j = 0; j < i; j++) if (position[j] == position[i]) fresh = 1'b0;
      end while (!fresh);
      frame[position[i]] = ~frame[position[i]];
    end
    frames_corrupted++;
    return frame;
  endfunction

  function automatic void plan_links();
    logic [XID_BITS-1:0] aligned;
    aligned = aligned_log[q%HISTORY];
    for (int r = 0; r < N_ETA; r++) begin
      for (int p = 0; p < PHASES; p++) plan_valid[r][p] = 1'b0;
      if (links_enabled && link_on[r] && !faulty(drop_pct[r])) begin
        logic [XID_BITS-1:0] xid;
        logic [155:0]        frame;
        int                  p;
        xid = aligned + XID_BITS'(link_lead[r]);
        if (faulty(wrong_id_pct[r])) xid = xid + XID_BITS'(rnd_range(1, 4095));
        frame = make_tower_frame(make_payload(r), xid);
        if (faulty(corrupt_pct[r])) frame = corrupt(frame);
        p = (link_phase[r] < 0) ? rnd(PHASES) : link_phase[r];
        plan_valid[r][p] = 1'b1;
        plan_frame[r][p] = frame;
        if (faulty(second_pct[r])) begin
          int other;
          other = (p + rnd_range(1, PHASES - 1)) % PHASES;
          xid = aligned + XID_BITS'(chance(50) ? link_lead[r] : link_lead[r] + 1);
          plan_valid[r][other] = 1'b1;
          plan_frame[r][other] = make_tower_frame(make_payload(r), xid);
        end
      end
    end
  endfunction

  // APB REQUESTER
  function automatic void apb_setup();
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = apb_queue[0].write;
    paddr_i = apb_queue[0].addr;
    pwdata_i = apb_queue[0].data;
    pstrb_i = apb_queue[0].strb;
    pprot_i = 3'(rnd(8));
    apb_state = APB_SETUP;
    apb_setup_cycle = cycle_count;
  endfunction

  function automatic void drive_apb();
    case (apb_state)
      APB_SETUP: begin
        penable_i = 1'b1;
        apb_state = APB_ACCESS;
      end
      APB_ACCESS: ;
      default: begin
        if (apb_queue.size() > 0 && (after_reset || !chance(apb_gap_pct))) begin
          apb_setup();
        end else begin
          psel_i = 1'b0;
          penable_i = 1'b0;
          pwrite_i = 1'(rnd(2));
          paddr_i = 16'(rnd32());
          pwdata_i = rnd32();
          pstrb_i = 4'(rnd(16));
        end
      end
    endcase
  endfunction

  // STREAMS
  function automatic void drive_streams();
    if (!req_showing && req_queue.size() > 0 && locked && q >= req_queue[0].at &&
        chance(req_valid_pct)) begin
      req_showing = 1'b1;
      s_axis_req_tdata_i = req_queue[0].data;
    end
    s_axis_req_tvalid_i = req_showing;
    if (!req_showing) s_axis_req_tdata_i = rnd32();

    if (phase == 0 && rec_long_stall_pct > 0 && q > rec_stall_until && chance(rec_long_stall_pct)) begin
      rec_stall_until = q + rnd_range(3, 40);
    end
    m_axis_rec_tready_i = (q > rec_stall_until) && chance(rec_ready_pct);
  endfunction

  // RESET
  function automatic void on_reset_assert();
    reset_count++;
    $display("[%0t] RESET asserted after crossing %0d phase %0d, for %0d cycles", $time, q, phase,
             reset_hold);
    tt_calo_model_init(N_ETA, ALIGN_DEPTH, RING_DEPTH, HOT_WINDOW_LOG2);
    locked = 1'b0;
    lock_cycle = -1;
    phase = 0;
    q = -1;
    latency_active = 12'd4;
    latency_shadow = 12'd4;
    delay_active = 0;
    delay_shadow = 0;
    xid_load_value = '0;
    evt_reset_value = '0;
    ptr_track = '{pending: 1'b0, due: 0, last_raise: -1};
    swap_track = '{pending: 1'b0, due: 0, last_raise: -1};
    xid_track = '{pending: 1'b0, due: 0, last_raise: -1};
    if (apb_state != APB_IDLE) begin
      apb_done_id = apb_queue[0].id;
      void'(apb_queue.pop_front());
    end
    apb_state = APB_IDLE;
    psel_i = 1'b0;
    penable_i = 1'b0;
    if (req_showing && req_queue.size() > 0) void'(req_queue.pop_front());
    req_showing = 1'b0;
    s_axis_req_tvalid_i = 1'b0;
    m_axis_rec_tready_i = 1'b0;
    link_valid_i = '0;
    monitor_reset();
  endfunction

  function automatic void start_reset(int cycles);
    reset_hold = cycles;
  endfunction

  // EVERY CYCLE, AT THE FALLING EDGE
  always @(negedge clk_i) begin
    cycle_count++;
    after_reset = 1'b0;
    if (reset_hold > 0) begin
      if (rst_ni) begin
        rst_ni = 1'b0;
        on_reset_assert();
      end
      reset_hold--;
    end else if (!rst_ni) begin
      rst_ni = 1'b1;
      after_reset = 1'b1;
      $display("[%0t] RESET released", $time);
    end

    // timebase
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
    bc_strobe_i = (strobe_count == 0) && (locked || cycle_count > strobe_quiet_until);
    if (locked && q >= 0 && strobe_count == 0 && missing_strobe_pct > 0 && chance(missing_strobe_pct)) begin
      bc_strobe_i = 1'b0;
      missing_strobes++;
    end
    if (locked && q >= 0 && strobe_count != 0) begin
      // a wrong_strobe_pct of n gives about n extra strobes in 100 crossings
      if (rnd(800) < wrong_strobe_pct) begin
        bc_strobe_i = 1'b1;
        wrong_strobes++;
      end
    end
    while (forced_strobes.size() > 0 && locked && q >= 0 &&
           (forced_strobes[0].crossing < q ||
            (forced_strobes[0].crossing == q && forced_strobes[0].phase < phase))) begin
      void'(forced_strobes.pop_front());
    end
    if (forced_strobes.size() > 0 && locked && q >= 0 && forced_strobes[0].crossing == q &&
        forced_strobes[0].phase == phase) begin
      if (strobe_count != 0) begin
        bc_strobe_i = 1'b1;
        wrong_strobes++;
      end
      void'(forced_strobes.pop_front());
    end

    // inputs of the cycle
    if (rst_ni && locked && q >= 0) begin
      for (int r = 0; r < N_ETA; r++) begin
        link_valid_i[r] = plan_valid[r][phase];
        link_frame_i[r] = plan_valid[r][phase] ? plan_frame[r][phase] :
            156'({rnd32(), rnd32(), rnd32(), rnd32(), rnd32()});
      end
    end else if (rst_ni && early_frames && cycle_count % 4 == 0) begin
      for (int r = 0; r < N_ETA; r++) begin
        link_valid_i[r] = 1'b1;
        link_frame_i[r] = make_tower_frame(make_payload(r), 12'(12'h800 + r));
      end
    end else begin
      link_valid_i = '0;
    end

    if (rst_ni) begin
      drive_streams();
      drive_apb();
    end else begin
      s_axis_req_tvalid_i = 1'b0;
      m_axis_rec_tready_i = 1'b0;
      psel_i = 1'b0;
      penable_i = 1'b0;
    end
  end
