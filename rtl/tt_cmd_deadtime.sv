// Deadtime rules of the trigger decision: minimum gap, leaky buckets, run of four, response rule.

module tt_cmd_deadtime
  import tt_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Each submodule acts in a few phases of the shared decode.
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [   PHASES-1:0] at_phase_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        c1_valid_i,      // C1 holds a locked crossing
    input  logic                        c1_run_i,        // C1 crossing is a running crossing
    input  logic                        c1_swap_i,       // C1 crossing carries a configuration swap
    input  tt_cfg_cmd_t                 cfg_i,
    input  logic                        resp_waits_i,    // phases 7 and 8
    input  logic                        initiate_i,      // phase 8
    output logic                        gap_block_o,     // phase 8
    output logic        [N_BUCKETS-1:0] bucket_block_o,  // phase 8
    output logic                        run_block_o,     // phase 8
    output logic                        resp_block_o     // phase 8
);

  `include "tt_assert.svh"

  // ACTIVE CONFIGURATION
  tt_cfg_cmd_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (at_phase_i[2] && c1_valid_i && c1_swap_i) begin
      cfg_q <= cfg_i;
    end
  end

  // RECENT SLOTS AND GAP
  // recent_q[0] is slot n-1, recent_q[2] slot n-3. The gap saturates, and its reset value
  // stands for "no Initiate yet", which no MIN_GAP can block.
  logic [         2:0] recent_q;
  logic [GAP_BITS-1:0] gap_q;
  logic                gap_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q    <= '0;
      gap_q       <= '1;
      gap_block_q <= 1'b0;
    end else begin
      if (at_phase_i[4]) begin
        gap_block_q <= (gap_q < cfg_q.min_gap);
      end
      if (at_phase_i[8] && c1_valid_i) begin
        recent_q <= {recent_q[1:0], initiate_i};
        if (initiate_i) begin
          gap_q <= '0;
        end else if (gap_q != '1) begin
          gap_q <= gap_q + 1'b1;
        end
      end
    end
  end

  assign gap_block_o  = gap_block_q;
  assign run_block_o  = &recent_q;
  assign resp_block_o = resp_waits_i && recent_q[0] && recent_q[1];

  // LEAKY BUCKETS
  // Phase 3 leaks, phase 4 checks and phase 8 fills, so each step has a cycle to itself.
  logic [N_BUCKETS-1:0][BUCKET_BITS-1:0] level_q;
  logic [N_BUCKETS-1:0][PERIOD_BITS-1:0] leak_q;
  logic [N_BUCKETS-1:0]                  bucket_block_q;

  for (genvar b = 0; b < N_BUCKETS; b++) begin : g_bucket
    logic                   enabled;
    logic [PERIOD_BITS-1:0] leak_next;

    assign enabled   = (cfg_q.bucket_period[b] != '0);
    assign leak_next = leak_q[b] + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q[b]        <= '0;
        leak_q[b]         <= '0;
        bucket_block_q[b] <= 1'b0;
      end else begin
        if (!enabled) begin
          level_q[b] <= '0;
          leak_q[b]  <= '0;
        end else if (at_phase_i[3] && c1_valid_i && c1_run_i) begin
          if (leak_next >= cfg_q.bucket_period[b]) begin
            leak_q[b] <= '0;
            if (level_q[b] != '0) begin
              level_q[b] <= level_q[b] - 1'b1;
            end
          end else begin
            leak_q[b] <= leak_next;
          end
        end else if (at_phase_i[8] && c1_valid_i && initiate_i) begin
          level_q[b] <= level_q[b] + 1'b1;
        end
        if (at_phase_i[4]) begin
          bucket_block_q[b] <= enabled && (level_q[b] >= cfg_q.bucket_size[b]);
        end
      end
    end

    // An Initiate is only decided below the size, so the level can never wrap.
    `TT_ASSERT(bucket_fill_below_size,
               (at_phase_i[8] && c1_valid_i && initiate_i && enabled) |->
               (level_q[b] < cfg_q.bucket_size[b]))
  end

  assign bucket_block_o = bucket_block_q;

  // ASSERTIONS
  `TT_ASSERT(initiate_not_gap_blocked, (at_phase_i[8] && initiate_i) |-> !gap_block_o)
  `TT_ASSERT(initiate_not_run_blocked, (at_phase_i[8] && initiate_i) |-> !run_block_o)
  `TT_ASSERT(initiate_not_resp_blocked, (at_phase_i[8] && initiate_i) |-> !resp_block_o)
  `TT_ASSERT(initiate_only_running, (at_phase_i[8] && initiate_i) |-> (c1_valid_i && c1_run_i))

endmodule
