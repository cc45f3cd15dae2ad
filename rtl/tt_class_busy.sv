// Busy line filter with per-partition glitch counters.

module tt_class_busy
  import tt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic phase0_i,  // first cycle of a port crossing
    input logic swap_i,  // new hold applies from this cycle
    input logic [HOLD_BITS-1:0] hold_i,
    input logic run_i,  // crossing that just ended runs
    input logic snap_i,
    input logic [N_PARTITIONS-1:0] busy_i,
    output logic [N_PARTITIONS-1:0] filtered_o,
    output logic [N_PARTITIONS-1:0][FAULT_COUNT_BITS-1:0] glitch_count_o,
    output logic glitch_o
);

  `include "tt_assert.svh"

  localparam int unsigned ACC_BITS = 3;  // at most five glitches in nine samples
  localparam logic [HOLD_BITS-1:0] LOW_LIMIT = '1;

  // HOLD SETTING
  logic [HOLD_BITS-1:0] hold_q;
  logic [HOLD_BITS-1:0] hold_less_q;  // hold minus one
  logic                 hold_set_q;  // hold not zero
  logic [HOLD_BITS-1:0] next_hold_q;
  logic [HOLD_BITS-1:0] next_less_q;
  logic                 next_set_q;
  logic [HOLD_BITS-1:0] hold;
  logic [HOLD_BITS-1:0] hold_less;
  logic                 hold_set;

  // The shadow value is stable from the raise of a swap on, so it is registered a cycle ahead
  // to keep the decrement out of the compare path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_hold_q <= '0;
      next_less_q <= '0;
      next_set_q  <= 1'b0;
    end else begin
      next_hold_q <= hold_i;
      next_less_q <= hold_i - 1'b1;
      next_set_q  <= |hold_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= '0;
      hold_less_q <= '0;
      hold_set_q  <= 1'b0;
    end else if (swap_i) begin
      hold_q      <= next_hold_q;
      hold_less_q <= next_less_q;
      hold_set_q  <= next_set_q;
    end
  end

  assign hold      = swap_i ? next_hold_q : hold_q;
  assign hold_less = swap_i ? next_less_q : hold_less_q;
  assign hold_set  = swap_i ? next_set_q : hold_set_q;

  // LINE FILTERS
  // Every line leaves reset idle with a saturated count, so its first high sample is no glitch.
  // The filter depends on the count alone, so a raised hold makes a line that went low less
  // than the new hold ago busy again from the swap.
  logic [N_PARTITIONS-1:0][HOLD_BITS-1:0] low_count_q;  // consecutive low samples, saturating
  logic [N_PARTITIONS-1:0]                filtered_q;
  logic [N_PARTITIONS-1:0][ ACC_BITS-1:0] acc_q;  // glitches of the current port crossing
  logic [N_PARTITIONS-1:0]                glitch;

  for (genvar line = 0; line < N_PARTITIONS; line++) begin : g_line
    logic below_hold;
    logic below_less;

    assign below_hold   = low_count_q[line] < hold;
    assign below_less   = hold_set && (low_count_q[line] < hold_less);
    assign glitch[line] = busy_i[line] && (low_count_q[line] != '0) && below_hold;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_count_q[line] <= LOW_LIMIT;
        filtered_q[line]  <= 1'b0;
        acc_q[line]       <= '0;
      end else begin
        if (busy_i[line]) begin
          low_count_q[line] <= '0;
        end else if (low_count_q[line] != LOW_LIMIT) begin
          low_count_q[line] <= low_count_q[line] + 1'b1;
        end
        filtered_q[line] <= busy_i[line] || below_less;
        acc_q[line] <= (phase0_i ? '0 : acc_q[line]) + ACC_BITS'(glitch[line]);
      end
    end

    `TT_ASSERT(idle_after_hold, (!busy_i[line] && !below_less) |=> !filtered_q[line])
  end

  assign filtered_o = filtered_q;

  // GLITCH COUNTERS
  // Each crossing's glitches are added at the next phase 0, when its run and snapshot flags
  // arrive, and the snapshot takes the counters before that add.
  logic [N_PARTITIONS-1:0][FAULT_COUNT_BITS-1:0] count_q;
  logic [N_PARTITIONS-1:0][FAULT_COUNT_BITS-1:0] snap_q;
  logic                                          glitch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      snap_q   <= '0;
      glitch_q <= 1'b0;
    end else begin
      glitch_q <= 1'b0;
      if (phase0_i) begin
        if (snap_i) begin
          snap_q <= count_q;
        end
        if (run_i) begin
          for (int unsigned p = 0; p < N_PARTITIONS; p++) begin
            count_q[p] <= count_q[p] + FAULT_COUNT_BITS'(acc_q[p]);
          end
          glitch_q <= |acc_q;
        end
      end
    end
  end

  assign glitch_count_o = snap_q;
  assign glitch_o       = glitch_q;

  // ASSERTIONS
  for (genvar line = 0; line < N_PARTITIONS; line++) begin : g_check
    `TT_ASSERT(busy_at_once, busy_i[line] |=> filtered_q[line])
    `TT_ASSERT(no_glitch_when_passing, !hold_set |-> !glitch[line])
  end
  `TT_ASSERT(pass_through, !hold_set |=> (filtered_q == $past(busy_i)))
  `TT_ASSERT(glitch_pulse, glitch_q |=> !glitch_q)
  `TT_COVER(glitch_counted, glitch_q)

endmodule
