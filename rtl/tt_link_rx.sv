// Link receiver: CRC check, crossing-ID alignment, fault substitution and rate monitors.

module tt_link_rx
  import tt_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic         [PHASE_BITS-1:0]                 phase_i,
    input  tt_marker_t                                    marker_i,
    input  tt_cfg_link_t                                  cfg_i,
    input  logic         [N_CHANNELS-1:0]                 link_valid_i,
    input  logic         [N_CHANNELS-1:0][FRAME_BITS-1:0] link_frame_i,
    output tt_aligned_t                                   aligned_o,
    input  tt_bus_req_t                                   bus_req_i,
    output tt_bus_rsp_t                                   bus_rsp_o,
    output tt_fault_t                                     fault_o
);

  `include "tt_assert.svh"

  localparam int unsigned INDEX_BITS = (ALIGN_DEPTH > 1) ? $clog2(ALIGN_DEPTH) : 1;
  localparam int unsigned EVENT_BITS = $clog2(CHANNEL_BITS + 1);

  // PHASE PLAN
  // A frame reaches the slot check two cycles after it is presented. The slot read is placed in
  // phase 2, after the last frame of the previous crossing has been written and together with
  // the first frame of its own crossing.
  localparam logic [PHASE_BITS-1:0] READ_PHASE = PHASE_BITS'(2);
  localparam logic [PHASE_BITS-1:0] SUBST_PHASE = PHASE_BITS'(3);
  localparam logic [PHASE_BITS-1:0] SNAP_PHASE = PHASE_BITS'(3);
  localparam logic [PHASE_BITS-1:0] RATE_PHASE = PHASE_BITS'(4);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(PHASES - 1);

  // Bus answers are sampled in phases 0 to 3 and leave in phases 1 to 4, so an access completes
  // in the crossing whose state it saw as long as the register block adds at most four cycles.
  // Snapshot copies, flags and automatic masks change only from phase 4 on.
  localparam logic [PHASE_BITS-1:0] BUS_LAST_PHASE = PHASE_BITS'(3);

  // RATE WINDOWS
  localparam logic [RATE_WINDOW_LOG2-1:0] WINDOW_FIRST = RATE_WINDOW_LOG2'(INIT_XINGS);
  localparam logic [RATE_WINDOW_LOG2-1:0] WINDOW_LAST = RATE_WINDOW_LOG2'(INIT_XINGS - 1);

  // CONFIGURATION RESET VALUES
  localparam logic [XID_BITS-1:0] ALIGN_LATENCY_RESET = XID_BITS'(4);
  localparam logic [RATE_BITS-1:0] HOT_THRESHOLD_RESET = RATE_BITS'(1) << RATE_WINDOW_LOG2;

  // PHASE COPY
  logic [PHASE_BITS-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (phase_i == LAST_PHASE) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_i + PHASE_BITS'(1'b1);
    end
  end

  // ACTIVE CONFIGURATION
  // The swap crossing itself already runs on the new values.
  tt_cfg_link_t cfg_q;
  tt_cfg_link_t cfg_active;

  assign cfg_active = (marker_i.valid && marker_i.swap) ? cfg_i : cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q               <= '0;
      cfg_q.align_latency <= ALIGN_LATENCY_RESET;
      cfg_q.hot_threshold <= HOT_THRESHOLD_RESET;
    end else begin
      cfg_q <= cfg_active;
    end
  end

  // ARRIVAL CROSSING
  logic                arrival_valid_q;
  logic                arrival_run_q;
  logic [XID_BITS-1:0] arrival_xid_q;
  logic [XID_BITS-1:0] arrival_local_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_valid_q <= 1'b0;
      arrival_run_q   <= 1'b0;
      arrival_xid_q   <= '0;
      arrival_local_q <= '0;
    end else begin
      arrival_valid_q <= marker_i.valid;
      arrival_run_q   <= marker_i.valid && marker_i.run;
      arrival_xid_q   <= marker_i.xid;
      arrival_local_q <= marker_i.xid + cfg_active.align_latency;
    end
  end

  // SLOT RING
  // The slot read in crossing m steps by one every crossing. An ID jump only flushes the ring.
  localparam logic [INDEX_BITS-1:0] LAST_SLOT = INDEX_BITS'(ALIGN_DEPTH - 1);

  logic [INDEX_BITS-1:0] slot_q;
  logic [INDEX_BITS-1:0] arrival_slot_q;
  logic                  read;
  logic                  flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q         <= '0;
      arrival_slot_q <= '0;
    end else begin
      arrival_slot_q <= slot_q;
      if (marker_i.valid && phase_q == LAST_PHASE) begin
        slot_q <= (slot_q == LAST_SLOT) ? '0 : slot_q + INDEX_BITS'(1'b1);
      end
    end
  end

  assign read  = marker_i.valid && phase_q == READ_PHASE;
  assign flush = read && marker_i.xid_jump;

  // CHANNELS
  logic [N_CHANNELS-1:0]                   read_valid;
  logic [N_CHANNELS-1:0][CHANNEL_BITS-1:0] read_payload;
  logic [N_CHANNELS-1:0]                   crc_error;
  logic [N_CHANNELS-1:0]                   slip;

  for (genvar c = 0; c < N_CHANNELS; c++) begin : g_channel
    tt_link_channel u_channel (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .frame_valid_i  (link_valid_i[c]),
        .frame_i        (link_frame_i[c]),
        .arrival_valid_i(arrival_valid_q),
        .arrival_run_i  (arrival_run_q),
        .arrival_slot_i (arrival_slot_q),
        .arrival_xid_i  (arrival_xid_q),
        .arrival_local_i(arrival_local_q),
        .read_i         (read),
        .flush_i        (flush),
        .read_index_i   (slot_q),
        .read_xid_i     (marker_i.xid),
        .read_valid_o   (read_valid[c]),
        .read_payload_o (read_payload[c]),
        .crc_error_o    (crc_error[c]),
        .slip_o         (slip[c])
    );
  end

  // NO-FIRE SUBSTITUTION
  logic                  substitute;
  logic [ WORD_BITS-1:0] word_q;  // before masking
  logic [N_CHANNELS-1:0] chan_valid_q;
  logic [N_CHANNELS-1:0] missing_q;

  assign substitute = marker_i.valid && phase_q == SUBST_PHASE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q       <= '0;
      chan_valid_q <= '0;
      missing_q    <= '0;
    end else begin
      missing_q <= '0;
      if (substitute) begin
        for (int unsigned c = 0; c < N_CHANNELS; c++) begin
          word_q[c*CHANNEL_BITS+:CHANNEL_BITS] <= read_valid[c] ? read_payload[c] : cfg_active.nofire[c];
          chan_valid_q[c] <= read_valid[c];
          missing_q[c] <= !read_valid[c] && marker_i.run;
        end
      end
    end
  end

  // RATE MONITORS
  logic                                  rate_count;
  logic                                  window_start;
  logic                                  window_end;
  logic [ WORD_BITS-1:0]                 hot;
  logic [ WORD_BITS-1:0]                 stuck1;
  logic [ WORD_BITS-1:0]                 stuck0;
  logic                                  rate_report;
  logic [ WORD_BITS-1:0]                 auto_set;
  logic [N_CHANNELS-1:0][EVENT_BITS-1:0] hot_events;
  logic [N_CHANNELS-1:0][EVENT_BITS-1:0] stuck_events;

  assign rate_count   = marker_i.valid && marker_i.run && phase_q == RATE_PHASE;
  assign window_start = marker_i.xnum[RATE_WINDOW_LOG2-1:0] == WINDOW_FIRST;
  assign window_end   = marker_i.xnum[RATE_WINDOW_LOG2-1:0] == WINDOW_LAST;

  tt_link_rate u_rate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .count_i         (rate_count),
      .window_start_i  (window_start),
      .window_end_i    (window_end),
      .word_i          (word_q),
      .hot_threshold_i (cfg_active.hot_threshold),
      .auto_mask_en_i  (cfg_active.auto_mask_en),
      .stuck0_mask_en_i(cfg_active.stuck0_mask_en),
      .hot_o           (hot),
      .stuck1_o        (stuck1),
      .stuck0_o        (stuck0),
      .report_o        (rate_report),
      .auto_set_o      (auto_set),
      .hot_events_o    (hot_events),
      .stuck_events_o  (stuck_events)
  );

  // REGISTER PAGE
  logic                 answer_ok;
  logic                 snap;
  logic [WORD_BITS-1:0] sw_mask;
  logic [WORD_BITS-1:0] auto_mask;

  assign answer_ok = !marker_i.valid || phase_q <= BUS_LAST_PHASE;
  assign snap      = marker_i.valid && marker_i.snap && phase_q == SNAP_PHASE;

  tt_link_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .answer_ok_i     (answer_ok),
      .crossing_start_i(phase_q == '0),
      .snap_i          (snap),
      .crc_error_i     (crc_error),
      .slip_i          (slip),
      .missing_i       (missing_q),
      .rate_report_i   (rate_report),
      .hot_events_i    (hot_events),
      .stuck_events_i  (stuck_events),
      .auto_set_i      (auto_set),
      .hot_i           (hot),
      .stuck1_i        (stuck1),
      .stuck0_i        (stuck0),
      .sw_mask_o       (sw_mask),
      .auto_mask_o     (auto_mask),
      .bus_req_i       (bus_req_i),
      .bus_rsp_o       (bus_rsp_o)
  );

  // ALIGNED WORD
  // The mask for crossing m+1 is captured together with the word of crossing m, so a mask
  // written in crossing m first applies to crossing m+1.
  logic        [WORD_BITS-1:0] mask_q;
  tt_aligned_t                 aligned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q    <= '0;
      aligned_q <= '0;
    end else if (marker_i.valid && phase_q == LAST_PHASE) begin
      mask_q               <= sw_mask | auto_mask;
      aligned_q.marker     <= marker_i;
      aligned_q.word       <= word_q & ~mask_q;
      aligned_q.masked     <= mask_q;
      aligned_q.chan_valid <= chan_valid_q;
    end
  end

  assign aligned_o = aligned_q;

  // FAULTS
  logic hot_found;
  logic stuck_found;
  tt_fault_t fault_q;

  always_comb begin
    hot_found   = 1'b0;
    stuck_found = 1'b0;
    for (int unsigned c = 0; c < N_CHANNELS; c++) begin
      hot_found   = hot_found || hot_events[c] != '0;
      stuck_found = stuck_found || stuck_events[c] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q              <= '0;
      fault_q.link_crc     <= |crc_error;
      fault_q.link_slip    <= |slip;
      fault_q.link_missing <= |missing_q;
      fault_q.link_hot     <= rate_report && hot_found;
      fault_q.link_stuck   <= rate_report && stuck_found;
    end
  end

  assign fault_o = fault_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  tt_fault_t link_faults;

  always_comb begin
    link_faults              = '1;
    link_faults.link_crc     = 1'b0;
    link_faults.link_slip    = 1'b0;
    link_faults.link_missing = 1'b0;
    link_faults.link_hot     = 1'b0;
    link_faults.link_stuck   = 1'b0;
  end

  `TT_ASSERT(phase_copy_in_step, marker_i.valid |-> (phase_q == phase_i))
  `TT_ASSERT(aligned_only_at_phase0, !$stable(aligned_o) |-> (phase_i == '0))

  logic                 aligned_new;
  logic                 aligned_before_q;
  logic [XNUM_BITS-1:0] aligned_xnum;
  logic [XNUM_BITS-1:0] expected_xnum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_before_q <= 1'b0;
      expected_xnum_q  <= '0;
    end else if (phase_i == '0) begin
      aligned_before_q <= aligned_o.marker.valid;
      expected_xnum_q  <= aligned_o.marker.xnum + XNUM_BITS'(1'b1);
    end
  end

  assign aligned_new  = phase_i == '0 && aligned_o.marker.valid && aligned_before_q;
  assign aligned_xnum = aligned_o.marker.xnum;

  `TT_ASSERT(aligned_crossings_in_order, aligned_new |-> (aligned_xnum == expected_xnum_q))
  `TT_ASSERT(masked_bits_read_zero, (aligned_o.word & aligned_o.masked) == '0)
  `TT_ASSERT(only_link_faults, (fault_o & link_faults) == '0)

  // Frame events appear three cycles after the frame and missing frames one cycle after the
  // substitution, so the run bit three cycles back belongs to their crossing in both cases.
  logic counted;

  assign counted = |{crc_error, slip, missing_q};

  `TT_ASSERT(counts_only_when_running, counted |-> $past(marker_i.run, 3))
`endif

  `TT_ASSERT_KNOWN(aligned_known, aligned_o)
  `TT_ASSERT_KNOWN(fault_known, fault_o)
  `TT_COVER(flush_seen, flush)
  `TT_COVER(missing_seen, |missing_q)

endmodule
