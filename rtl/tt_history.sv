// Trigger-type record queue with past and future interaction windows.

module tt_history
  import tt_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic            [PHASE_BITS-1:0] phase_i,
    input  tt_cfg_history_t                  cfg_i,
    // verilator lint_off UNUSEDSIGNAL
    input  tt_class_res_t                    class_res_i,
    input  tt_decision_t                     decision_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [TOKEN_BITS-1:0] issue_token_i,
    output logic                             hist_full_o,
    // record stream
    output logic                             m_axis_tt_tvalid_o,
    input  logic                             m_axis_tt_tready_i,
    output logic            [         127:0] m_axis_tt_tdata_o,
    output logic                             m_axis_tt_tlast_o,
    // verilator lint_off UNUSEDSIGNAL
    input  tt_bus_req_t                      bus_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output tt_bus_rsp_t                      bus_rsp_o,
    output logic                             init_done_o
);

  `include "tt_assert.svh"

  // SIZES
  localparam int unsigned INDEX_BITS = $clog2(HIST_DEPTH);
  localparam int unsigned COUNT_BITS = INDEX_BITS + 1;
  localparam int unsigned INTERACTION_BITS = 16;  // wraps, only differences are used
  localparam int unsigned DEADLINE_BITS = 16;
  localparam int unsigned DISTANCE_BITS = WINDOW_BITS + 1;
  localparam int unsigned RECORD_BITS = $bits(tt_record_t);
  localparam int unsigned RECORD_XNUM_BITS = 26;
  localparam logic [DISTANCE_BITS-1:0] DISTANCE_NONE = DISTANCE_BITS'(1 << WINDOW_BITS);
  localparam logic [COUNT_BITS-1:0] QUEUE_FULL = COUNT_BITS'(HIST_DEPTH);
  localparam logic [MAX_CHANNELS-1:0] CHANNEL_USED = MAX_CHANNELS'((32'd1 << N_CHANNELS) - 1);

  // SCHEDULE
  localparam logic [PHASE_BITS-1:0] SWAP_PHASE = PHASE_BITS'(0);
  localparam logic [PHASE_BITS-1:0] ENTRY_PHASE = PHASE_BITS'(1);
  localparam logic [PHASE_BITS-1:0] INTERACTION_PHASE = PHASE_BITS'(2);
  localparam logic [PHASE_BITS-1:0] META_LOAD_PHASE = PHASE_BITS'(3);
  localparam logic [PHASE_BITS-1:0] CLOSE_PHASE = PHASE_BITS'(4);
  localparam logic [PHASE_BITS-1:0] CREDIT_PHASE = PHASE_BITS'(6);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(PHASES - 1);

  // REGISTER OFFSETS
  localparam logic [11:0] OFS_OCCUPANCY = 12'h000;
  localparam logic [11:0] OFS_RECORDS_SENT = 12'h004;

  typedef struct packed {
    logic                        future_open;   // F > 0
    logic [INTERACTION_BITS-1:0] interactions;  // I(t)
    logic [DEADLINE_BITS-1:0]    deadline;      // t + F, low bits
  } meta_t;

  // ACTIVE WINDOWS
  logic [WINDOW_BITS-1:0] past_window_q;
  logic [WINDOW_BITS-1:0] future_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_window_q   <= '0;
      future_window_q <= '0;
    end else if ((phase_i == SWAP_PHASE) && decision_i.marker.valid && decision_i.marker.swap) begin
      past_window_q   <= cfg_i.past_window;
      future_window_q <= cfg_i.future_window;
    end
  end

  // INTERACTION TRACKING
  // In phase 2 the class result moves to aligned crossing q-2. After the update
  // in crossing t+2 the count is I(t), and the distance saved before it covers
  // crossings up to t-1, which is what the record of t needs when it enters.
  // The distance saturates above the largest window.
  logic                        interaction;
  logic [   DISTANCE_BITS-1:0] distance_q;  // next crossing minus the last interaction
  logic [   DISTANCE_BITS-1:0] distance_prev_q;
  logic [INTERACTION_BITS-1:0] interactions_q;

  assign interaction = class_res_i.marker.valid && class_res_i.marker.run && class_res_i.interaction;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_q      <= DISTANCE_NONE;
      distance_prev_q <= DISTANCE_NONE;
      interactions_q  <= '0;
    end else if (phase_i == INTERACTION_PHASE) begin
      distance_prev_q <= distance_q;
      if (interaction) begin
        distance_q     <= DISTANCE_BITS'(1);
        interactions_q <= interactions_q + 1'b1;
      end else if (distance_q != DISTANCE_NONE) begin
        distance_q <= distance_q + 1'b1;
      end
    end
  end

  // RECORD ENTRY
  logic       entry_write;
  logic       past_hit;
  tt_record_t entry_record;
  meta_t      entry_meta;

  assign entry_write = (phase_i == ENTRY_PHASE) && decision_i.initiate;
  assign past_hit    = (past_window_q != '0) && (distance_prev_q <= DISTANCE_BITS'(past_window_q));

  always_comb begin
    entry_record               = '0;
    entry_record.xnum          = decision_i.marker.xnum[RECORD_XNUM_BITS-1:0];
    entry_record.chan_valid    = decision_i.chan_valid & CHANNEL_USED;
    entry_record.past          = past_hit;
    entry_record.mask          = decision_i.mask;
    entry_record.daq           = decision_i.daq;
    entry_record.minbias       = decision_i.minbias;
    entry_record.class_trigger = decision_i.class_trigger;
    entry_record.trigger_word  = decision_i.class_trigger ? decision_i.trigger_word : '0;
    entry_record.evt_addr      = decision_i.marker.evt_addr;
    entry_record.xid           = decision_i.marker.xid;
    entry_record.token         = issue_token_i;
  end

  always_comb begin
    entry_meta = '0;
    entry_meta.future_open = (future_window_q != '0);
    entry_meta.interactions = interactions_q;
    entry_meta.deadline     = decision_i.marker.xnum[DEADLINE_BITS-1:0] +
                              DEADLINE_BITS'(future_window_q);
  end

  // QUEUE POINTERS
  logic [INDEX_BITS-1:0] write_index_q;
  logic [INDEX_BITS-1:0] close_index_q;
  logic [INDEX_BITS-1:0] fetch_index_q;
  logic [COUNT_BITS-1:0] open_count_q;  // entered, not closed
  logic [COUNT_BITS-1:0] closed_count_q;  // closed, not fetched
  logic [COUNT_BITS-1:0] occupancy_q;  // entered, not transferred
  logic [COUNT_BITS-1:0] occupancy_d;
  logic [HIST_DEPTH-1:0] future_q;
  logic                  meta_read;
  logic                  close;
  logic                  close_future;
  logic                  fetch;
  logic                  transfer;
  logic                  tvalid_q;
  logic                  future_out_q;

  assign meta_read = (phase_i == INTERACTION_PHASE) && (open_count_q != '0);
  assign transfer  = tvalid_q && m_axis_tt_tready_i;
  assign fetch     = (!tvalid_q || m_axis_tt_tready_i) && (closed_count_q != '0) && !entry_write;

  // METADATA RAM
  meta_t meta_rdata;
  meta_t meta_q;

  tt_ram_sp #(
      .DEPTH(HIST_DEPTH),
      .WIDTH($bits(meta_t))
  ) u_meta_ram (
      .clk_i  (clk_i),
      .ce_i   (entry_write || meta_read),
      .we_i   (entry_write),
      .addr_i (entry_write ? write_index_q : close_index_q),
      .wdata_i(entry_meta),
      .rdata_o(meta_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else if (phase_i == META_LOAD_PHASE) begin
      meta_q <= meta_rdata;
    end
  end

  // CLOSING
  // The oldest open record closes once the crossing two behind the port has
  // reached its deadline. The class result marker gives that crossing number.
  logic [DEADLINE_BITS-1:0] deadline_margin;

  assign deadline_margin = class_res_i.marker.xnum[DEADLINE_BITS-1:0] - meta_q.deadline;
  assign close = (phase_i == CLOSE_PHASE) && (open_count_q != '0) &&
                 !deadline_margin[DEADLINE_BITS-1];
  assign close_future = meta_q.future_open && (interactions_q != meta_q.interactions);

  // RECORD RAM
  // The registered read data of the RAM is the stream data. It is read only
  // when the output stage is free, so it holds while tready is low.
  logic       [RECORD_BITS-1:0] record_rdata;
  tt_record_t                   record_out;

  tt_ram_sp #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(RECORD_BITS)
  ) u_record_ram (
      .clk_i  (clk_i),
      .ce_i   (entry_write || fetch),
      .we_i   (entry_write),
      .addr_i (entry_write ? write_index_q : fetch_index_q),
      .wdata_i(entry_record),
      .rdata_o(record_rdata)
  );

  always_comb begin
    record_out        = tt_record_t'(record_rdata);
    record_out.future = future_out_q;
  end

  assign m_axis_tt_tvalid_o = tvalid_q;
  assign m_axis_tt_tdata_o = record_out;
  assign m_axis_tt_tlast_o = tvalid_q;

  // QUEUE STATE
  assign occupancy_d = occupancy_q + COUNT_BITS'(entry_write) - COUNT_BITS'(transfer);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q  <= '0;
      close_index_q  <= '0;
      fetch_index_q  <= '0;
      open_count_q   <= '0;
      closed_count_q <= '0;
      occupancy_q    <= '0;
      future_q       <= '0;
      tvalid_q       <= 1'b0;
      future_out_q   <= 1'b0;
    end else begin
      occupancy_q <= occupancy_d;
      if (entry_write) begin
        write_index_q <= write_index_q + 1'b1;
      end
      if (close) begin
        close_index_q           <= close_index_q + 1'b1;
        future_q[close_index_q] <= close_future;
      end
      open_count_q   <= open_count_q + COUNT_BITS'(entry_write) - COUNT_BITS'(close);
      closed_count_q <= closed_count_q + COUNT_BITS'(close) - COUNT_BITS'(fetch);
      if (fetch) begin
        fetch_index_q <= fetch_index_q + 1'b1;
        tvalid_q      <= 1'b1;
        future_out_q  <= future_q[fetch_index_q];
      end else if (transfer) begin
        tvalid_q <= 1'b0;
      end
    end
  end

  // HISTORY CREDIT
  // The credit counts every record decided before this crossing, including the
  // one entering now, less the transfers of earlier crossings.
  logic [COUNT_BITS-1:0] occupancy_start_q;
  logic [  COUNT_BITS:0] credit_used;
  logic                  hist_full_q;

  assign credit_used = {1'b0, occupancy_start_q} + (COUNT_BITS + 1)'(decision_i.initiate);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_start_q <= '0;
      hist_full_q       <= 1'b0;
    end else begin
      if (phase_i == LAST_PHASE) begin
        occupancy_start_q <= occupancy_d;
      end
      if (phase_i == CREDIT_PHASE) begin
        hist_full_q <= (credit_used >= (COUNT_BITS + 1)'(HIST_DEPTH));
      end
    end
  end

  assign hist_full_o = hist_full_q;

  // RECORDS SENT
  // The copy is taken in phase 0 of port crossing s+3, before any transfer of
  // that crossing has been counted.
  logic [FAULT_COUNT_BITS-1:0] sent_q;
  logic [FAULT_COUNT_BITS-1:0] sent_snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q      <= '0;
      sent_snap_q <= '0;
    end else begin
      if (transfer) begin
        sent_q <= sent_q + 1'b1;
      end
      if ((phase_i == SWAP_PHASE) && decision_i.marker.valid && decision_i.marker.snap) begin
        sent_snap_q <= sent_q;
      end
    end
  end

  // REGISTER BUS
  // Reads sample in phases 1 to 7 and answer in the next cycle, inside the same
  // crossing, so a read never returns a copy older than its crossing.
  logic               bus_busy_q;
  logic               bus_sample;
  logic        [11:0] bus_offset;
  tt_bus_rsp_t        bus_rsp_q;

  assign bus_offset = bus_req_i.addr[11:0];
  assign bus_sample = bus_req_i.valid && !bus_busy_q && (phase_i != '0) && (phase_i != LAST_PHASE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_busy_q <= 1'b0;
      bus_rsp_q  <= '0;
    end else begin
      bus_rsp_q.ready <= 1'b0;
      if (bus_sample) begin
        bus_busy_q      <= 1'b1;
        bus_rsp_q.ready <= 1'b1;
        bus_rsp_q.err   <= 1'b0;
        bus_rsp_q.rdata <= '0;
        case (bus_offset)
          OFS_OCCUPANCY:    bus_rsp_q.rdata <= 32'(occupancy_start_q);
          OFS_RECORDS_SENT: bus_rsp_q.rdata <= sent_snap_q;
          default:          bus_rsp_q.err <= 1'b1;
        endcase
        if (bus_req_i.write) begin
          bus_rsp_q.err   <= 1'b1;
          bus_rsp_q.rdata <= '0;
        end
      end else if (!bus_req_i.valid) begin
        bus_busy_q <= 1'b0;
      end
    end
  end

  assign bus_rsp_o = bus_rsp_q;

  // INITIALISATION
  // The queue needs no clear, so the unit is ready one cycle after reset.
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // ASSERTIONS
  logic [RECORD_XNUM_BITS-1:0] last_xnum_q;
  logic                        last_xnum_valid_q;
  logic [RECORD_XNUM_BITS-1:0] xnum_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_xnum_q       <= '0;
      last_xnum_valid_q <= 1'b0;
    end else if (transfer) begin
      last_xnum_q       <= record_out.xnum;
      last_xnum_valid_q <= 1'b1;
    end
  end

  assign xnum_step = record_out.xnum - last_xnum_q;

  `TT_ASSERT(
      initiate_enters,
      (phase_i == SWAP_PHASE && decision_i.initiate) |=> (phase_i == ENTRY_PHASE && entry_write))
  `TT_ASSERT(initiate_running,
             decision_i.initiate |-> (decision_i.marker.valid && decision_i.marker.run))
  `TT_ASSERT(queue_no_overflow, entry_write |-> (occupancy_q < QUEUE_FULL))
  `TT_ASSERT(occupancy_in_range, occupancy_q <= QUEUE_FULL)
  `TT_ASSERT(queue_accounting, occupancy_q == open_count_q + closed_count_q + COUNT_BITS'(tvalid_q))
  `TT_ASSERT(open_in_order, (close_index_q + open_count_q[INDEX_BITS-1:0]) == write_index_q)
  `TT_ASSERT(closed_in_order, (fetch_index_q + closed_count_q[INDEX_BITS-1:0]) == close_index_q)
  `TT_ASSERT(
      stream_in_order,
      (transfer && last_xnum_valid_q) |-> ((xnum_step != '0) && !xnum_step[RECORD_XNUM_BITS-1]))
  `TT_ASSERT(stream_stable, (tvalid_q && !m_axis_tt_tready_i) |=> (tvalid_q && $stable
                            (m_axis_tt_tdata_o)))
  `TT_ASSERT(stream_last, m_axis_tt_tvalid_o |-> m_axis_tt_tlast_o)
  `TT_ASSERT(bus_one_answer, bus_rsp_q.ready |=> !bus_rsp_q.ready)
  `TT_ASSERT_KNOWN(tvalid_known, m_axis_tt_tvalid_o)
  `TT_ASSERT_KNOWN(tdata_known, m_axis_tt_tvalid_o ? m_axis_tt_tdata_o : '0)
  `TT_ASSERT_KNOWN(full_known, hist_full_o)

endmodule
