  // REGISTER BUS OPERATION
  typedef struct {
    int        kind;
    bit        write;
    bit [15:0] addr;
    bit [31:0] wdata;
    int        id;
  } bus_op_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // TEST CONTROL
  string test_name;
  int unsigned seed;
  bit trace;
  int unsigned errors;
  longint max_cycles;
  longint cycle;
  int unsigned reset_hold;
  bus_op_t post_reset_ops[$];
  bit snap_marks[int unsigned];
  bit swap_marks[int unsigned];

  // TIMEBASE
  bit locked;
  bit lock_xing;
  int unsigned lock_wait;
  bit cur_valid;
  int unsigned cur_q;
  int unsigned cur_phase;
  tt_marker_t cur_marker;

  // REGISTER BUS
  bus_op_t bus_q[$];
  bus_op_t bus_cur;
  bit bus_active;
  int unsigned bus_gap;
  longint bus_deadline;
  int bus_next_id;
  bit [31:0] bus_rdata[int];
  bit bus_err[int];
  int unsigned bus_done_q[int];

  // REPORTING
  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) begin
      $display("ERROR %s seed %0d crossing %0d phase %0d cycle %0d: %s", test_name, seed, cur_q,
               cur_phase, cycle, msg);
    end
  endfunction

  function automatic void expect_eq(longint got, longint want, string what);
    if (got != want) fail($sformatf("%s: expected %0d, seen %0d", what, want, got));
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit - 1, 0);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // START AND VERDICT
  function automatic void start_common(string default_test);
    rst_n = 1'b0;
    reset_hold = 0;
    cycle = 0;
    errors = 0;
    bus_next_id = 0;
    max_cycles = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = default_test;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
  endfunction

  task automatic report_verdict();
    if (errors == 0) begin
      $display("TEST PASSED %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d: %0d errors", test_name, seed, errors);
      $fatal(1, "test failed");
    end
  endtask

  // COMMON STATE RESET
  // A request still queued at reset ends with err, so a waiting task does not hang.
  function automatic void bus_abandon(int id);
    bus_err[id] = 1;
    bus_rdata[id] = '0;
    bus_done_q[id] = 0;
  endfunction

  function automatic void reset_common();
    locked = 0;
    lock_xing = 0;
    lock_wait = 2 + rand_below(20);
    cur_valid = 0;
    cur_q = 0;
    cur_phase = 0;
    cur_marker = '0;
    if (bus_active) bus_abandon(bus_cur.id);
    foreach (bus_q[i]) bus_abandon(bus_q[i].id);
    bus_q.delete();
    bus_active = 0;
    bus_gap = 0;
    snap_marks.delete();
    swap_marks.delete();
  endfunction

  // BUS REQUESTS
  function automatic int bus_post(int kind, bit write, bit [15:0] addr, bit [31:0] wdata);
    bus_op_t op;
    op.kind = bus_kind(kind, write, addr);
    op.write = write;
    op.addr = addr;
    op.wdata = wdata;
    op.id = bus_next_id++;
    bus_q.push_back(op);
    return op.id;
  endfunction

  task automatic bus_wait(int id, output bit [31:0] rdata, output bit err);
    while (!bus_done_q.exists(id)) @(posedge clk);
    rdata = bus_rdata[id];
    err   = bus_err[id];
    bus_done_q.delete(id);
    bus_rdata.delete(id);
    bus_err.delete(id);
  endtask

  task automatic bus_read(bit [15:0] addr, output bit [31:0] rdata, output bit err);
    int id = bus_post(BUS_KIND, 0, addr, '0);
    bus_wait(id, rdata, err);
  endtask

  task automatic bus_write(bit [15:0] addr, bit [31:0] wdata, output bit err);
    bit [31:0] unused;
    int id = bus_post(BUS_KIND, 1, addr, wdata);
    bus_wait(id, unused, err);
  endtask

  // BUS DRIVE AND SAMPLE, ONE CYCLE
  // With wait_for_run, a request issued before the run starts may wait for initialisation and
  // the first running crossing.
  function automatic tt_bus_req_t bus_request(bit scramble_idle, bit wait_for_run);
    tt_bus_req_t req = '0;
    if (!bus_active) begin
      if (bus_gap > 0) begin
        bus_gap--;
      end else if (bus_q.size() > 0) begin
        bus_cur = bus_q.pop_front();
        bus_active = 1;
        bus_deadline = cycle + BUS_TIMEOUT;
        if (wait_for_run && (!cur_valid || cur_q < RUN_XING)) begin
          bus_deadline += (RUN_XING + 2 - (cur_valid ? cur_q : 0)) * PHASES + 64;
        end
      end
    end
    if (bus_active) begin
      req.valid = 1;
      req.write = bus_cur.write;
      req.addr  = bus_cur.addr;
      req.wdata = bus_cur.wdata;
    end else if (scramble_idle) begin
      req.addr  = 16'($urandom);
      req.wdata = $urandom;
    end
    return req;
  endfunction

  function automatic bus_op_t bus_retire(bit [31:0] rdata, bit err);
    bus_op_t op = bus_cur;
    bus_active = 0;
    bus_gap = 1 + rand_below(3);
    bus_rdata[op.id] = rdata;
    bus_err[op.id] = err;
    bus_done_q[op.id] = cur_q;
    return op;
  endfunction

  function automatic void bus_sample(tt_bus_rsp_t rsp);
    if (rsp.ready) begin
      if (!bus_active) fail("bus ready without a request");
      else bus_complete(rsp.rdata, rsp.err);
    end else if (bus_active && cycle > bus_deadline) begin
      fail($sformatf("bus request 0x%04h not answered in time", bus_cur.addr));
      bus_complete('0, 1);
    end
  endfunction

  // TIMEBASE
  function automatic void advance_timebase();
    if (!locked) begin
      cur_phase = 0;
      if (lock_wait > 0) begin
        lock_wait--;
      end else begin
        locked = 1;
        lock_xing = 1;
      end
    end else begin
      cur_phase = (cur_phase == PHASES - 1) ? 0 : cur_phase + 1;
      if (cur_phase == 0) begin
        if (lock_xing) begin
          lock_xing = 0;
          cur_valid = 1;
          cur_q = 0;
        end else begin
          cur_q++;
        end
        start_crossing();
      end
    end
  endfunction

  // Marker of the current crossing, without its crossing ID
  function automatic tt_marker_t crossing_marker();
    tt_marker_t marker = '0;
    marker.valid = 1;
    marker.run = (cur_q >= RUN_XING);
    marker.swap = swap_marks.exists(cur_q);
    marker.snap = snap_marks.exists(cur_q);
    marker.xnum = cur_q;
    marker.evt_addr = 16'(cur_q);
    return marker;
  endfunction

  // ENGINE
  always @(negedge clk) begin
    if (reset_hold > 0) begin
      if (rst_n) #(1 + rand_below(3));
      rst_n = 1'b0;
      reset_hold--;
      tb_reset_state();
      drive_idle();
      if (reset_hold == 0) begin
        foreach (post_reset_ops[i]) bus_q.push_back(post_reset_ops[i]);
        post_reset_ops.delete();
      end
    end else begin
      rst_n = 1'b1;
      cycle++;
      advance_timebase();
      drive_cycle();
      #1;
      sample_cycle();
    end
  end

  always @(posedge clk) begin
    if (max_cycles > 0 && cycle > max_cycles) begin
      fail($sformatf("watchdog: %0d cycles", max_cycles));
      finish_test();
    end
  end

  // TEST HELPERS
  task automatic wait_xing(int unsigned q, int unsigned phase = 0);
    while (!(cur_valid && (cur_q > q || (cur_q == q && cur_phase >= phase)))) @(posedge clk);
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic boot();
    reset_hold = 4;
    wait_cycles(6);
    while (!cur_valid) @(posedge clk);
  endtask
