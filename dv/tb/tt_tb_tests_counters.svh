  // CARRY INTO THE HIGH WORD OF THE 48-BIT COUNTERS
  // A counter needs about 2^32 crossings to carry, so the test sets every RAW, ACCEPTED,
  // INPUT_COUNT, MB_RAW and MB_ACCEPTED counter of the RTL to CARRY_TARGET and adds the same
  // step to the model's counters. The move is made while no class fires, minimum bias is off and
  // no snapshot runs, so no count is in flight on either side. The per-class RAW and ACCEPTED
  // counters live in the counter RAM of tt_prescale, and a write-back in flight would undo the
  // move.
  import "DPI-C" function void tt_model_counter_move(input int kind, input int index,
                                                     input longint value);

  localparam int CARRY_RAW = 0;  // kinds of tt_model_counter_move
  localparam int CARRY_ACCEPTED = 1;
  localparam int CARRY_MB_RAW = 2;
  localparam int CARRY_MB_ACCEPTED = 3;
  localparam int CARRY_INPUT_COUNT = 4;
  localparam logic [47:0] CARRY_TARGET = 48'h0000_FFFF_FFFC;
  localparam int CARRY_FIRES = 8;  // wins of every class after the move
  localparam int CARRY_SPACING = 3;  // crossings between two fires
  localparam int CARRY_MB_FACTOR = 5;
  localparam int CARRY_COUNTERS = 3 * N_CLASSES + 2;
  localparam int CARRY_RAW_LSB = EVENT_COUNT_BITS;  // counter row is {count, raw, accepted}

  logic [31:0] carry_low[2][CARRY_COUNTERS];
  logic [31:0] carry_high[2][CARRY_COUNTERS];
  int          carry_reads = 0;
  int          carry_predicted = 0;

  // RAW[k], ACCEPTED[k] and INPUT_COUNT[k] of every class, then MB_RAW and MB_ACCEPTED
  function automatic int unsigned carry_addr(int index);
    if (index < N_CLASSES) return REG_RAW + 8 * index;
    if (index < 2 * N_CLASSES) return REG_ACCEPTED + 8 * (index - N_CLASSES);
    if (index < 3 * N_CLASSES) return REG_INPUT_COUNT + 8 * (index - 2 * N_CLASSES);
    return index == 3 * N_CLASSES ? REG_MB_RAW : REG_MB_ACCEPTED;
  endfunction

  function automatic string carry_name(int index);
    if (index < N_CLASSES) return $sformatf("RAW[%0d]", index);
    if (index < 2 * N_CLASSES) return $sformatf("ACCEPTED[%0d]", index - N_CLASSES);
    if (index < 3 * N_CLASSES) return $sformatf("INPUT_COUNT[%0d]", index - 2 * N_CLASSES);
    return index == 3 * N_CLASSES ? "MB_RAW" : "MB_ACCEPTED";
  endfunction

  // A read the model does not predict is not compared, which would hide the carry.
  task automatic carry_read(input int unsigned addr, input string name, output logic [31:0] data);
    int predicted_before;
    predicted_before = apb_reads_predicted;
    apb_read(addr, data);
    carry_reads++;
    if (apb_reads_predicted == predicted_before + 1) begin
      carry_predicted++;
    end else begin
      fail($sformatf("read of %s at 0x%04h in crossing %0d not predicted by the model", name, addr,
                     q));
    end
  endtask

  task automatic carry_read_all(input int copy);
    for (int i = 0; i < CARRY_COUNTERS; i++) begin
      carry_read(carry_addr(i), {carry_name(i), " low word"}, carry_low[copy][i]);
      carry_read(carry_addr(i) + 4, {carry_name(i), " high word"}, carry_high[copy][i]);
    end
  endtask

