// Formal harness of tt_token: token conservation and exclusive ownership.

module tt_token_formal
  import tt_pkg::*;
#(
    localparam int unsigned N_STREAMS = N_RETURN_PORTS - 1  // the reclaim comes over the bus
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // free choices of the environment
    input logic                                 strobe_i,
    input tt_marker_t                           marker_next_i,
    input tt_cfg_token_t                        cfg_i,
    input tt_decision_t                         decision_next_i,
    input tt_check_req_t                        resp_check_i,
    input logic                                 resp_fifo_room_i,
    input logic                                 fifo_has_response_i,
    input logic                                 release_pick_i,
    input logic          [TOKEN_BITS-1:0]       release_token_i,
    input logic          [ N_STREAMS-1:0]       ret_tvalid_i,
    input logic          [ N_STREAMS-1:0][31:0] ret_tdata_i,
    input tt_bus_req_t                          bus_req_i
);

  `include "tt_formal.svh"

  localparam int unsigned COUNT_BITS = TOKEN_INDEX_BITS + 1;
  localparam int unsigned SUM_BITS = TOKEN_INDEX_BITS + 2;

  // Copy of the state row layout of tt_token.
  typedef struct packed {
    logic                known;
    logic                outstanding;
    logic                returned;
    logic                stale;
    logic [XID_BITS-1:0] xid;
    logic [AGE_BITS-1:0] issue_time;
  } token_row_t;

  function automatic logic token_legal(logic [TOKEN_BITS-1:0] token);
    return (token != '0) && (32'(token) < N_TOKENS);
  endfunction

  // RESET
  // The first cycle is a reset. Later resets are left free, since one may come mid-traffic.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // TIMEBASE AND DECISION
  // Same lock rule as the timebase: free-running phase until the first strobe, which places
  // phase 1 in the next cycle. Marker and decision load at the start of phase 0, and an
  // Initiate is decided only when token_avail_o was high in phase 7.
  logic                          locked_q;
  logic         [PHASE_BITS-1:0] phase_q;
  logic                          crossing_end;
  tt_marker_t                    marker_q;
  tt_decision_t                  decision_q;
  logic                          avail_q;  // token_avail_o as sampled in phase 7
  logic                          dut_token_avail;

  assign crossing_end = locked_q && (phase_q == PHASE_BITS'(PHASES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q   <= 1'b0;
      phase_q    <= '0;
      marker_q   <= '0;
      decision_q <= '0;
      avail_q    <= 1'b0;
    end else begin
      if (!locked_q && strobe_i) begin
        locked_q <= 1'b1;
        phase_q  <= PHASE_BITS'(1);
      end else begin
        phase_q <= (phase_q == PHASE_BITS'(PHASES - 1)) ? '0 : phase_q + 1'b1;
      end
      if (phase_q == PHASE_BITS'(7)) begin
        avail_q <= dut_token_avail;
      end
      if (crossing_end) begin
        marker_q            <= marker_next_i;
        decision_q          <= decision_next_i;
        decision_q.initiate <= decision_next_i.initiate && avail_q;
      end
    end
  end

  // RESPONSE FIFO MODEL
  // Markers are kept as a set, so a release may take any marker queued before the crossing:
  // a superset of the FIFO order that tt_cmd keeps. The FIFO is reported not empty while a
  // marker is queued, and the flag is taken in phase 2 and held, as tt_cmd does after step 2.
  logic          [N_TOKENS-1:0] queued_q;
  logic          [N_TOKENS-1:0] queued_before_q;  // markers of earlier crossings
  logic                         fifo_empty_q;
  tt_token_msg_t                marker_push;
  tt_token_msg_t                release_msg;
  logic          [N_TOKENS-1:0] release_hot;
  logic          [N_TOKENS-1:0] push_hot;

  always_comb begin
    release_msg = '0;
    if (locked_q && (phase_q == PHASE_BITS'(6)) && release_pick_i &&
        (32'(release_token_i) < N_TOKENS) &&
        queued_before_q[release_token_i[TOKEN_INDEX_BITS-1:0]]) begin
      release_msg.valid = 1'b1;
      release_msg.token = release_token_i;
    end
  end

  always_comb begin
    release_hot = '0;
    push_hot    = '0;
    if (release_msg.valid) begin
      release_hot[release_msg.token[TOKEN_INDEX_BITS-1:0]] = 1'b1;
    end
    if (marker_push.valid) begin
      push_hot[marker_push.token[TOKEN_INDEX_BITS-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q        <= '0;
      queued_before_q <= '0;
      fifo_empty_q    <= 1'b1;
    end else begin
      queued_q <= (queued_q & ~release_hot) | push_hot;
      if (phase_q == PHASE_BITS'(2)) begin
        queued_before_q <= queued_q;
        fifo_empty_q    <= !(|queued_q) && !fifo_has_response_i;
      end
    end
  end

  // DESIGN
  tt_token u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .phase_i                (phase_q),
      .marker_i               (marker_q),
      .cfg_i                  (cfg_i),
      .decision_i             (decision_q),
      .token_avail_o          (dut_token_avail),
      .issue_token_o          (),
      .resp_check_i           (resp_check_i),
      .resp_check_ok_o        (),
      .resp_fifo_empty_i      (fifo_empty_q),
      .resp_fifo_room_i       (resp_fifo_room_i),
      .marker_push_o          (marker_push),
      .release_i              (release_msg),
      .s_axis_ret_l1_tvalid_i (ret_tvalid_i[RET_L1]),
      .s_axis_ret_l1_tready_o (),
      .s_axis_ret_l1_tdata_i  (ret_tdata_i[RET_L1]),
      .s_axis_ret_l2_tvalid_i (ret_tvalid_i[RET_L2]),
      .s_axis_ret_l2_tready_o (),
      .s_axis_ret_l2_tdata_i  (ret_tdata_i[RET_L2]),
      .s_axis_ret_daq_tvalid_i(ret_tvalid_i[RET_DAQ]),
      .s_axis_ret_daq_tready_o(),
      .s_axis_ret_daq_tdata_i (ret_tdata_i[RET_DAQ]),
      .bus_req_i              (bus_req_i),
      .bus_rsp_o              (),
      .fault_o                (),
      .init_done_o            ()
  );

  // DESIGN STATE
  // Read through hierarchical names, including the flop array of tt_ram_sp, so a rename in
  // the unit stops the proof from building.
  logic                                              init_done;
  logic       [      COUNT_BITS-1:0]                 free_count;
  logic       [      COUNT_BITS-1:0]                 allocated;
  logic       [TOKEN_INDEX_BITS-1:0]                 read_ptr;
  logic       [TOKEN_INDEX_BITS-1:0]                 write_ptr;
  logic                                              head_valid;
  logic       [      TOKEN_BITS-1:0]                 head;
  logic                                              store;
  logic       [      TOKEN_BITS-1:0]                 store_token;
  logic                                              refill;
  logic       [      TOKEN_BITS-1:0]                 refill_token;
  logic       [        N_TOKENS-1:0][TOKEN_BITS-1:0] free_mem;
  token_row_t [        N_TOKENS-1:0]                 state_mem;

  assign init_done    = u_dut.init_done;
  assign free_count   = u_dut.u_free.count_q;
  assign allocated    = u_dut.allocated_q;
  assign read_ptr     = u_dut.u_free.read_ptr_q;
  assign write_ptr    = u_dut.u_free.write_ptr_q;
  assign head_valid   = u_dut.u_free.head_valid_q;
  assign head         = u_dut.u_free.head_q;
  assign store        = u_dut.u_free.store_q;
  assign store_token  = u_dut.u_free.store_token_q;
  assign refill       = u_dut.u_free.refill_q;
  assign refill_token = u_dut.u_free.ram_rdata;

  for (genvar r = 0; r < N_TOKENS; r++) begin : g_mem
    assign free_mem[r]  = u_dut.u_free.u_ram.g_flops.mem_q[r];
    assign state_mem[r] = u_dut.u_state.g_flops.mem_q[r];
  end

  // FREE-LIST OCCURRENCES
  // A token is free once for every place that holds it: a row of the list body, the head,
  // the push waiting for its write, or the head read in flight.
  logic [TOKEN_INDEX_BITS-1:0]               body_count;
  logic [        N_TOKENS-1:0]               in_body;
  logic [        SUM_BITS-1:0]               slots;
  logic [        N_TOKENS-1:0][SUM_BITS-1:0] occurrences;
  logic [        SUM_BITS-1:0]               outstanding_total;

  assign body_count = write_ptr - read_ptr;
  assign slots = SUM_BITS'(body_count) + SUM_BITS'(head_valid) + SUM_BITS'(store) +
      SUM_BITS'(refill);

  always_comb begin
    outstanding_total = '0;
    for (int unsigned r = 0; r < N_TOKENS; r++) begin
      in_body[r] = (TOKEN_INDEX_BITS'(r) - read_ptr) < body_count;
      outstanding_total = outstanding_total + SUM_BITS'(state_mem[r].outstanding);
    end
    for (int unsigned t = 0; t < N_TOKENS; t++) begin
      occurrences[t] = SUM_BITS'(head_valid && (head == TOKEN_BITS'(t))) +
          SUM_BITS'(store && (store_token == TOKEN_BITS'(t))) +
          SUM_BITS'(refill && (refill_token == TOKEN_BITS'(t)));
      for (int unsigned r = 0; r < N_TOKENS; r++) begin
        occurrences[t] = occurrences[t] + SUM_BITS'(in_body[r] && (free_mem[r] == TOKEN_BITS'(t)));
      end
    end
  end

  // PROPERTIES
  // Every token 1 to N_TOKENS-1 is free exactly once or outstanding, never both, and the
  // counters agree with the free list and the state rows.
  `TT_PROVE(token_conservation,
            (SUM_BITS'(free_count) + SUM_BITS'(allocated)) == SUM_BITS'(N_TOKENS))

  `TT_PROVE(allocated_outstanding,
            !init_done || (SUM_BITS'(allocated) == (outstanding_total + SUM_BITS'(1))))

  `TT_PROVE(free_slots_counted, !init_done || (slots == SUM_BITS'(free_count)))

  `TT_PROVE(null_never_issued, !init_done || !state_mem[0].outstanding)

  for (genvar t = 1; t < N_TOKENS; t++) begin : g_owner
    `TT_PROVE(
        free_or_allocated,
        !init_done || ((occurrences[t] + SUM_BITS'(state_mem[t].outstanding)) == SUM_BITS'(1)))
  end

  // A returned token keeps its row allocated and has exactly one marker in the FIFO.
  for (genvar t = 0; t < N_TOKENS; t++) begin : g_marker
    `TT_PROVE(returned_is_allocated,
              !init_done || !state_mem[t].returned || state_mem[t].outstanding)

    `TT_PROVE(marker_while_returned, !init_done || (queued_q[t] == state_mem[t].returned))
  end

  // SUPPORTING INVARIANTS
  // These hold in every reachable state and let the induction start from any state that
  // satisfies them.
  logic idle;  // no return and no marker in flight
  logic list_empty;

  assign idle = (queued_q == '0) && (u_dut.u_arb.held_valid_q == '0) &&
      (u_dut.u_arb.accepted_valid_q == '0);
  assign list_empty = (free_count == '0) && (slots == '0) && (read_ptr == '0) && (write_ptr == '0);

  `TT_PROVE(phase_in_range, phase_q < PHASE_BITS'(PHASES))

  `TT_PROVE(quiet_before_lock, locked_q || (idle && (marker_q == '0) && (decision_q == '0)))

  `TT_PROVE(quiet_before_init,
            init_done || (idle && list_empty && !avail_q && !decision_q.initiate))

  `TT_PROVE(free_head_legal, !init_done || !head_valid || token_legal(head))

  `TT_PROVE(free_store_legal, !init_done || !store || token_legal(store_token))

  `TT_PROVE(free_refill_legal, !init_done || !refill || token_legal(refill_token))

  for (genvar r = 0; r < N_TOKENS; r++) begin : g_row
    `TT_PROVE(free_row_legal, !init_done || !in_body[r] || token_legal(free_mem[r]))

    `TT_PROVE(init_rows_written,
              init_done || (TOKEN_INDEX_BITS'(r) >= u_dut.init_addr) ||
              ((free_mem[r] == TOKEN_BITS'(r)) && (state_mem[r] == '0)))
  end

  // COVER
  `TT_REACH(marker_released, release_msg.valid)

  `TT_REACH(return_freed, u_dut.return_free)

  `TT_REACH(second_return_marked, u_dut.return_mark && u_dut.second && u_dut.marker_pushed_q)

  `TT_REACH(token_marked_stale, u_dut.mark_stale)

endmodule
