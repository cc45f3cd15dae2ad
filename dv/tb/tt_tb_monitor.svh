  // COMMAND SCOREBOARD
  logic [63:0] expected_slot = '0;
  longint      expected_slot_for = -1;
  logic [3:0]  previous_cmd[3];
  longint      slots_compared = 0;
  longint      slots_id_checked = 0;
  longint      slots_id_ok = 0;
  longint      cmd_low_checked = 0;  // cycles other than phase 0 with cmd_valid_o low
  longint      initiates_seen = 0;
  longint      model_free = 0;
  int          model_protocol_errors = 0;

  // RECORD SCOREBOARD
  typedef struct {
    logic [127:0] data;
    longint       closed;
  } expected_record_t;

  typedef struct {
    longint      slot;
    logic [63:0] word;
  } initiate_t;

  expected_record_t expected_records[$];
  logic [127:0]     records_this_crossing[$];
  logic [127:0]     records_unmatched[$];
  initiate_t        initiates[$];
  bit               record_head_due = 1'b0;
  bit               record_ready_all = 1'b1;
  bit               record_stalled = 1'b0;
  logic [127:0]     record_stalled_data = '0;
  longint           records_compared = 0;
  longint           records_matched = 0;

  // RESPONSE TRACKING
  typedef struct {
    longint      accepted;
    logic [63:0] data;
    bit          valid_intent;
    int          ahead;
  } pending_response_t;

  pending_response_t pending_responses[$];
  int                responses_this_crossing = 0;
  longint            responses_issued = 0;
  longint            responses_bounded = 0;
  longint            worst_delay = 0;
  int                worst_delay_ahead = 0;
  longint            worst_ratio_delay = 0;
  longint            worst_ratio_bound = 1;
  int                largest_ahead = -1;  // largest k of a response issued within its bound
  longint            smallest_margin = -1;  // bound less delay, over every bounded response
  longint            smallest_tight_margin = -1;  // slot a+4+3k less the issue slot
  longint            smallest_margin_delay = 0;
  int                smallest_margin_ahead = 0;
  int                deepest_ahead = -1;
  int                last_ahead = -1;  // of the latest response accepted

  // DIRECTED STIMULUS STATE
  bit     flood_on = 1'b0;
  longint stale_reclaimed = 0;
  longint gap_check_from = -1;
  int     gap_check_value = 0;
  longint last_initiate_slot = -1000000;

  // TOKENS SEEN BY THE TESTBENCH
  bit                  token_out[N_TOKENS];
  logic [XID_BITS-1:0] token_xid[N_TOKENS];
  longint              token_issue[N_TOKENS];
  longint              token_returned[N_TOKENS];  // crossing of the first return since issue
  int                  returns_this_crossing = 0;

  // LOGS FOR DIRECTED CHECKS
  logic [63:0] slot_log[longint];
  typedef struct {
    longint      crossing;
    int          source;
    logic [31:0] data;
  } return_entry_t;
  return_entry_t return_log[$];

  // PORT-EVENT COUNTS
  // Counted here from the ports. A snapshot at s copies the records taken before port crossing
  // s+3 and the commands issued before it, which are the slots up to s+3 because the command of
  // slot n is issued in crossing n-1.
  longint port_count[4];  // Ignore, Initiate, Abort, Accept slots
  longint records_taken = 0;
  longint snap_port_count[4];
  longint snap_records_taken = 0;

  function automatic void capture_records();
    snap_records_taken = records_taken;
  endfunction

  function automatic void capture_commands();
    for (int i = 0; i < 4; i++) snap_port_count[i] = port_count[i];
  endfunction

  // CONSERVATION
  longint conservation_checks = 0;
  longint free_count_checks = 0;

  // APB
  longint apb_reads = 0;
  longint apb_reads_predicted = 0;
  longint apb_reads_either = 0;  // may show either copy
  longint apb_reads_live = 0;  // STATUS, IRQ_STATUS, XNUM, XID and the live counts
  longint apb_writes = 0;

  // INTERRUPT LINE
  longint irq_cycles = 0;
  longint irq_high_cycles = 0;
  bit     irq_mismatch = 1'b0;  // reported at the first cycle of each mismatch

  function automatic bit live_register(logic [15:0] addr);
    case (32'(addr))
      REG_STATUS, REG_IRQ_STATUS, REG_XNUM, REG_XID, REG_FREE_COUNT, REG_ALLOCATED_COUNT,
      REG_RESP_OCCUPANCY, REG_HIST_OCCUPANCY: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void scoreboard_reset();
    expected_slot_for = -1;
    for (int i = 0; i < 4; i++) begin
      port_count[i] = 0;
      snap_port_count[i] = 0;
    end
    records_taken = 0;
    snap_records_taken = 0;
    slot_log.delete();
    return_log.delete();
    for (int i = 0; i < 3; i++) previous_cmd[i] = CMD_IGNORE;
    expected_records.delete();
    records_this_crossing.delete();
    records_unmatched.delete();
    initiates.delete();
    record_head_due = 1'b0;
    record_ready_all = 1'b1;
    record_stalled = 1'b0;
    pending_responses.delete();
    responses_this_crossing = 0;
    returns_this_crossing = 0;
    for (int t = 0; t < N_TOKENS; t++) begin
      token_out[t] = 1'b0;
      token_returned[t] = -1;
    end
    model_protocol_errors = 0;
  endfunction

  // RESPONSES
  function automatic bit response_intent(logic [63:0] data);
    int unsigned token;
    token = token_of(data);
    if (cmd_of(data) != CMD_ABORT && cmd_of(data) != CMD_ACCEPT) return 1'b0;
    if (token == 0 || token >= N_TOKENS) return 1'b0;
    if (!token_out[token] || token_xid[token] != xid_of(data)) return 1'b0;
    return token_returned[token] < 0 || token_returned[token] >= q;
  endfunction

  function automatic bit response_fields_match(logic [63:0] issued, logic [63:0] accepted);
    return issued[63:12] == accepted[63:12];
  endfunction

  function automatic void match_response(longint slot, logic [63:0] word);
    int found;
    found = -1;
    for (int i = 0; i < pending_responses.size(); i++) begin
      if (pending_responses[i].valid_intent && response_fields_match(word, pending_responses[i].data)) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      for (int i = 0; i < pending_responses.size(); i++) begin
        if (response_fields_match(word, pending_responses[i].data)) begin
          found = i;
          break;
        end
      end
    end
    if (found < 0) begin
      fail($sformatf("slot %0d issues response %016h that was never accepted", slot, word));
      return;
    end
    responses_issued++;
    if (pending_responses[found].valid_intent && pending_responses[found].ahead >= 0) begin
      longint delay;
      longint bound;
      delay = slot - pending_responses[found].accepted;
      bound = 4 * (pending_responses[found].ahead + 1);
      responses_bounded++;
      if (delay > worst_delay) begin
        worst_delay = delay;
        worst_delay_ahead = pending_responses[found].ahead;
      end
      if (delay * worst_ratio_bound > worst_ratio_delay * bound) begin
        worst_ratio_delay = delay;
        worst_ratio_bound = bound;
      end
      if (delay > 4 + 3 * pending_responses[found].ahead) begin
        fail($sformatf("response %016h accepted in crossing %0d with %0d entries ahead issued in slot %0d, after slot a+4+3k = %0d",
                       word, pending_responses[found].accepted, pending_responses[found].ahead, slot,
                       pending_responses[found].accepted + 4 + 3 * pending_responses[found].ahead));
      end
      if (4 + 3 * pending_responses[found].ahead - delay < smallest_tight_margin || smallest_tight_margin < 0) begin
        smallest_tight_margin = 4 + 3 * pending_responses[found].ahead - delay;
      end
      if (pending_responses[found].ahead > largest_ahead) largest_ahead = pending_responses[found].ahead;
      if (smallest_margin < 0 || bound - delay < smallest_margin) begin
        smallest_margin = bound - delay;
        smallest_margin_delay = delay;
        smallest_margin_ahead = pending_responses[found].ahead;
      end
    end
    pending_responses.delete(found);
  endfunction

  function automatic void check_response_bound(longint slot);
    for (int i = 0; i < pending_responses.size(); i++) begin
      pending_response_t entry;
      entry = pending_responses[i];
      if (entry.valid_intent && entry.ahead >= 0 && slot > entry.accepted + 4 * (entry.ahead + 1)) begin
        fail($sformatf("response %016h accepted in crossing %0d with %0d entries ahead not issued by slot %0d",
                       entry.data, entry.accepted, entry.ahead, entry.accepted + 4 * (entry.ahead + 1)));
        pending_responses.delete(i);
        return;
      end
    end
    // responses the model discards or the testbench could not classify
    while (pending_responses.size() > 0 && !pending_responses[0].valid_intent &&
           slot > pending_responses[0].accepted + 4 * (RESP_DEPTH + 1)) begin
      void'(pending_responses.pop_front());
    end
    for (int i = pending_responses.size() - 1; i >= 0; i--) begin
      if (!pending_responses[i].valid_intent && pending_responses[i].ahead < 0 &&
          slot > pending_responses[i].accepted + 8) begin
        pending_responses.delete(i);
      end
    end
  endfunction

  // RECORDS AGAINST THEIR INITIATES
  function automatic void match_records();
    while (records_unmatched.size() > 0 && initiates.size() > 0) begin
      logic [127:0] record;
      initiate_t    initiate;
      longint       crossing;
      record = records_unmatched.pop_front();
      initiate = initiates.pop_front();
      crossing = initiate.slot - 4;
      records_matched++;
      if (record[11:0] != initiate.word[23:12] || record[23:12] != initiate.word[11:0] ||
          record[51:48] != initiate.word[59:56] || record[83:52] != initiate.word[55:24]) begin
        fail($sformatf("record %032h does not carry slot %0d Initiate %016h", record,
                       initiate.slot, initiate.word));
      end
      if (record[127:102] != crossing[25:0]) begin
        fail($sformatf("record %032h crossing number %0d, Initiate of aligned crossing %0d", record,
                       record[127:102], crossing));
      end
      if (record[39:24] != event_addr[int'(crossing % RING)]) begin
        fail($sformatf("record %032h event address %04h, crossing %0d has %04h", record,
                       record[39:24], crossing, event_addr[int'(crossing % RING)]));
      end
      if (!record[46] && record[45:40] != 0) begin
        fail($sformatf("minimum-bias record %032h with a trigger word", record));
      end
      if (N_CHANNELS < MAX_CHANNELS && record[101:86] >> N_CHANNELS != 0) begin
        fail($sformatf("record %032h marks unused channels valid", record));
      end
      spec_record(record, crossing);
    end
  endfunction

  // SLOT AT PHASE 0
  function automatic void check_command();
    logic [63:0] word;
    int unsigned command;
    longint      crossing;
    word = cmd_word_o;
    command = cmd_of(word);
    crossing = q - 4;
    if (!cmd_valid_o) begin
      fail($sformatf("cmd_valid_o low at phase 0 of crossing %0d", q));
      return;
    end

    // model
    if (expected_slot_for != q) begin
      fail($sformatf("no model slot for crossing %0d", q));
    end else if (word != expected_slot) begin
      fail($sformatf("slot %0d: expected %016h (cmd %0d token %0d xid %03h), seen %016h (cmd %0d token %0d xid %03h)",
                     q, expected_slot, cmd_of(expected_slot), token_of(expected_slot),
                     xid_of(expected_slot), word, command, token_of(word), xid_of(word)));
    end
    slots_compared++;
    slot_log[q] = word;
    if (command < 4) port_count[command]++;

    // independent checks
    slots_id_checked++;
    if (xid_of(word) == aligned_of(crossing)) begin
      slots_id_ok++;
    end else begin
      fail($sformatf("slot %0d crossing ID %03h, aligned ID of crossing %0d is %03h (L=%03h)", q,
                     xid_of(word), crossing, aligned_of(crossing), local_of(crossing)));
    end
    if (crossing < longint'(INIT_XINGS) && command != CMD_IGNORE) begin
      fail($sformatf("slot %0d of start-up crossing %0d is not Ignore: %016h", q, crossing, word));
    end
    if (command == CMD_IGNORE && word[59:12] != 0) begin
      fail($sformatf("Ignore in slot %0d carries fields: %016h", q, word));
    end
    if (command == CMD_INITIATE && previous_cmd[0] == CMD_INITIATE &&
        previous_cmd[1] == CMD_INITIATE && previous_cmd[2] == CMD_INITIATE) begin
      fail($sformatf("slot %0d is the fourth Initiate in a row", q));
    end
    spec_mb_slot(q, command);

    case (command)
      CMD_INITIATE: begin
        int unsigned token;
        initiate_t   initiate;
        token = token_of(word);
        initiates_seen++;
        if (token == 0 || token >= N_TOKENS) begin
          fail($sformatf("Initiate in slot %0d with token %0d", q, token));
        end else begin
          if (token_out[token] && token_returned[token] < 0) begin
            fail($sformatf("slot %0d issues token %0d, outstanding since slot %0d and never returned",
                           q, token, token_issue[token]));
          end
          token_out[token] = 1'b1;
          token_xid[token] = XID_BITS'(xid_of(word));
          token_issue[token] = q;
          token_returned[token] = -1;
        end
        if (gap_check_value > 0 && q >= gap_check_from && last_initiate_slot >= gap_check_from &&
            q - last_initiate_slot - 1 < gap_check_value) begin
          fail($sformatf("slot %0d Initiates %0d slots after slot %0d, MIN_GAP is %0d", q,
                         q - last_initiate_slot - 1, last_initiate_slot, gap_check_value));
        end
        last_initiate_slot = q;
        initiate.slot = q;
        initiate.word = word;
        initiates.push_back(initiate);
        match_records();
        spec_initiate(q, word);
        on_initiate(q, word);
      end
      CMD_ABORT, CMD_ACCEPT: match_response(q, word);
      default: ;
    endcase
    check_response_bound(q);
    previous_cmd[2] = previous_cmd[1];
    previous_cmd[1] = previous_cmd[0];
    previous_cmd[0] = 4'(command);
  endfunction

  // COMPLETED ACCESSES KEPT FOR DIRECTED CHECKS
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;  // written or read
    bit          err;
    bit          locked;
    longint      crossing;
    int          phase;
    int          wait_cycles;  // setup cycle to completing cycle
  } apb_done_t;

  bit        apb_log_on = 1'b0;
  apb_done_t apb_log[$];
  bit        apb_reclaim_taken = 1'b0;  // by the access completed last

  // APB COMPLETION
  function automatic void apb_complete();
    apb_req_t    request;
    apb_done_t   done;
    int          predicted;
    int          model_data;
    bit          expect_err;
    bit          refused;
    request = apb_queue.pop_front();
    apb_completions++;
    apb_completed = 1'b1;
    apb_result_data[request.id] = prdata_o;
    apb_result_err[request.id] = pslverr_o;
    apb_result_aborted[request.id] = 1'b0;
    apb_reclaim_taken = 1'b0;
    check_access_wait(request.write, request.addr, apb_wait + 1);
    if (apb_log_on) begin
      done.write = request.write;
      done.addr = request.addr;
      done.data = request.write ? request.data : prdata_o;
      done.err = pslverr_o;
      done.locked = locked;
      done.crossing = q;
      done.phase = phase;
      done.wait_cycles = apb_wait + 1;
      apb_log.push_back(done);
    end

    // Start-up access: token and luminosity pages refuse everything until crossing 1024.
    refused = refused_until_running(request.addr) && !(locked && q >= longint'(INIT_XINGS));
    if (refused) startup_refusals++;
    if (request.write) begin
      apb_writes++;
      expect_err = tt_model_apb_write_strobe(int'(request.addr), int'(request.data),
                                             int'(request.strb)) != 0;
      if (request.strb != 4'hF && !expect_err) begin
        fail($sformatf("model accepts a write to 0x%04h with pstrb %b", request.addr, request.strb));
      end
      if (refused && !expect_err) begin
        fail($sformatf("model takes a write to 0x%04h completed in start-up crossing %0d, which must be refused",
                       request.addr, q));
      end

      // A reclaim goes to the model as a return only when it is taken.
      if (request.addr == 16'(REG_RECLAIM) && !expect_err) begin
        tt_model_return(3, int'(request.data));
        note_return(request.data, 3);
        apb_reclaim_taken = 1'b1;
      end
      if (pslverr_o != expect_err) begin
        fail($sformatf("APB write 0x%04h = %08h (pstrb %b): pslverr %0d, expected %0d", request.addr,
                       request.data, request.strb, pslverr_o, expect_err));
      end
      if (!expect_err) track_write(request.addr, request.data);
    end else begin
      apb_reads++;
      predicted = tt_model_apb_read(int'(request.addr), model_data);
      expect_err = predicted == 2;
      if (refused && !expect_err) begin
        fail($sformatf("model predicts a read of 0x%04h completed in start-up crossing %0d taken, it must be refused",
                       request.addr, q));
      end
      if (pslverr_o != expect_err) begin
        fail($sformatf("APB read 0x%04h: pslverr %0d, expected %0d", request.addr, pslverr_o,
                       expect_err));
      end
      if (refused) begin
        if (prdata_o != '0) begin
          fail($sformatf("refused read of 0x%04h in start-up crossing %0d returns %08h, not zero",
                         request.addr, q, prdata_o));
        end
        return;
      end
      if (predicted == 1) begin
        logic [31:0] care;
        care = tt_model_read_care();
        apb_reads_predicted++;
        if (live_register(request.addr)) apb_reads_live++;
        if (((prdata_o ^ model_data) & care) != 0) begin
          fail($sformatf("APB read 0x%04h in crossing %0d phase %0d: expected %08h (bits %08h compared), seen %08h",
                         request.addr, q, phase, model_data, care, prdata_o));
        end
      end else if (predicted == 0) begin
        apb_reads_either++;
      end
      check_read_independent(request.addr, prdata_o);
    end
  endfunction

  // Values the testbench knows without the model.
  function automatic void check_read_independent(logic [15:0] addr, logic [31:0] data);
    logic [31:0] expected;
    case (32'(addr))
      REG_ID: expected = ID_VALUE;
      REG_PARAMS: begin
        expected = '0;
        expected[4:0] = 5'(N_CHANNELS);
        expected[14:8] = 7'(N_CLASSES);
        expected[19:16] = 4'(LOG2_TOKENS);
        expected[29:24] = 6'(ALIGN_DEPTH);
      end
      REG_XNUM: begin
        if (!locked || q < 0) return;
        expected = 32'(q);
      end
      REG_XID: begin
        if (!locked || q < 0) return;
        expected = {event_addr[int'(q % RING)], 4'b0, local_of(q)};
      end
      REG_CMD_COUNTERS: expected = 32'(snap_port_count[CMD_INITIATE]);
      REG_CMD_COUNTERS + 4: expected = 32'(snap_port_count[CMD_ABORT]);
      REG_CMD_COUNTERS + 8: expected = 32'(snap_port_count[CMD_ACCEPT]);
      REG_RECORDS_SENT: expected = 32'(snap_records_taken);
      default: begin
        spec_read(addr, data);
        return;
      end
    endcase
    if (data != expected) begin
      fail($sformatf("APB read 0x%04h: expected %08h from the specification, seen %08h", addr,
                     expected, data));
    end
  endfunction

  // Requests and settings the testbench needs for its own crossing IDs. A request whose target
  // lies 2^31 or more crossings past c+1, in 32-bit serial arithmetic, is late.
  function automatic void track_write(logic [15:0] addr, logic [31:0] data);
    longint raise;
    longint crossing;
    int     ahead;
    crossing = (locked && q >= 0) ? q : 0;
    ahead = int'(data - 32'(crossing + 1));
    raise = crossing + 1 + (ahead < 0 ? 0 : longint'(ahead));
    if (verbose && addr >= 16'(REG_SWAP_AT) && addr < 16'h0200) begin
      $display("[%0t] crossing %0d phase %0d: write 0x%04h = %0d%s", $time, q, phase, addr, data,
               ahead < 0 && addr <= 16'(REG_XID_LOAD_AT) ? " (late)" : "");
    end
    spec_write(addr, data);
    case (32'(addr))
      REG_ALIGN_LATENCY: latency_shadow = data[11:0];
      REG_XID_LOAD_VALUE: xid_load_value = data[11:0];
      REG_EVT_RESET_VALUE: evt_reset_value = data[15:0];
      REG_SWAP_AT: begin
        swap_pending = 1'b1;
        swap_raise = raise;
      end
      REG_SNAP_AT: begin
        snap_pending = 1'b1;
        snap_raise = raise;
      end
      REG_LUMI_SWAP_AT: begin
        lumi_pending = 1'b1;
        lumi_raise = spaced_lumi_raise(raise);
      end
      REG_XID_LOAD_AT: begin
        xid_pending = 1'b1;
        xid_raise = raise;
      end
      REG_PTR_RESET_AT: begin
        ptr_pending = 1'b1;
        ptr_raise = raise;
      end
      default: ;
    endcase
  endfunction

  function automatic void note_return(logic [31:0] data, int source);
    int unsigned   token;
    return_entry_t entry;
    token = data[23:12];
    entry.crossing = q;
    entry.source = source;
    entry.data = data;
    return_log.push_back(entry);
    if (return_log.size() > 4096) void'(return_log.pop_front());
    returns_this_crossing++;
    if (token < N_TOKENS && token_out[token] && token_returned[token] < 0) token_returned[token] = q;
    if (locked && q >= 0 && q < longint'(INIT_XINGS)) begin
      fail($sformatf("return %08h accepted in start-up crossing %0d", data, q));
    end
    if (source != 3) check_single_return();
  endfunction

  int returns_this_cycle = 0;

  function automatic void check_single_return();
    if (returns_this_cycle > 1) fail("two returns accepted in one cycle");
    if (returns_this_crossing > 2) fail($sformatf("%0d returns accepted in crossing %0d",
                                                  returns_this_crossing, q));
  endfunction

  // END OF A CROSSING
  function automatic void end_of_crossing();
    bit [127:0] record;
    int         errors_now;
    tt_model_end_crossing();
    model_free = tt_model_free_count();
    if (responses_this_crossing > 0 && pending_responses.size() > 0) begin
      int ahead;
      ahead = tt_model_resp_ahead();
      last_ahead = ahead;
      pending_responses[pending_responses.size()-1].ahead = ahead;
      if (ahead > deepest_ahead) deepest_ahead = ahead;
      if (pending_responses[pending_responses.size()-1].valid_intent && ahead < 0) begin
        fail($sformatf("model discards response %016h accepted in crossing %0d for an outstanding token",
                       pending_responses[pending_responses.size()-1].data, q));
      end
    end
    expected_slot = 64'(tt_model_slot());
    expected_slot_for = q + 1;
    errors_now = tt_model_protocol_errors();
    if (errors_now != model_protocol_errors) begin
      fail($sformatf("model reports %0d protocol errors of the block in crossing %0d",
                     errors_now - model_protocol_errors, q));
      model_protocol_errors = errors_now;
    end

    // records
    while (tt_model_record_pop(record) != 0) begin
      expected_record_t entry;
      entry.data = record;
      entry.closed = q;
      expected_records.push_back(entry);
    end
    if (record_head_due && record_ready_all && records_this_crossing.size() == 0) begin
      fail($sformatf("record %032h closed by crossing %0d not presented in crossing %0d with tready high",
                     expected_records[0].data, q - 1, q));
    end
    foreach (records_this_crossing[i]) begin
      if (expected_records.size() == 0) begin
        fail($sformatf("record %032h taken in crossing %0d, model expects none",
                       records_this_crossing[i], q));
      end else begin
        expected_record_t entry;
        entry = expected_records.pop_front();
        records_compared++;
        if (entry.data != records_this_crossing[i]) begin
          fail($sformatf("record in crossing %0d: expected %032h, seen %032h", q, entry.data,
                         records_this_crossing[i]));
        end
      end
      records_unmatched.push_back(records_this_crossing[i]);
    end
    records_this_crossing.delete();
    match_records();
    record_head_due = expected_records.size() > 0;
    record_ready_all = 1'b1;
    responses_this_crossing = 0;
    returns_this_crossing = 0;
  endfunction

  // EVERY CYCLE, AT THE RISING EDGE
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (cmd_valid_o || m_axis_tt_tvalid_o || s_axis_resp_tready_o || ret_tready != 0 || irq_o) begin
        fail("outputs active during reset");
      end
    end else begin
      bit running;
      if (!locked && bc_strobe_i) begin
        if (verbose) $display("[%0t] phase locked", $time);
        locked = 1'b1;
        phase = 0;
        q = -1;
      end else if (locked && phase != strobe_count) begin
        fail("testbench phase lost");
      end
      running = locked && q >= 0;
      returns_this_cycle = 0;
      spec_cycle();

      if (running && q >= trace_from && q <= trace_to) begin
        $display("TRACE crossing %0d phase %0d: strobe %0d links %h busy %08h lumi %04h pol %h resp %0d/%0d ret %b/%b rec %0d/%0d apb %0d%0d%0d cmd %0d %016h",
                 q, phase, bc_strobe_i, link_valid_i, busy_i, lumi_i, polarization_i,
                 s_axis_resp_tvalid_i, s_axis_resp_tready_o, ret_tvalid, ret_tready,
                 m_axis_tt_tvalid_o, m_axis_tt_tready_i, psel_i, penable_i, pready_o, cmd_valid_o,
                 cmd_word_o);
      end

      // crossing events
      if (running && bc_strobe_i && phase != 0) tt_model_bad_strobe();
      if (running) begin
        for (int c = 0; c < N_CHANNELS; c++) begin
          if (link_valid_i[c]) tt_model_frame(c, longint'(link_frame_i[c]));
        end
        tt_model_busy(phase, int'(busy_i));
        if (phase == 0) tt_model_lumi(int'(lumi_i), int'(polarization_i));
      end else begin
        tt_model_early_cycle(locked ? phase : -1, int'(busy_i));
      end

      // interrupt line
      irq_cycles++;
      if (irq_o) irq_high_cycles++;
      if (irq_o !== 1'(tt_model_irq())) begin
        if (!irq_mismatch) fail($sformatf("irq_o is %b, the model expects %0d", irq_o, tt_model_irq()));
        irq_mismatch = 1'b1;
      end else begin
        irq_mismatch = 1'b0;
      end

      // commands
      if (running && phase == 0 && q >= 4) begin
        check_command();
      end else if (cmd_valid_o) begin
        fail($sformatf("cmd_valid_o high in phase %0d of crossing %0d", phase, q));
      end else if (running) begin
        cmd_low_checked++;
      end

      // stream inputs
      if (!(running && q >= longint'(INIT_XINGS)) &&
          (s_axis_resp_tready_o || ret_tready != 0)) begin
        fail("stream tready high before crossing 1024");
      end
      if (s_axis_resp_tvalid_i && s_axis_resp_tready_o) begin
        pending_response_t entry;
        tt_model_response(longint'(s_axis_resp_tdata_i));
        responses_this_crossing++;
        if (responses_this_crossing > 1) fail("two responses accepted in one crossing");
        entry.accepted = q;
        entry.data = s_axis_resp_tdata_i;
        entry.valid_intent = response_intent(s_axis_resp_tdata_i);
        entry.ahead = -1;
        pending_responses.push_back(entry);
        void'(resp_queue.pop_front());
        resp_showing = 1'b0;
      end
      for (int s = 0; s < 3; s++) begin
        if (ret_tvalid[s] && ret_tready[s]) begin
          tt_model_return(s, int'(ret_tdata[s]));
          returns_this_cycle++;
          note_return(ret_tdata[s], s);
          case (s)
            0: void'(ret_queue0.pop_front());
            1: void'(ret_queue1.pop_front());
            default: void'(ret_queue2.pop_front());
          endcase
          ret_showing[s] = 1'b0;
        end
      end

      // register accesses
      if (psel_i && penable_i && pready_o && apb_state == APB_ACCESS) begin
        apb_complete();
        if (apb_reclaim_taken) begin
          returns_this_cycle++;
          check_single_return();
        end
      end

      // records
      if (m_axis_tt_tvalid_o && !m_axis_tt_tlast_o) fail("record without tlast");
      if (record_stalled && (!m_axis_tt_tvalid_o || m_axis_tt_tdata_o != record_stalled_data)) begin
        fail("record withdrawn or changed before it was taken");
      end
      record_stalled = m_axis_tt_tvalid_o && !m_axis_tt_tready_i;
      record_stalled_data = m_axis_tt_tdata_o;
      if (running) record_ready_all = record_ready_all & m_axis_tt_tready_i;
      if (m_axis_tt_tvalid_o && m_axis_tt_tready_i) begin
        tt_model_record_taken();
        records_taken++;
        records_this_crossing.push_back(m_axis_tt_tdata_o);
      end

      if (running && phase == PHASES - 1) end_of_crossing();
    end
  end
