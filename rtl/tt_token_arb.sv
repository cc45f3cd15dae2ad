// Round-robin return arbiter with the per-crossing acceptance buffers.

module tt_token_arb
  import tt_pkg::*;
#(
    localparam int unsigned PER_CROSSING = 2
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             open_i,             // running, FIFO room, ready
    input  logic                             last_phase_i,
    input  logic                             reclaim_window_i,
    input  logic        [N_RETURN_PORTS-1:0] request_i,
    input  tt_return_t  [N_RETURN_PORTS-1:0] data_i,
    output logic        [N_RETURN_PORTS-1:0] ready_o,
    output logic        [N_RETURN_PORTS-1:0] transfer_o,
    // returns accepted in the previous crossing, in acceptance order
    output logic        [  PER_CROSSING-1:0] accepted_valid_o,
    output tt_ret_src_e [  PER_CROSSING-1:0] accepted_source_o,
    output tt_return_t  [  PER_CROSSING-1:0] accepted_data_o
);

  `include "tt_assert.svh"

  localparam int unsigned SOURCE_BITS = $clog2(N_RETURN_PORTS);

  // STATE
  logic        [N_RETURN_PORTS-1:0] grant_q;
  logic        [N_RETURN_PORTS-1:0] grant_d;
  logic        [   SOURCE_BITS-1:0] last_q;  // source accepted last
  logic        [  PER_CROSSING-1:0] held_valid_q;
  logic        [  PER_CROSSING-1:0] held_valid_d;
  tt_ret_src_e [  PER_CROSSING-1:0] held_source_q;
  tt_ret_src_e [  PER_CROSSING-1:0] held_source_d;
  tt_return_t  [  PER_CROSSING-1:0] held_data_q;
  tt_return_t  [  PER_CROSSING-1:0] held_data_d;
  logic        [  PER_CROSSING-1:0] accepted_valid_q;
  tt_ret_src_e [  PER_CROSSING-1:0] accepted_source_q;
  tt_return_t  [  PER_CROSSING-1:0] accepted_data_q;

  logic                             transfer_any;
  logic        [   SOURCE_BITS-1:0] transfer_source;
  logic        [   SOURCE_BITS-1:0] start;  // search begins after the latest acceptance
  logic        [   SOURCE_BITS-1:0] candidate;
  logic                             found;
  logic                             held_slot;

  // READY
  // The grant is registered, so tready never depends on tvalid in the same cycle. A reclaim is
  // refused in the last phase and nothing is granted in the cycle after it, so the APB write
  // completes in the crossing and in the order of its acceptance even behind one register stage.
  always_comb begin
    ready_o = grant_q & {N_RETURN_PORTS{open_i && !held_valid_q[PER_CROSSING-1]}};
    if (!reclaim_window_i) begin
      ready_o[RET_SW] = 1'b0;
    end
  end

  assign transfer_o   = ready_o & request_i;
  assign transfer_any = |transfer_o;

  always_comb begin
    transfer_source = '0;
    for (int unsigned s = 0; s < N_RETURN_PORTS; s++) begin
      if (transfer_o[s]) begin
        transfer_source = SOURCE_BITS'(s);
      end
    end
  end

  // ROUND ROBIN
  always_comb begin
    grant_d   = '0;
    found     = 1'b0;
    start     = transfer_any ? transfer_source : last_q;
    candidate = start;
    for (int unsigned k = 1; k <= N_RETURN_PORTS; k++) begin
      candidate = start + SOURCE_BITS'(k);
      if (!found && request_i[candidate] && !transfer_o[candidate]) begin
        grant_d[candidate] = 1'b1;
        found              = 1'b1;
      end
    end
    if (transfer_o[RET_SW]) begin
      grant_d = '0;
    end
  end

  // CROSSING BUFFERS
  assign held_slot = held_valid_q[0];

  always_comb begin
    held_valid_d  = held_valid_q;
    held_source_d = held_source_q;
    held_data_d   = held_data_q;
    if (transfer_any) begin
      held_valid_d[held_slot]  = 1'b1;
      held_source_d[held_slot] = tt_ret_src_e'(transfer_source);
      held_data_d[held_slot]   = data_i[transfer_source];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q           <= '0;
      last_q            <= SOURCE_BITS'(N_RETURN_PORTS - 1);
      held_valid_q      <= '0;
      held_source_q     <= '{default: RET_L1};
      held_data_q       <= '0;
      accepted_valid_q  <= '0;
      accepted_source_q <= '{default: RET_L1};
      accepted_data_q   <= '0;
    end else begin
      grant_q <= grant_d;
      if (transfer_any) begin
        last_q <= transfer_source;
      end
      if (last_phase_i) begin
        accepted_valid_q  <= held_valid_d;
        accepted_source_q <= held_source_d;
        accepted_data_q   <= held_data_d;
        held_valid_q      <= '0;
      end else begin
        held_valid_q <= held_valid_d;
      end
      held_source_q <= held_source_d;
      held_data_q   <= held_data_d;
    end
  end

  assign accepted_valid_o  = accepted_valid_q;
  assign accepted_source_o = accepted_source_q;
  assign accepted_data_o   = accepted_data_q;

  // ASSERTIONS
  `TT_ASSERT(one_ready, $onehot0(ready_o))
  `TT_ASSERT(one_transfer, $onehot0(transfer_o))
  `TT_ASSERT(ready_only_open, (|ready_o) |-> open_i)
  `TT_ASSERT(two_per_crossing, transfer_any |-> !held_valid_q[PER_CROSSING-1])
  `TT_ASSERT(buffer_in_order, held_valid_q[1] |-> held_valid_q[0])
  `TT_ASSERT(reclaim_in_window, transfer_o[RET_SW] |-> reclaim_window_i)
  `TT_ASSERT(quiet_after_reclaim, transfer_o[RET_SW] |=> !transfer_any)
  `TT_ASSERT_KNOWN(ready_known, ready_o)

`ifndef SYNTHESIS
  // A source that has requested for two cycles or more is passed over at most three times.
  logic [N_RETURN_PORTS-1:0][1:0] waiting_q;
  logic [N_RETURN_PORTS-1:0][2:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      passed_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < N_RETURN_PORTS; s++) begin
        if (!request_i[s] || transfer_o[s]) begin
          waiting_q[s] <= '0;
          passed_q[s]  <= '0;
        end else begin
          if (waiting_q[s] != 2'd2) begin
            waiting_q[s] <= waiting_q[s] + 1'b1;
          end
          if (transfer_any && (waiting_q[s] == 2'd2)) begin
            passed_q[s] <= passed_q[s] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < N_RETURN_PORTS; s++) begin : g_fair
    `TT_ASSERT(round_robin_bound, passed_q[s] < 3'(N_RETURN_PORTS))
  end
`endif

endmodule
