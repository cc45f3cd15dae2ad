  // WRAP OF THE CROSSING NUMBER
  // The crossing number wraps after 2^32 crossings, far beyond a simulation, so the test moves
  // the timebase's counter forward by XNUM_JUMP while no request is pending. The jump is a
  // multiple of 2^16 and no class is enabled, so the rate windows, the token age scan and the
  // records see the same low bits as the model. Only XNUM itself, which the test does not read,
  // and the wrap differ. The counter wraps at port crossing 2^16.
  localparam logic [31:0] XNUM_JUMP = 32'hFFFF_0000;
  localparam longint WRAP_CROSSING = 64'h1_0000_0000 - 64'(XNUM_JUMP);

  task automatic test_xnum_wrap();
    longint      jump_at;
    logic [31:0] seen;
    int          checked;
    watchdog_cycles = 9 * (WRAP_CROSSING + 400);
`ifdef TT_GATE_NETLIST
    fail("xnum_wrap moves the counter of tt_regs_timebase, which a netlist build leaves out");
`else
    wait_lock();
    links_clean();
    payload_mode = PAYLOAD_SPARSE;
    arm_swap_at_start();
    busy_random(2, 30);
    run_crossings(64);

    // the counter moved in the middle of a crossing, with the RTL assertions on the crossing
    // number's single steps held off until every stage has seen the new numbers
    jump_at = q + 1;
    wait_crossing_phase(jump_at, 4);
    $assertoff(0, tt_tb.u_dut);
    u_dut.u_regs.u_timebase.xnum_next_q = u_dut.u_regs.u_timebase.xnum_next_q + XNUM_JUMP;
    wait_crossings(8);
    $asserton(0, tt_tb.u_dut);

    // the case is reached when the marker shows the moved numbers and then wraps
    checked = 0;
    for (longint at = jump_at + 9; at <= WRAP_CROSSING + 8; at++) begin
      wait_crossing_phase(at, 2);
      seen = u_dut.marker.xnum;
      if (seen != 32'(at + longint'(XNUM_JUMP))) begin
        fail($sformatf("crossing %0d: the marker shows crossing number %08h, expected %08h", at,
                       seen, 32'(at + longint'(XNUM_JUMP))));
        break;
      end
      if (at >= WRAP_CROSSING - 2) checked++;
    end
    $display("FIGURE xnum_wrap: crossing number moved by %08h in crossing %0d, wrapped to 0 in crossing %0d, %0d crossings checked around the wrap",
             XNUM_JUMP, jump_at, WRAP_CROSSING, checked);
    wait_crossings(8);
`endif
  endtask

  // DISPATCH
  initial begin
    #1;
    if (test_name == "xnum_wrap") begin
      test_started = 1'b1;
      test_xnum_wrap();
      finish_requested = 1'b1;
    end
  end
