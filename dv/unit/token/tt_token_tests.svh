  // RANDOM TRAFFIC, CALLED AT THE START OF EVERY CROSSING
  int unsigned last_swap_q;
  bit          counter_reads_at[int unsigned];
  int unsigned resp_percent = 30;
  int unsigned noise_percent = 10;

  function automatic void schedule_return(int unsigned q, int unsigned src, bit [11:0] token,
                                          bit [11:0] xid);
    due[q].push_back('{src: src, data: {8'($urandom), token, xid}});
  endfunction

  function automatic int unsigned random_source();
    return chance(10) ? 3 : rand_below(3);
  endfunction

  function automatic void random_noise(int unsigned q);
    bit   [11:0] token;
    bit   [11:0] xid = 12'($urandom);
    int unsigned kind = rand_below(6);
    case (kind)
      0: token = 0;
      1: token = (N < 4096) ? 12'(N + rand_below(4096 - N)) : 12'(0);
      2: begin
        token = 12'(1 + rand_below(N - 1));
        for (int i = 0; i < 8 && model.known[token]; i++) token = 12'(1 + rand_below(N - 1));
      end
      3: token = 12'($urandom);
      4: begin
        if (model.alloc_list.size() == 0) return;
        token = model.alloc_list[rand_below(model.alloc_list.size())];
        xid = model.xid[token] + 12'(1 + rand_below(4095));
      end
      default: begin
        token = 12'(1 + rand_below(N - 1));
        xid = model.xid[token];
      end
    endcase
    schedule_return(q, random_source(), token, xid);
  endfunction

  function automatic void random_crossing();
    int unsigned q = cur_q;
    if (!cur_marker.run) return;

    // Fate of the token issued in this crossing
    if (exp_x.issue) begin
      bit [11:0] token = exp_x.issue_token;
      bit [11:0] xid = model.xid[token];
      int unsigned fate = rand_below(100);
      int unsigned when = q + 1 + rand_below(40);
      if (fate < 82) begin
        schedule_return(when, random_source(), token, xid);
      end else if (fate < 90) begin
        schedule_return(when, 0, token, xid);
        schedule_return(when + rand_below(3), 1 + rand_below(3), token, xid);
      end else if (fate < 94) begin
        schedule_return(when, rand_below(3), token, xid + 12'(1));
        schedule_return(when + 2, random_source(), token, xid);
      end
    end

    // Returns due now
    if (due.exists(q)) begin
      foreach (due[q][i]) begin
        if (due[q][i].src == 3) begin
          void'(bus_post(KIND_RECLAIM, 1, ADDR_RECLAIM, due[q][i].data));
        end else begin
          ret_item_t item;
          item.data = due[q][i].data;
          item.at_q = 0;
          item.at_phase = 0;
          ret_q[due[q][i].src].push_back(item);
        end
      end
      due.delete(q);
    end
    if (chance(noise_percent)) random_noise(q);

    // Response accepted in this crossing
    if (chance(resp_percent) && model.alloc_list.size() > 0) begin
      bit [11:0] token = model.alloc_list[rand_below(model.alloc_list.size())];
      bit [11:0] xid = chance(85) ? model.xid[token] : 12'($urandom);
      if (chance(3)) token = 12'($urandom);
      resp_plan[q] = '{token: token, xid: xid};
    end

    // Room bursts
    if (chance(2)) begin
      int unsigned length = 1 + rand_below(5);
      for (int unsigned k = 1; k <= length; k++) room_low_xing[q+k] = 1;
    end

    // Age limit changes, one swap at a time
    if (q == RUN_XING || (chance(1) && q > last_swap_q + 8)) begin
      cfg_i.age_limit = 16'(rand_below(4));
      if (q == RUN_XING) cfg_i.age_limit = 1;
      swap_marks[q+2] = 1;
      last_swap_q = q + 2;
    end

    // Snapshots and counter reads
    if (q >= next_snap_q) begin
      snap_marks[q+2] = 1;
      room_low_xing[q+4] = 1;
      counter_reads_at[q+7] = 1;
      next_snap_q = q + 150 + rand_below(200);
    end
    if (counter_reads_at.exists(q)) begin
      for (int i = 0; i < 4; i++) begin
        void'(bus_post(KIND_COUNTER, 0, ADDR_RET_VALID + 16'(4 * i), '0));
        void'(bus_post(KIND_COUNTER, 0, ADDR_RET_UNKNOWN + 16'(4 * i), '0));
        void'(bus_post(KIND_COUNTER, 0, ADDR_RET_DUPLICATE + 16'(4 * i), '0));
      end
      void'(bus_post(KIND_COUNTER, 0, ADDR_STALE_FOUND, '0));
      counter_reads_at.delete(q);
    end

    // Software reads of the stale FIFO and the live counts
    if (q % 16 == 0 && model.stale_q.size() <= STALE_DEPTH - 2 && bus_q.size() < 4) begin
      void'(bus_post(KIND_STALE, 0, ADDR_STALE, '0));
      stale_reads++;
    end
    if (bus_q.size() == 0 && !bus_active) begin
      if (q % 2 == 0) void'(bus_post(KIND_FREE, 0, ADDR_FREE, '0));
      else void'(bus_post(KIND_ALLOCATED, 0, ADDR_ALLOCATED, '0));
    end
  endfunction

  // DIRECTED HELPERS
  function automatic bit sources_busy();
    return ret_q[0].size() + ret_q[1].size() + ret_q[2].size() > 0 || src_valid[0] ||
           src_valid[1] || src_valid[2] || bus_q.size() > 0 || bus_active;
  endfunction

  bit [11:0] dut_issued[$];
  bit [11:0] dut_markers[$];
  bit        dut_checks[$];

  always @(posedge clk) begin
    if (rst_n && cur_valid) begin
      if (cur_phase == 1 && issue_token_o != 0) dut_issued.push_back(issue_token_o);
      if (marker_push_o.valid) dut_markers.push_back(marker_push_o.token);
      if (cur_phase == 3 && resp_check_i.valid) dut_checks.push_back(resp_check_ok_o);
    end
  end

  // Response accepted in the next crossing, checked in the one after
  function automatic int unsigned plan_response(bit [11:0] token, bit [11:0] xid);
    resp_plan[cur_q+1] = '{token: token, xid: xid};
    return cur_q + 1;
  endfunction

  // A valid response at the FIFO head, kept there by an Initiate in every slot
  task automatic hold_fifo(bit [11:0] token);
    int unsigned q = plan_response(token, model.xid[token]);
    issue_mode = ISSUE_ALWAYS;
    issue_budget = -1;
    wait_xing(q + 1, 4);
    if (model.fifo.size() == 0) fail("response did not enter the FIFO");
  endtask

  task automatic drain_fifo();
    issue_mode = ISSUE_NONE;
    while (model.fifo.size() > 0) @(posedge clk);
    wait_xing(cur_q + 2);
  endtask

  task automatic drain_traffic();
    random_traffic = 0;
    issue_mode = ISSUE_NONE;
    wait_xing(cur_q + 45);
    while (sources_busy()) begin
      @(posedge clk);
    end
    wait_xing(cur_q + 2);
    drain_fifo();
  endtask

  task automatic expect_counter(bit [15:0] addr, longint want, string what);
    bit [31:0] value;
    read_counter(addr, value);
    expect_eq(value, want, what);
  endtask

  task automatic expect_stale(bit [11:0] token);
    bit [31:0] value;
    bit        err;
    int id = bus_post(KIND_STALE, 0, ADDR_STALE, '0);
    bus_wait(id, value, err);
    if (!value[31] || value[23:12] != token) begin
      fail($sformatf("STALE read 0x%08h, expected token %0d", value, token));
    end
  endtask

  // INITIALISATION, ISSUE ORDER AND AN EMPTY FREE LIST
  task automatic test_init();
    bit [11:0] returned[5];
    max_cycles = longint'(RUN_XING + 2 * N + 600) * PHASES;
    boot();
    while (!init_done_o && cur_q < RUN_XING) @(posedge clk);
    if (cur_q < RUN_XING - 4) check_counts_exact(N - 1);
    wait_xing(RUN_XING);
    check_counts_exact(N - 1);

    issue_mode = ISSUE_ALWAYS;
    while (dut_issued.size() < N - 1) begin
      @(posedge clk);
      if (cur_q > RUN_XING + N + 50) break;
    end
    wait_xing(cur_q + 4);
    issue_mode = ISSUE_NONE;
    expect_eq(dut_issued.size(), N - 1, "tokens issued");
    foreach (dut_issued[i]) begin
      if (dut_issued[i] != i + 1) begin
        fail($sformatf("issue %0d was token %0d, expected %0d", i, dut_issued[i], i + 1));
        break;
      end
    end
    check_counts_exact(0);

    returned = '{12'(7), 12'(3), 12'(N - 2), 12'(9), 12'(1)};
    foreach (returned[i]) send_return(0, returned[i], token_xid(returned[i]));
    check_counts_exact(5);
    dut_issued.delete();
    issue_tokens(5);
    foreach (returned[i]) begin
      if (i >= dut_issued.size() || dut_issued[i] != returned[i]) begin
        fail($sformatf("reissue %0d is not token %0d", i, returned[i]));
      end
    end
    wait_xing(cur_q + 3);
    check_counts_exact(0);
    snapshot_check();
    expect_counter(ADDR_RET_VALID, 5, "RET_VALID[0]");
  endtask

  // EVERY RETURN CLASS FROM EVERY SOURCE
  task automatic test_returns();
    int unsigned unknown_want = (N < 4096) ? 3 : 2;
    max_cycles = longint'(RUN_XING + 800) * PHASES;
    boot();
    wait_xing(RUN_XING + 2);
    issue_tokens(24);
    for (int unsigned src = 0; src < 4; src++) begin
      bit [11:0] base = 12'(1 + 6 * src);

      // Unknown
      send_return(src, 0, 12'($urandom));
      if (N < 4096) send_return(src, 12'(N + src), 12'($urandom));
      send_return(src, 12'(N - 1 - src), 12'(0));

      // Duplicate under another crossing ID, then free
      send_return(src, base, token_xid(base) + 12'(1));
      send_return(src, base + 1, token_xid(base + 1));
      send_return(src, base + 1, token_xid(base + 1));

      // Duplicate of a returned token that waits behind a response
      hold_fifo(base + 2);
      send_return(src, base + 3, token_xid(base + 3));
      send_return(src, base + 3, token_xid(base + 3));
      drain_fifo();

      // Valid
      send_return(src, base + 4, token_xid(base + 4));
    end
    snapshot_check();
    for (int unsigned src = 0; src < 4; src++) begin
      expect_counter(ADDR_RET_VALID + 16'(4 * src), 3, $sformatf("RET_VALID[%0d]", src));
      expect_counter(ADDR_RET_UNKNOWN + 16'(4 * src), unknown_want, $sformatf("RET_UNKNOWN[%0d]", src));
      expect_counter(ADDR_RET_DUPLICATE + 16'(4 * src), 3, $sformatf("RET_DUPLICATE[%0d]", src));
    end
    expect_eq(dut_markers.size(), 4, "marker pushes");
  endtask

  // RELEASE MARKERS BEHIND A RESPONSE
  task automatic test_marker();
    bit [11:0] order[$];
    max_cycles = longint'(RUN_XING + N + 900) * PHASES;
    boot();
    wait_xing(RUN_XING + 2);
    issue_tokens(10);

    hold_fifo(2);
    post_return(0, 3, token_xid(3), cur_q + 1);
    post_return(1, 4, token_xid(4), cur_q + 1);
    post_return(2, 5, token_xid(5), cur_q + 1);
    wait_xing(cur_q + 4);
    expect_eq(dut_markers.size(), 3, "marker pushes for three returns behind a response");
    order = dut_markers;

    // A response for a returned token is refused, one for an outstanding token taken
    dut_checks.delete();
    wait_xing(plan_response(4, token_xid(4)) + 2);
    wait_xing(plan_response(6, token_xid(6)) + 2);
    expect_eq(dut_checks.size(), 2, "response checks");
    if (dut_checks.size() == 2) begin
      expect_eq(dut_checks[0], 0, "check of a returned token");
      expect_eq(dut_checks[1], 1, "check of an outstanding token");
    end

    // A return while only markers and responses wait
    post_return(0, 7, token_xid(7), cur_q + 1);
    wait_xing(cur_q + 3);
    expect_eq(dut_markers.size(), 4, "marker pushes");
    if (dut_markers.size() == 4) order.push_back(dut_markers[3]);

    drain_fifo();
    wait_xing(cur_q + 3);
    check_counts_exact(model.free_count());

    // The released tokens come back last, in marker order
    issue_mode = ISSUE_ALWAYS;
    while (model.free_count() > 0 && cur_q < RUN_XING + 2 * N + 100) @(posedge clk);
    wait_xing(cur_q + 3);
    issue_mode = ISSUE_NONE;
    if (dut_issued.size() >= 4) begin
      for (int i = 0; i < 4; i++) begin
        if (dut_issued[dut_issued.size()-4+i] != order[i]) begin
          fail($sformatf("released token %0d issued out of marker order", order[i]));
        end
      end
    end
    snapshot_check();
    expect_counter(ADDR_RET_VALID, 2, "RET_VALID[0]");
  endtask

  // A RETURN OR RESPONSE THAT MEETS THE ISSUE OF ITS TOKEN
  task automatic test_same_crossing();
    int unsigned q;
    bit   [11:0] token;
    max_cycles = longint'(RUN_XING + 300) * PHASES;
    boot();
    wait_xing(RUN_XING + 5);
    issue_mode = ISSUE_PLAN;

    // Accepted in the crossing before the issue, processed after it
    q = cur_q + 4;
    issue_plan[q] = 1;
    token = 12'(model.free_list[0]);
    post_return(0, token, 12'(q - 3 - 4), q - 1, 4);
    wait_xing(q + 2);
    expect_eq(model.ret_valid[0], 1, "reference valid returns");

    // Accepted in the crossing of the issue
    q = cur_q + 4;
    issue_plan[q] = 1;
    token = 12'(model.free_list[0]);
    post_return(1, token, 12'(q - 3 - 4), q, 0);
    wait_xing(q + 2);

    // Response accepted in the crossing before the issue
    dut_checks.delete();
    q = cur_q + 4;
    issue_plan[q] = 1;
    token = 12'(model.free_list[0]);
    resp_plan[q-1] = '{token: token, xid: 12'(q - 3 - 4)};
    wait_xing(q + 2);
    expect_eq(dut_checks.size(), 1, "response checks");
    if (dut_checks.size() == 1) expect_eq(dut_checks[0], 1, "check of a token issued in the same crossing");
    drain_fifo();

    snapshot_check();
    expect_counter(ADDR_RET_VALID, 1, "RET_VALID[0]");
    expect_counter(ADDR_RET_VALID + 4, 1, "RET_VALID[1]");
    expect_counter(ADDR_RET_DUPLICATE, 0, "RET_DUPLICATE[0]");
    expect_counter(ADDR_RET_DUPLICATE + 4, 0, "RET_DUPLICATE[1]");
  endtask

  // TWO RETURNS OF ONE TOKEN IN ONE CROSSING
  task automatic test_double();
    int unsigned q;
    bit [31:0] valid_sum, duplicate_sum, value;
    max_cycles = longint'(RUN_XING + 400) * PHASES;
    boot();
    wait_xing(RUN_XING + 2);
    issue_tokens(8);

    // FIFO empty, the first one frees the token
    q = cur_q + 1;
    post_return(0, 1, token_xid(1), q);
    post_return(1, 1, token_xid(1), q);
    wait_xing(q + 2);

    // FIFO holding a response, the first one gets a marker
    hold_fifo(8);
    q = cur_q + 1;
    post_return(1, 2, token_xid(2), q);
    post_return(2, 2, token_xid(2), q);
    wait_xing(q + 2);
    drain_fifo();

    // Wrong crossing ID and right one, in either order
    q = cur_q + 1;
    post_return(0, 3, token_xid(3) + 12'(5), q);
    post_return(2, 3, token_xid(3), q);
    wait_xing(q + 2);

    // One token from all three ports
    q = cur_q + 1;
    post_return(0, 4, token_xid(4), q);
    post_return(1, 4, token_xid(4), q);
    post_return(2, 4, token_xid(4), q);
    wait_xing(q + 3);

    snapshot_check();
    valid_sum = 0;
    duplicate_sum = 0;
    for (int unsigned src = 0; src < 3; src++) begin
      read_counter(ADDR_RET_VALID + 16'(4 * src), value);
      valid_sum += value;
      read_counter(ADDR_RET_DUPLICATE + 16'(4 * src), value);
      duplicate_sum += value;
    end
    expect_eq(valid_sum, 4, "valid returns");
    expect_eq(duplicate_sum, 5, "duplicate returns");
  endtask

  // A RETURN RACING A SOFTWARE RECLAIM
  task automatic test_race();
    int unsigned q;
    bit [31:0] value, valid_sum, duplicate_sum;
    max_cycles = longint'(RUN_XING + 400) * PHASES;
    boot();
    wait_xing(RUN_XING + 2);
    issue_tokens(8);

    q = cur_q + 1;
    post_return(0, 1, token_xid(1), q);
    wait_xing(q);
    void'(bus_post(KIND_RECLAIM, 1, ADDR_RECLAIM, {8'h00, 12'(1), token_xid(1)}));
    wait_xing(q + 3);

    // Duplicate of another crossing ID against a reclaim
    q = cur_q + 1;
    post_return(1, 2, token_xid(2) + 12'(1), q);
    wait_xing(q);
    void'(bus_post(KIND_RECLAIM, 1, ADDR_RECLAIM, {8'hA5, 12'(2), token_xid(2)}));
    wait_xing(q + 3);

    // The same race behind a response
    hold_fifo(8);
    q = cur_q + 1;
    post_return(2, 3, token_xid(3), q);
    wait_xing(q);
    void'(bus_post(KIND_RECLAIM, 1, ADDR_RECLAIM, {8'h00, 12'(3), token_xid(3)}));
    wait_xing(q + 3);
    drain_fifo();

    snapshot_check();
    valid_sum = 0;
    duplicate_sum = 0;
    for (int unsigned src = 0; src < 4; src++) begin
      read_counter(ADDR_RET_VALID + 16'(4 * src), value);
      valid_sum += value;
      read_counter(ADDR_RET_DUPLICATE + 16'(4 * src), value);
      duplicate_sum += value;
    end
    expect_eq(valid_sum, 3, "valid returns");
    expect_eq(duplicate_sum, 3, "duplicate returns");
    read_counter(ADDR_RET_VALID + 16'(12), value);
    if (value < 1) fail("the reclaim of token 2 was not valid");
  endtask

  // AGE SCAN, STALE FIFO AND RECLAIM
  task automatic test_age();
    int unsigned first_pass;
    int unsigned second_pass;
    int unsigned swap_q;
    bit [11:0]   want[$];
    bit [31:0]   value;
    bit          err;
    first_pass = ((1535 + N - 1) / N) * N;
    second_pass = first_pass + N;
    swap_q = first_pass - 1;
    max_cycles = longint'(second_pass + 400) * PHASES;
    boot();

    // A limit presented without a swap must not act
    wait_xing(100);
    cfg_i.age_limit = 1;
    wait_xing(RUN_XING + 2);
    issue_tokens(30);
    if (cur_q >= swap_q) fail("age test set-up too slow");
    swap_marks[swap_q] = 1;

    // Token 5 is returned in the crossing of its scan, which comes first
    post_return(0, 5, token_xid(5), first_pass + 4, 0);
    wait_xing(first_pass + 40);
    expect_eq(model.stale_q.size(), 16, "reference stale entries after the first pass");

    // Tokens 2 to 4 and 6 to 18 were marked, 1 too early, 19 to 30 with the FIFO full
    for (int t = 2; t <= 18; t++) if (t != 5) want.push_back(12'(t));
    foreach (want[i]) expect_stale(want[i]);
    bus_read(ADDR_STALE, value, err);
    expect_eq(value, 0, "STALE read with the FIFO empty");

    // Stale tokens stay outstanding, so two are reclaimed and one returned
    send_return(3, 2, token_xid(2));
    send_return(3, 3, token_xid(3));
    send_return(0, 4, token_xid(4));

    wait_xing(second_pass + 40);
    want.delete();
    want.push_back(12'(1));
    for (int t = 19; t <= 30; t++) want.push_back(12'(t));
    foreach (want[i]) expect_stale(want[i]);
    snapshot_check();
    expect_counter(ADDR_STALE_FOUND, 29, "STALE_FOUND");
    expect_counter(ADDR_RET_VALID + 16'(12), 2, "RET_VALID[3]");
    expect_counter(ADDR_RET_VALID, 2, "RET_VALID[0]");
  endtask

  // AGE SCAN ACROSS THE WRAP OF THE COARSE TIME
  // The crossing number is advanced in one step by a multiple of 4096 while the unit is idle.
  // The crossing ID and the scanned row stay in step, and the unit keeps nothing else of it.
  task automatic jump_xing(int unsigned count);
    if (count % 4096 != 0) fail($sformatf("crossing jump of %0d is no multiple of 4096", count));
    wait_xing(cur_q, PHASES - 1);
    cur_q += count;
  endtask

  task automatic expect_stale_entry(bit [11:0] token, int unsigned found);
    if (model.stale_q.size() != 1) begin
      fail($sformatf("reference holds %0d stale entries, expected token %0d", model.stale_q.size(),
                     token));
    end else if (model.stale_q[0].token != token || model.stale_q[0].found != found) begin
      fail($sformatf("reference marked token %0d in crossing %0d, expected token %0d in %0d",
                     model.stale_q[0].token, model.stale_q[0].found, token, found));
    end else begin
      expect_stale(token);
    end
  endtask

  task automatic test_age_wrap();
    localparam int unsigned WRAP = 1 << 24;  // first crossing of coarse time 0
    localparam bit [15:0] LIMIT = 16;
    int unsigned q_old;
    int unsigned q_young;
    int unsigned q_edge;
    int unsigned q_end;
    bit   [11:0] old_token;
    bit   [11:0] young_token;
    bit   [11:0] edge_token;
    bit   [31:0] value;
    bit          err;
    max_cycles = longint'(RUN_XING + 12000) * PHASES;
    boot();
    wait_xing(RUN_XING + 2);

    // Jump to about 7,000 crossings before the wrap and set the limit
    if (cur_q + 1 >= 3000) fail("age_wrap set-up too slow");
    jump_xing(WRAP - 8192);
    set_age_limit(LIMIT, cur_q + 3);

    // Issue times 65519 and 65535 before the wrap, 0 after it
    q_old = WRAP - 17 * 256 + 8;
    q_young = WRAP - 100;
    q_edge = WRAP + 50;
    q_end = WRAP + 17 * 256 - 20;
    issue_mode = ISSUE_PLAN;
    issue_plan[q_old] = 1;
    issue_plan[q_young] = 1;
    issue_plan[q_edge] = 1;
    wait_xing(q_edge + 2);
    issue_mode = ISSUE_NONE;
    expect_eq(issued_log.size(), 3, "tokens issued");
    if (issued_log.size() != 3) return;
    old_token = issued_log[0];
    young_token = issued_log[1];
    edge_token = issued_log[2];
    if (old_token >= 256 || young_token >= 256 || edge_token >= 256) begin
      fail("age_wrap needs tokens below 256, so that their scans fall at coarse times 0 and 16");
    end

    // Coarse time 0 below the limit: ages 17 and 1
    wait_xing(WRAP + 256 - 1);
    expect_stale_entry(old_token, WRAP + old_token);
    bus_read(ADDR_STALE, value, err);
    expect_eq(value, 0, "STALE read after the scans at coarse time 0");

    // Coarse time 16 equal to the limit: age 17 across the wrap, age 16 after it
    wait_xing(WRAP + 16 * 256 - 1);
    expect_eq(model.stale_q.size(), 0, "reference stale entries before coarse time 16");
    wait_xing(q_end);
    expect_stale_entry(young_token, WRAP + 16 * 256 + young_token);
    bus_read(ADDR_STALE, value, err);
    expect_eq(value, 0, "STALE read after the scans at coarse time 16");
    if (model.stale[edge_token]) fail("token issued at coarse time 0 marked stale");

    snapshot_check();
    expect_counter(ADDR_STALE_FOUND, 2, "STALE_FOUND");
  endtask

  // ARBITER LIMITS
  task automatic test_arbiter();
    max_cycles = longint'(RUN_XING + 1400) * PHASES;
    boot();
    wait_xing(RUN_XING - 30);
    for (int s = 0; s < 3; s++) begin
      for (int i = 0; i < 300; i++) post_return(s, 12'(0), 12'($urandom), 0, 0);
    end
    for (int i = 0; i < 100; i++) void'(bus_post(KIND_RECLAIM, 1, ADDR_RECLAIM, {8'hFF, 12'(0), 12'(i)}));
    for (int k = 50; k < 56; k++) room_low_xing[RUN_XING+k] = 1;
    wait_xing(RUN_XING + 100);
    room_low_percent = 10;
    wait_xing(RUN_XING + 200);
    room_low_percent = 0;
    while (sources_busy()) begin
      @(posedge clk);
      if (cur_q > RUN_XING + 1200) break;
    end
    wait_xing(cur_q + 2);
    snapshot_check();
    for (int unsigned src = 0; src < 4; src++) begin
      expect_counter(ADDR_RET_UNKNOWN + 16'(4 * src), (src == 3) ? 100 : 300,
                     $sformatf("RET_UNKNOWN[%0d]", src));
    end
  endtask

  // RESET IN MID-TRAFFIC AND AN ACCESS IN THE FIRST CYCLE AFTER IT
  task automatic test_reset();
    bus_op_t     op;
    bit   [31:0] value;
    bit          err;
    int          id;
    max_cycles = longint'(3 * RUN_XING + 1200) * PHASES;
    boot();
    wait_xing(RUN_XING);
    issue_mode = ISSUE_RANDOM;
    issue_percent = 70;
    random_traffic = 1;
    scramble = 1;
    next_snap_q = RUN_XING + 100;
    wait_xing(RUN_XING + 300, rand_below(PHASES));
    random_traffic = 0;
    issue_mode = ISSUE_NONE;

    op = '{kind: KIND_FREE, write: 0, addr: ADDR_FREE, wdata: '0, id: bus_next_id++};
    id = op.id;
    post_reset_ops.push_back(op);
    post_reset_ops.push_back('{kind: KIND_ALLOCATED, write: 0, addr: ADDR_ALLOCATED, wdata: '0,
                               id: bus_next_id++});
    post_reset_ops.push_back('{kind: KIND_COUNTER, write: 0, addr: ADDR_RET_VALID, wdata: '0,
                               id: bus_next_id++});
    reset_hold = 3;
    wait_cycles(2);
    bus_wait(id, value, err);
    expect_eq(err, 0, "err of FREE_COUNT read in the first cycle after reset");
    while (sources_busy()) @(posedge clk);
    while (!init_done_o) @(posedge clk);
    wait_xing(RUN_XING);
    check_counts_exact(N - 1);
    snapshot_check();
    dut_issued.delete();
    issue_tokens(3);
    if (dut_issued.size() != 3 || dut_issued[0] != 1 || dut_issued[1] != 2 || dut_issued[2] != 3) begin
      fail("issue order after reset does not start at token 1");
    end
    send_return(0, 7, 12'(0));

    // A reclaim written in the first cycle after reset waits for the running crossings
    op = '{kind: KIND_RECLAIM, write: 1, addr: ADDR_RECLAIM, wdata: {8'h00, 12'(5), 12'(0)},
           id: bus_next_id++};
    id = op.id;
    post_reset_ops.push_back(op);
    wait_xing(cur_q + 2, rand_below(PHASES));
    reset_hold = 2;
    wait_cycles(3);
    bus_wait(id, value, err);
    expect_eq(err, 0, "err of RECLAIM written in the first cycle after reset");
    if (cur_q < RUN_XING) fail("RECLAIM completed before the first running crossing");
    wait_xing(cur_q + 3);
    snapshot_check();
    expect_counter(ADDR_RET_UNKNOWN + 16'(12), 1, "RET_UNKNOWN[3]");
    expect_counter(ADDR_RET_UNKNOWN, 0, "RET_UNKNOWN[0]");
  endtask

  // REGISTER MAP OF PAGE 4
  task automatic test_regs();
    bit [31:0] value;
    bit        err;
    bit [15:0] unmapped[6];
    max_cycles = longint'(RUN_XING + 200) * PHASES;
    boot();
    while (!init_done_o) @(posedge clk);
    bus_read(ADDR_RECLAIM, value, err);
    expect_eq(err, 0, "err of RECLAIM read");
    expect_eq(value, 0, "RECLAIM read");
    bus_read(ADDR_STALE, value, err);
    expect_eq(err, 0, "err of STALE read");
    expect_eq(value, 0, "STALE read with the FIFO empty");
    for (int s = 0; s < 4; s++) begin
      bus_read(ADDR_RET_VALID + 16'(4 * s), value, err);
      expect_eq(err, 0, "err of counter read");
      expect_eq(value, 0, "counter before any snapshot");
    end
    bus_write(ADDR_FREE, 32'h5, err);
    expect_eq(err, 1, "err of a FREE_COUNT write");
    bus_write(ADDR_ALLOCATED, 32'h5, err);
    expect_eq(err, 1, "err of an ALLOCATED_COUNT write");
    bus_write(ADDR_RET_DUPLICATE + 16'h8, 32'h5, err);
    expect_eq(err, 1, "err of a counter write");
    bus_write(ADDR_STALE_FOUND, 32'h5, err);
    expect_eq(err, 1, "err of a STALE_FOUND write");
    unmapped = '{16'h4010, 16'h4110, 16'h4130, 16'h4164, 16'h4200, 16'h4FFC};
    foreach (unmapped[i]) begin
      bus_read(unmapped[i], value, err);
      expect_eq(err, 1, $sformatf("err of a read of 0x%04h", unmapped[i]));
      bus_write(unmapped[i], 32'hFFFF_FFFF, err);
      expect_eq(err, 1, $sformatf("err of a write of 0x%04h", unmapped[i]));
    end
    wait_xing(RUN_XING);
    check_counts_exact(N - 1);
    bus_write(ADDR_RECLAIM, {8'h00, 12'(0), 12'(0)}, err);
    expect_eq(err, 0, "err of a RECLAIM write");
    wait_xing(cur_q + 2);
    snapshot_check();
    expect_counter(ADDR_RET_UNKNOWN + 16'(12), 1, "RET_UNKNOWN[3]");
  endtask

  // LONG RANDOM RUN
  task automatic test_random();
    int unsigned length = (N >= 4096) ? 6000 : 4000;
    max_cycles = longint'(RUN_XING + length + 800) * PHASES;
    boot();
    issue_mode = ISSUE_RANDOM;
    issue_percent = 40 + rand_below(61);
    resp_percent = 10 + rand_below(81);
    noise_percent = rand_below(31);
    scramble = 1;
    src_gap_percent = rand_below(60);
    room_low_percent = rand_below(12);
    next_snap_q = RUN_XING + 150;
    $display("random: issue %0d%%, responses %0d%%, noise %0d%%, source gaps %0d%%, room low %0d%%",
             issue_percent, resp_percent, noise_percent, src_gap_percent, room_low_percent);
    random_traffic = 1;
    wait_xing(RUN_XING + length);
    room_low_percent = 0;
    drain_traffic();
    wait_xing(cur_q + 3);
    check_counts_exact(model.free_count());
    snapshot_check();
    $display("random: %0d stale reads, %0d stale found, %0d free at the end", stale_reads,
             model.stale_found, model.free_count());
  endtask

  task automatic run_test(string name);
    last_swap_q = 0;
    stale_reads = 0;
    case (name)
      "init": test_init();
      "returns": test_returns();
      "marker": test_marker();
      "same_crossing": test_same_crossing();
      "double": test_double();
      "race": test_race();
      "age": test_age();
      "age_wrap": test_age_wrap();
      "arbiter": test_arbiter();
      "reset": test_reset();
      "regs": test_regs();
      "random": test_random();
      default: begin
        fail($sformatf("unknown test %s", name));
      end
    endcase
  endtask
