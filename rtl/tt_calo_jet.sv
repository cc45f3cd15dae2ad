// Jet patches, jet thresholds and total Et from the 4x4 block sums of each crossing.

// Waiver: Verilator takes the rst_ni of the assertions' disable iff for a synchronous use.
// verilator lint_off SYNCASYNCNET
module tt_calo_jet
  import tt_calo_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic             [PHASE_BITS-1:0] phase_i,
    // Only the jet and total-Et thresholds are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  tt_calo_cfg_t                      cfg_i,
    // Only the valid and swap bits of the marker are used here.
    input  tt_calo_columns_t                  columns_i,
    // verilator lint_on UNUSEDSIGNAL
    output tt_calo_jet_res_t                  result_o
);

  `include "tt_assert.svh"

  localparam int unsigned HALVES = 2;  // columns p and p+8 of one column word
  localparam int unsigned STRIP_BITS = TOWER_BITS + 2;  // four towers of one column
  localparam int unsigned PAIR_BITS = BLOCK_BITS + 1;
  localparam int unsigned ROW_SUM_BITS = BLOCK_BITS + 2;
  localparam int unsigned HIT_COUNT_BITS = $clog2(MAX_PATCHES + 1);
  localparam int unsigned TREE_LEVELS = PATCH_INDEX_BITS;
  localparam int unsigned TREE_LEAVES = 1 << TREE_LEVELS;
  localparam logic [MAX_PATCHES-1:0] PATCHES_PRESENT =
      {MAX_PATCHES{1'b1}} >> (MAX_PATCHES - N_PATCHES);

  typedef struct packed {
    logic [PATCH_BITS-1:0]       patch_et;
    logic [PATCH_INDEX_BITS-1:0] index;
  } candidate_t;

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

  // STAGE L: COLUMN STRIPS
  // Each column word gives one strip of four rows per block row and half.
  logic                                                     strip_valid_q;
  logic [COLUMN_INDEX_BITS-1:0]                             strip_index_q;
  logic [     N_BLOCK_ROWS-1:0][HALVES-1:0][STRIP_BITS-1:0] strip_d;
  logic [     N_BLOCK_ROWS-1:0][HALVES-1:0][STRIP_BITS-1:0] strip_q;

  always_comb begin
    for (int unsigned i = 0; i < N_BLOCK_ROWS; i++) begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        strip_d[i][h] = '0;
        for (int unsigned r = 4 * i; r < 4 * i + 4; r++) begin
          strip_d[i][h] = strip_d[i][h] + STRIP_BITS'(columns_i.col_towers[2*r+h]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strip_valid_q <= 1'b0;
      strip_index_q <= '0;
      strip_q       <= '0;
    end else begin
      strip_valid_q <= columns_i.col_valid;
      strip_index_q <= columns_i.col_index;
      if (columns_i.col_valid) begin
        strip_q <= strip_d;
      end
    end
  end

  // BLOCK ACCUMULATORS
  // Column p feeds block column p/4 and column p+8 feeds block column 2+p/4. The first column of
  // a block column starts its sum again, so no clear cycle is needed.
  logic [N_BLOCK_ROWS-1:0][N_BLOCK_COLUMNS-1:0][BLOCK_BITS-1:0] block_acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_acc_q <= '0;
    end else if (strip_valid_q) begin
      for (int unsigned i = 0; i < N_BLOCK_ROWS; i++) begin
        for (int unsigned j = 0; j < N_BLOCK_COLUMNS; j++) begin
          if (strip_index_q[2] == 1'(j % 2)) begin
            block_acc_q[i][j] <= ((strip_index_q[1:0] == 2'd0) ? '0 : block_acc_q[i][j]) +
                                 BLOCK_BITS'(strip_q[i][j/2]);
          end
        end
      end
    end
  end

  // STAGE S: BLOCK SUMS
  // The last strip of a crossing is added at the end of phase 0, so the sums are complete in
  // phase 1 and are taken then, before the next crossing's first strip restarts them.
  logic [N_BLOCK_ROWS-1:0][N_BLOCK_COLUMNS-1:0][BLOCK_BITS-1:0] block_q;
  logic                                                         swap_s_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q  <= '0;
      swap_s_q <= 1'b0;
    end else begin
      if (at_phase[1]) begin
        block_q <= block_acc_q;
      end
      if (at_phase[8]) begin
        swap_s_q <= columns_i.marker.valid && columns_i.marker.swap;
      end
    end
  end

  // Row pairs and block row sums
  logic [N_BLOCK_ROWS-2:0][N_BLOCK_COLUMNS-1:0][PAIR_BITS-1:0] pair_q;
  logic [N_BLOCK_ROWS-1:0][   ROW_SUM_BITS-1:0]                row_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q    <= '0;
      row_sum_q <= '0;
    end else if (at_phase[2]) begin
      for (int unsigned i = 0; i < N_BLOCK_ROWS; i++) begin
        row_sum_q[i] <= (ROW_SUM_BITS'(block_q[i][0]) + ROW_SUM_BITS'(block_q[i][1])) +
                        (ROW_SUM_BITS'(block_q[i][2]) + ROW_SUM_BITS'(block_q[i][3]));
      end
      for (int unsigned i = 0; i + 1 < N_BLOCK_ROWS; i++) begin
        for (int unsigned j = 0; j < N_BLOCK_COLUMNS; j++) begin
          pair_q[i][j] <= PAIR_BITS'(block_q[i][j]) + PAIR_BITS'(block_q[i+1][j]);
        end
      end
    end
  end

  // STAGE M: PATCHES AND TOTAL
  // Loaded at the end of stage S, so they hold for the whole of stage M together with the
  // thresholds of the same crossing.
  logic [ MAX_PATCHES-1:0][PATCH_BITS-1:0] patch_q;
  logic [  TOTAL_BITS-1:0]                 total_q;
  logic [N_THRESHOLDS-1:0][PATCH_BITS-1:0] jp_q;
  logic [             1:0][TOTAL_BITS-1:0] et_q;
  logic [  TOTAL_BITS-1:0]                 total_d;

  always_comb begin
    total_d = '0;
    for (int unsigned i = 0; i < N_BLOCK_ROWS; i++) begin
      total_d = total_d + TOTAL_BITS'(row_sum_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patch_q <= '0;
      total_q <= '0;
      jp_q    <= '0;
      et_q    <= '0;
    end else if (at_phase[8]) begin
      for (int unsigned i = 0; i + 1 < N_BLOCK_ROWS; i++) begin
        for (int unsigned j = 0; j < N_BLOCK_COLUMNS; j++) begin
          patch_q[4*i+j] <= PATCH_BITS'(pair_q[i][j]) +
                            PATCH_BITS'(pair_q[i][(j+1)%N_BLOCK_COLUMNS]);
        end
      end
      total_q <= total_d;
      if (swap_s_q) begin
        jp_q <= cfg_i.jp;
        et_q <= cfg_i.et;
      end
    end
  end

  // Thresholds
  logic [N_THRESHOLDS-1:0][MAX_PATCHES-1:0] hit_q;
  logic [             1:0]                  et_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q      <= '0;
      et_flags_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N_THRESHOLDS; t++) begin
        for (int unsigned p = 0; p < MAX_PATCHES; p++) begin
          hit_q[t][p] <= (p < N_PATCHES) && (patch_q[p] >= jp_q[t]);
        end
      end
      for (int unsigned e = 0; e < 2; e++) begin
        et_flags_q[e] <= total_q >= et_q[e];
      end
    end
  end

  // Patch counts
  logic [N_THRESHOLDS-1:0][HIT_COUNT_BITS-1:0] hit_count;
  logic [N_THRESHOLDS-1:0][     MULT_BITS-1:0] mult_q;

  always_comb begin
    for (int unsigned t = 0; t < N_THRESHOLDS; t++) begin
      hit_count[t] = '0;
      for (int unsigned p = 0; p < MAX_PATCHES; p++) begin
        hit_count[t] = hit_count[t] + HIT_COUNT_BITS'(hit_q[t][p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mult_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N_THRESHOLDS; t++) begin
        for (int unsigned b = 0; b < MULT_BITS; b++) begin
          mult_q[t][b] <= hit_count[t] >= HIT_COUNT_BITS'(b + 1);
        end
      end
    end
  end

  // Largest patch
  // One tree level per cycle. The right candidate wins only when strictly larger, so the lowest
  // index wins a tie. Leaves past the last patch are zero and never win over a real patch.
  candidate_t level[TREE_LEVELS+1][TREE_LEAVES];

  for (genvar n = 0; n < TREE_LEAVES; n++) begin : g_leaf
    if (n < MAX_PATCHES) begin : g_patch
      assign level[0][n] = '{patch_et: patch_q[n], index: PATCH_INDEX_BITS'(n)};
    end else begin : g_pad
      assign level[0][n] = '{patch_et: '0, index: PATCH_INDEX_BITS'(n)};
    end
  end

  for (genvar l = 0; l < TREE_LEVELS; l++) begin : g_level
    for (genvar n = 0; n < TREE_LEAVES; n++) begin : g_node
      if (n < (TREE_LEAVES >> (l + 1))) begin : g_used
        candidate_t node_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            node_q <= '0;
          end else if (level[l][2*n+1].patch_et > level[l][2*n].patch_et) begin
            node_q <= level[l][2*n+1];
          end else begin
            node_q <= level[l][2*n];
          end
        end

        assign level[l+1][n] = node_q;
      end else begin : g_unused
        assign level[l+1][n] = '0;
      end
    end
  end

  // RESULT
  // The pipelines above settle within four cycles of phase 0 of stage M, and the result is
  // taken at its end.
  tt_calo_jet_res_t result_q;
  candidate_t       largest;

  assign largest = level[TREE_LEVELS][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (at_phase[8]) begin
      result_q.jp0_mask        <= hit_q[0];
      result_q.jp1_mask        <= hit_q[1];
      result_q.jet_mult        <= mult_q;
      result_q.max_patch       <= largest.patch_et[PATCH_BITS-1:2];
      result_q.max_patch_index <= largest.index;
      result_q.total_et        <= total_q;
      result_q.et_flags        <= et_flags_q;
    end
  end

  assign result_o = result_q;

  // ASSERTIONS
  `TT_ASSERT(column_in_phase,
             columns_i.col_valid |-> (phase == PHASE_BITS'(columns_i.col_index) + 1'b1))
  // The phase copy can skip a step at the locking strobe, so the phase check starts once crossings
  // reach this stage.
  `TT_ASSERT(result_only_at_phase_0, columns_i.marker.valid && (result_o != $past(result_o)
                                     ) |-> at_phase[0])
  `TT_ASSERT(max_patch_in_range, 32'(result_o.max_patch_index) < N_PATCHES)
  `TT_ASSERT(masks_in_range, ((result_o.jp0_mask | result_o.jp1_mask) & ~PATCHES_PRESENT) == '0)
  `TT_ASSERT_KNOWN(result_known, result_o)

endmodule
// verilator lint_on SYNCASYNCNET
