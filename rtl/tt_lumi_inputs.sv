// Per-class input counters of clean matches, with their snapshot copies.

// Only some phases and class result fields are used here.
// verilator lint_off UNUSEDSIGNAL
module tt_lumi_inputs
  import tt_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic          [          PHASES-1:0] at_phase_i,
    input  tt_class_res_t                        class_res_i,
    input  logic          [      CLASS_BITS-1:0] read_class_i,
    output logic          [EVENT_COUNT_BITS-1:0] read_count_o
);
  // verilator lint_on UNUSEDSIGNAL

  `include "tt_assert.svh"

  localparam int unsigned STEP_BITS = (N_CLASS_CYCLES > 1) ? $clog2(N_CLASS_CYCLES) : 1;

  // MATCHES OF THE CROSSING
  // Lane l steps class N_LANES*s+l in step s, so eight incrementers serve every class within
  // phases 3 to 1 of the crossing, before the next result and the next snapshot arrive.
  logic                 start;
  logic [N_CLASSES-1:0] match_q;
  logic                 stepping_q;
  logic [STEP_BITS-1:0] step_q;
  logic                 last_step;

  assign start = at_phase_i[2] && class_res_i.marker.valid;
  assign last_step = (32'(step_q) == N_CLASS_CYCLES - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q    <= '0;
      stepping_q <= 1'b0;
      step_q     <= '0;
    end else begin
      if (start) begin
        match_q    <= class_res_i.marker.run ? class_res_i.input_match[N_CLASSES-1:0] : '0;
        stepping_q <= class_res_i.marker.run;
        step_q     <= '0;
      end else if (stepping_q) begin
        step_q <= step_q + 1'b1;
        if (last_step) begin
          stepping_q <= 1'b0;
        end
      end
    end
  end

  // COUNTERS
  logic [N_CLASSES-1:0][EVENT_COUNT_BITS-1:0] count_q;
  logic [N_CLASSES-1:0][EVENT_COUNT_BITS-1:0] snap_q;
  logic [  N_LANES-1:0][EVENT_COUNT_BITS-1:0] lane_sum;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    assign lane_sum[lane] = count_q[N_LANES*32'(step_q)+unsigned'(lane)] + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (stepping_q) begin
      for (int unsigned step = 0; step < N_CLASS_CYCLES; step++) begin
        for (int unsigned lane = 0; lane < N_LANES; lane++) begin
          if ((32'(step_q) == step) && match_q[N_LANES*step+lane]) begin
            count_q[N_LANES*step+lane] <= lane_sum[lane];
          end
        end
      end
    end
  end

  // SNAPSHOT
  // Flops copy at once, so the copies hold the crossings before the flagged one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (start && class_res_i.marker.snap) begin
      snap_q <= count_q;
    end
  end

  always_comb begin
    read_count_o = '0;
    if (32'(read_class_i) < N_CLASSES) begin
      read_count_o = snap_q[read_class_i];
    end
  end

  // ASSERTIONS
  `TT_ASSERT(steps_done_before_result, start |-> !stepping_q)
  `TT_ASSERT(step_in_range, stepping_q |-> (32'(step_q) < N_CLASS_CYCLES))

endmodule
