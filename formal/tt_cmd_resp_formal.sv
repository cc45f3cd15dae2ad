// Formal harness of the response FIFO in tt_cmd: order, loss and release markers.

module tt_cmd_resp_formal
  import tt_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    // free choices of the environment
    input logic                  strobe_i,
    input logic                  marker_valid_i,
    input logic                  marker_run_i,
    input logic                  slot_initiate_i,
    input logic                  resp_tvalid_i,
    input logic [          63:0] resp_tdata_i,
    input logic                  check_ok_pick_i,
    input logic                  return_accept_i,
    input logic                  marker_pick_i,
    input logic [TOKEN_BITS-1:0] marker_token_i,
    input logic [           1:0] track_pick_i
);

  `include "tt_formal.svh"

  localparam int unsigned COUNT_BITS = $clog2(RESP_DEPTH + 1);
  localparam int unsigned PTR_BITS = $clog2(RESP_DEPTH);
  localparam int unsigned REF_BITS = COUNT_BITS + 1;

  function automatic logic legal_response(tt_cmd_e cmd);
    return (cmd == CMD_ABORT) || (cmd == CMD_ACCEPT);
  endfunction

  // Layout of a release marker in the FIFO RAM.
  function automatic tt_resp_t marker_entry(logic [TOKEN_BITS-1:0] token);
    tt_resp_t entry;
    entry       = '0;
    entry.token = token;
    return entry;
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

  // FILL
  // The deep task fixes every control choice so that the FIFO gains a response and two markers
  // each crossing and never issues. A trace found this way is also a trace of the free
  // environment, but a pass says nothing beyond this one schedule.
`ifdef TT_FORMAL_FILL
  tt_resp_t offered;

  assign offered = tt_resp_t'(resp_tdata_i);

  always_comb begin
    if (!first_q) begin
      assume (rst_ni && strobe_i && marker_valid_i && marker_run_i && slot_initiate_i);
      assume (resp_tvalid_i && legal_response(offered.cmd) && check_ok_pick_i);
      assume (return_accept_i && marker_pick_i);
    end
  end
