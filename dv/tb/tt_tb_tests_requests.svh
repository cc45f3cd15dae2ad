  // REQUESTS FAR AHEAD
  localparam int     REQUEST_KINDS = 5;
  localparam longint SERIAL_HALF = 64'h8000_0000;
  localparam logic [31:0] REQUEST_BITS = 32'h0000_03FC;  // every pending and busy bit
  localparam logic [15:0] FAR_EVENT_VALUE = 16'hBEEF;

  longint far_late_writes = 0;
  int     far_lumi_swaps = 0;

  function automatic int unsigned request_addr(int kind);
    case (kind)
      0: return REG_SWAP_AT;
      1: return REG_SNAP_AT;
      2: return REG_LUMI_SWAP_AT;
      3: return REG_PTR_RESET_AT;
      default: return REG_XID_LOAD_AT;
    endcase
  endfunction

  function automatic int request_pending_bit(int kind);
    case (kind)
      0: return ST_SWAP_PENDING;
      1: return ST_SNAP_PENDING;
      2: return ST_LUMI_PENDING;
      3: return ST_PTR_PENDING;
      default: return ST_XID_PENDING;
    endcase
  endfunction

  function automatic int request_busy_bit(int kind);
    case (kind)
      0: return ST_SWAP_BUSY;
      1: return ST_SNAP_BUSY;
      2: return ST_LUMI_BUSY;
      default: return -1;
    endcase
  endfunction

  function automatic logic [31:0] request_bits(int kind);
    logic [31:0] bits;
    bits = 32'h1 << request_pending_bit(kind);
    if (request_busy_bit(kind) >= 0) bits[request_busy_bit(kind)] = 1'b1;
    return bits;
  endfunction

  function automatic string request_name(int kind);
    case (kind)
      0: return "SWAP_AT";
      1: return "SNAP_AT";
      2: return "LUMI_SWAP_AT";
      3: return "PTR_RESET_AT";
      default: return "XID_LOAD_AT";
    endcase
  endfunction

  // Writes (c+1+ahead) mod 2^32 in phase 0 of crossing c and returns c. The distance is only
  // exact when the write completes in the crossing it was issued in, so anything else fails.
  task automatic far_write(input int kind, input longint ahead, output longint written);
    longint issued;
    wait_phase(0);
    issued = q;
    apb_write(request_addr(kind), 32'(issued + 1 + ahead));
    written = issued;
    if (q != issued) begin
      fail($sformatf("%s write issued in crossing %0d completed in a later crossing",
                     request_name(kind), issued));
    end
  endtask

  task automatic far_status(input string what, input longint first, input longint last,
                            input int bit_index, input bit expected);
    logic [31:0] status;
    wait_until_crossing(first);
    apb_read(REG_STATUS, status);
    if (q > last) begin
      fail($sformatf("%s: STATUS read completed after crossing %0d", what, last));
    end else if (status[bit_index] != expected) begin
      fail($sformatf("%s: STATUS %08h bit %0d is %0d, expected %0d", what, status, bit_index,
                     status[bit_index], expected));
    end
  endtask

  // LATE_REQUESTS of the crossings before a fresh snapshot
  task automatic late_count(output longint value);
    logic [31:0] data;
    longint      at;
    wait_status_clear(REQUEST_BITS);
    at = q + 4;
    request_at(REG_SNAP_AT, at);
    wait_until_crossing(at + 4);
    wait_status_clear(32'h1 << ST_SNAP_PENDING | 32'h1 << ST_SNAP_BUSY);
    apb_read(REG_LATE_REQUESTS, data);
    value = longint'(data);
  endtask

  // XID read placed in one known crossing
  task automatic far_xid(output logic [31:0] data, output longint at);
    wait_phase(0);
    at = q;
    apb_read(REG_XID, data);
    if (q != at) fail($sformatf("XID read issued in crossing %0d completed in a later crossing", at));
  endtask

  // Raise of a request at crossing s, seen through its busy bit or through XID.
  task automatic far_raised(input int kind, input longint s, input logic [11:0] loaded,
                            input string what);
    logic [31:0] data;
    longint      at;
    if (request_busy_bit(kind) >= 0) begin
      far_status({what, ", busy"}, s, s + 3, request_busy_bit(kind), 1'b1);
    end
    if (kind == 2) begin
      far_lumi_swaps++;
      far_status({what, ", active table"}, s + 1, s + 1000, ST_LUMI_TABLE, 1'(far_lumi_swaps % 2));
    end
    if (kind == 3 || kind == 4) begin
      wait_until_crossing(s);
      far_xid(data, at);
      if (kind == 3 && data[31:16] != FAR_EVENT_VALUE + 16'(at - s)) begin
        fail($sformatf("%s: XID %08h in crossing %0d, event address %04h expected", what, data, at,
                       FAR_EVENT_VALUE + 16'(at - s)));
      end
      if (kind == 4 && data[11:0] != loaded + 12'(at - s)) begin
        fail($sformatf("%s: XID %08h in crossing %0d, local crossing ID %03h expected", what, data,
                       at, loaded + 12'(at - s)));
      end
    end
  endtask

  // A scrub outlasts the poll limit of wait_status_clear, so its bound is waited out first.
  task automatic far_settle(input int kind, input longint s);
    if (kind == 2) wait_until_crossing(s + 1024);
    wait_status_clear(request_bits(kind));
  endtask

  // late request, 2^31 or more crossings ahead
  task automatic far_late(input int kind, input longint ahead);
    longint      written;
    logic [11:0] loaded;
    string       what;
    wait_status_clear(REQUEST_BITS);
    loaded = future_local(q + 2) + 12'h123;
    if (kind == 4) apb_write(REG_XID_LOAD_VALUE, 32'(loaded));
    far_write(kind, ahead, written);
    far_late_writes++;
    what = $sformatf("%s = c+1+0x%08h written in crossing %0d", request_name(kind), ahead, written);
    far_status({what, ", pending"}, written + 1, written + 4, request_pending_bit(kind), 1'b0);
    far_raised(kind, written + 1, loaded, what);
    wait_until_crossing(written + 2);
    irq_expect(32'h1 << IRQ_LATE, IRQ_ALL, what);
    apb_write(REG_IRQ_STATUS, 32'h1 << IRQ_LATE);
    far_settle(kind, written + 1);
  endtask

  task automatic test_far_request();
    longint      written[REQUEST_KINDS];
    longint      late_before;
    longint      late_after;
    logic [11:0] loaded;
    watchdog_cycles = 600000;
    apb_gap_pct = 0;
    wait_lock();
    links_quiet();
    arm_swap_at_start();
    apb_write(REG_EVT_RESET_VALUE, 32'(FAR_EVENT_VALUE));
    run_crossings(20);
    late_count(late_before);

    // 2^31-1 ahead is the farthest request that is not late
    for (int kind = 0; kind < REQUEST_KINDS; kind++) begin
      far_write(kind, SERIAL_HALF - 1, written[kind]);
    end
    wait_crossings(30);
    for (int kind = 0; kind < REQUEST_KINDS; kind++) begin
      far_status({request_name(kind), " 2^31-1 ahead"}, q, q + 4, request_pending_bit(kind), 1'b1);
    end
    irq_expect('0, IRQ_ALL & ~(32'h1 << IRQ_LATE), "requests 2^31-1 ahead");

    // replaced by requests a few crossings ahead
    for (int kind = 0; kind < REQUEST_KINDS; kind++) begin
      loaded = future_local(q + 8) + 12'h0A5;
      if (kind == 4) apb_write(REG_XID_LOAD_VALUE, 32'(loaded));
      far_write(kind, 4, written[kind]);
      far_status({request_name(kind), " 5 ahead, pending"}, written[kind] + 1, written[kind] + 4,
                 request_pending_bit(kind), 1'b1);
      far_raised(kind, written[kind] + 5, loaded, {request_name(kind), " 5 ahead"});
      far_status({request_name(kind), " 5 ahead, raised"}, written[kind] + 5, written[kind] + 8,
                 request_pending_bit(kind), 1'b0);
      far_settle(kind, written[kind] + 5);
    end
    irq_expect('0, IRQ_ALL & ~(32'h1 << IRQ_LATE), "requests a few crossings ahead");

    // 2^31 and more ahead
    far_late(0, SERIAL_HALF);
    far_late(1, SERIAL_HALF + 1);
    far_late(2, 64'hC000_0000);
    far_late(3, 64'hFFFF_0000);
    far_late(4, SERIAL_HALF + 64'h0123_4567);
    far_late(0, 64'hFFFF_F000);

    late_count(late_after);
    $display("FIGURE far requests: %0d late writes, LATE_REQUESTS %0d -> %0d", far_late_writes,
             late_before, late_after);
    if (late_after - late_before != far_late_writes) begin
      fail($sformatf("LATE_REQUESTS stepped by %0d for %0d late writes", late_after - late_before,
                     far_late_writes));
    end
    apb_gap_pct = 30;
    drain_and_finish(0);
  endtask

  initial begin
    #1;
    if (test_name == "far_request") begin
      test_started = 1'b1;
      test_far_request();
      finish_requested = 1'b1;
    end
  end