`ifndef TT_GATE_NETLIST
  function automatic longint carry_step(logic [47:0] current);
    return longint'(CARRY_TARGET - current);
  endfunction

  // RTL counters set to CARRY_TARGET and the model's moved by the same step
  function automatic void move_counters();
    logic [47:0] current;
    for (int k = 0; k < N_CLASSES; k++) begin
      current = u_dut.u_prescale.u_counter_ram.g_flops.mem_q[k][CARRY_RAW_LSB+:EVENT_COUNT_BITS];
      u_dut.u_prescale.u_counter_ram.g_flops.mem_q[k][CARRY_RAW_LSB+:EVENT_COUNT_BITS] = CARRY_TARGET;
      tt_model_counter_move(CARRY_RAW, k, carry_step(current));

      current = u_dut.u_prescale.u_counter_ram.g_flops.mem_q[k][0+:EVENT_COUNT_BITS];
      u_dut.u_prescale.u_counter_ram.g_flops.mem_q[k][0+:EVENT_COUNT_BITS] = CARRY_TARGET;
      tt_model_counter_move(CARRY_ACCEPTED, k, carry_step(current));

      current = u_dut.u_lumi.u_inputs.count_q[k];
      u_dut.u_lumi.u_inputs.count_q[k] = CARRY_TARGET;
      tt_model_counter_move(CARRY_INPUT_COUNT, k, carry_step(current));
    end

    // the testbench's own minimum-bias count moves with MB_RAW
    current = u_dut.u_prescale.mb_raw_q;
    u_dut.u_prescale.mb_raw_q = CARRY_TARGET;
    tt_model_counter_move(CARRY_MB_RAW, 0, carry_step(current));
    spec_mb_raw += carry_step(current);

    current = u_dut.u_prescale.mb_accepted_q;
    u_dut.u_prescale.mb_accepted_q = CARRY_TARGET;
    tt_model_counter_move(CARRY_MB_ACCEPTED, 0, carry_step(current));
  endfunction
`endif

  task automatic test_counter_carry();
    longint move_at;
    longint base;
    int     carried;
    watchdog_cycles = 2000000;
`ifdef TT_GATE_NETLIST
    fail("counter_carry moves counters of tt_prescale and tt_lumi_inputs, which a netlist build leaves out");
`else
    wait_lock();
    links_quiet();
    configure_demand_classes(N_CLASSES);
    arm_swap_at_start();
    rec_ready_pct = 100;
    ret_valid_pct = 100;
    gen_returns = 1'b1;
    ret_delay_min = 2;
    ret_delay_max = 20;
    run_crossings(16);

    // a few class counts before the move
    base = q + 8;
    for (int k = 0; k < N_CLASSES; k++) fire_at(base + CARRY_SPACING * k, k);
    wait_until_crossing(base + CARRY_SPACING * N_CLASSES + 12);

    // move in a quiet running crossing, with the RTL assertions held off around it
    move_at = q + 1;
    wait_crossing_phase(move_at, 4);
    if (snap_pending || u_dut.u_prescale.snap_busy_o) begin
      fail($sformatf("snapshot pending or copying in the move crossing %0d", move_at));
    end
    $assertoff(0, tt_tb.u_dut);
    move_counters();
    wait_crossings(2);
    $asserton(0, tt_tb.u_dut);

    // snapshot below the carry
    snapshot_now();
    carry_read_all(0);

    // minimum bias on, then every class fires CARRY_FIRES times
    apb_write(REG_MINBIAS_FACTOR, CARRY_MB_FACTOR);
    swap_now();
    base = q + 8;
    for (int round = 0; round < CARRY_FIRES; round++) begin
      for (int k = 0; k < N_CLASSES; k++) begin
        fire_at(base + CARRY_SPACING * (round * N_CLASSES + k), k);
      end
    end
    wait_until_crossing(base + CARRY_SPACING * CARRY_FIRES * N_CLASSES + 12);

    // snapshot above the carry
    snapshot_now();
    carry_read_all(1);

    // high words by the testbench's own arithmetic
    carried = 0;
    for (int i = 0; i < CARRY_COUNTERS; i++) begin
      if (carry_high[1][i] == carry_high[0][i] + 1) begin
        carried++;
      end else begin
        fail($sformatf("%s: high word %08h after the carry, %08h before (low words %08h, %08h)",
                       carry_name(i), carry_high[1][i], carry_high[0][i], carry_low[1][i],
                       carry_low[0][i]));
      end
    end
    $display("FIGURE counter_carry: %0d counters set to %012h in crossing %0d, high word one more after the carry for %0d of them, %0d of %0d reads predicted by the model",
             CARRY_COUNTERS, CARRY_TARGET, move_at, carried, carry_predicted, carry_reads);

    drain_and_finish(2);
`endif
  endtask

  // DISPATCH
  initial begin
    #1;
    if (test_name == "counter_carry") begin
      test_started = 1'b1;
      test_counter_carry();
      finish_requested = 1'b1;
    end
  end