`endif

  // TIMEBASE
  // Same lock rule as the timebase. at_phase_q is the registered phase decode of tt_cmd.
  logic                  locked_q;
  logic [PHASE_BITS-1:0] phase_q;
  logic [    PHASES-1:0] at_phase_q;
  logic                  marker_valid_q;
  logic                  marker_run_q;
  logic                  slot_initiate_q;
  logic [    PHASES-1:0] at;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q        <= 1'b0;
      phase_q         <= '0;
      at_phase_q      <= '0;
      marker_valid_q  <= 1'b0;
      marker_run_q    <= 1'b0;
      slot_initiate_q <= 1'b0;
    end else begin
      if (!locked_q && strobe_i) begin
        locked_q <= 1'b1;
        phase_q  <= PHASE_BITS'(1);
      end else begin
        phase_q <= (phase_q == PHASE_BITS'(PHASES - 1)) ? '0 : phase_q + 1'b1;
      end
      for (int unsigned p = 0; p < PHASES; p++) begin
        at_phase_q[p] <= (phase_q == PHASE_BITS'((p + PHASES - 1) % PHASES));
      end
      if (locked_q && (phase_q == PHASE_BITS'(PHASES - 1))) begin
        marker_valid_q <= marker_valid_i;
        marker_run_q   <= marker_valid_i && marker_run_i;
      end
      if (at_phase_q[8]) begin
        slot_initiate_q <= slot_initiate_i;
      end
    end
  end

  // Own decode of the phase, for the reference model.
  always_comb begin
    for (int unsigned p = 0; p < PHASES; p++) begin
      at[p] = (phase_q == PHASE_BITS'(p));
    end
  end

  // TOKEN UNIT MODEL
  // Returns are accepted while the FIFO reports room, at most two per crossing, and are
  // processed in the next crossing in phases 3 and 5. A valid return gets a marker only when
  // the FIFO is not empty or a marker was pushed for the first return of the crossing.
  logic          [1:0] returns_held_q;
  logic          [1:0] returns_due_q;
  logic                return_taken;
  logic                check_pending_q;
  logic                check_ok_q;
  logic                first_pushed_q;
  tt_token_msg_t       marker_push;
  tt_check_req_t       resp_check;
  logic                fifo_empty;
  logic                fifo_room;

  assign return_taken = return_accept_i && marker_run_q && fifo_room && (returns_held_q != 2'd2);

  always_comb begin
    marker_push = '0;
    if (at_phase_q[3] && (returns_due_q != '0) && marker_pick_i && !fifo_empty) begin
      marker_push = '{valid: 1'b1, token: marker_token_i};
    end
    if (at_phase_q[5] && (returns_due_q == 2'd2) && marker_pick_i &&
        (!fifo_empty || first_pushed_q)) begin
      marker_push = '{valid: 1'b1, token: marker_token_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returns_held_q  <= '0;
      returns_due_q   <= '0;
      check_pending_q <= 1'b0;
      check_ok_q      <= 1'b0;
      first_pushed_q  <= 1'b0;
    end else begin
      if (at_phase_q[8]) begin
        returns_due_q  <= returns_held_q + 2'(return_taken);
        returns_held_q <= '0;
      end else begin
        returns_held_q <= returns_held_q + 2'(return_taken);
      end
      check_pending_q <= at_phase_q[1] && resp_check.valid;
      if (at_phase_q[2]) begin
        check_ok_q <= check_pending_q && check_ok_pick_i;
      end
      if (at_phase_q[3]) begin
        first_pushed_q <= marker_push.valid;
      end
    end
  end

  // DESIGN
  logic                           resp_tready;
  tt_token_msg_t                  release_msg;
  logic                           slot_resp_valid;
  tt_resp_t                       slot_resp;
  logic          [COUNT_BITS-1:0] occupancy;

  tt_cmd_resp u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .at_phase_i          (at_phase_q),
      .run_i               (marker_valid_q && marker_run_q),
      .slot_initiate_i     (slot_initiate_q),
      .s_axis_resp_tvalid_i(resp_tvalid_i),
      .s_axis_resp_tready_o(resp_tready),
      .s_axis_resp_tdata_i (resp_tdata_i),
      .resp_check_o        (resp_check),
      .resp_check_ok_i     (check_ok_q),
      .resp_fifo_empty_o   (fifo_empty),
      .resp_fifo_room_o    (fifo_room),
      .marker_push_i       (marker_push),
      .release_o           (release_msg),
      .slot_resp_valid_o   (slot_resp_valid),
      .slot_resp_o         (slot_resp),
      .resp_waits_o        (),
      .occupancy_o         (occupancy),
      .resp_valid_o        (),
      .resp_bad_cmd_o      (),
      .resp_bad_token_o    (),
      .issue_abort_o       (),
      .issue_accept_o      ()
  );

  // REFERENCE ACCEPTANCE
  // One response per crossing, checked in the next crossing and appended in step 2 when its
  // command is legal and the token unit finds it valid.
  logic     transfer;
  logic     accepted_q;
  tt_resp_t accepted_data_q;
  logic     checked_q;
  tt_resp_t checked_data_q;
  logic     checked_legal;
  logic     response_add;

  assign transfer      = resp_tvalid_i && resp_tready;
  assign checked_legal = checked_q && legal_response(checked_data_q.cmd);
  assign response_add  = at[3] && checked_legal && check_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q      <= 1'b0;
      accepted_data_q <= '0;
      checked_q       <= 1'b0;
      checked_data_q  <= '0;
    end else if (at[8]) begin
      accepted_q     <= 1'b0;
      checked_q      <= transfer || accepted_q;
      checked_data_q <= transfer ? tt_resp_t'(resp_tdata_i) : accepted_data_q;
    end else if (transfer) begin
      accepted_q      <= 1'b1;
      accepted_data_q <= tt_resp_t'(resp_tdata_i);
    end
  end

  // REFERENCE FIFO
  // Entries are counted in order of the steps. One tracked entry, picked freely among the
  // appends, carries its content and the number of entries ahead of it. Removals are taken
  // in phase 7, where both the retired marker of phase 6 and the issued slot are visible.
  logic                         marker_add;
  logic          [REF_BITS-1:0] ref_count_q;
  logic          [REF_BITS-1:0] step2_count_q;
  logic          [REF_BITS-1:0] step2_count;
  tt_token_msg_t                retired_q;
  logic                         removal;
  logic                         removal_response;
  logic                         tracked_q;
  logic                         tracked_marker_q;
  tt_resp_t                     tracked_entry_q;
  logic          [REF_BITS-1:0] ahead_q;
  logic          [REF_BITS-1:0] depth_q;  // entries ahead when tracking started
  logic                         tracked_at_head;

  assign marker_add       = marker_push.valid;
  assign removal_response = at[7] && slot_resp_valid;
  assign removal          = (at[7] && retired_q.valid) || removal_response;
  assign tracked_at_head  = tracked_q && (ahead_q == '0);
  assign step2_count      = at[3] ? (ref_count_q + REF_BITS'(response_add)) : step2_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q      <= '0;
      step2_count_q    <= '0;
      retired_q        <= '0;
      tracked_q        <= 1'b0;
      tracked_marker_q <= 1'b0;
      tracked_entry_q  <= '0;
      ahead_q          <= '0;
      depth_q          <= '0;
    end else begin
      ref_count_q <= ref_count_q + REF_BITS'(response_add) + REF_BITS'(marker_add) -
          REF_BITS'(removal);
      if (at[3]) begin
        step2_count_q <= step2_count;
      end
      retired_q <= at[6] ? release_msg : '0;

      if (!tracked_q && response_add && (track_pick_i == 2'd1)) begin
        tracked_q        <= 1'b1;
        tracked_marker_q <= 1'b0;
        tracked_entry_q  <= checked_data_q;
        ahead_q          <= ref_count_q;
        depth_q          <= ref_count_q;
      end else if (!tracked_q && marker_add && (track_pick_i == 2'd2)) begin
        tracked_q        <= 1'b1;
        tracked_marker_q <= 1'b1;
        tracked_entry_q  <= marker_entry(marker_push.token);
        ahead_q          <= ref_count_q + REF_BITS'(response_add);
        depth_q          <= ref_count_q + REF_BITS'(response_add);
      end else if (tracked_q && removal) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  logic check_matches;
  logic marker_matches;
  logic response_matches;
  logic settled;  // phases where the RAM count holds every step

  assign check_matches = (resp_check.token == checked_data_q.token) &&
      (resp_check.xid == checked_data_q.xid);
  assign marker_matches = retired_q.valid && (retired_q.token == tracked_entry_q.token);
  assign response_matches = slot_resp_valid && (slot_resp == tracked_entry_q);
  assign settled = at[8] || at[0] || at[1] || at[2] || at[3];

  `TT_PROVE(response_one_per_crossing, !transfer || (!accepted_q && marker_run_q))

  `TT_PROVE_CONTENT(check_is_accepted,
                    (resp_check.valid == checked_legal) && (!checked_legal || check_matches))

  `TT_PROVE(empty_after_step2,
            !(at[3] || at[4] || at[5] || at[6]) || (fifo_empty == (step2_count == '0)))

  `TT_PROVE(release_in_step4, !release_msg.valid || at[6])

  `TT_PROVE(one_head_per_crossing, !(at[7] && retired_q.valid && slot_resp_valid))

  `TT_PROVE(removal_has_entry, !removal || (ref_count_q != '0))

  // The tracked entry leaves exactly when step 4 takes it at the head, and unchanged.
  `TT_PROVE(head_taken_by_rule,
            !(at[7] && tracked_at_head) || (removal == (tracked_marker_q || !slot_initiate_q)))

  `TT_PROVE_CONTENT(head_marker_retired,
                    !(at[7] && tracked_at_head && tracked_marker_q) || marker_matches)

  `TT_PROVE_CONTENT(head_response_issued,
                    !(at[7] && tracked_at_head && !tracked_marker_q && removal) || response_matches)

  `TT_PROVE(nothing_lost, !settled || (REF_BITS'(occupancy) == ref_count_q))

  `TT_PROVE(within_depth, ref_count_q <= REF_BITS'(RESP_DEPTH))

  // DESIGN STATE
  // Read through hierarchical names, including the flop array of tt_ram_sp, so a rename in
  // the unit stops the proof from building.
  logic     [COUNT_BITS-1:0] design_count;
  logic     [  PTR_BITS-1:0] read_ptr;
  logic     [  PTR_BITS-1:0] write_ptr;
  logic     [  REF_BITS-1:0] pending;
  logic     [  REF_BITS-1:0] design_index;
  tt_resp_t                  design_entry;
  tt_resp_t                  oldest_entry;
  tt_resp_t                  first_marker;
  tt_resp_t                  second_marker;
  logic     [  REF_BITS-1:0] due_left;
  logic     [  REF_BITS-1:0] committed;

  assign design_count = u_dut.count_q;
  assign read_ptr = u_dut.rd_ptr_q;
  assign write_ptr = u_dut.wr_ptr_q;
  assign first_marker = marker_entry(u_dut.marker_first_q.token);
  assign second_marker = marker_entry(u_dut.marker_second_q.token);
  assign pending = REF_BITS'(u_dut.append_q) + REF_BITS'(u_dut.marker_first_q.valid) +
      REF_BITS'(u_dut.marker_second_q.valid);
  assign design_index = ahead_q - REF_BITS'(removal);

  // Entry at a position of the FIFO order: the RAM from the read pointer, then the writes
  // still waiting for their phase.
  always_comb begin
    oldest_entry = u_dut.u_fifo_ram.g_flops.mem_q[read_ptr];
    if (design_index < REF_BITS'(design_count)) begin
      design_entry = u_dut.u_fifo_ram.g_flops.mem_q[read_ptr+PTR_BITS'(design_index)];
    end else if (design_index == REF_BITS'(design_count)) begin
      design_entry = u_dut.append_q ? u_dut.check_q :
          u_dut.marker_first_q.valid ? first_marker : second_marker;
    end else begin
      design_entry = (u_dut.append_q && u_dut.marker_first_q.valid) ? first_marker : second_marker;
    end
  end

  // Entries the FIFO has promised room for: appended, accepted and unchecked, and returns
  // whose markers may still come.
  always_comb begin
    due_left = '0;
    if (at[0] || at[1] || at[2] || at[3]) begin
      due_left = REF_BITS'(returns_due_q);
    end else if (at[4] || at[5]) begin
      due_left = REF_BITS'(returns_due_q == 2'd2);
    end
  end
  assign committed = ref_count_q + REF_BITS'(accepted_q) +
      REF_BITS'(checked_legal && (at[0] || at[1] || at[2] || at[3])) +
      REF_BITS'(returns_held_q) + due_left;

  // SUPPORTING INVARIANTS
  // These hold in every reachable state and let the induction start from any state that
  // satisfies them.
  logic reference_idle;
  logic design_idle;
  logic tracked_shape;

  assign reference_idle = !marker_valid_q && !marker_run_q && (ref_count_q == '0) &&
      !accepted_q && !checked_q && !tracked_q && (returns_held_q == '0) && (returns_due_q == '0);
  assign design_idle = (design_count == '0) && !u_dut.head_valid_q && !u_dut.append_q &&
      !u_dut.marker_first_q.valid && !u_dut.marker_second_q.valid;
  always_comb begin
    if (tracked_marker_q) begin
      tracked_shape = (tracked_entry_q == marker_entry(tracked_entry_q.token));
    end else begin
      tracked_shape = legal_response(tracked_entry_q.cmd);
    end
  end

  `TT_PROVE(phase_in_range, phase_q < PHASE_BITS'(PHASES))

  `TT_PROVE(phase_copy, !marker_valid_q || (at_phase_q == at))

  `TT_PROVE(quiet_before_lock, locked_q || (reference_idle && design_idle))

  `TT_PROVE(run_is_valid, !marker_run_q || marker_valid_q)

  `TT_PROVE(returns_bounded, (returns_held_q <= 2'd2) && (returns_due_q <= 2'd2))

  `TT_PROVE(acceptance_mirrored,
            (u_dut.accept_valid_q == accepted_q) && (u_dut.taken_q == accepted_q))

  `TT_PROVE_CONTENT(accepted_data_mirrored, !accepted_q || (u_dut.accept_q == accepted_data_q))

  `TT_PROVE(check_mirrored, u_dut.check_valid_q == checked_q)

  `TT_PROVE_CONTENT(checked_data_mirrored, !checked_q || (u_dut.check_q == checked_data_q))

  `TT_PROVE(count_in_range, design_count <= COUNT_BITS'(RESP_DEPTH))

  `TT_PROVE(pointers_match_count, PTR_BITS'(design_count) == (write_ptr - read_ptr))

  `TT_PROVE(count_matches_reference,
            ref_count_q == (REF_BITS'(design_count) + pending + REF_BITS'(removal)))

  `TT_PROVE(room_promised, committed <= REF_BITS'(RESP_DEPTH))

  `TT_PROVE(tracked_inside, !tracked_q || (ahead_q < ref_count_q))

  `TT_PROVE_CONTENT(tracked_kind, !tracked_q || tracked_shape)

  `TT_PROVE_CONTENT(tracked_in_place,
                    !tracked_q || (removal && (ahead_q == '0)) || (design_entry == tracked_entry_q))

  `TT_PROVE_CONTENT(head_mirrors_ram,
                    !u_dut.head_valid_q || ((design_count != '0) && (u_dut.head_q == oldest_entry)))

  `TT_PROVE(head_loaded, (design_count == '0) || u_dut.head_valid_q || at[7] || at[8])

  // COVER
  `TT_REACH(marker_retired_behind_response,
            at[7] && tracked_at_head && tracked_marker_q && retired_q.valid && (depth_q != '0))

  `TT_REACH(response_issued_behind_two,
            removal_response && tracked_at_head && (depth_q >= REF_BITS'(2)))

endmodule
