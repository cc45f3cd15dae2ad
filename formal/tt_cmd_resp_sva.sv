// Simulation checks of response order and release markers, bound into tt_cmd_resp.

module tt_cmd_resp_sva
  import tt_pkg::*;
#(
    localparam int unsigned COUNT_BITS = $clog2(RESP_DEPTH + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input logic          [    PHASES-1:0] at_phase_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           slot_initiate_i,
    input logic                           resp_tvalid_i,
    input logic                           resp_tready_i,
    input logic          [          63:0] resp_tdata_i,
    input tt_check_req_t                  resp_check_i,
    input logic                           resp_check_ok_i,
    input logic                           fifo_empty_i,
    input tt_token_msg_t                  marker_push_i,
    input tt_token_msg_t                  release_i,
    input logic                           slot_resp_valid_i,
    input tt_resp_t                       slot_resp_i,
    input logic                           resp_waits_i,
    input logic          [COUNT_BITS-1:0] occupancy_i
);

  `include "tt_assert.svh"

  typedef struct packed {
    logic     marker;
    tt_resp_t entry;
  } ref_entry_t;

  function automatic logic legal_response(tt_cmd_e cmd);
    return (cmd == CMD_ABORT) || (cmd == CMD_ACCEPT);
  endfunction

  function automatic ref_entry_t marker_entry(logic [TOKEN_BITS-1:0] token);
    ref_entry_t entry;
    entry             = '0;
    entry.marker      = 1'b1;
    entry.entry.token = token;
    return entry;
  endfunction

  // REFERENCE ACCEPTANCE
  logic     transfer;
  logic     accepted_q;
  tt_resp_t accepted_data_q;
  logic     checked_q;
  tt_resp_t checked_data_q;
  logic     checked_legal;

  assign transfer      = resp_tvalid_i && resp_tready_i;
  assign checked_legal = checked_q && legal_response(checked_data_q.cmd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q      <= 1'b0;
      accepted_data_q <= '0;
      checked_q       <= 1'b0;
      checked_data_q  <= '0;
    end else if (at_phase_i[8]) begin
      accepted_q     <= 1'b0;
      checked_q      <= transfer || accepted_q;
      checked_data_q <= transfer ? tt_resp_t'(resp_tdata_i) : accepted_data_q;
    end else if (transfer) begin
      accepted_q      <= 1'b1;
      accepted_data_q <= tt_resp_t'(resp_tdata_i);
    end
  end

  // REFERENCE FIFO
  // Appends in step order (response of step 2, then the markers of step 3), and one head
  // entry taken in phase 6 by the rule of step 4.
  ref_entry_t fifo_q        [$];
  ref_entry_t head;
  int         size;
  int         responses;
  int         step2_size_q;
  logic       response_add;
  logic       take_head;
  logic       take_response;

  always_comb begin
    head = '0;
    size = fifo_q.size();
    responses = 0;
    foreach (fifo_q[i]) begin
      responses += int'(!fifo_q[i].marker);
    end
    if (size != 0) begin
      head = fifo_q[0];
    end
  end

  assign response_add  = at_phase_i[3] && checked_legal && resp_check_ok_i;
  assign take_head     = at_phase_i[6] && (size != 0) && (head.marker || !slot_initiate_i);
  assign take_response = take_head && !head.marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q.delete();
      step2_size_q <= 0;
    end else begin
      if (response_add) begin
        fifo_q.push_back('{marker: 1'b0, entry: checked_data_q});
      end
      if (marker_push_i.valid) begin
        fifo_q.push_back(marker_entry(marker_push_i.token));
      end
      if (take_head) begin
        void'(fifo_q.pop_front());
      end
      if (at_phase_i[3]) begin
        step2_size_q <= size + int'(response_add);
      end
    end
  end

  // ACCEPTANCE AND CHECK
  logic check_matches;
  logic after_step2;
  logic head_marker;

  assign check_matches = (resp_check_i.token == checked_data_q.token) &&
      (resp_check_i.xid == checked_data_q.xid);
  assign after_step2 = at_phase_i[4] || at_phase_i[5] || at_phase_i[6];
  assign head_marker = at_phase_i[6] && (size != 0) && head.marker;

  `TT_ASSERT(response_one_per_crossing, transfer |-> !accepted_q)
  `TT_ASSERT(check_is_accepted,
             (resp_check_i.valid == checked_legal) && (!checked_legal || check_matches))
  `TT_ASSERT(empty_after_step2, after_step2 |-> (fifo_empty_i == (step2_size_q == 0)))
  `TT_ASSERT(empty_at_step3, at_phase_i[3] |-> (fifo_empty_i == ((size + int'(response_add)) == 0)))

  // ORDER
  `TT_ASSERT(release_in_step4, release_i.valid |-> at_phase_i[6])
  `TT_ASSERT(marker_retired_at_head,
             head_marker |-> (release_i.valid && (release_i.token == head.entry.token)))
  `TT_ASSERT(no_release_of_response, (at_phase_i[6] && !head_marker) |-> !release_i.valid)
  `TT_ASSERT(response_taken_by_rule, at_phase_i[6] |=> (slot_resp_valid_i == $past(take_response)))
  `TT_ASSERT(response_issued_at_head, take_response |=> (slot_resp_i == $past(head.entry)))
  `TT_ASSERT(nothing_lost, (at_phase_i[8] || at_phase_i[0]) |-> (int'(occupancy_i) == size))
  `TT_ASSERT(within_depth, size <= int'(RESP_DEPTH))

  // Step 6 reads this in phases 7 and 8. Checked here only, not in the proof.
  `TT_ASSERT(response_waits, at_phase_i[7] |-> (resp_waits_i == (responses != 0)))

endmodule

bind tt_cmd_resp tt_cmd_resp_sva u_cmd_resp_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .at_phase_i       (at_phase_i),
    .slot_initiate_i  (slot_initiate_i),
    .resp_tvalid_i    (s_axis_resp_tvalid_i),
    .resp_tready_i    (s_axis_resp_tready_o),
    .resp_tdata_i     (s_axis_resp_tdata_i),
    .resp_check_i     (resp_check_o),
    .resp_check_ok_i  (resp_check_ok_i),
    .fifo_empty_i     (resp_fifo_empty_o),
    .marker_push_i    (marker_push_i),
    .release_i        (release_o),
    .slot_resp_valid_i(slot_resp_valid_o),
    .slot_resp_i      (slot_resp_o),
    .resp_waits_i     (resp_waits_o),
    .occupancy_i      (occupancy_o)
);
