// Trigger decision, action table, deadtime, response FIFO and command slot.

module tt_cmd
  import tt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [PHASE_BITS-1:0] phase_i,
    // Only the timebase fields of the port marker are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  tt_marker_t                     marker_i,
    // verilator lint_on UNUSEDSIGNAL
    input  tt_cfg_cmd_t                    cfg_i,
    // The input matches and the interaction flag go to other units.
    // verilator lint_off UNUSEDSIGNAL
    input  tt_class_res_t                  class_res_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           pass_i,
    input  logic                           token_avail_i,
    input  logic                           hist_full_i,
    input  logic          [TOKEN_BITS-1:0] issue_token_i,
    output tt_decision_t                   decision_o,
    output tt_check_req_t                  resp_check_o,
    input  logic                           resp_check_ok_i,
    output logic                           resp_fifo_empty_o,
    output logic                           resp_fifo_room_o,
    input  tt_token_msg_t                  marker_push_i,
    output tt_token_msg_t                  release_o,
    // response stream
    input  logic                           s_axis_resp_tvalid_i,
    output logic                           s_axis_resp_tready_o,
    input  logic          [          63:0] s_axis_resp_tdata_i,
    // command slot
    output logic                           cmd_valid_o,
    output logic          [          63:0] cmd_word_o,
    input  tt_bus_req_t                    bus_req_i,
    output tt_bus_rsp_t                    bus_rsp_o,
    output tt_fault_t                      fault_o,
    output logic                           swap_busy_o,
    output logic                           init_done_o
);

  `include "tt_assert.svh"

  localparam int unsigned ROW_BITS = $clog2(ACTION_ROWS);
  localparam int unsigned COUNT_BITS = $clog2(RESP_DEPTH + 1);

  // Page 5 counters, in register order from 0x400
  localparam int unsigned CNT_INITIATES = 0;
  localparam int unsigned CNT_ABORTS = 1;
  localparam int unsigned CNT_ACCEPTS = 2;
  localparam int unsigned CNT_RESP_VALID = 3;
  localparam int unsigned CNT_RESP_BAD_CMD = 4;
  localparam int unsigned CNT_RESP_BAD_TOKEN = 5;
  localparam int unsigned CNT_VETO_TOKEN = 6;
  localparam int unsigned CNT_VETO_HISTORY = 7;
  localparam int unsigned CNT_VETO_GAP = 8;
  localparam int unsigned CNT_VETO_BUCKET0 = 9;
  localparam int unsigned CNT_VETO_BUCKET1 = 10;
  localparam int unsigned CNT_VETO_RUN = 11;
  localparam int unsigned CNT_VETO_RESPONSE = 12;
  localparam int unsigned CNT_BUSY_SUPPRESSED = 13;
  localparam int unsigned N_COUNTERS = 14;
  localparam logic [N_COUNTERS-1:0] PORT_COUNTERS = N_COUNTERS'(
      (1 << CNT_ABORTS) | (1 << CNT_ACCEPTS) | (1 << CNT_RESP_VALID) |
      (1 << CNT_RESP_BAD_CMD) | (1 << CNT_RESP_BAD_TOKEN));
  localparam int unsigned INDEX_BITS = $clog2(N_COUNTERS + 1);  // counters and occupancy

  // Page 5 offsets
  localparam logic [11:0] ACTION_END = 12'h208;
  localparam logic [11:0] COUNTER_BASE = 12'h400;
  localparam logic [11:0] OCCUPANCY_OFFSET = 12'h440;

  // LOCAL PHASE
  logic [    PHASES-1:0] at_phase;
  logic [PHASE_BITS-1:0] phase;  // checked only

  tt_phase_copy u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .at_phase_o(at_phase),
      .phase_o   (phase)
  );

  // C1 CROSSING
  logic c1_valid;
  logic c1_run;
  logic c1_swap;

  assign c1_valid = class_res_i.marker.valid;
  assign c1_run   = c1_valid && class_res_i.marker.run;
  assign c1_swap  = c1_valid && class_res_i.marker.swap;

  // ACTION TABLE
  tt_action_t                class_action;
  tt_action_t                minbias_action;
  logic                      table_req_q;
  logic                      table_write_q;
  logic       [ROW_BITS-1:0] table_row_q;
  tt_action_t                table_wdata_q;
  logic                      table_done;
  tt_action_t                table_rdata;
  logic                      table_busy;
  logic                      init_done;

  tt_cmd_action u_action (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .at_phase_i      (at_phase),
      .swap_raise_i    (marker_i.valid && marker_i.swap),
      .c1_swap_i       (c1_swap),
      .winner_i        (class_res_i.winner),
      .class_action_o  (class_action),
      .minbias_action_o(minbias_action),
      .sw_req_i        (table_req_q),
      .sw_write_i      (table_write_q),
      .sw_row_i        (table_row_q),
      .sw_wdata_i      (table_wdata_q),
      .sw_done_o       (table_done),
      .sw_rdata_o      (table_rdata),
      .swap_busy_o     (table_busy),
      .init_done_o     (init_done)
  );

  assign swap_busy_o = table_busy;
  assign init_done_o = init_done;

  // CANDIDATES (PHASE 5)
  logic [N_PARTITIONS-1:0] class_issued_mask;
  logic [N_PARTITIONS-1:0] minbias_issued_mask;
  logic                    class_try;
  logic                    class_candidate;
  logic                    minbias_try;
  logic                    minbias_candidate;
  logic                    candidate_q;
  logic                    candidate_class_q;
  logic [    DAQ_BITS-1:0] candidate_daq_q;
  logic [N_PARTITIONS-1:0] candidate_mask_q;
  logic                    suppressed;

  assign class_issued_mask = class_action.mask & ~class_res_i.busy;
  assign minbias_issued_mask = minbias_action.mask & ~class_res_i.busy;
  assign class_try           = c1_run && class_res_i.winner_valid && pass_i &&
                               (class_action.trig_cmd == CMD_INITIATE);
  assign class_candidate = class_try && (class_issued_mask != '0);
  assign minbias_try         = c1_run && !class_candidate && class_res_i.minbias &&
                               (minbias_action.trig_cmd == CMD_INITIATE);
  assign minbias_candidate = minbias_try && (minbias_issued_mask != '0);
  assign suppressed = (class_try || minbias_try) && !(class_candidate || minbias_candidate);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q       <= 1'b0;
      candidate_class_q <= 1'b0;
      candidate_daq_q   <= '0;
      candidate_mask_q  <= '0;
    end else if (at_phase[5]) begin
      candidate_q       <= class_candidate || minbias_candidate;
      candidate_class_q <= class_candidate;
      candidate_daq_q   <= class_candidate ? class_action.daq : minbias_action.daq;
      candidate_mask_q  <= class_candidate ? class_issued_mask : minbias_issued_mask;
    end
  end

  // TOKEN AND HISTORY CREDIT (PHASE 7)
  logic token_avail_q;
  logic hist_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_avail_q <= 1'b0;
      hist_full_q   <= 1'b1;
    end else if (at_phase[7]) begin
      token_avail_q <= token_avail_i;
      hist_full_q   <= hist_full_i;
    end
  end

  // DEADTIME
  logic                 resp_waits;
  logic                 initiate;
  logic                 gap_block;
  logic [N_BUCKETS-1:0] bucket_block;
  logic                 run_block;
  logic                 resp_block;

  tt_cmd_deadtime u_deadtime (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .at_phase_i    (at_phase),
      .c1_valid_i    (c1_valid),
      .c1_run_i      (c1_run),
      .c1_swap_i     (c1_swap),
      .cfg_i         (cfg_i),
      .resp_waits_i  (resp_waits),
      .initiate_i    (initiate),
      .gap_block_o   (gap_block),
      .bucket_block_o(bucket_block),
      .run_block_o   (run_block),
      .resp_block_o  (resp_block)
  );

  // DECISION (PHASE 8)
  logic                         veto_token;
  logic                         veto_history;
  logic                         veto_gap;
  logic         [N_BUCKETS-1:0] veto_bucket;
  logic                         veto_run;
  logic                         veto_response;
  logic                         veto_deadtime;
  tt_decision_t                 decision_q;

  assign veto_token    = candidate_q && !token_avail_q;
  assign veto_history  = candidate_q && hist_full_q;
  assign veto_gap      = candidate_q && gap_block;
  assign veto_bucket   = {N_BUCKETS{candidate_q}} & bucket_block;
  assign veto_run      = candidate_q && run_block;
  assign veto_response = candidate_q && resp_block;
  assign veto_deadtime = veto_gap || (|veto_bucket) || veto_run || veto_response;
  assign initiate      = candidate_q && c1_run && !veto_token && !veto_history && !veto_deadtime;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else if (at_phase[8]) begin
      decision_q.marker        <= class_res_i.marker;
      decision_q.initiate      <= initiate;
      decision_q.class_trigger <= initiate && candidate_class_q;
      decision_q.trigger_word  <= (initiate && candidate_class_q) ? class_res_i.winner : '0;
      decision_q.minbias       <= class_res_i.minbias;
      decision_q.daq           <= initiate ? candidate_daq_q : '0;
      decision_q.mask          <= initiate ? candidate_mask_q : '0;
      decision_q.chan_valid    <= class_res_i.chan_valid;
    end
  end

  assign decision_o = decision_q;

  // RESPONSES
  logic                      slot_resp_valid;
  tt_resp_t                  slot_resp;
  logic     [COUNT_BITS-1:0] occupancy;
  logic                      resp_valid;
  logic                      resp_bad_cmd;
  logic                      resp_bad_token;
  logic                      issue_abort;
  logic                      issue_accept;

  tt_cmd_resp u_resp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .at_phase_i          (at_phase),
      .run_i               (marker_i.valid && marker_i.run),
      .slot_initiate_i     (decision_q.initiate),
      .s_axis_resp_tvalid_i(s_axis_resp_tvalid_i),
      .s_axis_resp_tready_o(s_axis_resp_tready_o),
      .s_axis_resp_tdata_i (s_axis_resp_tdata_i),
      .resp_check_o        (resp_check_o),
      .resp_check_ok_i     (resp_check_ok_i),
      .resp_fifo_empty_o   (resp_fifo_empty_o),
      .resp_fifo_room_o    (resp_fifo_room_o),
      .marker_push_i       (marker_push_i),
      .release_o           (release_o),
      .slot_resp_valid_o   (slot_resp_valid),
      .slot_resp_o         (slot_resp),
      .resp_waits_o        (resp_waits),
      .occupancy_o         (occupancy),
      .resp_valid_o        (resp_valid),
      .resp_bad_cmd_o      (resp_bad_cmd),
      .resp_bad_token_o    (resp_bad_token),
      .issue_abort_o       (issue_abort),
      .issue_accept_o      (issue_accept)
  );

  // COMMAND SLOT
  // The word of slot q+1 is built at the end of crossing q and leaves at its phase 0. The
  // crossing ID is the slot's own for every kind.
  tt_cmd_word_t slot_word;
  tt_cmd_word_t cmd_word_q;
  logic         cmd_valid_q;
  logic         slot_counted;

  always_comb begin
    slot_word     = '0;
    slot_word.xid = decision_q.marker.xid;
    if (decision_q.initiate) begin
      slot_word.cmd   = CMD_INITIATE;
      slot_word.daq   = decision_q.daq;
      slot_word.mask  = decision_q.mask;
      slot_word.token = issue_token_i;
    end else if (slot_resp_valid) begin
      slot_word     = slot_resp;
      slot_word.xid = decision_q.marker.xid;
    end
  end

  // Slot q+1 is counted from q >= 3, so cmd_valid_o starts at crossing 4. The run bit holds it
  // through the wrap of the crossing number, which restarts xnum at 0 but not q.
  assign slot_counted = marker_i.valid && (marker_i.run || (marker_i.xnum[XNUM_BITS-1:2] != '0) ||
                                           (marker_i.xnum[1:0] == 2'd3));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_word_q  <= '0;
      cmd_valid_q <= 1'b0;
    end else if (at_phase[8]) begin
      cmd_word_q  <= slot_word;
      cmd_valid_q <= slot_counted;
    end else begin
      cmd_valid_q <= 1'b0;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_word_o  = cmd_word_q;

  // COUNTERS
  // Increments are registered one cycle ahead of the add. Counters of steps 2 and 4 are
  // copied at the start of port crossing s+3, and those of the decision at the C1 of s.
  logic [N_COUNTERS-1:0]                       count_event;
  logic [N_COUNTERS-1:0]                       count_inc_q;
  logic [N_COUNTERS-1:0][FAULT_COUNT_BITS-1:0] count_q;
  logic [N_COUNTERS-1:0][FAULT_COUNT_BITS-1:0] snap_q;
  logic                                        decide;
  logic                                        port_snapshot;
  logic                                        decision_snapshot;

  assign decide            = at_phase[8] && c1_valid;
  assign port_snapshot     = at_phase[0] && decision_q.marker.valid && decision_q.marker.snap;
  assign decision_snapshot = at_phase[2] && c1_valid && class_res_i.marker.snap;

  always_comb begin
    count_event                      = '0;
    count_event[CNT_INITIATES]       = decide && initiate;
    count_event[CNT_ABORTS]          = issue_abort;
    count_event[CNT_ACCEPTS]         = issue_accept;
    count_event[CNT_RESP_VALID]      = resp_valid;
    count_event[CNT_RESP_BAD_CMD]    = resp_bad_cmd;
    count_event[CNT_RESP_BAD_TOKEN]  = resp_bad_token;
    count_event[CNT_VETO_TOKEN]      = decide && veto_token;
    count_event[CNT_VETO_HISTORY]    = decide && veto_history;
    count_event[CNT_VETO_GAP]        = decide && veto_gap;
    count_event[CNT_VETO_BUCKET0]    = decide && veto_bucket[0];
    count_event[CNT_VETO_BUCKET1]    = decide && veto_bucket[1];
    count_event[CNT_VETO_RUN]        = decide && veto_run;
    count_event[CNT_VETO_RESPONSE]   = decide && veto_response;
    count_event[CNT_BUSY_SUPPRESSED] = at_phase[5] && suppressed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_inc_q <= '0;
      count_q     <= '0;
      snap_q      <= '0;
    end else begin
      count_inc_q <= count_event;
      for (int unsigned i = 0; i < N_COUNTERS; i++) begin
        count_q[i] <= count_q[i] + FAULT_COUNT_BITS'(count_inc_q[i]);
        if (PORT_COUNTERS[i] ? port_snapshot : decision_snapshot) begin
          snap_q[i] <= count_q[i];
        end
      end
    end
  end

  // FAULTS
  tt_fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q               <= '0;
      fault_q.resp_invalid  <= resp_bad_cmd || resp_bad_token;
      fault_q.veto_deadtime <= decide && veto_deadtime;
      fault_q.veto_token    <= decide && veto_token;
      fault_q.veto_history  <= decide && veto_history;
    end
  end

  assign fault_o = fault_q;

  // LIVE OCCUPANCY
  // The FIFO settles in phase 7. An answer leaves a cycle after its sample, so the copy is
  // taken one cycle before the crossing ends and holds to the same point of the next one.
  logic [COUNT_BITS-1:0] occupancy_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_copy_q <= '0;
    end else if (at_phase[7]) begin
      occupancy_copy_q <= occupancy;
    end
  end

  // REGISTER BUS
  // Table accesses wait for the bank copy. A command-word write commits the staged mask, and a
  // command-word read refreshes it.
  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_COUNTER,
    BUS_TABLE
  } bus_state_e;

  logic        [            11:0] offset;
  logic                           hit_action;
  logic                           hit_counter;
  logic                           hit_occupancy;
  logic                           bus_start;
  logic        [  INDEX_BITS-1:0] counter_index;
  logic        [  INDEX_BITS-1:0] read_index_q;
  bus_state_e                     bus_state_q;
  logic        [N_PARTITIONS-1:0] mask_stage_q;
  tt_bus_rsp_t                    bus_rsp_q;
  logic        [            31:0] counter_value;

  assign offset = bus_req_i.addr[11:0];
  assign counter_index = offset[INDEX_BITS+1:2];
  assign hit_action = (offset[1:0] == 2'b00) && (offset < ACTION_END);
  assign hit_counter   = (offset[1:0] == 2'b00) && (offset[11:6] == COUNTER_BASE[11:6]) &&
                         (32'(counter_index) < N_COUNTERS);
  assign hit_occupancy = (offset == OCCUPANCY_OFFSET);
  assign bus_start     = (bus_state_q == BUS_IDLE) && bus_req_i.valid && !bus_rsp_q.ready &&
                         init_done && (!hit_action || !table_busy);

  assign counter_value = (32'(read_index_q) < N_COUNTERS) ? snap_q[read_index_q] :
                         32'(occupancy_copy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state_q   <= BUS_IDLE;
      bus_rsp_q     <= '0;
      read_index_q  <= '0;
      mask_stage_q  <= '0;
      table_req_q   <= 1'b0;
      table_write_q <= 1'b0;
      table_row_q   <= '0;
      table_wdata_q <= '0;
    end else begin
      bus_rsp_q.ready <= 1'b0;
      case (bus_state_q)
        BUS_IDLE: begin
          if (bus_start) begin
            bus_rsp_q <= '{ready: 1'b1, err: 1'b0, rdata: '0};
            if (hit_action && offset[2]) begin
              if (bus_req_i.write) begin
                mask_stage_q <= bus_req_i.wdata;
              end else begin
                bus_rsp_q.rdata <= mask_stage_q;
              end
            end else if (hit_action) begin
              if (bus_req_i.write && !(tt_cmd_e'(bus_req_i.wdata[CMD_BITS-1:0]) inside
                                       {CMD_IGNORE, CMD_INITIATE})) begin
                bus_rsp_q.err <= 1'b1;
              end else begin
                bus_rsp_q.ready        <= 1'b0;
                bus_state_q            <= BUS_TABLE;
                table_req_q            <= 1'b1;
                table_write_q          <= bus_req_i.write;
                table_row_q            <= ROW_BITS'(offset[11:3]);
                table_wdata_q.trig_cmd <= tt_cmd_e'(bus_req_i.wdata[CMD_BITS-1:0]);
                table_wdata_q.daq      <= bus_req_i.wdata[CMD_BITS+:DAQ_BITS];
                table_wdata_q.mask     <= mask_stage_q;
              end
            end else if ((hit_counter || hit_occupancy) && !bus_req_i.write) begin
              bus_rsp_q.ready <= 1'b0;
              bus_state_q     <= BUS_COUNTER;
              read_index_q    <= hit_occupancy ? INDEX_BITS'(N_COUNTERS) : counter_index;
            end else begin
              bus_rsp_q.err <= 1'b1;
            end
          end
        end
        BUS_COUNTER: begin
          bus_rsp_q   <= '{ready: 1'b1, err: 1'b0, rdata: counter_value};
          bus_state_q <= BUS_IDLE;
        end
        BUS_TABLE: begin
          if (table_done) begin
            table_req_q <= 1'b0;
            bus_rsp_q   <= '{ready: 1'b1, err: 1'b0, rdata: '0};
            bus_state_q <= BUS_IDLE;
            if (!table_write_q) begin
              bus_rsp_q.rdata <= 32'({table_rdata.daq, table_rdata.trig_cmd});
              mask_stage_q    <= table_rdata.mask;
            end
          end
        end
        default: begin
          bus_state_q <= BUS_IDLE;
        end
      endcase
    end
  end

  assign bus_rsp_o = bus_rsp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Decision of the slot on cmd_word_o
  logic                 sent_valid_q;
  logic                 sent_initiate_q;
  logic [XNUM_BITS-1:0] sent_slot_q;
  logic                 sent_initiate;
  logic                 sent_response;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q    <= 1'b0;
      sent_initiate_q <= 1'b0;
      sent_slot_q     <= '0;
    end else if (at_phase[8]) begin
      sent_valid_q    <= decision_q.marker.valid;
      sent_initiate_q <= decision_q.initiate;
      sent_slot_q     <= decision_q.marker.xnum + 32'd4;
    end
  end

  assign sent_initiate = cmd_valid_o && (cmd_word_q.cmd == CMD_INITIATE);
  assign sent_response = cmd_valid_o && cmd_word_q.cmd[1];

  // A valid response and a marked return of one token in one crossing
  logic response_meets_return;

  assign response_meets_return = marker_push_i.valid && resp_check_o.valid && resp_check_ok_i &&
      (marker_push_i.token == resp_check_o.token);
`endif

  `TT_ASSERT(phase_copy_in_step,
             marker_i.valid |-> (at_phase == ({{(PHASES - 1) {1'b0}}, 1'b1} << phase_i)))
  `TT_ASSERT(phase_binary_in_step, marker_i.valid |-> (phase == phase_i))
  `TT_ASSERT(cmd_only_phase0, cmd_valid_o |-> at_phase[0])
  `TT_ASSERT(one_command_per_crossing, cmd_valid_o |=> !cmd_valid_o)
  `TT_ASSERT(command_every_crossing,
             (at_phase[0] && marker_i.valid && (marker_i.run || (marker_i.xnum >= 4)))
             |-> cmd_valid_o)
  `TT_ASSERT(slot_latency, (cmd_valid_o && sent_valid_q) |-> (marker_i.xnum == sent_slot_q))
  `TT_ASSERT(response_from_fifo, sent_response |-> (slot_resp_valid && !sent_initiate_q))
  `TT_ASSERT(initiate_has_token, sent_initiate |-> (cmd_word_q.token != '0))
  `TT_ASSERT(initiate_has_mask, sent_initiate |-> (cmd_word_q.mask != '0))
  `TT_ASSERT(class_res_held, (at_phase[8] && c1_valid) |-> $stable(class_res_i.marker.xnum))
  `TT_ASSERT(bus_ready_single, bus_rsp_o.ready |=> !bus_rsp_o.ready)
  `TT_ASSERT(running_after_init, marker_i.run |-> init_done)
  `TT_ASSERT_KNOWN(cmd_valid_known, cmd_valid_o)
  `TT_ASSERT_KNOWN(cmd_word_known, cmd_word_o)
  `TT_ASSERT_KNOWN(decision_known, decision_o)
  `TT_COVER(response_slot, cmd_valid_o && (cmd_word_q.cmd == CMD_ABORT))
  `TT_COVER(all_vetoes, decide && veto_token && veto_history && veto_deadtime)
  `TT_COVER(response_and_return, response_meets_return)
  `TT_COVER(swap_on_trigger, decide && initiate && class_res_i.marker.swap)
  `TT_COVER(snapshot_on_trigger, decide && initiate && class_res_i.marker.snap)
  `TT_COVER(lumi_swap_on_trigger, decide && initiate && class_res_i.marker.lumi_swap)
  `TT_COVER(free_list_empty, decide && veto_token)
  `TT_COVER(history_credit_used, decide && veto_history)
  `TT_COVER(access_waits_copy, (bus_state_q == BUS_IDLE) && bus_req_i.valid && !bus_rsp_q.ready &&
                               init_done && hit_action && table_busy)

endmodule
