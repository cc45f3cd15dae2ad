`timescale 1ps/1ps
module tt_gate_cells_tb;
  localparam int Period = 1000;
  localparam int Slots = 100;                   // stimulus slots of 10 ps per cycle

  int cycles = 100000;
  int seed = 1;

  // STIMULUS
  reg clk;
  reg asr_d, asr_setn, asr_resetn;
  reg hq_d;

  // CELLS UNDER COMPARISON
  wire asr_qn_flow, asr_qn_model, hq_q_flow, hq_q_model;

  DFFASRHQNx1_ASAP7_75t_R u_asr_flow (.QN(asr_qn_flow), .D(asr_d), .RESETN(asr_resetn),
    .SETN(asr_setn), .CLK(clk));
  DFFASRHQNx1_ASAP7_75t_R_model u_asr_model (.QN(asr_qn_model), .D(asr_d), .RESETN(asr_resetn),
    .SETN(asr_setn), .CLK(clk));
  DFFHQx4_ASAP7_75t_R u_hq_flow (.Q(hq_q_flow), .D(hq_d), .CLK(clk));
  DFFHQx4_ASAP7_75t_R_model u_hq_model (.Q(hq_q_model), .D(hq_d), .CLK(clk));

  // COUNTERS
  longint compares, edge_compares, async_compares, errors;
  longint asr_edges_running, asr_edges_held, hq_edges;
  longint set_events, reset_events, set_release_in_reset, reset_release_in_set;
  longint near_edge_d, same_step_d, same_step_async;
  longint asr_x_after_reset, hq_x_after_clock;
  bit asr_known, hq_known;

  // Written out because $isunknown in Icarus called the known outputs of the primitives unknown
  function automatic bit unknown(input reg a, input reg b);
    return (a !== 1'b0 && a !== 1'b1) || (b !== 1'b0 && b !== 1'b1);
  endfunction

  function automatic bit chance(int one_in);
    return ($urandom % one_in) == 0;
  endfunction

  task automatic compare(input bit clock_edge, input bit async_event);
    compares++;
    if (clock_edge) edge_compares++;
    if (async_event) async_compares++;
    if (asr_qn_flow !== asr_qn_model) begin
      errors++;
      if (errors <= 10)
        $display("MISMATCH DFFASRHQNx1 at %0t ps: flow QN %b, model QN %b (D %b SETN %b RESETN %b)",
                 $time, asr_qn_flow, asr_qn_model, asr_d, asr_setn, asr_resetn);
    end
    if (hq_q_flow !== hq_q_model) begin
      errors++;
      if (errors <= 10)
        $display("MISMATCH DFFHQx4 at %0t ps: flow Q %b, model Q %b (D %b CLK %b)",
                 $time, hq_q_flow, hq_q_model, hq_d, clk);
    end
    if (asr_known && unknown(asr_qn_flow, asr_qn_model)) asr_x_after_reset++;
    if (hq_known && unknown(hq_q_flow, hq_q_model)) hq_x_after_clock++;
  endtask

  // Asynchronous inputs change only through these, so releases that overlap are counted.
  task automatic drive_setn(input reg value);
    if (value === asr_setn) return;
    if (value == 1'b0) set_events++;
    else if (asr_resetn === 1'b0) set_release_in_reset++;
    asr_setn = value;
  endtask

  task automatic drive_resetn(input reg value);
    if (value === asr_resetn) return;
    if (value == 1'b0) reset_events++;
    else if (asr_setn === 1'b0) reset_release_in_set++;
    asr_resetn = value;
  endtask

  initial begin
    bit clock_edge, async_event;
    reg next_setn, next_resetn;

    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    // X START
    // Every input and both cells start unknown, and the flop with set and reset becomes known
    // only through RESETN.
    #100;
    compare(1'b0, 1'b0);
    clk = 1'b0;
    asr_setn = 1'b1;
    #100 compare(1'b0, 1'b0);
    asr_d = $urandom;
    hq_d = $urandom;
    drive_resetn(1'b0);
    #1 compare(1'b0, 1'b1);
    asr_known = !unknown(asr_qn_flow, asr_qn_model);
    if (!asr_known) $display("FAIL gate cells: DFFASRHQNx1 unknown after RESETN asserted");
    #(Period - 201);

    // RANDOM CYCLES
    for (int cycle = 0; cycle < cycles; cycle++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        clock_edge = 1'b0;
        async_event = 1'b0;

        if (slot == 0) begin
          // Rising edge, with inputs that a flop or a reset synchronizer drives in the same step
          clk = 1'b1;
          clock_edge = 1'b1;
          if (asr_setn && asr_resetn) asr_edges_running++;
          else asr_edges_held++;
          hq_edges++;
          if (chance(4)) begin asr_d <= ~asr_d; same_step_d++; end
          if (chance(4)) begin hq_d <= ~hq_d; same_step_d++; end
          if (chance(64)) begin
            next_setn = chance(2) ? ~asr_setn : asr_setn;
            next_resetn = chance(2) ? ~asr_resetn : asr_resetn;
            if (!asr_setn && next_setn && !asr_resetn && next_resetn) next_resetn = 1'b0;
            if (next_setn !== asr_setn && next_setn == 1'b0) set_events++;
            if (next_resetn !== asr_resetn && next_resetn == 1'b0) reset_events++;
            if (next_setn !== asr_setn || next_resetn !== asr_resetn) same_step_async++;
            asr_setn <= next_setn;
            asr_resetn <= next_resetn;
            async_event = 1'b1;
          end
        end else begin
          if (slot == Slots / 2) begin
            clk = 1'b0;
            clock_edge = 1'b1;
          end

          // D just after the edge, just before the next, or anywhere
          if (slot == 1 || slot == Slots - 1) begin
            if (chance(2)) begin asr_d = ~asr_d; near_edge_d++; end
            if (chance(2)) begin hq_d = ~hq_d; near_edge_d++; end
          end else begin
            if (chance(20)) asr_d = ~asr_d;
            if (chance(20)) hq_d = ~hq_d;
          end

          // Short set and reset pulses, independent of each other so they overlap
          // Set and reset are never released in the same step, because the flow's model then
          // follows the order in which the simulator takes the two events. Every such cell in
          // the netlist has one of the two pins tied high.
          next_setn = (asr_setn ? chance(1500) : chance(60)) ? ~asr_setn : asr_setn;
          next_resetn = (asr_resetn ? chance(700) : chance(40)) ? ~asr_resetn : asr_resetn;
          if (!asr_setn && next_setn && !asr_resetn && next_resetn) next_resetn = 1'b0;
          if (next_setn !== asr_setn || next_resetn !== asr_resetn) async_event = 1'b1;
          drive_setn(next_setn);
          drive_resetn(next_resetn);
        end

        #1 compare(clock_edge, async_event);
        if (clock_edge && clk && !unknown(hq_q_flow, hq_q_model)) hq_known = 1'b1;
        #(Period / Slots - 1);
      end
    end

    $display("FIGURE gate cells: %0d cycles, %0d compares (%0d after a clock edge, %0d after %s), %0d mismatches",
             cycles, compares, edge_compares, async_compares, "a set or reset event", errors);
    $display("FIGURE DFFASRHQNx1: %0d rising edges with SETN and RESETN high, %0d with one held low",
             asr_edges_running, asr_edges_held);
    $display("FIGURE DFFASRHQNx1: %0d set and %0d reset assertions, %0d set releases under reset, %0d %s",
             set_events, reset_events, set_release_in_reset, reset_release_in_set,
             "reset releases under set");
    $display("FIGURE DFFHQx4: %0d rising edges", hq_edges);
    $display("FIGURE D changes next to an edge: %0d, in the step of the edge: %0d, %s: %0d",
             near_edge_d, same_step_d, "set or reset changes in the step of the edge", same_step_async);
    $display("FIGURE unknown outputs after reset: DFFASRHQNx1 %0d, after the first clock: DFFHQx4 %0d",
             asr_x_after_reset, hq_x_after_clock);
    if (errors == 0 && asr_known && hq_known && asr_x_after_reset == 0 && hq_x_after_clock == 0
        && set_release_in_reset > 0 && reset_release_in_set > 0)
      $display("PASS gate cells");
    else
      $display("FAIL gate cells");
    $finish;
  end
endmodule
