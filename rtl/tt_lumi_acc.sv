// Luminosity accumulation into two epoch-tagged bin tables, with swap, scrub and read port.

// Only some phases and class result fields are used here.
// verilator lint_off UNUSEDSIGNAL
module tt_lumi_acc
  import tt_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic          [          PHASES-1:0] at_phase_i,
    input  tt_cfg_lumi_t                         cfg_i,
    input  tt_class_res_t                        class_res_i,
    input  logic          [       LUMI_BITS-1:0] lumi_i,
    input  logic          [        POL_BITS-1:0] polarization_i,
    // frozen-table reads
    input  logic                                 read_req_i,
    input  logic          [   LUMI_BIN_BITS-1:0] read_bin_i,
    output logic                                 read_ack_o,
    output logic          [EVENT_COUNT_BITS-1:0] read_sum_o,
    output logic                                 busy_o,
    output logic                                 init_done_o
);
  // verilator lint_on UNUSEDSIGNAL

  `include "tt_assert.svh"

  localparam int unsigned N_TABLES = 2;
  localparam int unsigned SCRUB_OPS_BITS = LUMI_BIN_BITS + 2;
  localparam int unsigned READ_GAP = 16;  // cycles from one read issued in a scrub to the next
  localparam int unsigned READ_GAP_BITS = $clog2(READ_GAP);

  typedef struct packed {
    logic                        epoch;
    logic [EVENT_COUNT_BITS-1:0] sum;
  } bin_word_t;

  // INITIALISATION
  // Both tables are cleared side by side, one bin per cycle.
  logic                     init_done;
  logic [LUMI_BIN_BITS-1:0] init_bin;

  tt_init_count #(
      .DEPTH(LUMI_BINS)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(init_bin),
      .done_o(init_done)
  );

  assign init_done_o = init_done;

  // LUMINOSITY SAMPLES
  // The sample of crossing m is taken in crossing m+1 and used in crossing m+2, after the next
  // sample has been taken, so two are kept.
  logic [LUMI_BITS-1:0] lumi_next_q;
  logic [LUMI_BITS-1:0] lumi_prev_q;
  logic [ POL_BITS-1:0] pol_next_q;
  logic [ POL_BITS-1:0] pol_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lumi_next_q <= '0;
      lumi_prev_q <= '0;
      pol_next_q  <= '0;
      pol_prev_q  <= '0;
    end else if (at_phase_i[0]) begin
      lumi_next_q <= lumi_i;
      lumi_prev_q <= lumi_next_q;
      pol_next_q  <= polarization_i;
      pol_prev_q  <= pol_next_q;
    end
  end

  // SWAPS
  logic                                       advance;
  logic                                       lumi_swap;
  logic                                       active_q;
  logic                                       frozen;
  logic [     N_TABLES-1:0]                   epoch_q;
  logic [N_BUSY_GROUPS-1:0][N_PARTITIONS-1:0] group_mask_q;

  assign advance = at_phase_i[2];
  assign lumi_swap = advance && class_res_i.marker.valid && class_res_i.marker.lumi_swap;
  assign frozen = !active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      epoch_q      <= '0;
      group_mask_q <= '0;
    end else if (advance && class_res_i.marker.valid) begin
      if (class_res_i.marker.lumi_swap) begin
        active_q        <= frozen;
        epoch_q[frozen] <= !epoch_q[frozen];
      end
      if (class_res_i.marker.swap) begin
        group_mask_q <= cfg_i.group_mask;
      end
    end
  end

  // TABLE RAMS
  logic      [N_TABLES-1:0]                    ram_ce;
  logic      [N_TABLES-1:0]                    ram_we;
  logic      [N_TABLES-1:0][LUMI_BIN_BITS-1:0] ram_addr;
  bin_word_t [N_TABLES-1:0]                    ram_wdata;
  bin_word_t [N_TABLES-1:0]                    ram_rdata;

  for (genvar t = 0; t < N_TABLES; t++) begin : g_table
    tt_ram_sp #(
        .DEPTH(LUMI_BINS),
        .WIDTH($bits(bin_word_t))
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (ram_ce[t]),
        .we_i   (ram_we[t]),
        .addr_i (ram_addr[t]),
        .wdata_i(ram_wdata[t]),
        .rdata_o(ram_rdata[t])
    );
  end

  // READ STAGE
  logic                        r_valid_q;
  logic                        r_table_q;
  logic [    N_PARTITIONS-1:0] r_busy_q;
  logic [        POL_BITS-1:0] r_pol_q;
  logic [       LUMI_BITS-1:0] r_lumi_q;
  logic [   LUMI_BIN_BITS-1:0] r_bin_q;
  logic [EVENT_COUNT_BITS-1:0] r_prev_q;
  logic                        r_hit_add_q;
  logic                        r_hit_write_q;
  logic [   N_BUSY_GROUPS-1:0] r_groups;

  // ADD STAGE
  logic                        a_valid_q;
  logic                        a_table_q;
  logic [   LUMI_BIN_BITS-1:0] a_bin_q;
  logic [       LUMI_BITS-1:0] a_lumi_q;
  logic [EVENT_COUNT_BITS-1:0] a_operand_q;
  logic [EVENT_COUNT_BITS-1:0] a_sum_q;

  // WRITE-BACK STAGE
  logic                        w_valid_q;
  logic                        w_table_q;
  logic [   LUMI_BIN_BITS-1:0] w_bin_q;
  logic [EVENT_COUNT_BITS-1:0] w_sum_q;

  // Bin of the read stage
  always_comb begin
    for (int unsigned g = 0; g < N_BUSY_GROUPS; g++) begin
      r_groups[g] = |(r_busy_q & group_mask_q[g]);
    end
  end

  // Phases are bin 3, read 4, read data 5, add 3 and write-back 6. The write-back of crossing m-2
  // lands after the read of crossing m, so the add and write-back stages are both forwarded.
  logic                        pipe_read;
  logic                        pipe_write;
  logic [EVENT_COUNT_BITS-1:0] a_operand_d;

  assign pipe_read  = at_phase_i[4] && r_valid_q;
  assign pipe_write = at_phase_i[6] && w_valid_q;

  always_comb begin
    if (r_hit_add_q) begin
      a_operand_d = a_sum_q;
    end else if (r_hit_write_q) begin
      a_operand_d = w_sum_q;
    end else begin
      a_operand_d = r_prev_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q     <= 1'b0;
      r_table_q     <= 1'b0;
      r_busy_q      <= '0;
      r_pol_q       <= '0;
      r_lumi_q      <= '0;
      r_bin_q       <= '0;
      r_prev_q      <= '0;
      r_hit_add_q   <= 1'b0;
      r_hit_write_q <= 1'b0;
      a_valid_q     <= 1'b0;
      a_table_q     <= 1'b0;
      a_bin_q       <= '0;
      a_lumi_q      <= '0;
      a_operand_q   <= '0;
      a_sum_q       <= '0;
      w_valid_q     <= 1'b0;
      w_table_q     <= 1'b0;
      w_bin_q       <= '0;
      w_sum_q       <= '0;
    end else begin
      if (advance) begin
        r_valid_q <= class_res_i.marker.valid && class_res_i.marker.run;
        r_table_q <= lumi_swap ? frozen : active_q;
        r_busy_q <= class_res_i.busy;
        r_pol_q <= pol_prev_q;
        r_lumi_q <= lumi_prev_q;

        a_valid_q <= r_valid_q;
        a_table_q <= r_table_q;
        a_bin_q <= r_bin_q;
        a_lumi_q <= r_lumi_q;
        a_operand_q <= a_operand_d;

        w_valid_q <= a_valid_q;
        w_table_q <= a_table_q;
        w_bin_q <= a_bin_q;
        w_sum_q <= a_sum_q;
      end

      if (at_phase_i[3]) begin
        r_bin_q <= {r_groups, r_pol_q};
        a_sum_q <= a_operand_q + EVENT_COUNT_BITS'(a_lumi_q);
      end

      if (at_phase_i[4]) begin
        r_hit_add_q   <= a_valid_q && (a_table_q == r_table_q) && (a_bin_q == r_bin_q);
        r_hit_write_q <= w_valid_q && (w_table_q == r_table_q) && (w_bin_q == r_bin_q);
      end

      if (at_phase_i[5]) begin
        if (ram_rdata[r_table_q].epoch == epoch_q[r_table_q]) begin
          r_prev_q <= ram_rdata[r_table_q].sum;
        end else begin
          r_prev_q <= '0;
        end
      end
    end
  end

  // FROZEN TABLE
  // Background work waits until no stage holds a crossing of the frozen table, so the last
  // write-back of the previous interval has landed.
  logic drained;

  assign drained = !(r_valid_q && (r_table_q == frozen)) &&
                   !(a_valid_q && (a_table_q == frozen)) &&
                   !(w_valid_q && (w_table_q == frozen));

  // SCRUB
  // A bin whose epoch differs from its table is rewritten as zero in the table's epoch, so it
  // still reads as zero after the next flip. Bins already current cost one read and no write.
  // A bus read takes any cycle without a scrub write, and the scrub then reads its next bin one
  // cycle later. Reads in a scrub are held READ_GAP cycles apart, so the scrub still ends
  // before the next luminosity swap can be raised.
  logic                     scrub_pending_q;
  logic                     scrub_active_q;
  logic                     scrub_check_q;
  logic [LUMI_BIN_BITS-1:0] scrub_bin_q;
  logic                     scrub_last;
  logic                     scrub_stale;
  logic                     scrub_read;
  logic                     scrub_write;
  logic [LUMI_BIN_BITS-1:0] scrub_addr;
  logic                     read_issue;
  logic                     read_held;

  assign scrub_last = &scrub_bin_q;
  assign scrub_stale = (ram_rdata[frozen].epoch != epoch_q[frozen]);
  assign scrub_write = scrub_active_q && scrub_check_q && scrub_stale;
  assign scrub_read = scrub_active_q && !read_issue &&
                      (!scrub_check_q || (!scrub_stale && !scrub_last));
  assign scrub_addr = (scrub_check_q && !scrub_write) ? scrub_bin_q + 1'b1 : scrub_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_pending_q <= 1'b0;
      scrub_active_q  <= 1'b0;
      scrub_check_q   <= 1'b0;
      scrub_bin_q     <= '0;
    end else begin
      if (lumi_swap) begin
        scrub_pending_q <= 1'b1;
      end else if (scrub_pending_q && init_done && drained) begin
        scrub_pending_q <= 1'b0;
        scrub_active_q  <= 1'b1;
        scrub_bin_q     <= '0;
      end

      if (scrub_active_q) begin
        if (scrub_check_q) begin
          if (scrub_last) begin
            scrub_active_q <= 1'b0;
            scrub_check_q  <= 1'b0;
          end else begin
            scrub_bin_q <= scrub_bin_q + 1'b1;
            if (read_issue) begin
              scrub_check_q <= 1'b0;
            end else begin
              scrub_check_q <= !scrub_stale;
            end
          end
        end else if (scrub_read) begin
          scrub_check_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = scrub_pending_q || scrub_active_q;

  // READ PORT
  // The epoch is taken at issue, because a swap on the next edge flips it.
  logic                        read_wait_q;
  logic                        read_epoch_q;
  logic                        read_table_q;
  logic                        read_ack_q;
  logic [EVENT_COUNT_BITS-1:0] read_sum_q;
  logic [   READ_GAP_BITS-1:0] read_gap_q;

  assign read_held = scrub_active_q && (read_gap_q != '0);
  assign read_issue = read_req_i && init_done && drained && !scrub_pending_q && !scrub_write &&
                      !read_held && !read_wait_q && !read_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_gap_q <= '0;
    end else if (read_issue) begin
      read_gap_q <= READ_GAP_BITS'(READ_GAP - 1);
    end else if (read_gap_q != '0) begin
      read_gap_q <= read_gap_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q  <= 1'b0;
      read_epoch_q <= 1'b0;
      read_table_q <= 1'b0;
      read_ack_q   <= 1'b0;
      read_sum_q   <= '0;
    end else begin
      read_wait_q <= read_issue;
      read_ack_q  <= read_wait_q;
      if (read_issue) begin
        read_epoch_q <= epoch_q[frozen];
        read_table_q <= frozen;
      end
      if (read_wait_q) begin
        if (ram_rdata[read_table_q].epoch == read_epoch_q) begin
          read_sum_q <= ram_rdata[read_table_q].sum;
        end else begin
          read_sum_q <= '0;
        end
      end
    end
  end

  assign read_ack_o = read_ack_q;
  assign read_sum_o = read_sum_q;

  // RAM PORTS
  logic [N_TABLES-1:0] pipe_access;
  logic [N_TABLES-1:0] background_access;

  always_comb begin
    for (int unsigned t = 0; t < N_TABLES; t++) begin
      ram_ce[t]            = 1'b0;
      ram_we[t]            = 1'b0;
      ram_addr[t]          = '0;
      ram_wdata[t]         = '{epoch: epoch_q[t], sum: '0};
      pipe_access[t]       = 1'b0;
      background_access[t] = 1'b0;

      if (!init_done) begin
        ram_ce[t]   = 1'b1;
        ram_we[t]   = 1'b1;
        ram_addr[t] = init_bin;
      end

      if (frozen == 1'(t)) begin
        if (read_issue) begin
          background_access[t] = 1'b1;
          ram_ce[t]            = 1'b1;
          ram_addr[t]          = read_bin_i;
        end else if (scrub_read || scrub_write) begin
          background_access[t] = 1'b1;
          ram_ce[t]            = 1'b1;
          ram_we[t]            = scrub_write;
          ram_addr[t]          = scrub_addr;
        end
      end

      if (pipe_write && (w_table_q == 1'(t))) begin
        pipe_access[t]   = 1'b1;
        ram_ce[t]        = 1'b1;
        ram_we[t]        = 1'b1;
        ram_addr[t]      = w_bin_q;
        ram_wdata[t].sum = w_sum_q;
      end else if (pipe_read && (r_table_q == 1'(t))) begin
        pipe_access[t] = 1'b1;
        ram_ce[t]      = 1'b1;
        ram_addr[t]    = r_bin_q;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A scrub alone takes at most two cycles a bin, and every read issued in it delays it by one
  // cycle. D scrub cycles hold at most D/READ_GAP reads rounded up, which gives the largest D.
  localparam int unsigned SCRUB_CYCLES_MAX =
      ((2 * LUMI_BINS + 1) * READ_GAP + READ_GAP - 2) / (READ_GAP - 1) - 1;
  // The drain after a swap holds a read for up to two crossings and a cycle. A running scrub
  // holds it for less, up to READ_GAP - 1 cycles of gap and then one scrub write.
  localparam int unsigned READ_WAIT_MAX = 2 * PHASES + 1;
  localparam int unsigned READ_WAIT_BITS = $clog2(READ_WAIT_MAX + 1);

  logic [SCRUB_OPS_BITS-1:0] scrub_ops_q;
  logic [SCRUB_OPS_BITS-1:0] scrub_cycles_q;
  logic                      scrub_was_active_q;
  logic [ LUMI_BIN_BITS-1:0] scrub_bin_before_q;
  logic                      scrub_bin_step;
  logic                      read_waiting;
  logic [READ_WAIT_BITS-1:0] read_waited_q;
  logic                      hit_in_add;
  logic                      hit_in_write;

  assign read_waiting = read_req_i && init_done && !read_issue && !read_wait_q && !read_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_ops_q        <= '0;
      scrub_cycles_q     <= '0;
      scrub_was_active_q <= 1'b0;
      scrub_bin_before_q <= '0;
      read_waited_q      <= '0;
    end else begin
      if (scrub_pending_q) begin
        scrub_ops_q <= '0;
      end else if (scrub_read || scrub_write) begin
        scrub_ops_q <= scrub_ops_q + 1'b1;
      end

      if (scrub_pending_q) begin
        scrub_cycles_q <= '0;
      end else if (scrub_active_q && (scrub_cycles_q != '1)) begin
        scrub_cycles_q <= scrub_cycles_q + 1'b1;
      end

      if (!read_waiting) begin
        read_waited_q <= '0;
      end else if (read_waited_q != '1) begin
        read_waited_q <= read_waited_q + 1'b1;
      end

      scrub_was_active_q <= scrub_active_q;
      scrub_bin_before_q <= scrub_bin_q;
    end
  end

  assign scrub_bin_step = (scrub_bin_q == scrub_bin_before_q) ||
                          (scrub_bin_q == scrub_bin_before_q + 1'b1);

  `TT_ASSERT(scrub_within_budget, scrub_ops_q <= SCRUB_OPS_BITS'(2 * LUMI_BINS))
  `TT_ASSERT(scrub_in_order, (scrub_active_q && scrub_was_active_q) |-> scrub_bin_step)
  `TT_ASSERT(scrub_within_cycles,
             scrub_active_q |-> (scrub_cycles_q < SCRUB_OPS_BITS'(SCRUB_CYCLES_MAX)))
  `TT_ASSERT(read_issued_in_time, read_waiting |-> (read_waited_q < READ_WAIT_BITS'(READ_WAIT_MAX)))

  assign hit_in_add   = a_valid_q && (a_table_q == r_table_q) && (a_bin_q == r_bin_q);
  assign hit_in_write = w_valid_q && (w_table_q == r_table_q) && (w_bin_q == r_bin_q);

  `TT_ASSERT(forward_from_add, (advance && r_valid_q && hit_in_add) |-> (a_operand_d == a_sum_q))
  `TT_ASSERT(forward_from_write,
             (advance && r_valid_q && hit_in_write && !hit_in_add) |-> (a_operand_d == w_sum_q))
`endif

  `TT_ASSERT(read_stage_in_active_table, r_valid_q |-> (r_table_q == active_q))
  `TT_ASSERT(stages_in_order,
             (r_valid_q && a_valid_q && (r_table_q != a_table_q)) |-> (a_table_q == frozen))
  `TT_ASSERT(pipe_not_in_init, (|pipe_access) |-> init_done)
  `TT_ASSERT(ram_one_user, (pipe_access & background_access) == '0)
  `TT_ASSERT(background_on_frozen_only, (|background_access) |-> (drained && init_done))
  `TT_ASSERT(swap_after_scrub, lumi_swap |-> !busy_o)
  `TT_ASSERT(read_one_cycle_ack, read_ack_q |=> !read_ack_q)
  `TT_ASSERT_KNOWN(busy_known, busy_o)

  // COVER POINTS
  // Consecutive crossings on one bin of one table, so the add stage forwards its sum.
  `TT_COVER(same_bin_in_row, advance && r_valid_q && r_hit_add_q)
  `TT_COVER(read_between_checks, read_issue && scrub_check_q)
  `TT_COVER(read_held_in_scrub, read_req_i && read_held && !read_wait_q && !read_ack_q)

endmodule
