// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off ZERODLY
`include "tt_token_ref.svh"

module tt_token_tb;
  import tt_pkg::*;

  localparam int unsigned N = N_TOKENS;
  localparam int unsigned RUN_XING = INIT_XINGS;
  localparam int unsigned BUS_TIMEOUT = 200 * PHASES;  // cycles once running

  // PAGE 4 ADDRESSES
  localparam logic [15:0] ADDR_RECLAIM = 16'h4000;
  localparam logic [15:0] ADDR_STALE = 16'h4004;
  localparam logic [15:0] ADDR_FREE = 16'h4008;
  localparam logic [15:0] ADDR_ALLOCATED = 16'h400C;
  localparam logic [15:0] ADDR_RET_VALID = 16'h4100;
  localparam logic [15:0] ADDR_RET_UNKNOWN = 16'h4120;
  localparam logic [15:0] ADDR_RET_DUPLICATE = 16'h4140;
  localparam logic [15:0] ADDR_STALE_FOUND = 16'h4160;

  // BUS OPERATION KINDS
  localparam int KIND_PLAIN = 0;
  localparam int KIND_FREE = 1;
  localparam int KIND_ALLOCATED = 2;
  localparam int KIND_STALE = 3;
  localparam int KIND_RECLAIM = 4;
  localparam int KIND_COUNTER = 5;
  localparam int BUS_KIND = KIND_PLAIN;  // bus_read and bus_write

  // ISSUE MODES OF THE COMMAND ROLE
  localparam int ISSUE_NONE = 0;
  localparam int ISSUE_ALWAYS = 1;
  localparam int ISSUE_RANDOM = 2;
  localparam int ISSUE_PLAN = 3;

  typedef struct {
    bit [31:0]   data;
    int unsigned at_q;
    int unsigned at_phase;
  } ret_item_t;

  typedef struct {
    bit [11:0] token;
    bit [11:0] xid;
  } resp_plan_t;

  `include "tt_unit_common.svh"

  // DUT
  logic          [PHASE_BITS-1:0]       phase_i;
  tt_marker_t                           marker_i;
  tt_cfg_token_t                        cfg_i;
  tt_decision_t                         decision_i;
  logic                                 token_avail_o;
  logic          [TOKEN_BITS-1:0]       issue_token_o;
  tt_check_req_t                        resp_check_i;
  logic                                 resp_check_ok_o;
  logic                                 resp_fifo_empty_i;
  logic                                 resp_fifo_room_i;
  tt_token_msg_t                        marker_push_o;
  tt_token_msg_t                        release_i;
  logic          [           2:0]       ret_tvalid;
  logic          [           2:0]       ret_tready;
  logic          [           2:0][31:0] ret_tdata;
  tt_bus_req_t                          bus_req_i;
  tt_bus_rsp_t                          bus_rsp_o;
  tt_fault_t                            fault_o;
  logic                                 init_done_o;

  tt_token dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .phase_i                (phase_i),
      .marker_i               (marker_i),
      .cfg_i                  (cfg_i),
      .decision_i             (decision_i),
      .token_avail_o          (token_avail_o),
      .issue_token_o          (issue_token_o),
      .resp_check_i           (resp_check_i),
      .resp_check_ok_o        (resp_check_ok_o),
      .resp_fifo_empty_i      (resp_fifo_empty_i),
      .resp_fifo_room_i       (resp_fifo_room_i),
      .marker_push_o          (marker_push_o),
      .release_i              (release_i),
      .s_axis_ret_l1_tvalid_i (ret_tvalid[0]),
      .s_axis_ret_l1_tready_o (ret_tready[0]),
      .s_axis_ret_l1_tdata_i  (ret_tdata[0]),
      .s_axis_ret_l2_tvalid_i (ret_tvalid[1]),
      .s_axis_ret_l2_tready_o (ret_tready[1]),
      .s_axis_ret_l2_tdata_i  (ret_tdata[1]),
      .s_axis_ret_daq_tvalid_i(ret_tvalid[2]),
      .s_axis_ret_daq_tready_o(ret_tready[2]),
      .s_axis_ret_daq_tdata_i (ret_tdata[2]),
      .bus_req_i              (bus_req_i),
      .bus_rsp_o              (bus_rsp_o),
      .fault_o                (fault_o),
      .init_done_o            (init_done_o)
  );

  // TEST CONTROL

  int issue_mode;
  int unsigned issue_percent;
  int issue_budget;  // Initiates left, negative for no limit
  bit issue_plan[int unsigned];
  bit scramble;
  bit room_low;
  int unsigned room_low_percent;
  bit room_low_xing[int unsigned];
  resp_plan_t resp_plan[int unsigned];
  bit random_traffic;

  // TIMEBASE
  tt_marker_t marker_hist[8];

  // COMMAND ROLE AND REFERENCE
  tt_token_ref model;
  tt_token_ref::xing_t exp_x;
  tt_token_ref::ret_t acc_cur[$];
  tt_token_ref::ret_t acc_prev[$];
  tt_decision_t cur_decision;
  tt_check_req_t cur_check;
  bit next_initiate;
  bit slot_history[2];  // Initiates of slots q and q-1
  tt_check_req_t next_check;
  bit avail_seen;
  int unsigned markers_seen;
  int unsigned accepted_xing;
  int unsigned issued_log[$];

  // RETURN SOURCES
  ret_item_t ret_q[3][$];
  bit src_valid[3];
  bit [31:0] src_data[3];
  int unsigned src_gap_percent;
  int unsigned passed_over[4];
  int unsigned request_age[4];
  longint accepted_total[4];

  // FAULT TRACKING
  longint events_unknown;
  longint events_duplicate;
  longint events_stale;
  longint xings_unknown[$];
  longint xings_duplicate[$];
  longint xings_stale[$];
  longint settled_unknown;
  longint settled_duplicate;
  longint settled_stale;
  int unsigned accepted_cycle;
  longint pulses_unknown;
  longint pulses_duplicate;
  longint pulses_stale;
  bit init_seen;

  // RANDOM TRAFFIC STATE
  tt_token_ref::ret_t due[int unsigned][$];
  int unsigned next_snap_q;
  int unsigned stale_reads;

  // STATE RESET
  function automatic void tb_reset_state();
    reset_common();
    foreach (marker_hist[i]) marker_hist[i] = '0;
    model = new();
    exp_x = '{default: 0};
    acc_cur.delete();
    acc_prev.delete();
    cur_decision = '0;
    cur_check = '0;
    next_initiate = 0;
    slot_history = '{0, 0};
    next_check = '0;
    avail_seen = 0;
    markers_seen = 0;
    accepted_xing = 0;
    issued_log.delete();
    for (int s = 0; s < 3; s++) begin
      ret_q[s].delete();
      src_valid[s] = 0;
      src_data[s]  = '0;
    end
    for (int s = 0; s < 4; s++) begin
      passed_over[s] = 0;
      request_age[s] = 0;
    end
    events_unknown = 0;
    events_duplicate = 0;
    events_stale = 0;
    xings_unknown.delete();
    xings_duplicate.delete();
    xings_stale.delete();
    settled_unknown = 0;
    settled_duplicate = 0;
    settled_stale = 0;
    pulses_unknown = 0;
    pulses_duplicate = 0;
    pulses_stale = 0;
    init_seen = 0;
    due.delete();
    resp_plan.delete();
    issue_plan.delete();
    room_low_xing.delete();
  endfunction

  function automatic void drive_idle();
    phase_i = '0;
    marker_i = '0;
    decision_i = '0;
    resp_check_i = '0;
    resp_fifo_empty_i = 1'b1;
    resp_fifo_room_i = 1'b1;
    release_i = '0;
    ret_tvalid = '0;
    ret_tdata = '0;
    bus_req_i = '0;
  endfunction

  // BUS REQUESTS
  function automatic int bus_kind(int kind, bit write, bit [15:0] addr);
    return (write && addr == ADDR_RECLAIM) ? KIND_RECLAIM : kind;
  endfunction

  task automatic reclaim(bit [11:0] token, bit [11:0] xid);
    bit [31:0] unused;
    bit        err;
    int        id = bus_post(KIND_RECLAIM, 1, ADDR_RECLAIM, {8'($urandom), token, xid});
    bus_wait(id, unused, err);
  endtask

  // CROSSING START
  function automatic void start_crossing();
    tt_marker_t marker;
    tt_marker_t c2;
    marker = crossing_marker();
    marker.xid_jump = (cur_q == 0);
    marker.xid = 12'(cur_q - 4);
    marker_hist[cur_q%8] = marker;
    cur_marker = marker;
    c2 = (cur_q >= 3) ? marker_hist[(cur_q-3)%8] : '0;

    // Decision of slot q+1, with the C2 marker
    cur_decision = '0;
    cur_decision.marker = c2;
    cur_decision.initiate = next_initiate;
    cur_decision.class_trigger = 1'($urandom);
    cur_decision.trigger_word = 6'($urandom);
    cur_decision.daq = 4'($urandom);
    cur_decision.mask = $urandom;
    cur_decision.chan_valid = 16'($urandom);
    if (!next_initiate) begin
      cur_decision.class_trigger = 0;
      cur_decision.mask = '0;
    end
    next_initiate = 0;

    cur_check = next_check;
    next_check = '0;

    acc_prev = acc_cur;
    acc_cur.delete();
    accepted_xing = 0;
    markers_seen  = 0;

    if (c2.swap) model.age_limit = cfg_i.age_limit;
    if (c2.snap) model.take_snapshot();
    exp_x = model.crossing(
        cur_q,
        marker.run,
        cur_decision.initiate,
        c2.xid,
        cur_check.valid,
        cur_check.token,
        cur_check.xid,
        acc_prev
    );
    if (exp_x.issue) issued_log.push_back(exp_x.issue_token);

    events_unknown += exp_x.n_unknown;
    events_duplicate += exp_x.n_duplicate;
    if (exp_x.n_unknown > 0) xings_unknown.push_back(cur_q);
    if (exp_x.n_duplicate > 0) xings_duplicate.push_back(cur_q);
    if (exp_x.stale_valid) begin
      events_stale++;
      xings_stale.push_back(cur_q);
    end

    if (random_traffic) random_crossing();
  endfunction

  // INPUT DRIVE, ONE CYCLE
  function automatic void drive_cycle();
    phase_i = PHASE_BITS'(cur_phase);
    marker_i = cur_valid ? cur_marker : '0;
    decision_i = cur_valid ? cur_decision : '0;
    resp_check_i = cur_valid ? cur_check : '0;

    // FIFO state and release, valid only in their phases
    if (cur_valid && cur_phase >= 3 && cur_phase <= 6) begin
      resp_fifo_empty_i = exp_x.empty_after_check;
    end else begin
      resp_fifo_empty_i = scramble ? 1'($urandom) : (model.fifo.size() == 0);
    end
    release_i = '0;
    if (cur_valid && cur_phase == 6 && exp_x.release_valid) begin
      release_i.valid = 1;
      release_i.token = exp_x.release_token;
    end else if (scramble) begin
      release_i.token = 12'($urandom);
    end

    resp_fifo_room_i = !(room_low || (cur_valid && room_low_xing.exists(cur_q)) ||
                         chance(room_low_percent) || model.fifo.size() > RESP_DEPTH - 10);

    // Return streams, held until accepted
    for (int s = 0; s < 3; s++) begin
      if (!src_valid[s] && ret_q[s].size() > 0) begin
        ret_item_t item = ret_q[s][0];
        bit due_now = cur_valid && (cur_q > item.at_q ||
                                    (cur_q == item.at_q && cur_phase >= item.at_phase));
        if (item.at_q == 0 && item.at_phase == 0) due_now = locked && !chance(src_gap_percent);
        if (due_now) begin
          src_valid[s] = 1;
          src_data[s]  = item.data;
          void'(ret_q[s].pop_front());
        end
      end
      ret_tvalid[s] = src_valid[s];
      ret_tdata[s]  = src_valid[s] ? src_data[s] : $urandom;
    end

    bus_req_i = bus_request(scramble, 1);
  endfunction

  // OUTPUT CHECKS, ONE CYCLE
  function automatic void accept_return(int unsigned src, bit [31:0] data);
    bit requesting[4];
    if (!cur_valid || !cur_marker.run)
      fail($sformatf("return of source %0d accepted before crossing %0d", src, RUN_XING));
    if (!resp_fifo_room_i)
      fail($sformatf("return of source %0d accepted while resp_fifo_room_i is low", src));
    accepted_xing++;
    accepted_cycle++;
    if (accepted_xing > 2) fail("more than two returns accepted in one crossing");
    if (accepted_cycle > 1) fail("more than one return accepted in one cycle");
    accepted_total[src]++;
    acc_cur.push_back('{src: src, data: data});
    if (trace) begin
      $display(
          "trace crossing %0d phase %0d: accepted source %0d token %0d crossing ID %0d, waiting %b%b%b%b room %0d",
          cur_q, cur_phase, src, data[23:12], data[11:0],
          bus_active && bus_cur.kind == KIND_RECLAIM, src_valid[2], src_valid[1], src_valid[0],
          resp_fifo_room_i);
    end

    // Round-robin bound for the sources still waiting
    for (int s = 0; s < 3; s++) requesting[s] = src_valid[s];
    requesting[3] = bus_active && bus_cur.kind == KIND_RECLAIM;
    for (int s = 0; s < 4; s++) begin
      if (s == src) begin
        passed_over[s] = 0;
        request_age[s] = 0;
      end else if (requesting[s] && request_age[s] > 2) begin
        // Up to two cycles are allowed before the arbiter sees a new request
        passed_over[s]++;
        if (trace)
          $display(
              "trace   source %0d passed over, %0d times, requesting for %0d cycles",
              s,
              passed_over[s],
              request_age[s]
          );
        if (passed_over[s] > 3)
          fail($sformatf("source %0d passed over by four grants in a row", s));
      end else begin
        passed_over[s] = 0;
      end
    end
  endfunction

  function automatic void bus_complete(bit [31:0] rdata, bit err);
    bus_op_t op = bus_retire(rdata, err);
    case (op.kind)
      KIND_FREE, KIND_ALLOCATED: begin
        int unsigned low = exp_x.free_start;
        int unsigned high = exp_x.free_start;
        int unsigned value;
        if (exp_x.free_issue < low) low = exp_x.free_issue;
        if (exp_x.free_end < low) low = exp_x.free_end;
        if (exp_x.free_end > high) high = exp_x.free_end;
        value = (op.kind == KIND_FREE) ? rdata : N - rdata;
        if (!cur_valid || !init_done_o) begin
          // The live count may still be filling while the free list initialises
          low  = 0;
          high = N - 1;
        end
        if (err) fail($sformatf("read of 0x%04h ended with err", op.addr));
        if (value < low || value > high) begin
          fail($sformatf(
               "%s read %0d, reference free count %0d to %0d in this crossing",
               op.kind == KIND_FREE ? "FREE_COUNT" : "ALLOCATED_COUNT",
               rdata,
               op.kind == KIND_FREE ? low : N - high,
               op.kind == KIND_FREE ? high : N - low
               ));
        end
      end
      KIND_STALE: begin
        if (err) fail("STALE read ended with err");
        if (model.stale_q.size() > 0 && model.stale_q[0].found + 1 < cur_q) begin
          bit [31:0] want = {1'b1, 7'b0, 12'(model.stale_q[0].token), 12'(model.stale_q[0].xid)};
          if (rdata != want) fail($sformatf("STALE read 0x%08h, expected 0x%08h", rdata, want));
          void'(model.stale_q.pop_front());
        end else if (model.stale_q.size() > 0) begin
          // An entry found in this or the last crossing may or may not be visible yet
          bit [31:0] want = {1'b1, 7'b0, 12'(model.stale_q[0].token), 12'(model.stale_q[0].xid)};
          if (rdata == want) void'(model.stale_q.pop_front());
          else if (rdata != 0)
            fail($sformatf("STALE read 0x%08h, expected 0 or 0x%08h", rdata, want));
        end else if (rdata != 0) begin
          fail($sformatf("STALE read 0x%08h with the stale FIFO empty", rdata));
        end
        if (random_traffic && rdata[31] && chance(90)) begin
          void'(bus_post(KIND_RECLAIM, 1, ADDR_RECLAIM, {8'($urandom), rdata[23:0]}));
        end
      end
      KIND_RECLAIM: begin
        if (err) fail("RECLAIM write ended with err");
        else accept_return(3, op.wdata);
      end
      KIND_COUNTER: begin
        longint want = model.counter_value(op.addr);
        if (err) fail($sformatf("counter read 0x%04h ended with err", op.addr));
        else if (want != rdata)
          fail($sformatf("counter 0x%04h read %0d, expected %0d", op.addr, rdata, want));
      end
      default: ;
    endcase
  endfunction

  function automatic void sample_cycle();
    accepted_cycle = 0;
    for (int s = 0; s < 4; s++) begin
      bit requesting = (s < 3) ? src_valid[s] : (bus_active && bus_cur.kind == KIND_RECLAIM);
      request_age[s] = requesting ? request_age[s] + 1 : 0;
    end

    // Stream handshakes
    for (int s = 0; s < 3; s++) begin
      if (ret_tready[s] && (!cur_valid || !cur_marker.run)) begin
        fail($sformatf("tready of source %0d high before crossing %0d", s, RUN_XING));
      end
      if (ret_tready[s] && !resp_fifo_room_i) begin
        fail($sformatf("tready of source %0d high while resp_fifo_room_i is low", s));
      end
    end
    for (int s = 0; s < 3; s++) begin
      if (src_valid[s] && ret_tready[s]) begin
        src_valid[s] = 0;
        accept_return(s, src_data[s]);
      end
    end

    bus_sample(bus_rsp_o);

    // Initialisation
    if (init_done_o) init_seen = 1;
    else if (init_seen) fail("init_done_o fell");
    if (cur_valid && cur_q == RUN_XING && cur_phase == 0 && !init_done_o) begin
      fail("init_done_o low at crossing 1024");
    end

    // Fault pulses
    if (fault_o.ret_unknown) pulses_unknown++;
    if (fault_o.ret_duplicate) pulses_duplicate++;
    if (fault_o.token_stale) pulses_stale++;
    if (fault_o.timing || fault_o.late_request || fault_o.link_crc || fault_o.link_slip ||
        fault_o.link_missing || fault_o.link_hot || fault_o.link_stuck || fault_o.busy_glitch ||
        fault_o.resp_invalid || fault_o.veto_deadtime || fault_o.veto_token || fault_o.veto_history) begin
      fail($sformatf("fault_o pulses a bit of another unit (0x%04h)", fault_o));
    end

    if (!cur_valid) begin
      if (marker_push_o.valid) fail("marker_push_o before crossing 0");
      if (issue_token_o != 0) fail("issue_token_o not zero before crossing 0");
      return;
    end

    // Issue
    if (cur_phase >= 1) begin
      bit [11:0] want = exp_x.issue ? exp_x.issue_token : '0;
      if (issue_token_o != want) begin
        fail($sformatf("issue_token_o %0d, expected %0d", issue_token_o, want));
      end
    end

    // Response check
    if (cur_phase >= 3 && cur_check.valid && resp_check_ok_o != exp_x.check_ok) begin
      fail($sformatf(
           "resp_check_ok_o %0d for token %0d crossing ID %0d, expected %0d",
           resp_check_ok_o,
           cur_check.token,
           cur_check.xid,
           exp_x.check_ok
           ));
    end

    // Marker pushes
    if (marker_push_o.valid) begin
      if (cur_phase != 3 && cur_phase != 5) begin
        fail($sformatf("marker_push_o in phase %0d", cur_phase));
      end
      if (markers_seen >= exp_x.n_markers) begin
        fail($sformatf("unexpected marker_push_o of token %0d", marker_push_o.token));
      end else if (marker_push_o.token != exp_x.marker_token[markers_seen]) begin
        fail($sformatf(
             "marker_push_o token %0d, expected %0d",
             marker_push_o.token,
             exp_x.marker_token[markers_seen]
             ));
      end
      markers_seen++;
    end
    if (cur_phase == PHASES - 1 && markers_seen < exp_x.n_markers) begin
      fail($sformatf("%0d marker pushes, expected %0d", markers_seen, exp_x.n_markers));
    end

    // Token available
    if (cur_phase == 7) begin
      avail_seen = token_avail_o;
      if (cur_marker.run && token_avail_o != exp_x.avail) begin
        fail(
            $sformatf(
            "token_avail_o %0d, expected %0d (free %0d)", token_avail_o, exp_x.avail, exp_x.free_end
            ));
      end
    end

    // Fault pulses against events, with up to two crossings of delay
    if (cur_phase == PHASES - 1) begin
      check_pulses("ret_unknown", pulses_unknown, events_unknown, xings_unknown, settled_unknown);
      check_pulses("ret_duplicate", pulses_duplicate, events_duplicate, xings_duplicate,
                   settled_duplicate);
      check_pulses("token_stale", pulses_stale, events_stale, xings_stale, settled_stale);
      end_of_crossing();
    end
  endfunction

  function automatic void check_pulses(string name, longint pulses, longint events,
                                       ref longint xings[$], ref longint settled);
    while (xings.size() > 0 && xings[0] + 2 <= cur_q) begin
      void'(xings.pop_front());
      settled++;
    end
    if (pulses > events) fail($sformatf("%0d %s pulses for %0d events", pulses, name, events));
    if (pulses < settled)
      fail($sformatf("%0d %s pulses for events in %0d crossings", pulses, name, settled));
  endfunction

  // COMMAND ROLE: DECISION AND RESPONSE OF THE NEXT CROSSING
  function automatic void end_of_crossing();
    bit want = 0;
    case (issue_mode)
      ISSUE_ALWAYS: want = 1;
      ISSUE_RANDOM: begin
        // Deadtime of the command unit, so that queued responses find slots
        bit response_waits = 0;
        foreach (model.fifo[i]) if (!model.fifo[i].is_marker) response_waits = 1;
        want = chance(issue_percent);
        if (cur_decision.initiate && slot_history[0] && (response_waits || slot_history[1])) want = 0;
      end
      ISSUE_PLAN: want = issue_plan.exists(cur_q + 1);
      default: want = 0;
    endcase
    if (issue_budget == 0) want = 0;
    if (want && avail_seen && exp_x.avail && cur_q + 1 >= RUN_XING + 3) begin
      next_initiate = 1;
      if (issue_budget > 0) issue_budget--;
    end
    slot_history[1] = slot_history[0];
    slot_history[0] = cur_decision.initiate;
    if (resp_plan.exists(cur_q) && cur_marker.run && model.fifo.size() < RESP_DEPTH - 10) begin
      next_check.valid = 1;
      next_check.token = resp_plan[cur_q].token;
      next_check.xid   = resp_plan[cur_q].xid;
    end
  endfunction

  // TEST HELPERS
  function automatic void post_return(int unsigned src, bit [11:0] token, bit [11:0] xid,
                                      int unsigned at_q, int unsigned at_phase = 0);
    ret_item_t item;
    item.data = {8'($urandom), token, xid};
    item.at_q = at_q;
    item.at_phase = at_phase;
    ret_q[src].push_back(item);
  endfunction

  // Present a return now and wait until it has been processed
  task automatic send_return(int unsigned src, bit [11:0] token, bit [11:0] xid);
    longint start_count = accepted_total[src];
    int unsigned q;
    if (src == 3) begin
      reclaim(token, xid);
    end else begin
      post_return(src, token, xid, cur_q, cur_phase);
      while (accepted_total[src] == start_count) @(posedge clk);
    end
    q = cur_q;
    wait_xing(q + 1, PHASES - 1);
  endtask

  // Snapshot at s = now + 2 and counters read at s+5. Returns are held off in crossing s+2,
  // because they are processed at s+3 and could count on either side of the snapshot.
  task automatic snapshot_check();
    int unsigned s = cur_q + 2;
    snap_marks[s] = 1;
    room_low_xing[s+2] = 1;
    wait_xing(s + 5);
    for (int i = 0; i < 4; i++) begin
      void'(bus_post(KIND_COUNTER, 0, ADDR_RET_VALID + 16'(4 * i), '0));
      void'(bus_post(KIND_COUNTER, 0, ADDR_RET_UNKNOWN + 16'(4 * i), '0));
      void'(bus_post(KIND_COUNTER, 0, ADDR_RET_DUPLICATE + 16'(4 * i), '0));
    end
    void'(bus_post(KIND_COUNTER, 0, ADDR_STALE_FOUND, '0));
    while (bus_q.size() > 0 || bus_active) @(posedge clk);
  endtask

  task automatic read_counter(bit [15:0] addr, output bit [31:0] value);
    bit err;
    bus_read(addr, value, err);
    if (err) fail($sformatf("read of 0x%04h ended with err", addr));
  endtask

  task automatic check_counts_exact(int unsigned free_want);
    bit [31:0] value;
    bit        err;
    bus_read(ADDR_FREE, value, err);
    expect_eq(err, 0, "FREE_COUNT err");
    expect_eq(value, free_want, "FREE_COUNT");
    bus_read(ADDR_ALLOCATED, value, err);
    expect_eq(err, 0, "ALLOCATED_COUNT err");
    expect_eq(value, N - free_want, "ALLOCATED_COUNT");
  endtask

  task automatic issue_tokens(int unsigned count);
    int unsigned start_count = issued_log.size();
    issue_mode   = ISSUE_ALWAYS;
    issue_budget = count;
    while (issued_log.size() < start_count + count) @(posedge clk);
    issue_mode   = ISSUE_NONE;
    issue_budget = -1;
    wait_xing(cur_q + 2);
  endtask

  function automatic bit [11:0] token_xid(bit [11:0] token);
    return model.xid[token];
  endfunction

  function automatic void set_age_limit(bit [15:0] limit, int unsigned swap_q);
    cfg_i.age_limit = limit;
    swap_marks[swap_q] = 1;
  endfunction

  `include "tt_token_tests.svh"

  // FINISH
  task automatic finish_test();
    if (pulses_unknown > events_unknown || pulses_duplicate > events_duplicate || pulses_stale > events_stale) begin
      fail("more fault pulses than events");
    end
    if (events_unknown > 0 && pulses_unknown == 0) fail("no ret_unknown pulse");
    if (events_duplicate > 0 && pulses_duplicate == 0) fail("no ret_duplicate pulse");
    if (events_stale > 0 && pulses_stale == 0) fail("no token_stale pulse");
    $display(
        "%s seed %0d: %0d crossings, %0d tokens issued, returns L1 %0d L2 %0d DAQ %0d reclaim %0d",
        test_name, seed, cur_q, issued_log.size(), accepted_total[0], accepted_total[1],
        accepted_total[2], accepted_total[3]);
    report_verdict();
  endtask

  initial begin
    start_common("init");
    cfg_i = '0;
    issue_mode = ISSUE_NONE;
    issue_percent = 50;
    issue_budget = -1;
    scramble = 0;
    room_low = 0;
    room_low_percent = 0;
    random_traffic = 0;
    src_gap_percent = 0;
    for (int s = 0; s < 4; s++) accepted_total[s] = 0;
    drive_idle();
    tb_reset_state();
    run_test(test_name);
    finish_test();
  end

endmodule
