// Token free list, per-token state, return ports and age scan.

// Waiver: the assertion macros use rst_ni in disable iff, which Verilator counts as a sync use.
// verilator lint_off SYNCASYNCNET
module tt_token
  import tt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [PHASE_BITS-1:0] phase_i,
    input  tt_marker_t                     marker_i,
    input  tt_cfg_token_t                  cfg_i,
    input  tt_decision_t                   decision_i,
    output logic                           token_avail_o,
    output logic          [TOKEN_BITS-1:0] issue_token_o,
    input  tt_check_req_t                  resp_check_i,
    output logic                           resp_check_ok_o,
    input  logic                           resp_fifo_empty_i,
    input  logic                           resp_fifo_room_i,
    output tt_token_msg_t                  marker_push_o,
    input  tt_token_msg_t                  release_i,
    // token return streams
    input  logic                           s_axis_ret_l1_tvalid_i,
    output logic                           s_axis_ret_l1_tready_o,
    input  logic          [          31:0] s_axis_ret_l1_tdata_i,
    input  logic                           s_axis_ret_l2_tvalid_i,
    output logic                           s_axis_ret_l2_tready_o,
    input  logic          [          31:0] s_axis_ret_l2_tdata_i,
    input  logic                           s_axis_ret_daq_tvalid_i,
    output logic                           s_axis_ret_daq_tready_o,
    input  logic          [          31:0] s_axis_ret_daq_tdata_i,
    input  tt_bus_req_t                    bus_req_i,
    output tt_bus_rsp_t                    bus_rsp_o,
    output tt_fault_t                      fault_o,
    output logic                           init_done_o
);

  `include "tt_assert.svh"

  localparam int unsigned COUNT_BITS = TOKEN_INDEX_BITS + 1;
  localparam int unsigned PER_CROSSING = 2;
  localparam int unsigned FLAG_DELAY = 3;  // crossings from stage A to C2
  localparam logic [TOKEN_INDEX_BITS-1:0] LAST_ROW = TOKEN_INDEX_BITS'(N_TOKENS - 1);

  // STATE RAM ROW
  typedef struct packed {
    logic                known;        // issued since reset
    logic                outstanding;
    logic                returned;
    logic                stale;
    logic [XID_BITS-1:0] xid;
    logic [AGE_BITS-1:0] issue_time;
  } token_row_t;

  localparam token_row_t FREE_ROW = '{known: 1'b1, default: '0};

  localparam logic [TOKEN_BITS:0] TOKEN_LIMIT = (TOKEN_BITS + 1)'(N_TOKENS);

  function automatic logic token_in_range(logic [TOKEN_BITS-1:0] token);
    return (token != '0) && ({1'b0, token} < TOKEN_LIMIT);
  endfunction

  // PHASE COPY
  logic [    PHASES-1:0] at_phase;
  logic [PHASE_BITS-1:0] phase;  // checked only

  tt_phase_copy u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .at_phase_o(at_phase),
      .phase_o   (phase)
  );

  // INITIALISATION
  logic                        init_done;
  logic                        init_active;
  logic [TOKEN_INDEX_BITS-1:0] init_addr;
  logic                        init_last;

  tt_init_count #(
      .DEPTH(N_TOKENS)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(init_addr),
      .done_o(init_done)
  );

  assign init_active = !init_done;
  assign init_last   = init_active && (init_addr == LAST_ROW);
  assign init_done_o = init_done;

  // FLAGS DELAYED TO C2
  logic [FLAG_DELAY-1:0] snap_delay_q;
  logic [FLAG_DELAY-1:0] swap_delay_q;
  logic [  AGE_BITS-1:0] age_limit_q;
  logic                  snapshot;

  assign snapshot = at_phase[0] && snap_delay_q[FLAG_DELAY-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_delay_q <= '0;
      swap_delay_q <= '0;
      age_limit_q  <= '0;
    end else if (at_phase[0]) begin
      snap_delay_q <= {snap_delay_q[FLAG_DELAY-2:0], marker_i.valid && marker_i.snap};
      swap_delay_q <= {swap_delay_q[FLAG_DELAY-2:0], marker_i.valid && marker_i.swap};
      if (swap_delay_q[FLAG_DELAY-1]) begin
        age_limit_q <= cfg_i.age_limit;
      end
    end
  end

  // FREE LIST
  logic [TOKEN_BITS-1:0] head;
  logic                  head_valid;
  logic [COUNT_BITS-1:0] free_count;
  logic [COUNT_BITS-1:0] allocated_q;
  logic                  issue;
  logic                  free_push;
  logic [TOKEN_BITS-1:0] free_token;

  tt_token_free u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_i      (init_active),
      .fill_addr_i (init_addr),
      .pop_i       (issue),
      .push_i      (free_push),
      .push_token_i(free_token),
      .head_o      (head),
      .head_valid_o(head_valid),
      .count_o     (free_count)
  );

  assign token_avail_o = (free_count != '0);

  // RETURN ARBITER
  logic                             reclaim_request;
  tt_return_t                       reclaim_data;
  logic        [N_RETURN_PORTS-1:0] ret_request;
  tt_return_t  [N_RETURN_PORTS-1:0] ret_data;
  logic        [N_RETURN_PORTS-1:0] ret_ready;
  logic        [N_RETURN_PORTS-1:0] ret_transfer;
  logic        [  PER_CROSSING-1:0] accepted_valid;
  tt_ret_src_e [  PER_CROSSING-1:0] accepted_source;
  tt_return_t  [  PER_CROSSING-1:0] accepted_data;
  logic                             ret_open;

  assign ret_request = {
    reclaim_request, s_axis_ret_daq_tvalid_i, s_axis_ret_l2_tvalid_i, s_axis_ret_l1_tvalid_i
  };
  assign ret_data = {
    reclaim_data,
    tt_return_t'(s_axis_ret_daq_tdata_i),
    tt_return_t'(s_axis_ret_l2_tdata_i),
    tt_return_t'(s_axis_ret_l1_tdata_i)
  };
  assign ret_open = init_done && marker_i.run && resp_fifo_room_i;

  tt_token_arb u_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .open_i           (ret_open),
      .last_phase_i     (at_phase[PHASES-1]),
      .reclaim_window_i (!at_phase[PHASES-1]),
      .request_i        (ret_request),
      .data_i           (ret_data),
      .ready_o          (ret_ready),
      .transfer_o       (ret_transfer),
      .accepted_valid_o (accepted_valid),
      .accepted_source_o(accepted_source),
      .accepted_data_o  (accepted_data)
  );

  assign s_axis_ret_l1_tready_o  = ret_ready[RET_L1];
  assign s_axis_ret_l2_tready_o  = ret_ready[RET_L2];
  assign s_axis_ret_daq_tready_o = ret_ready[RET_DAQ];

  // STATE RAM
  logic                              state_ce;
  logic                              state_we;
  logic       [TOKEN_INDEX_BITS-1:0] state_addr;
  token_row_t                        state_wdata;
  token_row_t                        row;

  tt_ram_sp #(
      .DEPTH(N_TOKENS),
      .WIDTH($bits(token_row_t))
  ) u_state (
      .clk_i  (clk_i),
      .ce_i   (state_ce),
      .we_i   (state_we),
      .addr_i (state_addr),
      .wdata_i(state_wdata),
      .rdata_o(row)
  );

  // STEP 1, ISSUE
  logic       [TOKEN_BITS-1:0] issue_token_q;
  token_row_t                  issue_row;

  assign issue = at_phase[0] && decision_i.initiate;

  always_comb begin
    issue_row             = '0;
    issue_row.known       = 1'b1;
    issue_row.outstanding = 1'b1;
    issue_row.xid         = decision_i.marker.xid;
    issue_row.issue_time  = marker_i.xnum[AGE_SHIFT+:AGE_BITS];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_token_q <= '0;
    end else if (at_phase[0]) begin
      issue_token_q <= issue ? head : '0;
    end
  end

  assign issue_token_o = issue_token_q;

  // STEP 2, RESPONSE CHECK
  logic check_read;
  logic check_pending_q;
  logic check_ok_q;

  assign check_read = at_phase[1] && resp_check_i.valid && token_in_range(resp_check_i.token);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_pending_q <= 1'b0;
      check_ok_q      <= 1'b0;
    end else begin
      check_pending_q <= check_read;
      if (at_phase[2]) begin
        check_ok_q <= check_pending_q && row.outstanding && !row.returned &&
            (row.xid == resp_check_i.xid);
      end
    end
  end

  assign resp_check_ok_o = check_ok_q;

  // STEP 3, RETURNS
  // The first return is read in phase 2 and written in phase 3, the second in phases 4 and 5.
  logic                         return_phase;
  logic                         second;
  logic                         current_valid;
  tt_ret_src_e                  current_source;
  logic        [TOKEN_BITS-1:0] current_token;
  logic        [  XID_BITS-1:0] current_xid;
  logic                         current_lookup;
  logic                         current_known;
  logic                         current_ok;
  logic                         fifo_busy;
  logic                         return_free;
  logic                         return_mark;
  logic                         marker_pushed_q;
  token_row_t                   return_row;

  assign second = at_phase[5];
  assign return_phase = at_phase[3] || at_phase[5];
  assign current_valid = return_phase && accepted_valid[second];
  assign current_source = accepted_source[second];
  assign current_token = accepted_data[second].token;
  assign current_xid = accepted_data[second].xid;
  assign current_lookup = current_valid && token_in_range(current_token);
  assign current_known = current_lookup && row.known;
  assign current_ok = current_known && row.outstanding && !row.returned && (row.xid == current_xid);

  // A marker pushed for the first return is not yet in resp_fifo_empty_i.
  assign fifo_busy = !resp_fifo_empty_i || (second && marker_pushed_q);
  assign return_free = current_ok && !fifo_busy;
  assign return_mark = current_ok && fifo_busy;

  always_comb begin
    return_row = FREE_ROW;
    if (return_mark) begin
      return_row          = row;
      return_row.returned = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_pushed_q <= 1'b0;
    end else if (at_phase[3]) begin
      marker_pushed_q <= return_mark;
    end
  end

  assign marker_push_o.valid = return_mark;
  assign marker_push_o.token = current_token;

  // STEP 4, RELEASE
  logic release_write;

  assign release_write = release_i.valid && at_phase[6];

  assign free_push = return_free || release_write;
  assign free_token = return_free ? current_token : release_i.token;

  // STEP 5, AGE SCAN
  // The age test is turned into a window on the issue time, prepared a cycle ahead, so the
  // RAM read in phase 8 only meets two compares.
  logic       [TOKEN_INDEX_BITS-1:0] scan_row;
  logic       [      TOKEN_BITS-1:0] scan_token;
  logic       [        AGE_BITS-1:0] now;
  logic                              scan_read;
  logic                              scan_pending_q;
  logic       [        AGE_BITS-1:0] window_low_q;
  logic                              window_wrap_q;
  logic                              above_low;
  logic                              below_now;
  logic                              young;
  logic                              stale_full;
  logic                              stale_due;
  logic                              mark_stale;
  token_row_t                        stale_row;

  assign scan_row = marker_i.xnum[TOKEN_INDEX_BITS-1:0];

  always_comb begin
    scan_token                       = '0;
    scan_token[TOKEN_INDEX_BITS-1:0] = scan_row;
  end
  assign now = marker_i.xnum[AGE_SHIFT+:AGE_BITS];
  assign scan_read = at_phase[7] && marker_i.run && init_done && (scan_row != '0) &&
      (age_limit_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_pending_q <= 1'b0;
      window_low_q   <= '0;
      window_wrap_q  <= 1'b0;
    end else begin
      scan_pending_q <= scan_read;
      window_low_q   <= now - age_limit_q;
      window_wrap_q  <= (now < age_limit_q);
    end
  end

  // Not stale while the issue time lies in [now - AGE_LIMIT, now], modulo 65536.
  assign above_low = (row.issue_time >= window_low_q);
  assign below_now = (row.issue_time <= now);
  assign young = window_wrap_q ? (above_low || below_now) : (above_low && below_now);
  assign stale_due = scan_pending_q && at_phase[8] && row.outstanding && !row.returned &&
      !row.stale && !young;
  assign mark_stale = stale_due && !stale_full;

  always_comb begin
    stale_row       = row;
    stale_row.stale = 1'b1;
  end

  // STATE RAM SCHEDULE
  always_comb begin
    state_ce    = 1'b0;
    state_we    = 1'b0;
    state_addr  = '0;
    state_wdata = '0;
    if (init_active) begin
      state_ce   = 1'b1;
      state_we   = 1'b1;
      state_addr = init_addr;
    end else if (at_phase[0]) begin
      state_ce    = issue;
      state_we    = 1'b1;
      state_addr  = head[TOKEN_INDEX_BITS-1:0];
      state_wdata = issue_row;
    end else if (at_phase[1]) begin
      state_ce   = check_read;
      state_addr = resp_check_i.token[TOKEN_INDEX_BITS-1:0];
    end else if (at_phase[2] || at_phase[4]) begin
      state_ce   = accepted_valid[at_phase[4]] && token_in_range(accepted_data[at_phase[4]].token);
      state_addr = accepted_data[at_phase[4]].token[TOKEN_INDEX_BITS-1:0];
    end else if (at_phase[3] || at_phase[5]) begin
      state_ce    = current_ok;
      state_we    = 1'b1;
      state_addr  = current_token[TOKEN_INDEX_BITS-1:0];
      state_wdata = return_row;
    end else if (at_phase[6]) begin
      state_ce    = release_write;
      state_we    = 1'b1;
      state_addr  = release_i.token[TOKEN_INDEX_BITS-1:0];
      state_wdata = FREE_ROW;
    end else if (at_phase[7]) begin
      state_ce   = scan_read;
      state_addr = scan_row;
    end else if (at_phase[8]) begin
      state_ce    = mark_stale;
      state_we    = 1'b1;
      state_addr  = scan_row;
      state_wdata = stale_row;
    end
  end

  // ALLOCATED COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= COUNT_BITS'(N_TOKENS);
    end else if (init_last) begin
      allocated_q <= COUNT_BITS'(1);
    end else if (issue && !free_push) begin
      allocated_q <= allocated_q + 1'b1;
    end else if (free_push && !issue) begin
      allocated_q <= allocated_q - 1'b1;
    end
  end

  // STALE FIFO
  logic                  stale_empty;
  logic [TOKEN_BITS-1:0] stale_token;
  logic [  XID_BITS-1:0] stale_xid;
  logic                  stale_pop;

  tt_token_stale u_stale (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (mark_stale),
      .push_token_i(scan_token),
      .push_xid_i  (row.xid),
      .pop_i       (stale_pop),
      .full_o      (stale_full),
      .empty_o     (stale_empty),
      .head_token_o(stale_token),
      .head_xid_o  (stale_xid)
  );

  // RESULTS AND FAULTS
  logic        result_valid_q;
  logic        result_unknown_q;
  logic        result_duplicate_q;
  tt_ret_src_e result_source_q;
  logic        stale_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q     <= 1'b0;
      result_unknown_q   <= 1'b0;
      result_duplicate_q <= 1'b0;
      result_source_q    <= RET_L1;
      stale_event_q      <= 1'b0;
    end else begin
      result_valid_q     <= current_ok;
      result_unknown_q   <= current_valid && !current_known;
      result_duplicate_q <= current_known && !current_ok;
      result_source_q    <= current_source;
      stale_event_q      <= mark_stale;
    end
  end

  always_comb begin
    fault_o               = '0;
    fault_o.ret_unknown   = result_unknown_q;
    fault_o.ret_duplicate = result_duplicate_q;
    fault_o.token_stale   = stale_event_q;
  end

  // REGISTERS
  // The free list settles in phase 7 and pops in phase 0, and before the run only the
  // initialisation moves it.
  logic [N_RETURN_PORTS-1:0] source_hot;
  logic                      read_window;
  logic                      count_copy;

  always_comb begin
    source_hot                  = '0;
    source_hot[result_source_q] = 1'b1;
  end
  assign read_window = !marker_i.valid || (|at_phase[6:1]);
  assign count_copy  = at_phase[PHASES-1] || !marker_i.run;

  tt_token_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_i          (init_done),
      .read_window_i    (read_window),
      .snapshot_i       (snapshot),
      .copy_i           (count_copy),
      .count_valid_i    (source_hot & {N_RETURN_PORTS{result_valid_q}}),
      .count_unknown_i  (source_hot & {N_RETURN_PORTS{result_unknown_q}}),
      .count_duplicate_i(source_hot & {N_RETURN_PORTS{result_duplicate_q}}),
      .count_stale_i    (stale_event_q),
      .free_count_i     (free_count),
      .allocated_count_i(allocated_q),
      .stale_empty_i    (stale_empty),
      .stale_token_i    (stale_token),
      .stale_xid_i      (stale_xid),
      .stale_pop_o      (stale_pop),
      .reclaim_request_o(reclaim_request),
      .reclaim_data_o   (reclaim_data),
      .reclaim_accept_i (ret_transfer[RET_SW]),
      .bus_req_i        (bus_req_i),
      .bus_rsp_o        (bus_rsp_o)
  );

  // ASSERTIONS
  `TT_ASSERT(ready_gated, (|ret_ready) |-> (marker_i.run && resp_fifo_room_i))
  `TT_ASSERT(transfer_one_source, $onehot0(ret_transfer))
  `TT_ASSERT(conservation,
             ({1'b0, free_count} + {1'b0, allocated_q}) == (COUNT_BITS + 1)'(N_TOKENS))
  `TT_ASSERT(phase_copy, marker_i.valid |-> (at_phase[phase_i] && (phase == phase_i)))
  `TT_ASSERT(issue_from_head, issue |-> head_valid)
  `TT_ASSERT(issue_after_init, issue |-> init_done)
  `TT_ASSERT(issue_token_legal, (issue_token_o == '0) || token_in_range(issue_token_o))
  `TT_ASSERT(release_in_phase6, release_i.valid |-> at_phase[6])
  `TT_ASSERT(release_token_legal, release_i.valid |-> token_in_range(release_i.token))
  `TT_ASSERT(marker_push_phases, marker_push_o.valid |-> (at_phase[3] || at_phase[5]))
  `TT_ASSERT(check_after_init, resp_check_i.valid |-> init_done)
  `TT_ASSERT(returns_after_init, (|accepted_valid) |-> init_done)
  `TT_ASSERT(head_not_outstanding_check,
             (check_pending_q && row.outstanding && head_valid) |-> (head != resp_check_i.token))
  `TT_ASSERT(head_not_outstanding_return,
             (current_lookup && row.outstanding && head_valid) |-> (head != current_token))
  `TT_ASSERT(head_not_outstanding_scan,
             (scan_pending_q && row.outstanding && head_valid) |-> (head != scan_token))
  `TT_ASSERT(marker_known, marker_i.valid |-> !$isunknown(marker_i))
  `TT_ASSERT(decision_known, (marker_i.valid && at_phase[0]) |-> !$isunknown(decision_i))
  `TT_ASSERT_KNOWN(avail_known, token_avail_o)
  `TT_ASSERT_KNOWN(issue_token_known, issue_token_o)
  `TT_ASSERT_KNOWN(marker_push_known, marker_push_o.valid)

`ifndef SYNTHESIS
  // Simulation shadow of the free set, to check that a token is never free and outstanding.
  logic [N_TOKENS-1:0] free_shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_shadow_q <= '0;
    end else if (init_last) begin
      free_shadow_q <= ~N_TOKENS'(1);
    end else begin
      if (issue) begin
        free_shadow_q[head[TOKEN_INDEX_BITS-1:0]] <= 1'b0;
      end
      if (free_push) begin
        free_shadow_q[free_token[TOKEN_INDEX_BITS-1:0]] <= 1'b1;
      end
    end
  end

  `TT_ASSERT(issue_of_free, issue |-> free_shadow_q[head[TOKEN_INDEX_BITS-1:0]])
  `TT_ASSERT(free_of_allocated, free_push |-> !free_shadow_q[free_token[TOKEN_INDEX_BITS-1:0]])
  `TT_ASSERT(
      outstanding_not_free,
      (current_lookup && row.outstanding) |-> !free_shadow_q[current_token[TOKEN_INDEX_BITS-1:0]])
  `TT_ASSERT(scanned_not_free,
             (at_phase[8] && scan_pending_q && row.outstanding) |-> !free_shadow_q[scan_row])
  `TT_ASSERT(shadow_count, $countones(free_shadow_q) == int'(free_count))

  // Crossing of the accepted returns, their results, and tokens passed over by a full FIFO
  logic [  TOKEN_BITS-1:0] accepted_issue_q;  // token issued in that crossing
  logic [PER_CROSSING-1:0] processed_valid_q;
  logic [    N_TOKENS-1:0] stale_missed_q;
  logic                    same_token;
  logic                    reclaim_pair;
  logic                    scan_meets_return;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_issue_q  <= '0;
      processed_valid_q <= '0;
      stale_missed_q    <= '0;
    end else begin
      if (at_phase[PHASES-1]) begin
        accepted_issue_q <= issue_token_q;
      end
      if (return_phase) begin
        processed_valid_q[second] <= current_ok;
      end
      if (issue) begin
        stale_missed_q[head[TOKEN_INDEX_BITS-1:0]] <= 1'b0;
      end
      if (stale_due && stale_full) begin
        stale_missed_q[scan_row] <= 1'b1;
      end
    end
  end

  // The second return of the crossing carries the token of a valid first one.
  assign same_token = second && current_valid && processed_valid_q[0] &&
      (current_token == accepted_data[0].token);
  assign reclaim_pair = (current_source == RET_SW) != (accepted_source[0] == RET_SW);

  always_comb begin
    scan_meets_return = 1'b0;
    for (int unsigned k = 0; k < PER_CROSSING; k++) begin
      if (processed_valid_q[k] && (accepted_data[k].token == scan_token)) begin
        scan_meets_return = 1'b1;
      end
    end
  end

  // COVER POINTS
  `TT_COVER(return_at_issue, current_ok && (current_token == accepted_issue_q))
  `TT_COVER(double_return, same_token && current_known && !current_ok)
  `TT_COVER(return_reclaim_race, same_token && reclaim_pair)
  `TT_COVER(stale_meets_return, at_phase[8] && scan_pending_q && scan_meets_return)
  `TT_COVER(stale_fifo_full_refound, mark_stale && stale_missed_q[scan_row])
`endif

endmodule
// verilator lint_on SYNCASYNCNET
