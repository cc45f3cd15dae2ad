  // READOUT TRACKING
  typedef struct {
    logic [31:0] data;
    longint      accepted;
    longint      read;  // crossing of its ring read, -1 before it
    bit          not_ok;  // a crossing in the pipeline or in stage L holds its slot
    longint      target;
    int          expect_status;  // from the reach rule, or -1
    bit          stalled;  // record tready low since the read
  } readout_t;

  readout_t readouts[$];  // accepted and not yet answered, oldest first
  int       records_held = 0;
  int       beats_left = 0;  // tower beats due after the current header
  bit       rec_stalled = 1'b0;
  logic [RECORD_BITS-1:0] rec_stalled_data = '0;
  bit       rec_stalled_last = 1'b0;

  // FIGURES
  longint frames_compared = 0;  // phase-0 cycles compared with the model
  longint frames_measured = 0;  // sent crossings whose IDs were checked for the latency
  longint quiet_cycles = 0;
  longint apb_reads = 0;
  longint apb_reads_either = 0;
  longint apb_writes = 0;
  longint apb_refused = 0;
  bit     apb_last_error = 1'b0;  // pslverr_o of the latest completed access
  longint apb_last_cycle = -1;
  int     clear_wait = -1;  // of the latest AUTO_MASK write
  longint clear_meets = 0;  // AUTO_MASK writes whose clear falls in the cycle of a window end
  longint wait_checks = 0;
  int     wait_longest = 0;
  longint requests_accepted = 0;
  longint records_ok = 0;
  longint records_not_held = 0;
  longint beats_compared = 0;
  longint slot_checks = 0;  // records read while their slot was in the pipeline
  longint reach_checks = 0;
  longint irq_cycles = 0;
  longint irq_high_cycles = 0;
  longint tready_cycles = 0;
  bit     irq_mismatch = 1'b0;
  bit     tready_mismatch = 1'b0;

  function automatic void monitor_reset();
    readouts.delete();
    records_held = 0;
    beats_left = 0;
    rec_stalled = 1'b0;
    irq_mismatch = 1'b0;
    tready_mismatch = 1'b0;
  endfunction

  function automatic void print_figures();
    $display("FIGURE phase-0 cycles compared with the model: %0d, other cycles with quiet outputs: %0d",
             frames_compared, quiet_cycles);
    $display("FIGURE fixed latency: %0d frames measured, each carrying the aligned ID of crossing q-5-D",
             frames_measured);
    $display("FIGURE APB reads compared: %0d (%0d with two allowed values), writes: %0d, refused: %0d",
             apb_reads, apb_reads_either, apb_writes, apb_refused);
    $display("FIGURE automatic-mask clears in the cycle of a window end: %0d", clear_meets);
    $display("FIGURE access waits checked: %0d, longest %0d cycles", wait_checks, wait_longest);
    $display("FIGURE requests accepted: %0d, records OK: %0d, NOT_HELD: %0d, beats compared: %0d",
             requests_accepted, records_ok, records_not_held, beats_compared);
    $display("FIGURE records read with their slot in the pipeline: %0d, reach rule checks: %0d",
             slot_checks, reach_checks);
    $display("FIGURE irq_o compared in %0d cycles, high in %0d; tready compared in %0d cycles",
             irq_cycles, irq_high_cycles, tready_cycles);
    $display("FIGURE crossings run: %0d, resets: %0d, frames sent: %0d, corrupted: %0d, wrong strobes: %0d, missing strobes: %0d",
             q + 1, reset_count, frames_sent, frames_corrupted, wrong_strobes, missing_strobes);
  endfunction

  // OUTPUT FRAMES
  function automatic void check_frames(int ph);
    bit [351:0] expected;
    int         due;
    if (ph == 0) begin
      frames_compared++;
      due = tt_calo_model_frames(expected);
      if (due != 0) begin
        if (out_valid_o !== '1 || out_frame_o !== expected) begin
          fail($sformatf("output frames: expected valid ff %088h, seen valid %02h %088h", expected,
                         out_valid_o, out_frame_o));
        end
        if (out_valid_o === '1) measure_latency();
        return;
      end
    end
    if (out_valid_o !== '0 || out_frame_o !== '0) begin
      fail($sformatf("output frames in phase %0d: expected none, seen valid %02h %088h", ph,
                     out_valid_o, out_frame_o));
    end else begin
      quiet_cycles++;
    end
  endfunction

  // The frames of port crossing q carry the aligned ID of crossing q-5-D, with D active for
  // aligned crossing q-5.
  function automatic void measure_latency();
    int     delay;
    longint source;
    int     model_id;
    delay = delay_log[(q-5)%HISTORY];
    source = q - 5 - delay;
    model_id = tt_calo_model_aligned_xid(source);
    if (model_id < 0) begin
      fail($sformatf("model has no aligned ID for crossing %0d", source));
      return;
    end
    if (12'(model_id) != aligned_log[source%HISTORY]) begin
      fail($sformatf("aligned ID of crossing %0d: model %03h, testbench %03h", source, model_id,
                     aligned_log[source%HISTORY]));
    end
    for (int w = 0; w < N_OUT; w++) begin
      logic [43:0] frame;
      frame = out_frame_o[w];
      if (frame[27:16] != 12'(model_id)) begin
        fail($sformatf("latency: link %0d frame carries ID %03h, crossing %0d (D %0d) has aligned ID %03h",
                       w, frame[27:16], source, delay, model_id));
      end
      if (frame[15:0] != crc16(140'(frame[43:16]), 28)) begin
        fail($sformatf("output link %0d frame %011h has a bad CRC", w, frame));
      end
    end
    frames_measured++;
  endfunction

  // REGISTER ACCESSES
  function automatic void apb_complete(int ph);
    apb_req_t item;
    int       wait_cycles;
    int       limit;
    item = apb_queue.pop_front();
    apb_state = APB_IDLE;
    wait_cycles = int'(cycle_count - apb_setup_cycle);
    limit = access_wait_limit(item.write, item.addr, item.strb);
    wait_checks++;
    if (wait_cycles > wait_longest) wait_longest = wait_cycles;
    if (wait_cycles > limit) begin
      fail($sformatf("APB %0s of %04h completed %0d cycles after setup, limit %0d",
                     item.write ? "write" : "read", item.addr, wait_cycles, limit));
    end
    if (item.write) begin
      int expect_err;
      apb_writes++;
      expect_err = tt_calo_model_apb_write(ph, int'(item.addr), int'(item.data), int'(item.strb));
      if (pslverr_o !== 1'(expect_err)) begin
        fail($sformatf("APB write %04h <= %08h strobe %h: pslverr expected %0d, seen %b", item.addr,
                       item.data, item.strb, expect_err, pslverr_o));
      end
      if (!pslverr_o) note_write(item.addr, item.data);

      // The clear acts in the next cycle, which is phase 0 of w+2 when the write completes at
      // phase 8 of w+1.
      if (item.addr >= 16'(REG_AUTO_MASK) && item.addr < 16'(REG_HOT) && ph == PHASES - 1 &&
          q > INIT_XINGS && (q - INIT_XINGS) % (longint'(1) << HOT_WINDOW_LOG2) == 0) begin
        clear_meets++;
      end
      if (item.addr >= 16'(REG_AUTO_MASK) && item.addr < 16'(REG_HOT)) clear_wait = wait_cycles;
      if (pslverr_o) apb_refused++;
      apb_last_data = '0;
    end else begin
      int kind;
      int data;
      apb_reads++;
      kind = tt_calo_model_apb_read(ph, int'(item.addr), data);
      if (kind == 2) begin
        apb_refused++;
        if (pslverr_o !== 1'b1 || prdata_o !== '0) begin
          fail($sformatf("APB read %04h: expected refusal with zero data, seen pslverr %b data %08h",
                         item.addr, pslverr_o, prdata_o));
        end
      end else if (kind == 1) begin
        if (pslverr_o !== 1'b0 || prdata_o !== data) begin
          fail($sformatf("APB read %04h: expected %08h, seen %08h pslverr %b", item.addr, data,
                         prdata_o, pslverr_o));
        end
      end else begin
        int other;
        other = tt_calo_model_read_alt();
        apb_reads_either++;
        if (pslverr_o !== 1'b0 || (prdata_o !== data && prdata_o !== other)) begin
          fail($sformatf("APB read %04h: expected %08h or %08h, seen %08h pslverr %b", item.addr,
                         data, other, prdata_o, pslverr_o));
        end
      end
      apb_last_data = prdata_o;
    end
    apb_done_id = item.id;
    apb_last_error = pslverr_o;
    apb_last_cycle = cycle_count;
    apb_last_wait = wait_cycles;
    apb_last_phase = ph;
    apb_last_crossing = q;
    if (verbose) begin
      $display("APB crossing %0d phase %0d: %0s %04h %08h pslverr %b after %0d cycles", q, ph,
               item.write ? "write" : "read", item.addr, item.write ? item.data : prdata_o,
               pslverr_o, wait_cycles);
    end
  endfunction

  // Requests raised at a crossing, tracked here for the aligned IDs and the output delay.
  function automatic void arm_request(ref request_track_t track, input logic [31:0] target);
    longint written;
    logic [31:0] distance;
    written = (q < 0) ? 0 : q;
    distance = target - 32'(written + 1);
    track.pending = 1'b1;
    track.due = distance[31] ? written + 1 : written + 1 + longint'(distance);
  endfunction

  function automatic void note_write(logic [15:0] addr, logic [31:0] data);
    case (32'(addr))
      REG_ALIGN_LATENCY: latency_shadow = data[11:0];
      REG_OUT_DELAY: delay_shadow = int'(data[4:0]);
      REG_XID_LOAD_VALUE: xid_load_value = data[11:0];
      REG_EVT_RESET_VALUE: evt_reset_value = data[15:0];
      REG_PTR_RESET_AT: arm_request(ptr_track, data);
      REG_SWAP_AT: arm_request(swap_track, data);
      REG_XID_LOAD_AT: arm_request(xid_track, data);
      default: ;
    endcase
  endfunction

  // RECORDS
  // A request leaves the FIFO at phase 0 when it was accepted before this crossing and at most
  // one record is held. The slot of every crossing from q-4 to q-1 is in the pipeline or being
  // written, so a record whose slot one of them holds must be NOT_HELD.
  function automatic void ring_read();
    foreach (readouts[i]) begin
      if (readouts[i].read >= 0 && readouts[i].read + 2 <= q && !readouts[i].stalled) begin
        fail($sformatf("record read in crossing %0d not finished in crossing %0d with tready high",
                       readouts[i].read, readouts[i].read + 1));
        readouts[i].stalled = 1'b1;
      end
    end
    foreach (readouts[i]) begin
      if (readouts[i].read >= 0) continue;
      if (readouts[i].accepted >= q || records_held >= N_RECORD_BUFFERS) return;
      readouts[i].read = q;
      readouts[i].stalled = !m_axis_rec_tready_i;
      records_held++;
      for (longint m = q - 4; m <= q - 1; m++) begin
        if (m >= INIT_XINGS &&
            (event_log[m%HISTORY] % RING_DEPTH) == (readouts[i].data[15:0] % RING_DEPTH)) begin
          readouts[i].not_ok = 1'b1;
        end
      end
      if (readouts[i].not_ok) slot_checks++;
      if (verbose) begin
        $display("READ crossing %0d: request %08h accepted in %0d, for crossing %0d", q,
                 readouts[i].data, readouts[i].accepted, readouts[i].target);
      end

      // Reach: without a pointer reset, running crossing t is OK when read from t+5 to
      // t+RING_DEPTH.
      if (readouts[i].target >= 0) begin
        longint t;
        t = readouts[i].target;
        readouts[i].expect_status = (t >= INIT_XINGS && t + 5 <= q && q <= t + RING_DEPTH) ?
            int'(STATUS_OK) : int'(STATUS_NOT_HELD);
      end
      return;
    end
  endfunction

  function automatic void check_beat(int ph);
    bit [255:0] expected;
    int         last;
    int         due;
    due = tt_calo_model_record_beat(ph, expected, last);
    beats_compared++;
    if (due == 0) begin
      fail($sformatf("record beat %064h taken, the model expects none", m_axis_rec_tdata_o));
    end else if (m_axis_rec_tdata_o !== expected || m_axis_rec_tlast_o !== 1'(last)) begin
      fail($sformatf("record beat: expected %064h last %0d, seen %064h last %b", expected, last,
                     m_axis_rec_tdata_o, m_axis_rec_tlast_o));
    end

    if (beats_left == 0) begin
      logic [3:0] status;
      status = m_axis_rec_tdata_o[39:36];
      if (readouts.size() == 0) begin
        fail("record header without an accepted request");
        return;
      end
      if (m_axis_rec_tdata_o[23:0] !== readouts[0].data[23:0]) begin
        fail($sformatf("record header for %06h, the oldest request is %06h",
                       m_axis_rec_tdata_o[23:0], readouts[0].data[23:0]));
      end
      if (readouts[0].read < 0) begin
        fail("record header before its request was read from the ring");
      end
      if (readouts[0].not_ok && status == STATUS_OK) begin
        fail($sformatf("record for address %04h read in crossing %0d is OK, but its slot was in the pipeline",
                       readouts[0].data[15:0], readouts[0].read));
      end
      if (readouts[0].expect_status >= 0) begin
        reach_checks++;
        if (status != 4'(readouts[0].expect_status)) begin
          fail($sformatf("record for address %04h read in crossing %0d: status %0d, reach rule gives %0d",
                         readouts[0].data[15:0], readouts[0].read, status,
                         readouts[0].expect_status));
        end
      end
      if (status == STATUS_OK) begin
        records_ok++;
        beats_left = 8;
        if (m_axis_rec_tlast_o) fail("tlast on the header of an OK record");
      end else begin
        records_not_held++;
        if (!m_axis_rec_tlast_o) fail("NOT_HELD record header without tlast");
      end
    end else begin
      beats_left--;
      if (m_axis_rec_tlast_o !== (beats_left == 0)) fail("tlast on the wrong tower beat");
    end
    if (m_axis_rec_tlast_o) begin
      void'(readouts.pop_front());
      records_held--;
      beats_left = 0;
    end
  endfunction

  // EVERY CYCLE, AT THE RISING EDGE
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (pready_o !== 1'b0 || out_valid_o !== '0 || s_axis_req_tready_o !== 1'b0 ||
          m_axis_rec_tvalid_o !== 1'b0 || irq_o !== 1'b0) begin
        fail("outputs active during reset");
      end
    end else begin
      int ph;
      bit lock_now;
      lock_now = !locked && bc_strobe_i;
      if (lock_now) begin
        locked = 1'b1;
        lock_cycle = cycle_count;
        phase = 0;
        q = -1;
      end else if (locked && phase != strobe_count) begin
        fail("testbench phase lost");
      end
      ph = (locked && q >= 0) ? phase : -1;

      // crossing start
      if (ph == 0) begin
        tt_calo_model_begin_crossing();
        if (tt_calo_model_crossing() != q) begin
          fail($sformatf("model is in crossing %0d", tt_calo_model_crossing()));
        end
        if (tt_calo_model_aligned_xid(q) != int'(aligned_log[q%HISTORY])) begin
          fail($sformatf("aligned ID: model %03h, testbench %03h", tt_calo_model_aligned_xid(q),
                         aligned_log[q%HISTORY]));
        end
        if (tt_calo_model_evt_addr(q) != int'(event_log[q%HISTORY])) begin
          fail($sformatf("event address: model %04h, testbench %04h", tt_calo_model_evt_addr(q),
                         event_log[q%HISTORY]));
        end
        if (q >= INIT_XINGS) ring_read();
      end
      check_frames(ph);

      // input events
      if (bc_strobe_i && locked && phase != 0) begin
        tt_calo_model_bad_strobe(ph);
      end
      for (int r = 0; r < N_ETA; r++) begin
        if (link_valid_i[r]) begin
          tt_calo_model_frame(ph, r, link_frame_i[r]);
          frames_sent++;
        end
      end
      if (s_axis_req_tvalid_i && s_axis_req_tready_o) begin
        readout_t entry;
        tt_calo_model_request(ph, int'(s_axis_req_tdata_i));
        requests_accepted++;
        entry.data = s_axis_req_tdata_i;
        entry.accepted = q;
        entry.read = -1;
        entry.not_ok = 1'b0;
        entry.target = (req_queue.size() > 0) ? req_queue[0].target : -1;
        entry.expect_status = -1;
        entry.stalled = 1'b0;
        readouts.push_back(entry);
        if (req_queue.size() > 0) void'(req_queue.pop_front());
        req_showing = 1'b0;
      end
      if (psel_i && penable_i && pready_o && apb_state == APB_ACCESS) begin
        apb_complete(ph);
      end else if (apb_state == APB_ACCESS &&
                   cycle_count - apb_setup_cycle >= longint'(access_wait_limit(
                       apb_queue[0].write, apb_queue[0].addr, apb_queue[0].strb))) begin
        fail($sformatf("APB %0s of %04h still waiting %0d cycles after setup",
                       apb_queue[0].write ? "write" : "read", apb_queue[0].addr,
                       cycle_count - apb_setup_cycle));
      end

      // record stream
      if (m_axis_rec_tvalid_o && readouts.size() == 0) fail("record beat shown without a request");
      if (rec_stalled && (m_axis_rec_tvalid_o !== 1'b1 || m_axis_rec_tdata_o !== rec_stalled_data ||
                          m_axis_rec_tlast_o !== rec_stalled_last)) begin
        fail("record beat withdrawn or changed before its transfer");
      end
      rec_stalled = m_axis_rec_tvalid_o && !m_axis_rec_tready_i;
      rec_stalled_data = m_axis_rec_tdata_o;
      rec_stalled_last = m_axis_rec_tlast_o;
      if (!m_axis_rec_tready_i) begin
        foreach (readouts[i]) if (readouts[i].read >= 0) readouts[i].stalled = 1'b1;
      end
      if (m_axis_rec_tvalid_o && m_axis_rec_tready_i) check_beat(ph);

      // The model takes the lock after the events of the locking cycle.
      if (lock_now) tt_calo_model_lock();

      // levels after every event of the cycle
      tready_cycles++;
      if (s_axis_req_tready_o !== 1'(tt_calo_model_tready(ph))) begin
        if (!tready_mismatch) begin
          fail($sformatf("s_axis_req_tready_o is %b, the model expects %0d", s_axis_req_tready_o,
                         tt_calo_model_tready(ph)));
        end
        tready_mismatch = 1'b1;
      end else begin
        tready_mismatch = 1'b0;
      end
      irq_cycles++;
      if (irq_o) irq_high_cycles++;
      if (irq_o !== 1'(tt_calo_model_irq(ph))) begin
        if (!irq_mismatch) begin
          fail($sformatf("irq_o is %b, the model expects %0d", irq_o, tt_calo_model_irq(ph)));
        end
        irq_mismatch = 1'b1;
      end else begin
        irq_mismatch = 1'b0;
      end
    end
  end
