// Per-bit rate monitors with hot and stuck flags over 65,536-crossing windows.

module tt_link_rate
  import tt_pkg::*;
#(
    localparam int unsigned EVENT_BITS = $clog2(CHANNEL_BITS + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // one running crossing
    input  logic                                  count_i,
    input  logic                                  window_start_i,
    input  logic                                  window_end_i,
    input  logic [ WORD_BITS-1:0]                 word_i,
    // active configuration
    input  logic [ RATE_BITS-1:0]                 hot_threshold_i,
    input  logic                                  auto_mask_en_i,
    input  logic                                  stuck0_mask_en_i,
    // flags of the last window
    output logic [ WORD_BITS-1:0]                 hot_o,
    output logic [ WORD_BITS-1:0]                 stuck1_o,
    output logic [ WORD_BITS-1:0]                 stuck0_o,
    // window-end report, valid for one cycle
    output logic                                  report_o,
    output logic [ WORD_BITS-1:0]                 auto_set_o,
    output logic [N_CHANNELS-1:0][EVENT_BITS-1:0] hot_events_o,
    output logic [N_CHANNELS-1:0][EVENT_BITS-1:0] stuck_events_o
);

  `include "tt_assert.svh"

  localparam logic [RATE_BITS-1:0] RATE_FULL = RATE_BITS'(1) << RATE_WINDOW_LOG2;

  function automatic logic [EVENT_BITS-1:0] ones(input logic [CHANNEL_BITS-1:0] bits);
    ones = '0;
    for (int unsigned b = 0; b < CHANNEL_BITS; b++) begin
      ones = ones + EVENT_BITS'(bits[b]);
    end
  endfunction

  // COUNTS
  logic [RATE_BITS-1:0] count_q    [WORD_BITS];
  logic                 evaluate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < WORD_BITS; b++) begin
        count_q[b] <= '0;
      end
      evaluate_q <= 1'b0;
    end else begin
      if (count_i) begin
        for (int unsigned b = 0; b < WORD_BITS; b++) begin
          if (window_start_i) begin
            count_q[b] <= RATE_BITS'(word_i[b]);
          end else begin
            count_q[b] <= count_q[b] + RATE_BITS'(word_i[b]);
          end
        end
      end
      evaluate_q <= count_i && window_end_i;
    end
  end

  // FLAGS
  logic [WORD_BITS-1:0] hot_d;
  logic [WORD_BITS-1:0] stuck1_d;
  logic [WORD_BITS-1:0] stuck0_d;
  logic [WORD_BITS-1:0] hot_q;
  logic [WORD_BITS-1:0] stuck1_q;
  logic [WORD_BITS-1:0] stuck0_q;
  logic [WORD_BITS-1:0] new_hot_q;
  logic [WORD_BITS-1:0] new_stuck_q;
  logic                 report_q;

  always_comb begin
    for (int unsigned b = 0; b < WORD_BITS; b++) begin
      hot_d[b]    = count_q[b] > hot_threshold_i;
      stuck1_d[b] = count_q[b] == RATE_FULL;
      stuck0_d[b] = count_q[b] == '0;
    end
  end

  // A flag counts an event only when it was clear in the previous window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hot_q       <= '0;
      stuck1_q    <= '0;
      stuck0_q    <= '0;
      new_hot_q   <= '0;
      new_stuck_q <= '0;
      report_q    <= 1'b0;
    end else begin
      if (evaluate_q) begin
        hot_q       <= hot_d;
        stuck1_q    <= stuck1_d;
        stuck0_q    <= stuck0_d;
        new_hot_q   <= hot_d & ~hot_q;
        new_stuck_q <= (stuck1_d & ~stuck1_q) | (stuck0_d & ~stuck0_q);
      end
      report_q <= evaluate_q;
    end
  end

  assign hot_o    = hot_q;
  assign stuck1_o = stuck1_q;
  assign stuck0_o = stuck0_q;

  // REPORT
  logic                                  report_valid_q;
  logic [ WORD_BITS-1:0]                 auto_set_q;
  logic [N_CHANNELS-1:0][EVENT_BITS-1:0] hot_events_q;
  logic [N_CHANNELS-1:0][EVENT_BITS-1:0] stuck_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      auto_set_q     <= '0;
      hot_events_q   <= '0;
      stuck_events_q <= '0;
    end else begin
      report_valid_q <= report_q;
      if (report_q) begin
        auto_set_q <= (hot_q & {WORD_BITS{auto_mask_en_i}}) |
                      (stuck0_q & {WORD_BITS{stuck0_mask_en_i}});
        for (int unsigned c = 0; c < N_CHANNELS; c++) begin
          hot_events_q[c]   <= ones(new_hot_q[c*CHANNEL_BITS+:CHANNEL_BITS]);
          stuck_events_q[c] <= ones(new_stuck_q[c*CHANNEL_BITS+:CHANNEL_BITS]);
        end
      end
    end
  end

  assign report_o       = report_valid_q;
  assign auto_set_o     = auto_set_q;
  assign hot_events_o   = hot_events_q;
  assign stuck_events_o = stuck_events_q;

  // ASSERTIONS
  for (genvar b = 0; b < WORD_BITS; b++) begin : g_count_check
    `TT_ASSERT(count_within_window, count_q[b] <= RATE_FULL)
  end
  `TT_ASSERT(stuck_flags_exclusive, (stuck1_q & stuck0_q) == '0)
  `TT_ASSERT(no_count_during_report, (evaluate_q || report_q || report_valid_q) |-> !count_i)
  `TT_COVER(window_with_hot_bit, report_valid_q && (hot_q != '0))

endmodule
