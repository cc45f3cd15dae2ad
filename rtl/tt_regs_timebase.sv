// Crossing timebase, request scheduling and the stage-A marker.

module tt_regs_timebase
  import tt_pkg::*;
#(
    parameter int unsigned N_REQUESTS = 5
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        bc_strobe_i,
    // request registers
    input  logic       [N_REQUESTS-1:0] req_write_i,
    input  logic       [ XNUM_BITS-1:0] req_value_i,
    input  logic       [  XID_BITS-1:0] align_latency_i,
    input  logic       [  EVT_BITS-1:0] evt_reset_value_i,
    input  logic       [  XID_BITS-1:0] xid_load_value_i,
    output logic       [N_REQUESTS-1:0] req_pending_o,
    output logic       [N_REQUESTS-1:0] req_raise_o,
    output logic                        req_late_count_o,
    output logic                        swap_soon_o,
    output logic                        lumi_open_o,
    output logic                        lumi_recent_o,
    // timebase
    output logic                        locked_o,
    output logic       [PHASE_BITS-1:0] phase_o,
    output logic                        crossing_end_o,
    output logic                        run_next_o,
    output tt_marker_t                  marker_o,
    output logic       [  XID_BITS-1:0] local_xid_o,
    output logic       [  EVT_BITS-1:0] evt_addr_o,
    output logic                        timing_count_o
);

  `include "tt_assert.svh"

  // REQUEST INDICES
  localparam int unsigned REQ_SWAP = 0;
  localparam int unsigned REQ_SNAP = 1;
  localparam int unsigned REQ_LUMI = 2;
  localparam int unsigned REQ_PTR = 3;
  localparam int unsigned REQ_XID = 4;

  // SCHEDULE
  // Requests are written in phases 0 to 4 and evaluated one cycle later, so the
  // raise is decided in phase 6 and the next marker is prepared in phases 7 and 8.
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(PHASES - 1);
  localparam logic [PHASE_BITS-1:0] LAST_WRITE_PHASE = PHASE_BITS'(4);
  localparam logic [PHASE_BITS-1:0] RAISE_PHASE = PHASE_BITS'(6);
  localparam logic [PHASE_BITS-1:0] PREPARE_PHASE = PHASE_BITS'(7);
  localparam logic [XNUM_BITS-1:0] SOON_XINGS = 3;
  localparam int unsigned LUMI_GAP_BITS = 11;
  localparam logic [LUMI_GAP_BITS-1:0] LUMI_GAP_XINGS = 11'd1024;
  localparam logic [LUMI_GAP_BITS-1:0] LUMI_OPEN_GAP = 11'd1023;  // raise allowed next crossing
  localparam logic [LUMI_GAP_BITS-1:0] LUMI_RECENT_XINGS = 11'd4;

  // PHASE LOCK
  logic                  locked_q;
  logic [PHASE_BITS-1:0] phase_q;
  logic                  phase_last;
  logic                  crossing_end;

  assign phase_last   = (phase_q == LAST_PHASE);
  assign crossing_end = locked_q && phase_last;

  // The phase counter runs freely until the first strobe, which places phase 1
  // in the following cycle, so crossing 0 starts nine cycles after that strobe.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      phase_q  <= '0;
    end else if (!locked_q && bc_strobe_i) begin
      locked_q <= 1'b1;
      phase_q  <= PHASE_BITS'(1);
    end else begin
      phase_q <= phase_last ? '0 : phase_q + 1'b1;
    end
  end

  // TIMING FAULTS
  tt_marker_t marker_q;
  logic       timing_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_count_q <= 1'b0;
    end else begin
      timing_count_q <= locked_q && bc_strobe_i && (phase_q != '0) && marker_q.run;
    end
  end

  // REQUESTS
  logic [    XNUM_BITS-1:0]                xnum_next_q;  // number of the next crossing
  logic [    XNUM_BITS-1:0]                req_base_q;  // c+1 for a write in crossing c
  logic [    XNUM_BITS-1:0]                req_value_q;
  logic [   N_REQUESTS-1:0]                req_new_q;
  logic [   N_REQUESTS-1:0]                req_armed_q;
  logic [   N_REQUESTS-1:0]                req_raise_q;
  logic [   N_REQUESTS-1:0][XNUM_BITS-1:0] req_at_q;
  logic [    XNUM_BITS-1:0]                req_ahead;
  logic                                    req_late;
  logic [   N_REQUESTS-1:0]                req_due;
  logic [   N_REQUESTS-1:0]                req_hit;
  logic                                    raise_check;
  logic                                    req_late_count_q;
  logic                                    swap_soon_q;
  logic [    XNUM_BITS-1:0]                swap_ahead;
  logic [LUMI_GAP_BITS-1:0]                lumi_gap_q;  // crossings since the last lumi raise
  logic                                    lumi_open;
  logic                                    lumi_held_q;

  assign req_ahead   = req_value_q - req_base_q;
  assign req_late    = req_ahead[XNUM_BITS-1];
  assign raise_check = locked_q && (phase_q == RAISE_PHASE);
  // Crossings from the next one to the raise, counted like req_due and not from the write.
  assign swap_ahead  = req_at_q[REQ_SWAP] - xnum_next_q;

  always_comb begin
    for (int unsigned r = 0; r < N_REQUESTS; r++) begin
      req_due[r] = req_armed_q[r] && (req_at_q[r] == xnum_next_q);
    end
    req_hit = req_due;
    req_hit[REQ_LUMI] = (req_due[REQ_LUMI] || lumi_held_q) && lumi_open;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xnum_next_q <= '0;
    end else if (crossing_end) begin
      xnum_next_q <= xnum_next_q + 1'b1;
    end
  end

  // A write before crossing 0 counts as written in crossing 0, so the base starts at one and
  // then copies the next crossing number, which is one from crossing 0 on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_base_q <= 'd1;
    end else if (crossing_end) begin
      req_base_q <= xnum_next_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_value_q <= '0;
      req_new_q   <= '0;
    end else begin
      req_new_q <= req_write_i;
      if (|req_write_i) begin
        req_value_q <= req_value_i;
      end
    end
  end

  // Arm one cycle after the write, so the signed distance from the base crossing
  // comes from registers. A late request is moved to the base crossing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_armed_q <= '0;
      req_at_q    <= '0;
      req_raise_q <= '0;
    end else begin
      for (int unsigned r = 0; r < N_REQUESTS; r++) begin
        if (req_new_q[r]) begin
          req_armed_q[r] <= 1'b1;
          req_at_q[r]    <= req_late ? req_base_q : req_value_q;
        end else if (raise_check && req_hit[r]) begin
          req_armed_q[r] <= 1'b0;
        end
      end
      if (raise_check) begin
        req_raise_q <= req_hit;
      end else if (crossing_end) begin
        req_raise_q <= '0;
      end
    end
  end

  // LUMINOSITY RAISE LIMIT
  // A luminosity request that falls due within 1024 crossings of the previous raise is held.
  // Its crossing has passed when the limit ends, so the held flag raises it in place of the
  // compare with the next crossing number.
  assign lumi_open = (lumi_gap_q >= LUMI_OPEN_GAP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lumi_gap_q  <= LUMI_GAP_XINGS;
      lumi_held_q <= 1'b0;
    end else begin
      if (crossing_end && req_raise_q[REQ_LUMI]) begin
        lumi_gap_q <= '0;
      end else if (crossing_end && (lumi_gap_q != LUMI_GAP_XINGS)) begin
        lumi_gap_q <= lumi_gap_q + 1'b1;
      end
      if (req_new_q[REQ_LUMI] || (raise_check && req_hit[REQ_LUMI])) begin
        lumi_held_q <= 1'b0;
      end else if (raise_check && req_due[REQ_LUMI]) begin
        lumi_held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_late_count_q <= 1'b0;
      swap_soon_q      <= 1'b0;
    end else begin
      req_late_count_q <= (|req_new_q) && req_late && marker_q.run;
      swap_soon_q      <= req_armed_q[REQ_SWAP] && (swap_ahead < SOON_XINGS);
    end
  end

  // NEXT MARKER
  logic       [XID_BITS-1:0] local_xid_q;
  logic       [EVT_BITS-1:0] evt_q;
  logic       [XID_BITS-1:0] align_active_q;
  logic       [XID_BITS-1:0] local_xid_next_q;
  logic       [EVT_BITS-1:0] evt_next_q;
  logic       [XID_BITS-1:0] align_next_q;
  logic                      run_next_q;
  logic       [XID_BITS-1:0] aligned_next;
  logic                      xid_jump_next;
  tt_marker_t                marker_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_xid_next_q <= '0;
      evt_next_q       <= '0;
      align_next_q     <= '0;
      run_next_q       <= 1'b0;
    end else if (locked_q && (phase_q == PREPARE_PHASE)) begin
      local_xid_next_q <= req_raise_q[REQ_XID] ? xid_load_value_i : local_xid_q + 1'b1;
      evt_next_q       <= req_raise_q[REQ_PTR] ? evt_reset_value_i : evt_q + 1'b1;
      align_next_q     <= req_raise_q[REQ_SWAP] ? align_latency_i : align_active_q;
      run_next_q       <= marker_q.run || (xnum_next_q == INIT_XINGS);
    end
  end

  // Crossing 0 is flagged as a jump because it has no predecessor.
  assign aligned_next  = local_xid_next_q - align_next_q;
  assign xid_jump_next = !marker_q.valid || (aligned_next != marker_q.xid + 1'b1);

  always_comb begin
    marker_d           = '0;
    marker_d.valid     = 1'b1;
    marker_d.run       = run_next_q;
    marker_d.swap      = req_raise_q[REQ_SWAP];
    marker_d.snap      = req_raise_q[REQ_SNAP];
    marker_d.lumi_swap = req_raise_q[REQ_LUMI];
    marker_d.xid_jump  = xid_jump_next;
    marker_d.xnum      = xnum_next_q;
    marker_d.evt_addr  = evt_next_q;
    marker_d.xid       = aligned_next;
  end

  // Local ID and event address start one below zero, so crossing 0 gets 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_q       <= '0;
      local_xid_q    <= '1;
      evt_q          <= '1;
      align_active_q <= XID_BITS'(4);
    end else if (crossing_end) begin
      marker_q       <= marker_d;
      local_xid_q    <= local_xid_next_q;
      evt_q          <= evt_next_q;
      align_active_q <= align_next_q;
    end
  end

  // OUTPUTS
  // A raised request leaves the armed set in phase 7 and still reads pending up to the end of
  // the crossing before its raise.
  assign locked_o         = locked_q;
  assign phase_o          = phase_q;
  assign crossing_end_o   = crossing_end;
  assign marker_o         = marker_q;
  assign local_xid_o      = local_xid_q;
  assign evt_addr_o       = evt_q;
  assign timing_count_o   = timing_count_q;
  assign req_pending_o    = req_armed_q | req_raise_q;
  assign req_raise_o      = req_raise_q & {N_REQUESTS{phase_q == PREPARE_PHASE}};
  assign req_late_count_o = req_late_count_q;
  assign swap_soon_o      = swap_soon_q;
  assign lumi_open_o      = lumi_open;
  assign lumi_recent_o    = (lumi_gap_q < LUMI_RECENT_XINGS);
  assign run_next_o       = run_next_q;

  // ASSERTIONS
  `TT_ASSERT(phase_in_range, phase_q <= LAST_PHASE)
  `TT_ASSERT(request_write_window, (|req_write_i) |-> (phase_q <= LAST_WRITE_PHASE))
  `TT_ASSERT(request_write_one_hot, $onehot0(req_write_i))
  `TT_ASSERT(arm_before_raise, (|req_new_q) |-> !raise_check)
  `TT_ASSERT(request_base, req_base_q == (marker_q.valid ? marker_q.xnum + 1'b1 : 'd1))
  `TT_ASSERT(no_raise_at_crossing_0, (crossing_end && !marker_q.valid) |-> (req_raise_q == '0))
  `TT_ASSERT(marker_steps, (crossing_end && marker_q.valid) |=> (marker_q.xnum == $past
                           (marker_q.xnum) + 1'b1))
  `TT_ASSERT(marker_holds, (locked_q && !crossing_end) |=> $stable(marker_q))
  `TT_ASSERT(run_stays, marker_q.run |=> marker_q.run)
  `TT_ASSERT(run_next_leads, marker_q.run == $past(run_next_q))
  `TT_ASSERT(lumi_held_armed, lumi_held_q |-> req_armed_q[REQ_LUMI])
  `TT_ASSERT(lumi_raise_spaced, (crossing_end && req_raise_q[REQ_LUMI]) |-> lumi_open)
  `TT_ASSERT(lumi_gap_in_range, lumi_gap_q <= LUMI_GAP_XINGS)
  `TT_ASSERT_KNOWN(marker_known, marker_q)

  // COVER POINTS
  `TT_COVER(lumi_raise_held, raise_check && req_due[REQ_LUMI] && !lumi_open)

endmodule
