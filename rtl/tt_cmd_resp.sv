// Response port, response check hand-off and the response FIFO with its staged head.

module tt_cmd_resp
  import tt_pkg::*;
#(
    localparam int unsigned COUNT_BITS = $clog2(RESP_DEPTH + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Each submodule acts in a few phases of the shared decode.
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [    PHASES-1:0] at_phase_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           run_i,
    input  logic                           slot_initiate_i,
    // response stream
    input  logic                           s_axis_resp_tvalid_i,
    output logic                           s_axis_resp_tready_o,
    input  logic          [          63:0] s_axis_resp_tdata_i,
    // token unit
    output tt_check_req_t                  resp_check_o,
    input  logic                           resp_check_ok_i,
    output logic                           resp_fifo_empty_o,
    output logic                           resp_fifo_room_o,
    input  tt_token_msg_t                  marker_push_i,
    output tt_token_msg_t                  release_o,
    // slot q+1, from phase 7
    output logic                           slot_resp_valid_o,
    output tt_resp_t                       slot_resp_o,
    output logic                           resp_waits_o,
    output logic          [COUNT_BITS-1:0] occupancy_o,
    // one-cycle events
    output logic                           resp_valid_o,
    output logic                           resp_bad_cmd_o,
    output logic                           resp_bad_token_o,
    output logic                           issue_abort_o,
    output logic                           issue_accept_o
);

  `include "tt_assert.svh"

  localparam int unsigned PTR_BITS = $clog2(RESP_DEPTH);
  // Entries that may be accepted and not yet appended over two crossings: a response and two
  // returns each.
  localparam int unsigned ROOM_MARGIN = 6;

  function automatic logic legal_response(tt_cmd_e cmd);
    return (cmd == CMD_ABORT) || (cmd == CMD_ACCEPT);
  endfunction

  // Release markers share the FIFO as entries with the Ignore command and the token.
  function automatic tt_resp_t release_entry(logic [TOKEN_BITS-1:0] token);
    tt_resp_t entry;
    entry       = '0;
    entry.cmd   = CMD_IGNORE;
    entry.token = token;
    return entry;
  endfunction

  // ACCEPTANCE
  // One response per crossing. It waits in accept_q for the crossing boundary and is checked
  // from check_q for the whole next crossing.
  logic     transfer;
  logic     taken_q;
  logic     accept_valid_q;
  tt_resp_t accept_q;
  logic     check_valid_q;
  logic     check_pending_q;
  tt_resp_t check_q;
  logic     check_legal;
  logic     room;

  assign s_axis_resp_tready_o = run_i && room && !taken_q;
  assign transfer             = s_axis_resp_tvalid_i && s_axis_resp_tready_o;
  assign check_legal          = check_valid_q && legal_response(check_q.cmd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q        <= 1'b0;
      accept_valid_q <= 1'b0;
      accept_q       <= '0;
      check_valid_q  <= 1'b0;
      check_q        <= '0;
    end else if (at_phase_i[8]) begin
      taken_q        <= 1'b0;
      accept_valid_q <= 1'b0;
      check_valid_q  <= transfer || accept_valid_q;
      check_q        <= transfer ? tt_resp_t'(s_axis_resp_tdata_i) : accept_q;
    end else if (transfer) begin
      taken_q        <= 1'b1;
      accept_valid_q <= 1'b1;
      accept_q       <= tt_resp_t'(s_axis_resp_tdata_i);
    end
  end

  assign resp_check_o = '{valid: check_legal, token: check_q.token, xid: check_q.xid};

  // CLASSIFICATION (STEP 2)
  logic append_q;
  logic resp_valid_q;
  logic resp_bad_cmd_q;
  logic resp_bad_token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_q         <= 1'b0;
      check_pending_q  <= 1'b0;
      resp_valid_q     <= 1'b0;
      resp_bad_cmd_q   <= 1'b0;
      resp_bad_token_q <= 1'b0;
    end else begin
      resp_valid_q     <= at_phase_i[3] && check_legal && resp_check_ok_i;
      resp_bad_cmd_q   <= at_phase_i[3] && check_valid_q && !check_legal;
      resp_bad_token_q <= at_phase_i[3] && check_legal && !resp_check_ok_i;
      if (at_phase_i[3]) begin
        append_q <= check_legal && resp_check_ok_i;
      end else if (at_phase_i[4]) begin
        append_q <= 1'b0;
      end
      if (at_phase_i[8]) begin
        check_pending_q <= transfer || accept_valid_q;
      end else if (at_phase_i[3]) begin
        check_pending_q <= check_legal && resp_check_ok_i;
      end else if (at_phase_i[4]) begin
        check_pending_q <= 1'b0;
      end
    end
  end

  assign resp_valid_o     = resp_valid_q;
  assign resp_bad_cmd_o   = resp_bad_cmd_q;
  assign resp_bad_token_o = resp_bad_token_q;

  // RELEASE MARKERS (STEP 3)
  // The pushes of phases 3 and 5 are written in phases 5 and 6, behind the response of
  // phase 4, so the FIFO order is the order of events.
  tt_token_msg_t marker_first_q;
  tt_token_msg_t marker_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_first_q  <= '0;
      marker_second_q <= '0;
    end else begin
      if (at_phase_i[3]) begin
        marker_first_q <= marker_push_i;
      end else if (at_phase_i[5]) begin
        marker_first_q.valid <= 1'b0;
      end
      if (at_phase_i[5]) begin
        marker_second_q <= marker_push_i;
      end else if (at_phase_i[6]) begin
        marker_second_q.valid <= 1'b0;
      end
    end
  end

  // FIFO RAM SCHEDULE
  // Phase 4 response, phase 5 first marker, phase 6 second marker, phase 7 head prefetch.
  logic                      fifo_write;
  tt_resp_t                  fifo_wdata;
  logic                      prefetch;
  logic                      fifo_ce;
  logic     [  PTR_BITS-1:0] fifo_addr;
  tt_resp_t                  fifo_rdata;
  logic     [  PTR_BITS-1:0] wr_ptr_q;
  logic     [  PTR_BITS-1:0] rd_ptr_q;
  logic     [COUNT_BITS-1:0] count_q;
  logic     [COUNT_BITS-1:0] resp_count_q;

  always_comb begin
    fifo_write = 1'b0;
    fifo_wdata = check_q;
    if (at_phase_i[4] && append_q) begin
      fifo_write = 1'b1;
    end else if (at_phase_i[5] && marker_first_q.valid) begin
      fifo_write = 1'b1;
      fifo_wdata = release_entry(marker_first_q.token);
    end else if (at_phase_i[6] && marker_second_q.valid) begin
      fifo_write = 1'b1;
      fifo_wdata = release_entry(marker_second_q.token);
    end
  end

  assign prefetch  = at_phase_i[7] && (count_q != '0);
  assign fifo_ce   = fifo_write || prefetch;
  assign fifo_addr = fifo_write ? wr_ptr_q : rd_ptr_q;

  tt_ram_sp #(
      .DEPTH(RESP_DEPTH),
      .WIDTH($bits(tt_resp_t))
  ) u_fifo_ram (
      .clk_i  (clk_i),
      .ce_i   (fifo_ce),
      .we_i   (fifo_write),
      .addr_i (fifo_addr),
      .wdata_i(fifo_wdata),
      .rdata_o(fifo_rdata)
  );

  // HEAD (STEP 4)
  // The head register mirrors the oldest entry. An entry written into an empty FIFO goes
  // straight into it, so a response appended in phase 4 is at the head for phase 6.
  tt_resp_t head_q;
  logic     head_valid_q;
  logic     prefetch_q;
  logic     head_is_marker;
  logic     retire;
  logic     issue;
  logic     pop;
  tt_resp_t slot_resp_q;
  logic     slot_resp_valid_q;
  logic     issue_abort_q;
  logic     issue_accept_q;

  assign head_is_marker = !legal_response(head_q.cmd);
  assign retire         = at_phase_i[6] && head_valid_q && head_is_marker;
  assign issue          = at_phase_i[6] && head_valid_q && !head_is_marker && !slot_initiate_i;
  assign pop            = retire || issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q            <= '0;
      head_valid_q      <= 1'b0;
      prefetch_q        <= 1'b0;
      wr_ptr_q          <= '0;
      rd_ptr_q          <= '0;
      count_q           <= '0;
      resp_count_q      <= '0;
      slot_resp_q       <= '0;
      slot_resp_valid_q <= 1'b0;
      issue_abort_q     <= 1'b0;
      issue_accept_q    <= 1'b0;
    end else begin
      prefetch_q     <= prefetch;
      issue_abort_q  <= issue && (head_q.cmd == CMD_ABORT);
      issue_accept_q <= issue && (head_q.cmd == CMD_ACCEPT);

      if (fifo_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_BITS'(fifo_write) - COUNT_BITS'(pop);
      if (at_phase_i[4] && append_q) begin
        resp_count_q <= resp_count_q + 1'b1;
      end else if (issue) begin
        resp_count_q <= resp_count_q - 1'b1;
      end

      if (fifo_write && (count_q == '0)) begin
        head_q       <= fifo_wdata;
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end else if (prefetch_q) begin
        head_q       <= fifo_rdata;
        head_valid_q <= 1'b1;
      end

      if (at_phase_i[6]) begin
        slot_resp_valid_q <= issue;
        slot_resp_q       <= head_q;
      end
    end
  end

  assign release_o         = '{valid: retire, token: head_q.token};
  assign slot_resp_valid_o = slot_resp_valid_q;
  assign slot_resp_o       = slot_resp_q;
  assign resp_waits_o      = (resp_count_q != '0);
  assign occupancy_o       = count_q;
  assign issue_abort_o     = issue_abort_q;
  assign issue_accept_o    = issue_accept_q;

  // FIFO STATUS FOR THE TOKEN UNIT
  // Empty is taken before step 2 and corrected by the response of step 2, which is known from
  // phase 3.
  logic empty_before_q;
  logic [2:0] pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_before_q <= 1'b1;
    end else if (at_phase_i[2]) begin
      empty_before_q <= (count_q == '0);
    end
  end

  assign resp_fifo_empty_o = empty_before_q && !(check_legal && resp_check_ok_i);

  assign pending = 3'(accept_valid_q) + 3'(check_pending_q) + 3'(marker_first_q.valid) +
                   3'(marker_second_q.valid);
  assign room = (32'(count_q) + 32'(pending)) <= (RESP_DEPTH - ROOM_MARGIN);
  assign resp_fifo_room_o = room;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic resp_stalled;

  assign resp_stalled = s_axis_resp_tvalid_i && !s_axis_resp_tready_o;

  // Aborts waiting in the FIFO, per token
  logic [        N_TOKENS-1:0][COUNT_BITS-1:0] aborts_queued_q;
  logic                                        abort_append;
  logic                                        abort_issue;
  logic                                        marker_append;
  logic [TOKEN_INDEX_BITS-1:0]                 marker_index;

  assign abort_append  = at_phase_i[4] && append_q && (check_q.cmd == CMD_ABORT);
  assign abort_issue   = issue && (head_q.cmd == CMD_ABORT);
  assign marker_append = fifo_write && !legal_response(fifo_wdata.cmd);
  assign marker_index  = fifo_wdata.token[TOKEN_INDEX_BITS-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < N_TOKENS; t++) begin
        aborts_queued_q[t] <= '0;
      end
    end else begin
      if (abort_append) begin
        aborts_queued_q[check_q.token[TOKEN_INDEX_BITS-1:0]] <=
            aborts_queued_q[check_q.token[TOKEN_INDEX_BITS-1:0]] + 1'b1;
      end
      if (abort_issue) begin
        aborts_queued_q[head_q.token[TOKEN_INDEX_BITS-1:0]] <=
            aborts_queued_q[head_q.token[TOKEN_INDEX_BITS-1:0]] - 1'b1;
      end
    end
  end

  `TT_COVER(marker_behind_abort, marker_append && (aborts_queued_q[marker_index] != '0))
`endif

  `TT_ASSERT(fifo_no_overflow, count_q <= COUNT_BITS'(RESP_DEPTH))
  `TT_ASSERT(fifo_write_has_space, fifo_write |-> (count_q < COUNT_BITS'(RESP_DEPTH)))
  `TT_ASSERT(fifo_pointers, PTR_BITS'(count_q) == (wr_ptr_q - rd_ptr_q))
  `TT_ASSERT(responses_within_count, resp_count_q <= count_q)
  `TT_ASSERT(head_staged_for_step4, at_phase_i[6] |-> (head_valid_q == (count_q != '0)))
  `TT_ASSERT(head_matches_ram, (prefetch_q && head_valid_q) |-> (fifo_rdata == head_q))
  `TT_ASSERT(append_only_checked, (at_phase_i[4] && append_q) |-> (check_legal && resp_check_ok_i))
  `TT_ASSERT(marker_push_phase, marker_push_i.valid |-> (at_phase_i[3] || at_phase_i[5]))
  `TT_ASSERT(marker_behind_entry,
             marker_push_i.valid |-> (!resp_fifo_empty_o || marker_first_q.valid))
  `TT_ASSERT(resp_valid_held, resp_stalled |=> s_axis_resp_tvalid_i)
  `TT_ASSERT(resp_data_held, resp_stalled |=> $stable(s_axis_resp_tdata_i))
  `TT_ASSERT_KNOWN(tready_known, s_axis_resp_tready_o)
  `TT_ASSERT_KNOWN(room_known, resp_fifo_room_o)
  `TT_COVER(fifo_full_room_low, !room && (count_q > COUNT_BITS'(RESP_DEPTH - 2 * ROOM_MARGIN)))
  `TT_COVER(bypass_issue, issue && $past(count_q == '0, 3))

endmodule
