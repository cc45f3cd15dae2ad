// Largest tower, high-tower flags, 2x2 cluster sums, local maxima and cluster counts.

// Only the high-tower, seed and cluster thresholds of the configuration are used here, and
// the assertion macros use rst_ni in disable iff, which Verilator takes for a synchronous use.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module tt_calo_cluster
  import tt_calo_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                 [PHASE_BITS-1:0] phase_i,
    input  tt_calo_cfg_t                          cfg_i,
    input  tt_calo_columns_t                      columns_i,
    output tt_calo_cluster_res_t                  result_o
);
  // verilator lint_on UNUSEDSIGNAL

  `include "tt_assert.svh"

  localparam int unsigned N_ROWS = N_ETA - 1;  // rows of cluster sums
  localparam int unsigned PAIR_BITS = TOWER_BITS + 1;
  localparam int unsigned LAST_PHASE = PHASES - 1;
  localparam int unsigned N_PEAK_COLUMNS = 2;  // sums tested per cycle, columns c and c+8
  localparam int unsigned N_TESTS = N_PEAK_COLUMNS * N_ROWS;
  localparam int unsigned TALLY_BITS = 3;
  localparam logic [TALLY_BITS-1:0] TALLY_MAX = TALLY_BITS'(MULT_BITS);

  typedef logic [N_PHI-1:0][CLUSTER_BITS-1:0] sum_row_t;
  typedef logic [N_ROWS-1:0][PAIR_BITS-1:0] pair_column_t;
  typedef logic [TALLY_BITS-1:0] tally_t;

  // SATURATING COUNTS
  function automatic tally_t add_tally(tally_t a, tally_t b);
    logic [TALLY_BITS:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > {1'b0, TALLY_MAX}) ? TALLY_MAX : sum[TALLY_BITS-1:0];
  endfunction

  // Adder tree, so the depth grows with the logarithm of the number of tests.
  function automatic tally_t count_hits(logic [N_TESTS-1:0] tests);
    tally_t [N_TESTS-1:0] level;
    for (int unsigned b = 0; b < N_TESTS; b++) begin
      level[b] = tally_t'(tests[b]);
    end
    for (int unsigned width = N_TESTS; width > 1; width = (width + 1) >> 1) begin
      for (int unsigned b = 0; b < (width >> 1); b++) begin
        level[b] = add_tally(level[2*b], level[2*b+1]);
      end
      if (width[0]) begin
        level[width>>1] = level[width-1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [MULT_BITS-1:0] thermometer(tally_t tally);
    logic [MULT_BITS-1:0] bits;
    for (int unsigned j = 0; j < MULT_BITS; j++) begin
      bits[j] = (tally > tally_t'(j));
    end
    return bits;
  endfunction

  // Balanced tree of the largest lane value.
  function automatic logic [TOWER_BITS-1:0] largest_tower(
      logic [N_LANES-1:0][TOWER_BITS-1:0] lanes);
    logic [N_LANES-1:0][TOWER_BITS-1:0] level;
    level = lanes;
    for (int unsigned width = N_LANES; width > 1; width = (width + 1) >> 1) begin
      for (int unsigned b = 0; b < (width >> 1); b++) begin
        level[b] = (level[2*b] > level[2*b+1]) ? level[2*b] : level[2*b+1];
      end
      if (width[0]) begin
        level[width>>1] = level[width-1];
      end
    end
    return level[0];
  endfunction

  // LOCAL PHASE
  logic [    PHASES-1:0] at_phase;
  logic [PHASE_BITS-1:0] phase;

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

  // THRESHOLDS
  // The copy serves the crossing in stage S, which is the one leaving the column bus at phase 8.
  logic [N_THRESHOLDS-1:0][  TOWER_BITS-1:0] ht_q;
  logic [CLUSTER_BITS-1:0]                   seed_q;
  logic [N_THRESHOLDS-1:0][CLUSTER_BITS-1:0] ct_q;
  logic                                      take_cfg;

  assign take_cfg = at_phase[LAST_PHASE] && columns_i.marker.valid && columns_i.marker.swap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_q   <= '0;
      seed_q <= '0;
      ct_q   <= '0;
    end else if (take_cfg) begin
      ht_q   <= cfg_i.ht;
      seed_q <= cfg_i.cluster_seed;
      ct_q   <= cfg_i.ct;
    end
  end

  // STAGE S MARKER
  tt_calo_marker_t               s_marker_q;
  logic            [MAX_ETA-1:0] s_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_marker_q <= '0;
      s_status_q <= '0;
    end else if (at_phase[LAST_PHASE]) begin
      s_marker_q <= columns_i.marker;
      s_status_q <= columns_i.link_status;
    end
  end

  // COLUMN PAIRS
  // Lane 2r carries tower (r, p) and lane 2r+1 tower (r, p+8), so each column word gives the
  // vertical pair sums of two columns.
  pair_column_t low_pair;
  pair_column_t high_pair;
  pair_column_t prev_low_q;
  pair_column_t prev_high_q;
  pair_column_t first_low_q;
  pair_column_t first_high_q;

  always_comb begin
    for (int unsigned r = 0; r < N_ROWS; r++) begin
      low_pair[r] = PAIR_BITS'(columns_i.col_towers[2*r]) + PAIR_BITS'(columns_i.col_towers[2*r+2]);
      high_pair[r] = PAIR_BITS'(columns_i.col_towers[2*r+1]) +
                     PAIR_BITS'(columns_i.col_towers[2*r+3]);
    end
  end

  // Columns 0 and 8 are kept for the wrapping sums of columns 15 and 7.
  always_ff @(posedge clk_i) begin
    prev_low_q  <= low_pair;
    prev_high_q <= high_pair;
    if (at_phase[1]) begin
      first_low_q  <= low_pair;
      first_high_q <= high_pair;
    end
  end

  // CLUSTER SUMS
  // Sums of columns c and c+8 are written at phase c+2, and the wrapping sums of columns 7 and
  // 15 with them at phase 8.
  logic     [N_ROWS-1:0][CLUSTER_BITS-1:0] step_low;
  logic     [N_ROWS-1:0][CLUSTER_BITS-1:0] step_high;
  logic     [N_ROWS-1:0][CLUSTER_BITS-1:0] wrap_low;
  logic     [N_ROWS-1:0][CLUSTER_BITS-1:0] wrap_high;
  sum_row_t [N_ROWS-1:0]                   sum_q;

  always_comb begin
    for (int unsigned r = 0; r < N_ROWS; r++) begin
      step_low[r]  = CLUSTER_BITS'(prev_low_q[r]) + CLUSTER_BITS'(low_pair[r]);
      step_high[r] = CLUSTER_BITS'(prev_high_q[r]) + CLUSTER_BITS'(high_pair[r]);
      wrap_low[r]  = CLUSTER_BITS'(low_pair[r]) + CLUSTER_BITS'(first_high_q[r]);
      wrap_high[r] = CLUSTER_BITS'(high_pair[r]) + CLUSTER_BITS'(first_low_q[r]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c + 1 < N_COLUMNS; c++) begin
      if (at_phase[c+2]) begin
        for (int unsigned r = 0; r < N_ROWS; r++) begin
          sum_q[r][c]           <= step_low[r];
          sum_q[r][c+N_COLUMNS] <= step_high[r];
        end
      end
    end
    if (at_phase[LAST_PHASE]) begin
      for (int unsigned r = 0; r < N_ROWS; r++) begin
        sum_q[r][N_COLUMNS-1] <= wrap_low[r];
        sum_q[r][N_PHI-1]     <= wrap_high[r];
      end
    end
  end

  // LARGEST TOWER
  // The column maximum is registered, so the last column reaches the running value at phase 0
  // and the result is taken at phase 1, before the next crossing's first column at phase 2.
  logic [  TOWER_BITS-1:0] column_top_q;
  logic [  TOWER_BITS-1:0] top_q;
  logic [  TOWER_BITS-1:0] max_tower_q;
  logic [N_THRESHOLDS-1:0] ht_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_top_q <= '0;
      top_q        <= '0;
      max_tower_q  <= '0;
      ht_flags_q   <= '0;
    end else begin
      column_top_q <= largest_tower(columns_i.col_towers);
      if (at_phase[2]) begin
        top_q <= column_top_q;
      end else if (!at_phase[1] && (column_top_q > top_q)) begin
        top_q <= column_top_q;
      end
      if (at_phase[1]) begin
        max_tower_q <= s_marker_q.valid ? top_q : '0;
        for (int unsigned i = 0; i < N_THRESHOLDS; i++) begin
          ht_flags_q[i] <= s_marker_q.valid && (top_q >= ht_q[i]);
        end
      end
    end
  end

  // PEAK WINDOW
  // The sums are copied at phase 0 and rotated by one column per cycle, so columns p and p+8
  // sit in window columns 0 and 8 at phase p+1 and every test compares fixed positions.
  sum_row_t [N_ROWS-1:0] window_q;

  always_ff @(posedge clk_i) begin
    if (at_phase[0]) begin
      window_q <= sum_q;
    end else begin
      for (int unsigned r = 0; r < N_ROWS; r++) begin
        for (int unsigned c = 0; c < N_PHI; c++) begin
          window_q[r][c] <= window_q[r][(c+1)%N_PHI];
        end
      end
    end
  end

  // LOCAL MAXIMA
  // A sum must exceed its neighbours in row r+1 and column c+1 and only match those in row r-1
  // and column c-1. One vertical test decides both sums of a pair.
  logic [  N_THRESHOLDS-1:0][N_TESTS-1:0] hits;
  logic [N_PEAK_COLUMNS-1:0][ N_ROWS-1:0] peak;

  for (genvar h = 0; h < N_PEAK_COLUMNS; h++) begin : g_peak
    localparam int unsigned CENTRE = h * N_COLUMNS;
    localparam int unsigned LEFT = (CENTRE + N_PHI - 1) % N_PHI;
    localparam int unsigned RIGHT = (CENTRE + 1) % N_PHI;

    logic [N_ROWS-1:0] above_less;  // sum of row r+1 below sum of row r
    logic [N_ROWS-1:0] beats_row;
    logic [N_ROWS-1:0] beats_next;
    logic [N_ROWS-1:0] holds_prev;

    always_comb begin
      for (int unsigned r = 0; r < N_ROWS; r++) begin
        above_less[r] = 1'b1;
        beats_next[r] = 1'b1;
        holds_prev[r] = 1'b1;
      end
      for (int unsigned r = 0; r + 1 < N_ROWS; r++) begin
        above_less[r] = (window_q[r][CENTRE] > window_q[r+1][CENTRE]);
        beats_next[r] = (window_q[r][CENTRE] > window_q[r+1][LEFT]) &&
                        (window_q[r][CENTRE] > window_q[r+1][RIGHT]) && above_less[r];
      end
      for (int unsigned r = 1; r < N_ROWS; r++) begin
        holds_prev[r] = (window_q[r][CENTRE] >= window_q[r-1][LEFT]) &&
                        (window_q[r][CENTRE] >= window_q[r-1][RIGHT]) && !above_less[r-1];
      end
      for (int unsigned r = 0; r < N_ROWS; r++) begin
        beats_row[r] = (window_q[r][CENTRE] > window_q[r][RIGHT]) &&
                       (window_q[r][CENTRE] >= window_q[r][LEFT]);
        peak[h][r] = (window_q[r][CENTRE] >= seed_q) && beats_row[r] && beats_next[r] &&
                     holds_prev[r];
        for (int unsigned i = 0; i < N_THRESHOLDS; i++) begin
          hits[i][h*N_ROWS+r] = peak[h][r] && (window_q[r][CENTRE] >= ct_q[i]);
        end
      end
    end
  end

  // CLUSTER COUNTS
  // Tallies restart at phase 1 and take the last two columns at phase 8. The sum arrays have no
  // reset, so the tallies stay at zero until the window holds a crossing with a valid marker.
  tally_t [N_THRESHOLDS-1:0] tally_d;
  tally_t [N_THRESHOLDS-1:0] tally_q;

  always_comb begin
    for (int unsigned i = 0; i < N_THRESHOLDS; i++) begin
      tally_d[i] = add_tally(at_phase[1] ? '0 : tally_q[i], count_hits(hits[i]));
      if (!s_marker_q.valid) begin
        tally_d[i] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_q <= '0;
    end else if (!at_phase[0]) begin
      tally_q <= tally_d;
    end
  end

  // STAGE M RESULT
  tt_calo_cluster_res_t m_result_q;
  tt_calo_cluster_res_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_result_q <= '0;
      result_q   <= '0;
    end else if (at_phase[LAST_PHASE]) begin
      m_result_q.marker      <= s_marker_q;
      m_result_q.link_status <= s_status_q;
      m_result_q.ht_flags    <= ht_flags_q;
      m_result_q.max_tower   <= max_tower_q;
      for (int unsigned i = 0; i < N_THRESHOLDS; i++) begin
        m_result_q.cluster_mult[i] <= thermometer(tally_d[i]);
      end
      result_q <= m_result_q;
    end
  end

  assign result_o = result_q;

  // ASSERTIONS
  logic                  column_live;
  logic [PHASE_BITS-1:0] column_phase;
  logic                  tallies_in_range;
  logic                  thermometer_shape;
  logic                  stacked_peaks;

  assign column_live  = columns_i.marker.valid && columns_i.col_valid;
  assign column_phase = PHASE_BITS'(columns_i.col_index) + 1'b1;

  always_comb begin
    tallies_in_range  = 1'b1;
    thermometer_shape = 1'b1;
    stacked_peaks     = 1'b0;
    for (int unsigned i = 0; i < N_THRESHOLDS; i++) begin
      if (tally_q[i] > TALLY_MAX) begin
        tallies_in_range = 1'b0;
      end
      if ((result_q.cluster_mult[i] & (result_q.cluster_mult[i] + 1'b1)) != '0) begin
        thermometer_shape = 1'b0;
      end
    end
    for (int unsigned h = 0; h < N_PEAK_COLUMNS; h++) begin
      if ((peak[h] & (peak[h] >> 1)) != '0) begin
        stacked_peaks = 1'b1;
      end
    end
  end

  `TT_ASSERT(columns_in_phase, columns_i.marker.valid |-> (columns_i.col_valid == !at_phase[0]))
  `TT_ASSERT(column_index, column_live |-> (column_phase == phase))
  `TT_ASSERT(columns_known, column_live |-> !$isunknown(columns_i.col_towers))
  `TT_ASSERT(tally_saturates, tallies_in_range)
  `TT_ASSERT(no_stacked_peaks, !stacked_peaks)
  `TT_ASSERT(result_known, result_q.marker.valid |-> !$isunknown(result_q))
  `TT_ASSERT(mult_thermometer, thermometer_shape)
  // The phase copy can skip a step at the locking strobe, so the phase check starts once crossings
  // reach this stage.
  `TT_ASSERT(result_at_phase_0, columns_i.marker.valid && (result_q != $past(result_q)
                                ) |-> at_phase[0])
  `TT_COVER(peak_at_wrap, at_phase[LAST_PHASE] && (peak[0] != '0 || peak[1] != '0))
  `TT_COVER(count_saturated, at_phase[LAST_PHASE] && (tally_d[0] == TALLY_MAX))

endmodule
// verilator lint_on SYNCASYNCNET
