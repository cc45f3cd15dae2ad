  // VETO BITS UNDER MASKS
  // Classes 0 to 2 each need a trigger bit set and a veto bit clear on channel 0. Their trigger
  // crossings never coincide, and their actions carry DAQ commands 1 to 3.
  localparam int VETO_CLASSES = 3;
  localparam int VETO_HOT = 1;  // veto of class 0, driven in half of all crossings
  localparam int VETO_STUCK = 3;  // veto of class 1, never driven
  localparam int VETO_SOFTWARE = 5;  // veto of class 2, masked by SW_MASK
  localparam int VETO_SOFTWARE_END = INIT_XINGS + 1500;

  bit     veto_drive = 1'b0;
  longint veto_posted = -1;

  function automatic int veto_trigger_bit(int k);
    return 2 * k;
  endfunction

  function automatic int veto_bit(int k);
    return 2 * k + 1;
  endfunction

  function automatic int veto_class_due(longint aligned);
    case (aligned % 8)
      0: return 0;
      4: return 1;
      2: return aligned < VETO_SOFTWARE_END ? 2 : -1;
      default: return -1;
    endcase
  endfunction

  // Veto bits of classes 0 and 2 are high in the first half of every 16 crossings, so half of
  // their trigger crossings are vetoed.
  function automatic logic [15:0] veto_payload(longint aligned);
    logic [15:0] payload;
    int          k;
    payload = '0;
    k = veto_class_due(aligned);
    if (k >= 0) payload[veto_trigger_bit(k)] = 1'b1;
    if (aligned % 16 < 8) begin
      payload[VETO_HOT] = 1'b1;
      if (aligned < VETO_SOFTWARE_END) payload[VETO_SOFTWARE] = 1'b1;
    end
    return payload;
  endfunction

  function automatic bit veto_high(longint aligned, int k);
    return veto_payload(aligned)[veto_bit(k)];
  endfunction

  // Channel 0 payloads are posted as events two crossings before their frame is sent.
  initial begin
    forever begin
      @(negedge clk_i);
      if (veto_drive && locked && q >= 0) begin
        longint next;
        next = q + 2 + longint'(latency_active) - longint'(link_offset[0]);
        if (veto_posted < next - 1) veto_posted = next - 1;
        while (veto_posted < next) begin
          veto_posted++;
          post_link_event(arrival_of(veto_posted, 0), 0, LINK_PAYLOAD, 0, veto_payload(veto_posted));
        end
      end
    end
  end

  // Checks class k over aligned crossings first to last. Masked from mask_from on, it must never
  // fire. Before that it must fire exactly when its veto is low, because no deadtime rule, busy
  // line or prescale is set up and the trigger crossings are eight apart.
  task automatic veto_check(input int k, input longint first, input longint last,
                            input longint mask_from, input string variant);
    int fired_clear;
    int fired_vetoed;
    int fired_masked;
    int vetoed;
    int clear;
    int masked_due;
    fired_clear = 0;
    fired_vetoed = 0;
    fired_masked = 0;
    vetoed = 0;
    clear = 0;
    masked_due = 0;
    for (longint m = first; m <= last; m++) begin
      logic [63:0] word;
      bit          fired;
      word = slot_log.exists(m + 4) ? slot_log[m+4] : '0;
      fired = word[63:60] == CMD_INITIATE && int'(word[59:56]) == k + 1;
      if (fired && veto_class_due(m) != k) begin
        fail($sformatf("%s: slot %0d Initiates class %0d off its trigger crossings", variant, m + 4,
                       k));
      end
      if (veto_class_due(m) != k) continue;
      if (m >= mask_from) begin
        masked_due++;
        if (fired) begin
          fired_masked++;
          fail($sformatf("%s: class %0d fired in aligned crossing %0d with its veto bit masked (veto %0d)",
                         variant, k, m, veto_high(m, k)));
        end
      end else if (veto_high(m, k)) begin
        vetoed++;
        if (fired) begin
          fired_vetoed++;
          fail($sformatf("%s: class %0d fired in aligned crossing %0d with its veto bit high",
                         variant, k, m));
        end
      end else begin
        clear++;
        if (fired) fired_clear++;
        else fail($sformatf("%s: class %0d did not fire in aligned crossing %0d with its veto bit low",
                            variant, k, m));
      end
    end
    if (first < mask_from && fired_clear == 0) fail($sformatf("%s: class %0d never fired before the mask", variant, k));
    $display("FIGURE veto %s: class %0d fired in %0d of %0d clear crossings before the mask, %0d of %0d vetoed crossings fired, %0d of %0d masked trigger crossings fired",
             variant, k, fired_clear, clear, fired_vetoed, vetoed, fired_masked, masked_due);
  endtask

  task automatic test_veto();
    longint      window_end;
    longint      software_from;
    longint      written_at;
    logic [31:0] data;
    logic [255:0] mask;
    logic [255:0] value;
    watchdog_cycles = 2000000;
    wait_lock();
    links_quiet();
    for (int k = 0; k < VETO_CLASSES; k++) begin
      mask = '0;
      value = '0;
      mask[veto_trigger_bit(k)] = 1'b1;
      mask[veto_bit(k)] = 1'b1;
      value[veto_trigger_bit(k)] = 1'b1;
      write_class(k, mask, value, '0, 1'b1);
      write_action(k, CMD_INITIATE, k + 1, 32'hFFFF_FFFF);
      write_factor(k, 1);
    end

    // The trigger bits count 8,192 or less per window and stay below the threshold.
    apb_write(REG_HOT_THRESHOLD, 16384);
    apb_write(REG_LINK_CTRL, 3);
    arm_swap_at_start();
    resp_valid_pct = 100;
    ret_valid_pct = 100;
    rec_ready_pct = 100;
    gen_returns = 1'b1;
    veto_drive = 1'b1;
    run_crossings(8);

    // software mask
    wait_until_crossing(INIT_XINGS + 600);
    software_from = q;
    apb_write(REG_SW_MASK, 32'h1 << VETO_SOFTWARE);
    written_at = q;
    $display("veto: SW_MASK written between crossings %0d and %0d", software_from, written_at);
    wait_until_crossing(VETO_SOFTWARE_END + 10);
    veto_check(2, INIT_XINGS, software_from - 1, software_from, "SW_MASK before");
    veto_check(2, written_at + 1, VETO_SOFTWARE_END + 4, written_at + 1, "SW_MASK after");

    // automatic masks at the first window end
    window_end = INIT_XINGS + 65536;
    wait_until_crossing(window_end + 400);
    apb_read(REG_AUTO_MASK, data);
    if (data[VETO_HOT] != 1'b1 || data[VETO_STUCK] != 1'b1) begin
      fail($sformatf("AUTO_MASK[0] %08h: veto bits %0d and %0d not masked", data, VETO_HOT, VETO_STUCK));
    end
    for (int b = 0; b < 2 * VETO_CLASSES; b += 2) begin
      if (data[b] != 1'b0) fail($sformatf("AUTO_MASK[0] %08h: trigger bit %0d masked", data, b));
    end
    veto_check(0, INIT_XINGS, window_end + 300, window_end, "hot veto");
    veto_check(1, INIT_XINGS, window_end + 300, window_end, "stuck veto");
    veto_drive = 1'b0;
    wait_crossings(16);
    drain_and_finish(0);
  endtask

  initial begin
    #1;
    if (test_name == "veto") begin
      test_started = 1'b1;
      test_veto();
      finish_requested = 1'b1;
    end
  end
