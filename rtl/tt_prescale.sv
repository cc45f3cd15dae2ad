// Per-class prescalers with raw and accepted counters and their snapshot.

// Only some fields of the class result and the decision are used here.
// verilator lint_off UNUSEDSIGNAL
module tt_prescale
  import tt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [PHASE_BITS-1:0] phase_i,
    input  tt_class_res_t                  class_res_i,
    input  tt_decision_t                   decision_i,
    output logic                           pass_o,
    input  tt_bus_req_t                    bus_req_i,
    output tt_bus_rsp_t                    bus_rsp_o,
    output logic                           snap_busy_o,
    output logic                           init_done_o
);
  // verilator lint_on UNUSEDSIGNAL

  `include "tt_assert.svh"

  localparam int unsigned ROW_BITS = (N_CLASSES > 1) ? $clog2(N_CLASSES) : 1;
  localparam int unsigned HIGH_BITS = EVENT_COUNT_BITS - 32;

  // Page 3 offsets
  localparam logic [11:0] RAW_BASE = 12'h100;
  localparam logic [11:0] ACCEPTED_BASE = 12'h300;
  localparam logic [11:0] MINBIAS_BASE = 12'h500;

  typedef struct packed {
    logic [PRESCALE_BITS-1:0]    count;
    logic [EVENT_COUNT_BITS-1:0] raw;
    logic [EVENT_COUNT_BITS-1:0] accepted;
  } counter_row_t;

  typedef struct packed {
    logic [EVENT_COUNT_BITS-1:0] raw;
    logic [EVENT_COUNT_BITS-1:0] accepted;
  } snapshot_row_t;

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_SNAP_READ,
    BUS_SNAP_DATA,
    BUS_DONE
  } bus_state_e;

  // LOCAL PHASE
  logic [    PHASES-1:0] at_phase;
  logic [PHASE_BITS-1:0] phase;  // checked only

  tt_phase_copy u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .at_phase_o(at_phase),
      .phase_o   (phase)
  );

  // INITIALISATION
  logic                init_done;
  logic [ROW_BITS-1:0] init_row;

  tt_init_count #(
      .DEPTH(N_CLASSES)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(init_row),
      .done_o(init_done)
  );

  assign init_done_o = init_done;

  // FACTORS
  logic [N_CLASSES-1:0][PRESCALE_BITS-1:0] factor_shadow_q;
  logic [N_CLASSES-1:0][PRESCALE_BITS-1:0] factor_active_q;
  logic                                    factor_write;
  logic [ ROW_BITS-1:0]                    factor_write_row;
  logic                                    crossing_start;

  assign crossing_start = at_phase[2] && class_res_i.marker.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factor_shadow_q <= '0;
      factor_active_q <= '0;
    end else begin
      if (factor_write) begin
        factor_shadow_q[factor_write_row] <= bus_req_i.wdata[PRESCALE_BITS-1:0];
      end
      if (crossing_start && class_res_i.marker.swap) begin
        factor_active_q <= factor_shadow_q;
      end
    end
  end

  // COUNTER RAM
  logic                        main_ce;
  logic                        main_we;
  logic         [ROW_BITS-1:0] main_addr;
  counter_row_t                main_wdata;
  counter_row_t                main_rdata;

  tt_ram_sp #(
      .DEPTH(N_CLASSES),
      .WIDTH($bits(counter_row_t))
  ) u_counter_ram (
      .clk_i  (clk_i),
      .ce_i   (main_ce),
      .we_i   (main_we),
      .addr_i (main_addr),
      .wdata_i(main_wdata),
      .rdata_o(main_rdata)
  );

  // SNAPSHOT RAM
  logic                         snap_ce;
  logic                         snap_we;
  logic          [ROW_BITS-1:0] snap_addr;
  snapshot_row_t                snap_wdata;
  snapshot_row_t                snap_rdata;

  tt_ram_sp #(
      .DEPTH(N_CLASSES),
      .WIDTH($bits(snapshot_row_t))
  ) u_snapshot_ram (
      .clk_i  (clk_i),
      .ce_i   (snap_ce),
      .we_i   (snap_we),
      .addr_i (snap_addr),
      .wdata_i(snap_wdata),
      .rdata_o(snap_rdata)
  );

  // C1 READ
  logic                             c1_read;
  logic                             c1_valid_q;
  logic         [     ROW_BITS-1:0] winner_q;
  counter_row_t                     row_q;
  logic                             factor_zero_q;
  logic         [PRESCALE_BITS-1:0] factor_limit_q;
  logic         [PRESCALE_BITS-1:0] winner_factor;

  assign c1_read = crossing_start && class_res_i.marker.run && class_res_i.winner_valid;
  assign winner_factor = factor_active_q[winner_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q     <= 1'b0;
      winner_q       <= '0;
      row_q          <= '0;
      factor_zero_q  <= 1'b0;
      factor_limit_q <= '0;
    end else begin
      if (at_phase[2]) begin
        c1_valid_q <= c1_read;
        winner_q   <= class_res_i.winner[ROW_BITS-1:0];
      end
      if (at_phase[3] && c1_valid_q) begin
        row_q          <= main_rdata;
        factor_zero_q  <= (winner_factor == '0);
        factor_limit_q <= winner_factor - 1'b1;
      end
    end
  end

  // COMPARE AND STEP
  // Comparing n against f-1 keeps the increment of n and the compare side by side.
  logic                        pass_d;
  logic                        pass_q;
  logic [   PRESCALE_BITS-1:0] count_next_q;
  logic [EVENT_COUNT_BITS-1:0] raw_next_q;
  logic [EVENT_COUNT_BITS-1:0] accepted_next_q;

  assign pass_d = c1_valid_q && !factor_zero_q && (row_q.count >= factor_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q          <= 1'b0;
      count_next_q    <= '0;
      raw_next_q      <= '0;
      accepted_next_q <= '0;
    end else begin
      if (at_phase[4]) begin
        pass_q          <= pass_d;
        count_next_q    <= pass_d ? '0 : row_q.count + 1'b1;
        raw_next_q      <= row_q.raw + 1'b1;
        accepted_next_q <= row_q.accepted + 1'b1;
      end else if (at_phase[8]) begin
        pass_q <= 1'b0;
      end
    end
  end

  assign pass_o = pass_q;

  // WRITE-BACK
  logic         class_issued;
  counter_row_t writeback_q;
  logic         writeback;

  assign class_issued = decision_i.marker.run && decision_i.initiate && decision_i.class_trigger;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_q <= '0;
    end else if (at_phase[0] && c1_valid_q) begin
      writeback_q.count    <= count_next_q;
      writeback_q.raw      <= raw_next_q;
      writeback_q.accepted <= class_issued ? accepted_next_q : row_q.accepted;
    end
  end

  assign writeback = at_phase[1] && c1_valid_q;

  // MINIMUM BIAS
  logic [EVENT_COUNT_BITS-1:0] mb_raw_q;
  logic [EVENT_COUNT_BITS-1:0] mb_accepted_q;
  logic [EVENT_COUNT_BITS-1:0] mb_raw_snap_q;
  logic [EVENT_COUNT_BITS-1:0] mb_accepted_snap_q;
  logic                        snapshot;

  assign snapshot = crossing_start && class_res_i.marker.snap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mb_raw_q           <= '0;
      mb_accepted_q      <= '0;
      mb_raw_snap_q      <= '0;
      mb_accepted_snap_q <= '0;
    end else begin
      if (crossing_start && class_res_i.marker.run && class_res_i.minbias) begin
        mb_raw_q <= mb_raw_q + 1'b1;
      end
      if (at_phase[0] && decision_i.marker.run && decision_i.initiate &&
          !decision_i.class_trigger) begin
        mb_accepted_q <= mb_accepted_q + 1'b1;
      end
      if (snapshot) begin
        mb_raw_snap_q      <= mb_raw_q;
        mb_accepted_snap_q <= mb_accepted_q;
      end
    end
  end

  // SNAPSHOT COPIER
  // A row written back while still pending has its pre-update value (row_q) copied in the same
  // cycle, so the snapshot RAM holds the counts of crossings before the snapshot only.
  logic [N_CLASSES-1:0] pending_q;
  logic [N_CLASSES-1:0] pending_clear;
  logic                 copy_issue;
  logic [ ROW_BITS-1:0] copy_row;
  logic                 copy_valid_q;
  logic [ ROW_BITS-1:0] copy_row_q;
  logic                 copy_first;

  always_comb begin
    copy_row = '0;
    for (int unsigned k = N_CLASSES; k > 0; k--) begin
      if (pending_q[k-1]) begin
        copy_row = ROW_BITS'(k - 1);
      end
    end
  end

  // Copies read the counter RAM in phases 3 to 8 only, clear of the C1 read and the write-back.
  assign copy_issue = (|pending_q) && (|at_phase[8:3]);
  assign copy_first = writeback && pending_q[winner_q];

  always_comb begin
    pending_clear = '0;
    if (copy_issue) begin
      pending_clear[copy_row] = 1'b1;
    end
    if (copy_first) begin
      pending_clear[winner_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      copy_valid_q <= 1'b0;
      copy_row_q   <= '0;
    end else begin
      if (snapshot) begin
        pending_q <= '1;
      end else begin
        pending_q <= pending_q & ~pending_clear;
      end
      copy_valid_q <= copy_issue;
      if (copy_issue) begin
        copy_row_q <= copy_row;
      end
    end
  end

  assign snap_busy_o = (|pending_q) || copy_valid_q;

  // COUNTER RAM PORT
  always_comb begin
    main_ce    = 1'b0;
    main_we    = 1'b0;
    main_addr  = '0;
    main_wdata = writeback_q;
    if (!init_done) begin
      main_ce    = 1'b1;
      main_we    = 1'b1;
      main_addr  = init_row;
      main_wdata = '0;
    end else if (writeback) begin
      main_ce   = 1'b1;
      main_we   = 1'b1;
      main_addr = winner_q;
    end else if (c1_read) begin
      main_ce   = 1'b1;
      main_addr = class_res_i.winner[ROW_BITS-1:0];
    end else if (copy_issue) begin
      main_ce   = 1'b1;
      main_addr = copy_row;
    end
  end

  // SNAPSHOT RAM PORT
  bus_state_e                bus_state_q;
  logic       [ROW_BITS-1:0] bus_row_q;
  logic                      bus_read_snap;

  assign bus_read_snap = (bus_state_q == BUS_SNAP_READ) && !snap_busy_o;

  always_comb begin
    snap_ce    = 1'b0;
    snap_we    = 1'b0;
    snap_addr  = '0;
    snap_wdata = '0;
    if (!init_done) begin
      snap_ce   = 1'b1;
      snap_we   = 1'b1;
      snap_addr = init_row;
    end else if (copy_first) begin
      snap_ce    = 1'b1;
      snap_we    = 1'b1;
      snap_addr  = winner_q;
      snap_wdata = '{raw: row_q.raw, accepted: row_q.accepted};
    end else if (copy_valid_q) begin
      snap_ce    = 1'b1;
      snap_we    = 1'b1;
      snap_addr  = copy_row_q;
      snap_wdata = '{raw: main_rdata.raw, accepted: main_rdata.accepted};
    end else if (bus_read_snap) begin
      snap_ce   = 1'b1;
      snap_addr = bus_row_q;
    end
  end

  // REGISTER BUS
  logic        [                11:0] offset;
  logic                               bus_word;
  logic                               hit_factor;
  logic                               hit_raw;
  logic                               hit_accepted;
  logic                               hit_minbias;
  logic        [      CLASS_BITS-1:0] counter_class;
  logic        [      CLASS_BITS-1:0] factor_class;
  logic                               bus_accepted_q;
  logic        [       HIGH_BITS-1:0] high_latch_q;
  tt_bus_rsp_t                        bus_rsp_q;
  logic        [EVENT_COUNT_BITS-1:0] snap_value;

  assign offset = bus_req_i.addr[11:0];
  assign bus_word = (bus_req_i.addr[1:0] == 2'b00) && (bus_req_i.addr[15:12] == PAGE_PRESCALE);
  assign hit_factor = bus_word && (offset < RAW_BASE);
  assign hit_raw = bus_word && (offset >= RAW_BASE) && (offset < ACCEPTED_BASE);
  assign hit_accepted = bus_word && (offset >= ACCEPTED_BASE) && (offset < MINBIAS_BASE);
  assign hit_minbias = bus_word && (offset[11:4] == MINBIAS_BASE[11:4]);
  // RAW and ACCEPTED both start at an odd multiple of 0x100, so bit 8 of the offset is inverted.
  assign counter_class = {!offset[8], offset[7:3]};
  assign factor_class = offset[CLASS_BITS+1:2];
  assign snap_value = bus_accepted_q ? snap_rdata.accepted : snap_rdata.raw;

  assign factor_write = (bus_state_q == BUS_IDLE) && bus_req_i.valid && init_done &&
                        bus_req_i.write && hit_factor && (32'(factor_class) < N_CLASSES);
  assign factor_write_row = factor_class[ROW_BITS-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state_q    <= BUS_IDLE;
      bus_row_q      <= '0;
      bus_accepted_q <= 1'b0;
      high_latch_q   <= '0;
      bus_rsp_q      <= '0;
    end else begin
      bus_rsp_q.ready <= 1'b0;
      case (bus_state_q)
        BUS_IDLE: begin
          if (bus_req_i.valid && init_done) begin
            bus_rsp_q   <= '{ready: 1'b1, err: 1'b0, rdata: '0};
            bus_state_q <= BUS_DONE;
            if (bus_req_i.write) begin
              bus_rsp_q.err <= !hit_factor;
            end else if (hit_factor) begin
              if (32'(factor_class) < N_CLASSES) begin
                bus_rsp_q.rdata <= 32'(factor_shadow_q[factor_class[ROW_BITS-1:0]]);
              end
            end else if ((hit_raw || hit_accepted || hit_minbias) && offset[2]) begin
              bus_rsp_q.rdata <= 32'(high_latch_q);
            end else if (hit_minbias) begin
              bus_rsp_q.rdata <= offset[3] ? mb_accepted_snap_q[31:0] : mb_raw_snap_q[31:0];
              high_latch_q <= offset[3] ? mb_accepted_snap_q[EVENT_COUNT_BITS-1:32] :
                                          mb_raw_snap_q[EVENT_COUNT_BITS-1:32];
            end else if (hit_raw || hit_accepted) begin
              if (32'(counter_class) < N_CLASSES) begin
                bus_rsp_q.ready <= 1'b0;
                bus_row_q       <= counter_class[ROW_BITS-1:0];
                bus_accepted_q  <= hit_accepted;
                bus_state_q     <= BUS_SNAP_READ;
              end else begin
                high_latch_q <= '0;
              end
            end else begin
              bus_rsp_q.err <= 1'b1;
            end
          end
        end
        BUS_SNAP_READ: begin
          if (bus_read_snap) begin
            bus_state_q <= BUS_SNAP_DATA;
          end
        end
        BUS_SNAP_DATA: begin
          bus_rsp_q    <= '{ready: 1'b1, err: 1'b0, rdata: snap_value[31:0]};
          high_latch_q <= snap_value[EVENT_COUNT_BITS-1:32];
          bus_state_q  <= BUS_DONE;
        end
        BUS_DONE: begin
          bus_state_q <= BUS_IDLE;
        end
        default: begin
          bus_state_q <= BUS_IDLE;
        end
      endcase
    end
  end

  assign bus_rsp_o = bus_rsp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [XNUM_BITS-1:0] c1_xnum_q;
  logic                 decision_in_order;
  logic                 issued_row_is_winner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_xnum_q <= '0;
    end else if (crossing_start) begin
      c1_xnum_q <= class_res_i.marker.xnum;
    end
  end

  assign decision_in_order = (decision_i.marker.xnum == c1_xnum_q);
  assign issued_row_is_winner = (decision_i.trigger_word[ROW_BITS-1:0] == winner_q);

  `TT_ASSERT(decision_of_c1_crossing,
             (at_phase[0] && c1_valid_q && decision_i.marker.valid) |-> decision_in_order)

  `TT_ASSERT(issued_class_won,
             (at_phase[0] && class_issued) |-> (c1_valid_q && issued_row_is_winner))
`endif

  `TT_ASSERT(pass_in_window, pass_o |-> (|at_phase[8:5]))
  `TT_ASSERT(phase_copy_in_step, class_res_i.marker.valid |-> (phase == phase_i))
  `TT_ASSERT(counter_ram_one_user, $onehot0({!init_done, writeback, c1_read, copy_issue}))
  `TT_ASSERT(snap_ram_one_user, $onehot0({!init_done, copy_first, copy_valid_q, bus_read_snap}))
  `TT_ASSERT(snapshot_not_overlapping, snapshot |-> !snap_busy_o)
  `TT_ASSERT(running_after_init, class_res_i.marker.run |-> init_done)
  `TT_ASSERT(count_below_factor,
             (at_phase[5] && c1_valid_q && !factor_zero_q) |-> (count_next_q <= factor_limit_q))
  `TT_ASSERT(pending_only_falls, !snapshot |=> ((pending_q & ~$past(pending_q)) == '0))
  `TT_ASSERT(bus_ready_single, bus_rsp_o.ready |=> !bus_rsp_o.ready)
  `TT_ASSERT_KNOWN(pass_known, pass_o)
  `TT_ASSERT_KNOWN(snap_busy_known, snap_busy_o)

endmodule
