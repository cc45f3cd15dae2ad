// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off ZERODLY
`include "tt_link_ref.svh"

module tt_link_rx_tb;
  import tt_pkg::*;

  localparam int unsigned NCH = N_CHANNELS;
  localparam int unsigned DEPTH = ALIGN_DEPTH;
  localparam int unsigned RUN_XING = INIT_XINGS;
  localparam int unsigned BUS_TIMEOUT = 64 * PHASES;
  localparam int unsigned HISTORY = 64;  // crossings of expected words kept

  // PAGE 1 ADDRESSES
  localparam logic [15:0] ADDR_SW_MASK = 16'h1000;
  localparam logic [15:0] ADDR_AUTO_MASK = 16'h1020;
  localparam logic [15:0] ADDR_HOT = 16'h1040;
  localparam logic [15:0] ADDR_STUCK1 = 16'h1060;
  localparam logic [15:0] ADDR_STUCK0 = 16'h1080;
  localparam logic [15:0] ADDR_CRC_ERRORS = 16'h1100;
  localparam logic [15:0] ADDR_SLIPS = 16'h1140;
  localparam logic [15:0] ADDR_MISSING = 16'h1180;
  localparam logic [15:0] ADDR_HOT_EVENTS = 16'h11C0;
  localparam logic [15:0] ADDR_STUCK_EVENTS = 16'h1200;

  // BUS OPERATION KINDS
  localparam int KIND_PLAIN = 0;
  localparam int KIND_CHECKED = 1;
  localparam int BUS_KIND = KIND_CHECKED;  // bus_read and bus_write

  // FRAME SOURCE EVENTS
  localparam int EVENT_SKIP = 0;  // no regular frame in this crossing
  localparam int EVENT_LEAD = 1;  // regular frames lead by arg from this crossing on
  localparam int EVENT_DUP = 2;  // regular frame sent twice
  localparam int EVENT_EXTRA = 3;  // extra good frame for A(q)+arg after the regular one
  localparam int EVENT_OFF = 4;  // source off from this crossing
  localparam int EVENT_ON = 5;  // source on from this crossing

  typedef struct {
    int unsigned channel;
    int          kind;
    int          arg;
  } source_event_t;

  typedef struct {
    int unsigned channel;
    int unsigned phase;
    bit [43:0]   data;
  } injection_t;

  `include "tt_unit_common.svh"

  // DUT
  logic         [PHASE_BITS-1:0]                 phase_i;
  tt_marker_t                                    marker_i;
  tt_cfg_link_t                                  cfg_i;
  logic         [N_CHANNELS-1:0]                 link_valid_i;
  logic         [N_CHANNELS-1:0][FRAME_BITS-1:0] link_frame_i;
  tt_aligned_t                                   aligned_o;
  tt_bus_req_t                                   bus_req_i;
  tt_bus_rsp_t                                   bus_rsp_o;
  tt_fault_t                                     fault_o;

  tt_link_rx dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .phase_i     (phase_i),
      .marker_i    (marker_i),
      .cfg_i       (cfg_i),
      .link_valid_i(link_valid_i),
      .link_frame_i(link_frame_i),
      .aligned_o   (aligned_o),
      .bus_req_i   (bus_req_i),
      .bus_rsp_o   (bus_rsp_o),
      .fault_o     (fault_o)
  );

  // TEST CONTROL
  bit [11:0] xid_loads[int unsigned];
  bit [11:0] latency_changes[int unsigned];

  // TIMEBASE
  bit [11:0] local_id;
  bit [11:0] latency;
  tt_marker_t prev_marker;

  // REFERENCE AND EXPECTED WORDS
  tt_link_ref model;
  tt_link_ref::aligned_t expected[HISTORY];
  tt_marker_t expected_marker[HISTORY];
  longint odd_valid_reads;

  // FRAME SOURCES
  bit source_on[NCH];
  int lead[NCH];
  int unsigned payload_mode;  // 0 random, 1 per-bit probabilities
  int unsigned one_percent[NCH][16];
  int unsigned crc_percent;
  int unsigned dup_percent;
  int unsigned drop_percent;
  int unsigned move_percent;
  int unsigned far_percent;
  int unsigned extra_bad;  // bad frames per channel and crossing
  bit even_only;  // regular frames only for even IDs
  source_event_t source_events[int unsigned][$];
  injection_t injections[int unsigned][$];
  bit slot_used[NCH][PHASES];
  bit [43:0] slot_frame[NCH][PHASES];
  bit [43:0] bad_patterns[$];
  longint frames_sent;
  longint bad_sent;

  // FAULT TRACKING: events, crossings with events, pulses
  longint events_total[5];
  longint pulses_total[5];
  longint settled[5];
  longint event_xings[5][$];

  // RANDOM TRAFFIC
  bit random_traffic;
  int unsigned next_snap_q;
  int unsigned last_swap_q;
  bit counter_reads_at[int unsigned];

  // STATE RESET
  function automatic void tb_reset_state();
    reset_common();
    local_id = '0;
    latency = 12'd4;
    prev_marker = '0;
    model = new();
    odd_valid_reads = 0;
    for (int c = 0; c < NCH; c++) begin
      for (int p = 0; p < PHASES; p++) slot_used[c][p] = 0;
    end
    for (int k = 0; k < 5; k++) begin
      events_total[k] = 0;
      pulses_total[k] = 0;
      settled[k] = 0;
      event_xings[k].delete();
    end
    xid_loads.delete();
    latency_changes.delete();
    source_events.delete();
    injections.delete();
    counter_reads_at.delete();
    cfg_i = reset_config();
  endfunction

  function automatic tt_cfg_link_t reset_config();
    tt_cfg_link_t cfg;
    cfg = '0;
    cfg.align_latency = 12'd4;
    cfg.hot_threshold = 17'h10000;
    return cfg;
  endfunction

  function automatic void drive_idle();
    phase_i = '0;
    marker_i = '0;
    link_valid_i = '0;
    link_frame_i = '0;
    bus_req_i = '0;
  endfunction

  // BUS REQUESTS
  function automatic int bus_kind(int kind, bit write, bit [15:0] addr);
    return kind;
  endfunction

  // CROSSING START
  function automatic void start_crossing();
    tt_marker_t marker;
    local_id = (cur_q == 0) ? 12'd0 : local_id + 12'd1;
    if (xid_loads.exists(cur_q)) local_id = xid_loads[cur_q];
    if (latency_changes.exists(cur_q)) latency = latency_changes[cur_q];
    marker = crossing_marker();
    marker.xid = local_id - latency;
    marker.xid_jump = (cur_q == 0) || (marker.xid != prev_marker.xid + 12'd1);
    prev_marker = marker;
    cur_marker = marker;

    expected[cur_q%HISTORY] = model.crossing(marker, cfg_i, local_id);
    expected_marker[cur_q%HISTORY] = marker;
    note_events();

    if (random_traffic) random_crossing();
    plan_frames();
  endfunction

  // FRAMES OF THE CROSSING
  function automatic bit [15:0] make_payload(int unsigned c);
    bit [15:0] payload = 16'($urandom);
    if (payload_mode == 1) begin
      for (int b = 0; b < 16; b++) payload[b] = rand_below(100) < one_percent[c][b];
    end
    return payload;
  endfunction

  function automatic int free_phase(int unsigned c, int unsigned first);
    int unsigned start;
    if (first >= PHASES) return -1;
    start = first + rand_below(PHASES - first);
    for (int unsigned k = 0; k < PHASES - first; k++) begin
      int unsigned p = first + (start - first + k) % (PHASES - first);
      if (!slot_used[c][p]) return p;
    end
    return -1;
  endfunction

  function automatic void place(int unsigned c, int p, bit [43:0] data);
    if (p < 0) return;
    slot_used[c][p]  = 1;
    slot_frame[c][p] = data;
  endfunction

  function automatic void plan_frames();
    bit [11:0] aligned_id = cur_marker.xid;
    for (int unsigned c = 0; c < NCH; c++) begin
      for (int p = 0; p < PHASES; p++) slot_used[c][p] = 0;
    end

    // Directed frames first, at their phases
    if (injections.exists(cur_q)) begin
      foreach (injections[cur_q][i]) begin
        injection_t inj = injections[cur_q][i];
        if (slot_used[inj.channel][inj.phase]) fail("two injected frames in one cycle");
        place(inj.channel, inj.phase, inj.data);
      end
      injections.delete(cur_q);
    end

    for (int unsigned c = 0; c < NCH; c++) begin
      bit skip = 0;
      bit dup = 0;
      int extras[$];
      int regular_phase;
      bit [11:0] id;

      if (source_events.exists(cur_q)) begin
        foreach (source_events[cur_q][i]) begin
          source_event_t event_item = source_events[cur_q][i];
          if (event_item.channel != c) continue;
          case (event_item.kind)
            EVENT_SKIP: skip = 1;
            EVENT_LEAD: lead[c] = event_item.arg;
            EVENT_DUP: dup = 1;
            EVENT_EXTRA: extras.push_back(event_item.arg);
            EVENT_OFF: source_on[c] = 0;
            EVENT_ON: source_on[c] = 1;
            default: ;
          endcase
        end
      end
      if (!source_on[c]) continue;

      // Random faults of the random test
      if (chance(drop_percent)) skip = 1;
      if (chance(dup_percent)) dup = 1;
      if (chance(far_percent))
        extras.push_back(chance(50) ? int'(DEPTH + 1 + rand_below(8)) : -int'(rand_below(8)));
      if (chance(move_percent)) begin
        if (lead[c] <= 1) lead[c]++;
        else if (lead[c] >= DEPTH) lead[c]--;
        else lead[c] += chance(50) ? 1 : -1;
      end

      // Regular frame early in the crossing when others must follow it
      id = aligned_id + 12'(lead[c]);
      if (even_only && id[0]) skip = 1;
      regular_phase = free_phase(c, 0);
      if (dup || extras.size() > 0) begin
        for (int p = 4; p >= 0; p--) if (!slot_used[c][p]) regular_phase = p;
      end
      if (!skip) place(c, regular_phase, tt_link_ref::make_frame(make_payload(c), id));
      if (dup)
        place(c, free_phase(c, regular_phase + 1), tt_link_ref::make_frame(make_payload(c), id));
      foreach (extras[i]) begin
        place(c, free_phase(c, regular_phase + 1), tt_link_ref::make_frame(
              make_payload(c), aligned_id + 12'(extras[i])));
      end

      // Frames with bit errors
      if (chance(crc_percent)) begin
        bit [43:0] data = tt_link_ref::make_frame(
            16'($urandom), aligned_id + 12'(1 + rand_below(DEPTH))
        );
        place(c, free_phase(c, 0), data ^ (44'd1 << rand_below(44)) ^ (chance(50
              ) ? 44'd1 << rand_below(44) : 44'd0));
      end
      for (int k = 0; k < extra_bad && bad_patterns.size() > 0; k++) begin
        int p = free_phase(c, 0);
        bit [43:0] data;
        if (p < 0) break;
        data = tt_link_ref::make_frame(16'($urandom), aligned_id + 12'(1 + rand_below(DEPTH)));
        if (even_only && !data[16])
          data = tt_link_ref::make_frame(data[43:28], data[27:16] ^ 12'd1);
        place(c, p, data ^ bad_patterns.pop_front());
        bad_sent++;
      end
    end
  endfunction

  // INPUT DRIVE, ONE CYCLE
  function automatic void drive_cycle();
    phase_i  = PHASE_BITS'(cur_phase);
    marker_i = cur_valid ? cur_marker : '0;

    for (int unsigned c = 0; c < NCH; c++) begin
      if (cur_valid && slot_used[c][cur_phase]) begin
        link_valid_i[c] = 1'b1;
        link_frame_i[c] = slot_frame[c][cur_phase];
        model.frame(c, slot_frame[c][cur_phase]);
        frames_sent++;
      end else begin
        link_valid_i[c] = 1'b0;
        link_frame_i[c] = {$urandom, $urandom};
      end
    end
    note_frame_events();

    bus_req_i = bus_request(1, 0);
  endfunction

  // FAULT EVENTS: 0 crc, 1 slip, 2 missing, 3 hot, 4 stuck
  function automatic void add_events(int kind, int unsigned count);
    if (count == 0) return;
    events_total[kind] += count;
    if (event_xings[kind].size() == 0 || event_xings[kind][$] != cur_q)
      event_xings[kind].push_back(cur_q);
  endfunction

  function automatic void note_events();
    add_events(2, model.events.missing);
    add_events(3, model.events.hot);
    add_events(4, model.events.stuck);
    model.events = '{default: 0};
  endfunction

  function automatic void note_frame_events();
    add_events(0, model.events.crc);
    add_events(1, model.events.slip);
    model.events = '{default: 0};
  endfunction

  function automatic void check_pulses();
    string names[5] = '{"link_crc", "link_slip", "link_missing", "link_hot", "link_stuck"};
    for (int k = 0; k < 5; k++) begin
      while (event_xings[k].size() > 0 && event_xings[k][0] + 2 <= cur_q) begin
        void'(event_xings[k].pop_front());
        settled[k]++;
      end
      if (pulses_total[k] > events_total[k]) begin
        fail($sformatf("%0d %s pulses for %0d events", pulses_total[k], names[k], events_total[k]));
      end
      if (pulses_total[k] < settled[k]) begin
        fail($sformatf(
             "%0d %s pulses for events in %0d crossings", pulses_total[k], names[k], settled[k]));
      end
    end
  endfunction

  // OUTPUT CHECKS, ONE CYCLE
  function automatic void bus_complete(bit [31:0] rdata, bit err);
    bus_op_t op = bus_retire(rdata, err);
    if (op.kind != KIND_CHECKED) return;
    if (op.write) begin
      bit ok = model.write(op.addr, op.wdata);
      if (err != !ok)
        fail($sformatf("write of 0x%04h ended with err %0d, expected %0d", op.addr, err, !ok));
    end else begin
      longint want = model.read(op.addr);
      if (want < 0) begin
        if (!err) fail($sformatf("read of unmapped 0x%04h ended without err", op.addr));
      end else if (err) begin
        fail($sformatf("read of 0x%04h ended with err", op.addr));
      end else if (rdata != want) begin
        fail($sformatf("read of 0x%04h returned 0x%08h, expected 0x%08h", op.addr, rdata, want));
      end
    end
  endfunction

  function automatic void sample_cycle();
    tt_link_ref::aligned_t want;
    tt_marker_t            want_marker;

    bus_sample(bus_rsp_o);

    // Fault pulses
    if (fault_o.link_crc) pulses_total[0]++;
    if (fault_o.link_slip) pulses_total[1]++;
    if (fault_o.link_missing) pulses_total[2]++;
    if (fault_o.link_hot) pulses_total[3]++;
    if (fault_o.link_stuck) pulses_total[4]++;
    if (fault_o.timing || fault_o.late_request || fault_o.busy_glitch || fault_o.ret_unknown ||
        fault_o.ret_duplicate || fault_o.resp_invalid || fault_o.token_stale ||
        fault_o.veto_deadtime || fault_o.veto_token || fault_o.veto_history) begin
      fail($sformatf("fault_o pulses a bit of another unit (0x%04h)", fault_o));
    end

    if (!cur_valid || cur_q == 0) return;

    // Aligned word of crossing q-1, held for the nine cycles of crossing q
    want = expected[(cur_q-1)%HISTORY];
    want_marker = expected_marker[(cur_q-1)%HISTORY];
    if (aligned_o.marker != want_marker) begin
      fail($sformatf(
           "aligned_o.marker of crossing %0d: xnum %0d xid %0d flags %b%b%b%b%b%b, expected xnum %0d xid %0d flags %b%b%b%b%b%b",
           cur_q - 1,
           aligned_o.marker.xnum,
           aligned_o.marker.xid,
           aligned_o.marker.valid,
           aligned_o.marker.run,
           aligned_o.marker.swap,
           aligned_o.marker.snap,
           aligned_o.marker.lumi_swap,
           aligned_o.marker.xid_jump,
           want_marker.xnum,
           want_marker.xid,
           want_marker.valid,
           want_marker.run,
           want_marker.swap,
           want_marker.snap,
           want_marker.lumi_swap,
           want_marker.xid_jump
           ));
    end
    if (want_marker.run) begin
      if (aligned_o.chan_valid != want.chan_valid) begin
        fail($sformatf(
             "chan_valid of crossing %0d (ID %0d) 0x%0h, expected 0x%0h",
             cur_q - 1,
             want_marker.xid,
             aligned_o.chan_valid,
             want.chan_valid
             ));
      end
      if (aligned_o.word != want.word) begin
        fail($sformatf(
             "word of crossing %0d (ID %0d) 0x%0h, expected 0x%0h",
             cur_q - 1,
             want_marker.xid,
             aligned_o.word,
             want.word
             ));
      end
      if (aligned_o.masked != want.masked) begin
        fail(
            $sformatf(
            "masked of crossing %0d 0x%0h, expected 0x%0h", cur_q - 1, aligned_o.masked, want.masked
            ));
      end
      if (even_only && cur_phase == 0 && want_marker.xid[0] && aligned_o.chan_valid != 0)
        odd_valid_reads++;
    end

    if (cur_phase == PHASES - 1) check_pulses();
  endfunction

  // TEST HELPERS
  function automatic void source_event(int unsigned q, int unsigned c, int kind, int arg = 0);
    source_events[q].push_back('{channel: c, kind: kind, arg: arg});
  endfunction

  function automatic void all_sources(bit on, int unsigned first_lead);
    for (int c = 0; c < NCH; c++) begin
      source_on[c] = on;
      lead[c] = first_lead;
    end
  endfunction

  // Configuration written now and swapped in at crossing swap_q
  function automatic void swap_config(tt_cfg_link_t cfg, int unsigned swap_q);
    cfg_i = cfg;
    swap_marks[swap_q] = 1;
  endfunction

  // Snapshot at s = now + 2 and every counter read at s + 3
  task automatic snapshot_check();
    int unsigned s = cur_q + 2;
    snap_marks[s] = 1;
    wait_xing(s + 3);
    post_counter_reads();
    while (bus_q.size() > 0 || bus_active) @(posedge clk);
  endtask

  function automatic void post_counter_reads();
    for (int c = 0; c < 16; c++) begin
      void'(bus_post(KIND_CHECKED, 0, ADDR_CRC_ERRORS + 16'(4 * c), '0));
      void'(bus_post(KIND_CHECKED, 0, ADDR_SLIPS + 16'(4 * c), '0));
      void'(bus_post(KIND_CHECKED, 0, ADDR_MISSING + 16'(4 * c), '0));
      void'(bus_post(KIND_CHECKED, 0, ADDR_HOT_EVENTS + 16'(4 * c), '0));
      void'(bus_post(KIND_CHECKED, 0, ADDR_STUCK_EVENTS + 16'(4 * c), '0));
    end
  endfunction

  function automatic void post_vector_reads();
    for (int w = 0; w < 8; w++) begin
      void'(bus_post(KIND_CHECKED, 0, ADDR_SW_MASK + 16'(4 * w), '0));
      void'(bus_post(KIND_CHECKED, 0, ADDR_AUTO_MASK + 16'(4 * w), '0));
      void'(bus_post(KIND_CHECKED, 0, ADDR_HOT + 16'(4 * w), '0));
      void'(bus_post(KIND_CHECKED, 0, ADDR_STUCK1 + 16'(4 * w), '0));
      void'(bus_post(KIND_CHECKED, 0, ADDR_STUCK0 + 16'(4 * w), '0));
    end
  endfunction

  task automatic bus_idle();
    while (bus_q.size() > 0 || bus_active) @(posedge clk);
  endtask

  task automatic read_value(bit [15:0] addr, output bit [31:0] value);
    bit err;
    bus_read(addr, value, err);
  endtask

  `include "tt_link_rx_tests.svh"

  // FINISH
  task automatic finish_test();
    string names[5] = '{"link_crc", "link_slip", "link_missing", "link_hot", "link_stuck"};
    for (int k = 0; k < 5; k++) begin
      if (pulses_total[k] > events_total[k])
        fail($sformatf("more %s pulses than events", names[k]));
      if (events_total[k] > 0 && pulses_total[k] == 0) fail($sformatf("no %s pulse", names[k]));
    end
    $display(
        "%s seed %0d: %0d crossings, %0d frames, events crc %0d slip %0d missing %0d hot %0d stuck %0d",
        test_name, seed, cur_q, frames_sent, events_total[0], events_total[1], events_total[2],
        events_total[3], events_total[4]);
    report_verdict();
  endtask

  initial begin
    start_common("window");
    frames_sent = 0;
    bad_sent = 0;
    payload_mode = 0;
    crc_percent = 0;
    dup_percent = 0;
    drop_percent = 0;
    move_percent = 0;
    far_percent = 0;
    extra_bad = 0;
    even_only = 0;
    random_traffic = 0;
    last_swap_q = 0;
    all_sources(0, 2);
    drive_idle();
    tb_reset_state();
    crc_self_test();
    run_test(test_name);
    finish_test();
  end

  // The reference CRC must give the CRC-16 check value 0x29B1 of "123456789"
  function automatic void crc_self_test();
    bit    [15:0] crc = CRC_INIT;
    string        text = "123456789";
    for (int i = 0; i < text.len(); i++) begin
      bit [7:0] octet = text[i];
      for (int b = 7; b >= 0; b--) begin
        bit feedback = crc[15] ^ octet[b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc ^= CRC_POLY;
      end
    end
    if (crc != 16'h29B1) fail($sformatf("reference CRC check value 0x%04h", crc));
    if (tt_link_ref::crc16(28'h1234567) != crc_bits(28'h1234567)) fail("reference CRC of 28 bits");
  endfunction

  // Same polynomial division written out bit by bit over a 44-bit codeword
  function automatic bit [15:0] crc_bits(bit [27:0] data);
    bit [43:0] register = {data ^ {16'hFFFF, 12'h000}, 16'h0000};
    for (int i = 43; i >= 16; i--) begin
      if (register[i]) register[i-:17] ^= {1'b1, CRC_POLY};
    end
    return register[15:0];
  endfunction

endmodule
