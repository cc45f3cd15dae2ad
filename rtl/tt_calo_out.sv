// Trigger words, output delay line, output frames and the output register page.

// Waiver: Verilator takes the rst_ni of the assertions' disable iff for a synchronous use.
// verilator lint_off SYNCASYNCNET
module tt_calo_out
  import tt_calo_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                 [PHASE_BITS-1:0]                     phase_i,
    // Only the valid, run and snap bits of the port marker are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  tt_calo_marker_t                                           marker_i,
    // Only OUT_DELAY is used here.
    input  tt_calo_cfg_t                                              cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  tt_calo_cluster_res_t                                      cluster_i,
    input  tt_calo_jet_res_t                                          jet_i,
    output tt_calo_trigger_t                                          trigger_o,
    output logic                 [     N_OUT-1:0]                     out_valid_o,
    output logic                 [     N_OUT-1:0][OUT_FRAME_BITS-1:0] out_frame_o,
    // Only the page offset of the address is decoded here.
    // verilator lint_off UNUSEDSIGNAL
    input  tt_calo_bus_req_t                                          bus_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output tt_calo_bus_rsp_t                                          bus_rsp_o,
    output tt_calo_fault_t                                            fault_o
);

  `include "tt_assert.svh"

  localparam int unsigned LINE_DEPTH = MAX_DELAY + 1;
  localparam int unsigned SLOT_BITS = $clog2(LINE_DEPTH);
  localparam int unsigned DROP_BITS = SLOT_BITS + 1;  // at most 32 crossings dropped at one send
  localparam logic [XNUM_BITS-1:0] DROP_LIMIT = 1 << DROP_BITS;
  localparam int unsigned OFFSET_BITS = 12;
  localparam logic [XNUM_BITS-1:0] NEWEST_AFTER_RESET = INIT_XINGS - 1;

  // TRIGGER WORDS
  localparam int unsigned WORD_TOWER = 0;
  localparam int unsigned WORD_CLUSTER = 1;
  localparam int unsigned WORD_JET_MASK_0 = 2;
  localparam int unsigned WORD_JET_MASK_1 = 3;
  localparam int unsigned WORD_JET_MULT = 4;
  localparam int unsigned WORD_TOTAL = 5;
  localparam int unsigned WORD_MAX_PATCH = 6;
  localparam int unsigned WORD_LINK_STATUS = 7;

  // REGISTER OFFSETS
  localparam logic [OFFSET_BITS-1:0] OFFSET_SENT = 12'h000;
  localparam logic [OFFSET_BITS-1:0] OFFSET_DROPPED = 12'h004;

  typedef struct packed {
    logic [XID_BITS-1:0]                 xid;
    logic [N_OUT-1:0][OUT_WORD_BITS-1:0] words;
  } line_word_t;

  // PHASE
  // Only some phases of the one-hot copy are used, and the binary copy only by the assertions.
  // verilator lint_off UNUSEDSIGNAL
  logic [    PHASES-1:0] at_phase;
  logic [PHASE_BITS-1:0] phase;
  // verilator lint_on UNUSEDSIGNAL

  tt_phase_copy #(
      .PHASES    (PHASES),
      .PHASE_BITS(PHASE_BITS)
  ) u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .at_phase_o(at_phase),
      .phase_o   (phase)
  );

  // STAGE O: PACKING
  tt_calo_trigger_t trigger_d;
  tt_calo_trigger_t trigger_q;

  always_comb begin
    trigger_d                                         = '0;
    trigger_d.marker                                  = cluster_i.marker;
    trigger_d.words[WORD_TOWER][2:0]                  = cluster_i.ht_flags;
    trigger_d.words[WORD_TOWER][4:3]                  = jet_i.et_flags;
    trigger_d.words[WORD_TOWER][15:8]                 = cluster_i.max_tower;
    trigger_d.words[WORD_CLUSTER][11:0]               = 12'(cluster_i.cluster_mult);
    trigger_d.words[WORD_JET_MASK_0][MAX_PATCHES-1:0] = jet_i.jp0_mask;
    trigger_d.words[WORD_JET_MASK_1][MAX_PATCHES-1:0] = jet_i.jp1_mask;
    trigger_d.words[WORD_JET_MULT][11:0]              = 12'(jet_i.jet_mult);
    trigger_d.words[WORD_TOTAL]                       = jet_i.total_et;
    trigger_d.words[WORD_MAX_PATCH]                   = {jet_i.max_patch_index, jet_i.max_patch};
    trigger_d.words[WORD_LINK_STATUS][MAX_ETA-1:0]    = cluster_i.link_status;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_q <= '0;
    end else if (at_phase[0]) begin
      trigger_q <= trigger_d;
    end
  end

  assign trigger_o = trigger_q;

  // DELAY
  // Taken when the crossing in stage O carries the swap, and first used for the send at the next
  // phase 0.
  logic [DELAY_BITS-1:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else if (at_phase[0] && cluster_i.marker.valid && cluster_i.marker.swap) begin
      delay_q <= cfg_i.out_delay;
    end
  end

  // DELAY LINE
  // Crossing k sits in slot k mod 32 from its stage O on, and a send is at most 31 crossings
  // later, so the slot still holds it. The write is in phase 1 and the read in phase 2, so a
  // crossing written in the port crossing before its send is read back with a delay of zero.
  logic                        line_ce;
  logic                        line_we;
  logic       [ SLOT_BITS-1:0] line_addr;
  line_word_t                  line_wdata;
  line_word_t                  line_rdata;
  logic       [LINE_DEPTH-1:0] line_run_q;  // slot written by a running crossing
  logic                        write_slot;
  logic                        read_slot;

  tt_ram_sp #(
      .DEPTH(LINE_DEPTH),
      .WIDTH($bits(line_word_t))
  ) u_line (
      .clk_i  (clk_i),
      .ce_i   (line_ce),
      .we_i   (line_we),
      .addr_i (line_addr),
      .wdata_i(line_wdata),
      .rdata_o(line_rdata)
  );

  // Due crossing
  logic                 due_valid_q;
  logic [XNUM_BITS-1:0] due_q;
  logic [XNUM_BITS-1:0] newest_q;
  logic [XNUM_BITS-1:0] ahead;
  logic                 send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_valid_q <= 1'b0;
      due_q       <= '0;
    end else if (at_phase[1]) begin
      due_valid_q <= trigger_q.marker.valid;
      due_q       <= trigger_q.marker.xnum - XNUM_BITS'(delay_q);
    end
  end

  // The due crossing is compared with the newest one as a signed distance, so the crossing
  // number may wrap. A due crossing from before the run finds its slot not running.
  assign ahead = due_q - newest_q;
  assign send = due_valid_q && line_run_q[due_q[SLOT_BITS-1:0]] && !ahead[XNUM_BITS-1] &&
                (ahead != '0);

  assign write_slot = at_phase[1] && trigger_q.marker.valid;
  assign read_slot = at_phase[2] && send;
  assign line_ce = write_slot || read_slot;
  assign line_we = write_slot;
  assign line_addr = write_slot ? trigger_q.marker.xnum[SLOT_BITS-1:0] : due_q[SLOT_BITS-1:0];
  assign line_wdata = '{xid: trigger_q.marker.xid, words: trigger_q.words};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_run_q <= '0;
    end else if (write_slot) begin
      line_run_q[trigger_q.marker.xnum[SLOT_BITS-1:0]] <= trigger_q.marker.run;
    end
  end

  // SEND DECISION
  // Taken in phase 2 of the port crossing before the send, and applied at its phase 0.
  logic                 send_q;
  logic [DROP_BITS-1:0] drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q   <= 1'b0;
      drop_q   <= '0;
      newest_q <= NEWEST_AFTER_RESET;
    end else if (at_phase[2]) begin
      send_q <= send;
      drop_q <= send ? DROP_BITS'(ahead - 1'b1) : '0;
      if (send) begin
        newest_q <= due_q;
      end
    end
  end

  // OUTPUT FRAMES
  logic [N_OUT-1:0][OUT_FRAME_BITS-1:0] frame;
  logic [N_OUT-1:0]                     out_valid_q;
  logic [N_OUT-1:0][OUT_FRAME_BITS-1:0] out_frame_q;

  for (genvar w = 0; w < N_OUT; w++) begin : g_frame
    logic [15:0] crc;

    tt_link_crc #(
        .DATA_BITS(OUT_WORD_BITS + XID_BITS),
        .POLY     (CRC_POLY),
        .INIT     (CRC_INIT)
    ) u_crc (
        .data_i({line_rdata.words[w], line_rdata.xid}),
        .crc_o (crc)
    );

    assign frame[w] = tt_calo_out_frame_t'{
            payload: line_rdata.words[w],
            xid: line_rdata.xid,
            crc: crc
        };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_frame_q <= '0;
    end else if (at_phase[8] && send_q) begin
      out_valid_q <= '1;
      out_frame_q <= frame;
    end else begin
      out_valid_q <= '0;
      out_frame_q <= '0;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_frame_o = out_frame_q;

  // COUNTERS
  // The send and the drops belong to the port crossing whose phase 0 carries the frames, so
  // they are counted at the end of that phase 0, after a snapshot of the same crossing.
  logic                  count_now;
  logic [COUNT_BITS-1:0] sent_q;
  logic [COUNT_BITS-1:0] dropped_q;
  logic [COUNT_BITS-1:0] sent_snap_q;
  logic [COUNT_BITS-1:0] dropped_snap_q;
  logic                  dropped_event_q;

  assign count_now = at_phase[0] && marker_i.valid && marker_i.run;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q          <= '0;
      dropped_q       <= '0;
      sent_snap_q     <= '0;
      dropped_snap_q  <= '0;
      dropped_event_q <= 1'b0;
    end else if (at_phase[0]) begin
      if (count_now) begin
        sent_q    <= sent_q + COUNT_BITS'(send_q);
        dropped_q <= dropped_q + COUNT_BITS'(drop_q);
      end
      if (marker_i.valid && marker_i.snap) begin
        sent_snap_q    <= sent_q;
        dropped_snap_q <= dropped_q;
      end
      dropped_event_q <= count_now && (drop_q != '0);
    end
  end

  // FAULTS
  tt_calo_fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else if (at_phase[8]) begin
      fault_q         <= '0;
      fault_q.dropped <= dropped_event_q;
    end
  end

  assign fault_o = fault_q;

  // REGISTER BUS
  // Every request is answered in the cycle after it is seen. The answer cycle ignores valid,
  // which the register block still holds.
  logic             [OFFSET_BITS-1:0] offset;
  logic                               error;
  logic             [           31:0] read_data;
  tt_calo_bus_rsp_t                   response_q;

  assign offset = bus_req_i.addr[OFFSET_BITS-1:0];

  always_comb begin
    error     = bus_req_i.write;
    read_data = '0;
    case (offset)
      OFFSET_SENT:    read_data = sent_snap_q;
      OFFSET_DROPPED: read_data = dropped_snap_q;
      default:        error = 1'b1;
    endcase
    if (error) begin
      read_data = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= '0;
    end else if (bus_req_i.valid && !response_q.ready) begin
      response_q.ready <= 1'b1;
      response_q.err   <= error;
      response_q.rdata <= read_data;
    end else begin
      response_q <= '0;
    end
  end

  assign bus_rsp_o = response_q;

  // ASSERTIONS
  `TT_ASSERT(answer_is_pulse, bus_rsp_o.ready |=> !bus_rsp_o.ready)
  `TT_ASSERT(answer_only_to_request, bus_rsp_o.ready |-> bus_req_i.valid)
  `TT_ASSERT(request_ends_after_answer, bus_rsp_o.ready |=> !bus_req_i.valid)
  `TT_ASSERT(request_on_own_page,
             bus_req_i.valid |-> (bus_req_i.addr[APB_ADDR_BITS-1-:4] == PAGE_OUT))
  `TT_ASSERT(frames_together, (out_valid_o == '0) || (out_valid_o == '1))
  `TT_ASSERT(frames_at_phase_0, (out_valid_o != '0) |-> (phase == '0))
  `TT_ASSERT(frame_zero_when_idle, (out_valid_o == '0) |-> (out_frame_o == '0))
  `TT_ASSERT(drops_fit, (at_phase[2] && send) |-> ((ahead - 1'b1) < DROP_LIMIT))
  `TT_ASSERT(sent_is_running, (at_phase[2] && send) |-> trigger_q.marker.run)
  // The phase copy can skip a step at the locking strobe, so the phase checks start at crossing 0.
  `TT_ASSERT(trigger_at_phase_1, marker_i.valid && (trigger_o != $past(trigger_o)) |-> at_phase[1])
  `TT_ASSERT(fault_at_phase_0, (fault_o != $past(fault_o)) |-> at_phase[0])
  `TT_COVER(crossings_dropped, drop_q != '0)
  `TT_COVER(running_crossing_held_back,
            at_phase[2] && due_valid_q && line_run_q[due_q[SLOT_BITS-1:0]] && !send)
  `TT_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `TT_ASSERT_KNOWN(answer_known, bus_rsp_o.ready)

endmodule
// verilator lint_on SYNCASYNCNET
