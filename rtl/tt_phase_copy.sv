// Local copy of the crossing phase, one-hot and binary, one register stage from the timebase.

module tt_phase_copy #(
    parameter int unsigned PHASES = 9,
    parameter int unsigned PHASE_BITS = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [PHASE_BITS-1:0] phase_i,
    output logic [    PHASES-1:0] at_phase_o,
    output logic [PHASE_BITS-1:0] phase_o
);

  `include "tt_assert.svh"

  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(PHASES - 1);

  // NEXT PHASE
  // Both copies step with the timebase, so at_phase_o[p] is high and phase_o is p while phase_i
  // is p. Each unit keeps its own copy to keep the phase nets short.
  logic [    PHASES-1:0] at_phase_q;
  logic [PHASE_BITS-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_phase_q <= '0;
      phase_q    <= '0;
    end else begin
      for (int unsigned p = 0; p < PHASES; p++) begin
        at_phase_q[p] <= (phase_i == PHASE_BITS'((p + PHASES - 1) % PHASES));
      end
      phase_q <= (phase_i == LAST_PHASE) ? '0 : phase_i + 1'b1;
    end
  end

  assign at_phase_o = at_phase_q;
  assign phase_o    = phase_q;

  // ASSERTIONS
  `TT_ASSERT(phase_in_range, phase_i <= LAST_PHASE)
  `TT_ASSERT(copies_agree, $onehot0(at_phase_q) && (at_phase_q[phase_q] || (at_phase_q == '0)))

endmodule
