// Busy line filter with per-partition glitch counters kept in a RAM.

module tt_class_busy
  import tt_pkg::*;
#(
    localparam int unsigned PARTITION_BITS = $clog2(N_PARTITIONS)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [          PHASES-1:0] at_phase_i,
    input  logic                        swap_i,            // new hold applies now
    input  logic [       HOLD_BITS-1:0] hold_i,
    input  logic                        run_i,             // crossing that just ended runs
    input  logic                        snap_i,
    input  logic [    N_PARTITIONS-1:0] busy_i,
    output logic [    N_PARTITIONS-1:0] filtered_o,
    // snapshot reads
    input  logic                        read_i,            // held until read_done_o
    input  logic [  PARTITION_BITS-1:0] read_partition_i,
    output logic                        read_done_o,
    output logic [FAULT_COUNT_BITS-1:0] read_data_o,
    output logic                        glitch_o,
    output logic                        init_done_o
);

  `include "tt_assert.svh"

  localparam int unsigned ACC_BITS = 3;  // at most five glitches in nine samples
  localparam logic [HOLD_BITS-1:0] LOW_LIMIT = '1;
  localparam int unsigned PER_ROW = 8;  // partitions per counter RAM row
  localparam int unsigned LANE_BITS = $clog2(PER_ROW);
  localparam int unsigned COUNT_ROWS = N_PARTITIONS / PER_ROW;
  localparam int unsigned ROW_BITS = $clog2(COUNT_ROWS);
  localparam int unsigned COUNT_ADDR_BITS = ROW_BITS + 1;

  logic phase0;

  assign phase0 = at_phase_i[0];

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
        acc_q[line] <= (phase0 ? '0 : acc_q[line]) + ACC_BITS'(glitch[line]);
      end
    end

    `TT_ASSERT(idle_after_hold, (!busy_i[line] && !below_less) |=> !filtered_q[line])
  end

  assign filtered_o = filtered_q;

  // GLITCH COUNTERS
  // Row r of the counter RAM has two banks, each with the counters of partitions 8r to 8r+7. One
  // bank holds the live counts and the other their snapshot copy. The glitches of a crossing are
  // taken at the next phase 0, when its run and snapshot flags arrive, and each row is read from
  // its live bank in phase 2r+1 and written back in phase 2r+2. A snapshot writes the new counts
  // to the other bank and makes it live, so the old live bank becomes the copy. The copy is
  // therefore atomic per row and complete within the crossing. Phase 0 is left to snapshot reads.
  // Only the live banks are cleared after reset, and a snapshot bank reads as zero until the
  // first snapshot of its row.
  typedef struct packed {logic [PER_ROW-1:0][FAULT_COUNT_BITS-1:0] count;} count_row_t;

  logic [N_PARTITIONS-1:0][ACC_BITS-1:0] pending_q;  // glitches of the crossing being added
  logic                                  pending_run_q;
  logic                                  pending_snap_q;
  logic                                  update_q;
  logic                                  glitch_q;
  logic                                  init_done;
  logic [    ROW_BITS-1:0]               init_addr;
  logic [  COUNT_ROWS-1:0]               live_bank_q;
  logic [  COUNT_ROWS-1:0]               snapped_q;  // snapshot bank holds a copy

  tt_init_count #(
      .DEPTH(COUNT_ROWS)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(init_addr),
      .done_o(init_done)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      pending_run_q  <= 1'b0;
      pending_snap_q <= 1'b0;
      update_q       <= 1'b0;
      glitch_q       <= 1'b0;
    end else begin
      glitch_q <= 1'b0;
      if (phase0) begin
        pending_q      <= acc_q;
        pending_run_q  <= run_i;
        pending_snap_q <= snap_i;
        update_q       <= init_done && (run_i || snap_i);
        glitch_q       <= run_i && (|acc_q);
      end
    end
  end

  // COUNTER RAM SCHEDULE
  logic                                           update_read;
  logic                                           update_write;
  logic       [       ROW_BITS-1:0]               update_row;
  logic                                           update_bank;
  logic       [       ROW_BITS-1:0]               sw_row;
  logic                                           sw_read;
  logic                                           sw_capture_q;
  logic                                           sw_snapped_q;
  logic       [      LANE_BITS-1:0]               sw_lane_q;
  logic                                           ram_ce;
  logic                                           ram_we;
  logic       [COUNT_ADDR_BITS-1:0]               ram_addr;
  count_row_t                                     ram_wdata;
  count_row_t                                     ram_rdata;
  count_row_t                                     updated;
  logic       [        PER_ROW-1:0][ACC_BITS-1:0] row_pending;

  always_comb begin
    update_read  = 1'b0;
    update_write = 1'b0;
    update_row   = '0;
    for (int unsigned r = 0; r < COUNT_ROWS; r++) begin
      if (at_phase_i[2*r+1]) begin
        update_read = update_q;
        update_row  = ROW_BITS'(r);
      end
      if (at_phase_i[2*r+2]) begin
        update_write = update_q;
        update_row   = ROW_BITS'(r);
      end
    end
  end

  assign sw_read = read_i && init_done && !sw_capture_q && !update_read && !update_write;
  assign sw_row = read_partition_i[LANE_BITS+:ROW_BITS];

  assign row_pending = pending_q[{update_row, LANE_BITS'(0)}+:PER_ROW];

  always_comb begin
    updated = ram_rdata;
    for (int unsigned i = 0; i < PER_ROW; i++) begin
      if (pending_run_q) begin
        updated.count[i] = ram_rdata.count[i] + FAULT_COUNT_BITS'(row_pending[i]);
      end
    end
  end

  assign update_bank = live_bank_q[update_row] ^ (update_write && pending_snap_q);

  assign ram_ce = !init_done || update_read || update_write || sw_read;
  assign ram_we = !init_done || update_write;
  assign ram_addr  = !init_done ? {init_addr, 1'b0} :
                     sw_read ? {sw_row, !live_bank_q[sw_row]} : {update_row, update_bank};
  assign ram_wdata = init_done ? updated : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_bank_q <= '0;
      snapped_q   <= '0;
    end else if (update_write && pending_snap_q) begin
      live_bank_q[update_row] <= !live_bank_q[update_row];
      snapped_q[update_row]   <= 1'b1;
    end
  end

  tt_ram_sp #(
      .DEPTH       (2 * COUNT_ROWS),
      .WIDTH       ($bits(count_row_t)),
      .FORCE_MACROS(1'b1),
      .READ_HOLD   (1'b0)
  ) u_counts (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_capture_q <= 1'b0;
      sw_snapped_q <= 1'b0;
      sw_lane_q    <= '0;
    end else begin
      sw_capture_q <= sw_read;
      if (sw_read) begin
        sw_snapped_q <= snapped_q[sw_row];
        sw_lane_q    <= read_partition_i[LANE_BITS-1:0];
      end
    end
  end

  assign read_done_o = sw_capture_q;
  assign read_data_o = sw_snapped_q ? ram_rdata.count[sw_lane_q] : '0;
  assign glitch_o    = glitch_q;
  assign init_done_o = init_done;

  // ASSERTIONS
  for (genvar line = 0; line < N_PARTITIONS; line++) begin : g_check
    `TT_ASSERT(busy_at_once, busy_i[line] |=> filtered_q[line])
    `TT_ASSERT(no_glitch_when_passing, !hold_set |-> !glitch[line])
  end
  `TT_ASSERT(pass_through, !hold_set |=> (filtered_q == $past(busy_i)))
  `TT_ASSERT(glitch_pulse, glitch_q |=> !glitch_q)
  `TT_ASSERT(write_after_read, update_write |-> $past(update_read))
  `TT_ASSERT(update_after_init, update_q |-> init_done)
  `TT_ASSERT(read_held, (read_i && !read_done_o) |=> read_i)
  `TT_ASSERT(read_stable, (read_i && !read_done_o) |=> $stable(read_partition_i))
  `TT_ASSERT(done_pulse, read_done_o |=> !read_done_o)
  `TT_ASSERT_KNOWN(read_data_known, read_done_o ? read_data_o : '0)
  `TT_COVER(glitch_counted, glitch_q)
  `TT_COVER(read_after_update, sw_read && at_phase_i[0] && update_q)

endmodule
