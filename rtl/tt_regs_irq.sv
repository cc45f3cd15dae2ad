// Sticky fault bits, interrupt, and the timing and late-request counters of page 0.

module tt_regs_irq
  import tt_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic      [      PHASE_BITS-1:0] phase_i,
    input  logic                             crossing_valid_i,  // crossing 0 or later
    input  logic                             crossing_end_i,
    input  logic                             snapshot_i,        // phase 0 of a snapshot crossing
    input  tt_fault_t                        fault_i,
    input  logic                             timing_count_i,
    input  logic                             late_count_i,
    input  logic      [        N_FAULTS-1:0] irq_clear_i,
    input  logic      [        N_FAULTS-1:0] irq_enable_i,
    output logic      [        N_FAULTS-1:0] irq_status_o,
    output logic      [FAULT_COUNT_BITS-1:0] timing_faults_o,
    output logic      [FAULT_COUNT_BITS-1:0] late_requests_o,
    output logic                             irq_o
);

  `include "tt_assert.svh"

  // FAULTS AND INTERRUPT
  // Every source reports an event with a fixed latency, so the phase in which its pulse
  // reaches fault_q tells the port crossing that handled the event: the current one
  // (OWN_PHASES) or the one before (LATE_PHASES). The events of crossing q are collected
  // over q and q+1 and set together at the end of q+1, so they read from phase 0 of q+2.
  // Bit 8 is phase 8, bit 0 is phase 0.
  localparam logic [N_FAULTS-1:0][PHASES-1:0] OWN_PHASES = {
    9'b000000000,  // history veto
    9'b000000000,  // token veto
    9'b000000000,  // deadtime veto
    9'b000000000,  // stale token
    9'b001000000,  // invalid response
    9'b010100000,  // duplicate return
    9'b010100000,  // unknown return
    9'b000000000,  // busy glitch
    9'b000000000,  // stuck bit
    9'b000000000,  // hot bit
    9'b001000000,  // missing frame
    9'b111100000,  // slip
    9'b111100000,  // CRC error
    9'b011111000,  // late request
    9'b111111000  // timing
  };
  localparam logic [N_FAULTS-1:0][PHASES-1:0] LATE_PHASES = {
    9'b000000010,  // history veto
    9'b000000010,  // token veto
    9'b000000010,  // deadtime veto
    9'b000000010,  // stale token
    9'b000000000,  // invalid response
    9'b000000000,  // duplicate return
    9'b000000000,  // unknown return
    9'b000000100,  // busy glitch
    9'b000000001,  // stuck bit
    9'b000000001,  // hot bit
    9'b000000000,  // missing frame
    9'b000011111,  // slip
    9'b000011111,  // CRC error
    9'b000000000,  // late request
    9'b000000011  // timing
  };

  logic      [    PHASES-1:0] at_phase;
  logic      [PHASE_BITS-1:0] phase_copy;  // checked only
  logic      [  N_FAULTS-1:0] fault_q;
  tt_fault_t                  own_fault;
  logic      [  N_FAULTS-1:0] fault_own;
  logic      [  N_FAULTS-1:0] fault_late;
  logic      [  N_FAULTS-1:0] fault_pending_q;  // events of this crossing
  logic      [  N_FAULTS-1:0] fault_last_q;  // events of the crossing before
  logic      [  N_FAULTS-1:0] fault_commit;
  logic      [  N_FAULTS-1:0] fault_fresh_q;  // set at the last crossing end
  logic      [  N_FAULTS-1:0] irq_status_q;
  logic      [  N_FAULTS-1:0] irq_keep;
  logic                       irq_q;

  tt_phase_copy u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .at_phase_o(at_phase),
      .phase_o   (phase_copy)
  );

  always_comb begin
    own_fault              = '0;
    own_fault.timing       = timing_count_i;
    own_fault.late_request = late_count_i;
  end

  always_comb begin
    for (int unsigned b = 0; b < N_FAULTS; b++) begin
      fault_own[b]  = fault_q[b] && ((OWN_PHASES[b] & at_phase) != '0);
      fault_late[b] = fault_q[b] && ((LATE_PHASES[b] & at_phase) != '0);
    end
  end

  assign fault_commit = fault_last_q | fault_late;

  // A clear written in phase 0 spares the bits set in that cycle.
  assign irq_keep = at_phase[0] ? fault_fresh_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q         <= '0;
      fault_pending_q <= '0;
      fault_last_q    <= '0;
      fault_fresh_q   <= '0;
      irq_status_q    <= '0;
      irq_q           <= 1'b0;
    end else begin
      fault_q <= fault_i | own_fault;
      if (crossing_end_i) begin
        fault_pending_q <= '0;
        fault_last_q    <= fault_pending_q | fault_own;
        fault_fresh_q   <= fault_commit;
        irq_status_q    <= (irq_status_q & ~irq_clear_i) | fault_commit;
      end else begin
        fault_pending_q <= fault_pending_q | fault_own;
        fault_last_q    <= fault_commit;
        irq_status_q    <= irq_status_q & ~(irq_clear_i & ~irq_keep);
      end
      irq_q <= |(irq_status_q & irq_enable_i);
    end
  end

  assign irq_status_o = irq_status_q;
  assign irq_o        = irq_q;

  // FAULT COUNTERS
  // Timing faults and late requests are copied at phase 0 of crossing s, so the snapshot holds
  // the strobes and writes of the crossings before s. A late write completes by phase 4 and
  // counts two cycles later, inside its own crossing.
  logic [FAULT_COUNT_BITS-1:0] timing_faults_q;
  logic [FAULT_COUNT_BITS-1:0] timing_faults_d;
  logic [FAULT_COUNT_BITS-1:0] timing_snap_q;
  logic [FAULT_COUNT_BITS-1:0] late_requests_q;
  logic [FAULT_COUNT_BITS-1:0] late_snap_q;

  assign timing_faults_d = timing_faults_q + FAULT_COUNT_BITS'(timing_count_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_faults_q <= '0;
      timing_snap_q   <= '0;
      late_requests_q <= '0;
      late_snap_q     <= '0;
    end else begin
      timing_faults_q <= timing_faults_d;
      if (late_count_i) begin
        late_requests_q <= late_requests_q + 1'b1;
      end
      if (snapshot_i) begin
        timing_snap_q <= timing_faults_d;
        late_snap_q   <= late_requests_q;
      end
    end
  end

  assign timing_faults_o = timing_snap_q;
  assign late_requests_o = late_snap_q;

  // ASSERTIONS
  `TT_ASSERT(fault_in_known_phase, (fault_q & ~(fault_own | fault_late)) == '0)
  `TT_ASSERT(phase_copy_in_step, crossing_valid_i |-> (phase_copy == phase_i))
  `TT_ASSERT(set_at_crossing_end, ((irq_status_q & ~$past(irq_status_q)) != '0) |-> $past
                                  (crossing_end_i))
  `TT_ASSERT_KNOWN(irq_known, irq_o)
  `TT_COVER(clear_spares_new_bit, (irq_clear_i & irq_keep) != '0)

endmodule
