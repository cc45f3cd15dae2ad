// Storage ring of calibrated towers and trigger words, read back by event address.

// Waiver: the assertion macros use rst_ni in disable iff, which Verilator counts as a sync use.
// verilator lint_off SYNCASYNCNET
module tt_calo_ring
  import tt_calo_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic             [ PHASE_BITS-1:0] phase_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the valid, run and snap bits of the port marker are used. The link status comes from
    // trigger word 7, and the page bits of the bus address are decoded in tt_calo_regs.
    input  tt_calo_marker_t                    marker_i,
    input  tt_calo_columns_t                   columns_i,
    input  tt_calo_trigger_t                   trigger_i,
    // verilator lint_on UNUSEDSIGNAL
    // readout requests
    input  logic                               s_axis_req_tvalid_i,
    output logic                               s_axis_req_tready_o,
    input  logic             [   REQ_BITS-1:0] s_axis_req_tdata_i,
    // readout records
    output logic                               m_axis_rec_tvalid_o,
    input  logic                               m_axis_rec_tready_i,
    output logic             [RECORD_BITS-1:0] m_axis_rec_tdata_o,
    output logic                               m_axis_rec_tlast_o,
    // register bus
    // verilator lint_off UNUSEDSIGNAL
    input  tt_calo_bus_req_t                   bus_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output tt_calo_bus_rsp_t                   bus_rsp_o,
    output tt_calo_fault_t                     fault_o
);

  `include "tt_assert.svh"

  localparam int unsigned SLOT_BITS = RING_INDEX_BITS;
  localparam int unsigned HELD_BITS = 2;
  localparam int unsigned HISTORY = 4;  // marks of crossings m+3 down to m
  localparam tt_calo_fault_t OWN_FAULTS = '{not_held: 1'b1, default: 1'b0};

  // SCHEDULE
  // Column RAM p is written in phase p+1. The record of crossing q reads the header in phase 1,
  // after the mark of phase 0 and before the completion, and every column RAM in phase 2 except
  // the one written then, which is read in phase 3. Read data is loaded in the next phase.
  localparam int unsigned MARK_PHASE = 0;
  localparam int unsigned POP_PHASE = 0;
  localparam int unsigned HEADER_READ_PHASE = 1;
  localparam int unsigned COMPLETE_CHECK_PHASE = 1;
  localparam int unsigned COMPLETE_PHASE = 2;
  localparam int unsigned COLUMN_READ_PHASE = 2;
  localparam int unsigned COLUMN_SPARE_PHASE = 3;
  localparam int unsigned WATCH_LAST_PHASE = 3;
  localparam int unsigned CAPTURE_PHASE = 5;
  localparam int unsigned LAST_PHASE = PHASES - 1;

  // REGISTER OFFSETS
  localparam logic [11:0] OFS_RECORDS_OK = 12'h000;
  localparam logic [11:0] OFS_RECORDS_NOT_HELD = 12'h004;

  typedef struct packed {
    logic [EVT_BITS-1:0]                 evt;
    logic [XID_BITS-1:0]                 xid;
    logic                                complete;
    logic [MAX_ETA-1:0]                  link_status;
    logic [N_OUT-1:0][OUT_WORD_BITS-1:0] words;
  } header_t;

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

  // HEADER CLEAR AFTER RESET
  logic [SLOT_BITS-1:0] init_addr;
  logic                 init_done;

  tt_init_count #(
      .DEPTH(RING_DEPTH)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(init_addr),
      .done_o(init_done)
  );

  // STAGE L WRITES
  logic                 store;
  logic [SLOT_BITS-1:0] store_slot;
  logic                 mark;
  logic [N_COLUMNS-1:0] column_write;
  logic                 store_write;

  assign store      = columns_i.marker.valid && columns_i.marker.run;
  assign store_slot = columns_i.marker.evt_addr[SLOT_BITS-1:0];
  assign mark       = store && at_phase[MARK_PHASE];

  for (genvar p = 0; p < N_COLUMNS; p++) begin : g_column_write
    localparam logic [COLUMN_INDEX_BITS-1:0] INDEX = p[COLUMN_INDEX_BITS-1:0];

    assign column_write[p] = store && columns_i.col_valid && (columns_i.col_index == INDEX);
  end

  assign store_write = mark || (column_write != '0);

  // MARK HISTORY
  // After a pointer reset, crossings up to three apart can share a slot. The completion of m
  // is skipped when m+1, m+2 or m+3 marked the slot since, because the header would then claim
  // the columns of a newer crossing.
  logic [HISTORY-1:0]                marked_q;
  logic [HISTORY-1:0][SLOT_BITS-1:0] marked_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q      <= '0;
      marked_slot_q <= '0;
    end else if (at_phase[MARK_PHASE]) begin
      marked_q         <= {marked_q[HISTORY-2:0], mark};
      marked_slot_q[0] <= store_slot;
      for (int unsigned h = 1; h < HISTORY; h++) begin
        marked_slot_q[h] <= marked_slot_q[h-1];
      end
    end
  end

  // STAGE O COMPLETION
  logic                    finish;
  logic    [SLOT_BITS-1:0] finish_slot;
  logic                    newer_mark;
  logic                    complete_skip_q;
  logic                    complete;
  logic                    own_mark;  // m marked this slot
  header_t                 complete_header;

  assign finish      = trigger_i.marker.valid && trigger_i.marker.run;
  assign finish_slot = trigger_i.marker.evt_addr[SLOT_BITS-1:0];

  always_comb begin
    newer_mark = 1'b0;
    for (int unsigned h = 0; h < HISTORY - 1; h++) begin
      if (marked_q[h] && (marked_slot_q[h] == finish_slot)) begin
        newer_mark = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_skip_q <= 1'b0;
    end else if (at_phase[COMPLETE_CHECK_PHASE]) begin
      complete_skip_q <= newer_mark;
    end
  end

  assign complete = finish && at_phase[COMPLETE_PHASE] && !complete_skip_q;
  assign own_mark = marked_q[HISTORY-1] && (marked_slot_q[HISTORY-1] == finish_slot);

  always_comb begin
    complete_header             = '0;
    complete_header.evt         = trigger_i.marker.evt_addr;
    complete_header.xid         = trigger_i.marker.xid;
    complete_header.complete    = 1'b1;
    complete_header.link_status = trigger_i.words[N_OUT-1];
    complete_header.words       = trigger_i.words;
  end

  // RECORD READ
  logic                 running;
  logic                 request_empty;
  logic [ TAG_BITS-1:0] head_tag;
  logic [ EVT_BITS-1:0] head_evt;
  logic [HELD_BITS-1:0] held;
  logic                 pop;
  logic                 reading_q;  // a record is read in this crossing
  logic [ TAG_BITS-1:0] read_tag_q;
  logic [ EVT_BITS-1:0] read_evt_q;
  logic [SLOT_BITS-1:0] read_slot;
  logic                 header_read;
  logic                 capture;
  logic                 header_load;
  logic                 room;  // at most one record held

  // The header clear gates the request port too, so tready is low in reset without relying on
  // the marker's reset.
  assign running = marker_i.valid && marker_i.run && init_done;
  assign room = (held < HELD_BITS'(N_RECORD_BUFFERS));
  assign pop = running && at_phase[POP_PHASE] && !request_empty && room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q  <= 1'b0;
      read_tag_q <= '0;
      read_evt_q <= '0;
    end else if (at_phase[POP_PHASE]) begin
      reading_q <= pop;
      if (pop) begin
        read_tag_q <= head_tag;
        read_evt_q <= head_evt;
      end
    end
  end

  assign read_slot   = read_evt_q[SLOT_BITS-1:0];
  assign header_read = reading_q && at_phase[HEADER_READ_PHASE];
  assign header_load = reading_q && at_phase[HEADER_READ_PHASE+1];
  assign capture     = reading_q && at_phase[CAPTURE_PHASE];

  // REQUEST FIFO
  tt_calo_ring_req u_req (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .run_i              (running),
      .s_axis_req_tvalid_i(s_axis_req_tvalid_i),
      .s_axis_req_tready_o(s_axis_req_tready_o),
      .s_axis_req_tdata_i (s_axis_req_tdata_i),
      .pop_i              (pop),
      .empty_o            (request_empty),
      .head_tag_o         (head_tag),
      .head_evt_o         (head_evt)
  );

  // HEADER RAM
  logic                    header_ce;
  logic                    header_we;
  logic    [SLOT_BITS-1:0] header_addr;
  header_t                 header_wdata;
  header_t                 header_rdata;

  always_comb begin
    header_ce    = 1'b0;
    header_we    = 1'b0;
    header_addr  = read_slot;
    header_wdata = '0;
    if (!init_done) begin
      header_ce   = 1'b1;
      header_we   = 1'b1;
      header_addr = init_addr;
    end else if (mark) begin
      header_ce        = 1'b1;
      header_we        = 1'b1;
      header_addr      = store_slot;
      header_wdata.evt = columns_i.marker.evt_addr;
    end else if (complete) begin
      header_ce    = 1'b1;
      header_we    = 1'b1;
      header_addr  = finish_slot;
      header_wdata = complete_header;
    end else if (header_read) begin
      header_ce = 1'b1;
    end
  end

  tt_ram_sp #(
      .DEPTH       (RING_DEPTH),
      .WIDTH       ($bits(header_t)),
      .FORCE_MACROS(1'b1),
      .READ_HOLD   (1'b0)
  ) u_header_ram (
      .clk_i  (clk_i),
      .ce_i   (header_ce),
      .we_i   (header_we),
      .addr_i (header_addr),
      .wdata_i(header_wdata),
      .rdata_o(header_rdata)
  );

  // COLUMN RAMS
  logic [  N_COLUMNS-1:0]                  column_read;
  logic [  N_COLUMNS-1:0]                  column_load;
  logic [COLUMN_BITS-1:0]                  column_wdata;
  logic [  N_COLUMNS-1:0][COLUMN_BITS-1:0] column_rdata;

  assign column_wdata = COLUMN_BITS'(columns_i.col_towers);

  for (genvar p = 0; p < N_COLUMNS; p++) begin : g_column
    localparam int unsigned WRITE_PHASE = unsigned'(p) + 1;
    localparam int unsigned READ_PHASE = (WRITE_PHASE == COLUMN_READ_PHASE) ? COLUMN_SPARE_PHASE :
                                         COLUMN_READ_PHASE;

    assign column_read[p] = reading_q && at_phase[READ_PHASE];
    assign column_load[p] = reading_q && at_phase[READ_PHASE+1];

    tt_ram_sp #(
        .DEPTH       (RING_DEPTH),
        .WIDTH       (COLUMN_BITS),
        .FORCE_MACROS(1'b1),
        .READ_HOLD   (1'b0)
    ) u_column_ram (
        .clk_i  (clk_i),
        .ce_i   (column_write[p] || column_read[p]),
        .we_i   (column_write[p]),
        .addr_i (column_write[p] ? store_slot : read_slot),
        .wdata_i(column_wdata),
        .rdata_o(column_rdata[p])
    );
  end

  // WRITE WATCH
  // A stage-L write to the slot from the header read up to the last column read means the
  // record would mix two crossings, so it is answered NOT_HELD.
  logic watching;
  logic overwritten_q;
  logic header_match_q;
  logic record_ok;

  assign watching = reading_q && (at_phase[WATCH_LAST_PHASE:HEADER_READ_PHASE] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overwritten_q <= 1'b0;
    end else if (pop) begin
      overwritten_q <= 1'b0;
    end else if (watching && store_write && (store_slot == read_slot)) begin
      overwritten_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_match_q <= 1'b0;
    end else if (header_load) begin
      header_match_q <= header_rdata.complete && (header_rdata.evt == read_evt_q);
    end
  end

  assign record_ok = header_match_q && !overwritten_q;

  // RECORD BUFFERS AND SENDER
  tt_calo_ring_send u_send (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .read_i               (pop),
      .header_load_i        (header_load),
      .column_load_i        (column_load),
      .capture_i            (capture),
      .capture_ok_i         (record_ok),
      .capture_tag_i        (read_tag_q),
      .capture_evt_i        (read_evt_q),
      .capture_xid_i        (header_rdata.xid),
      .capture_link_status_i(header_rdata.link_status),
      .capture_words_i      (header_rdata.words),
      .capture_columns_i    (column_rdata),
      .held_o               (held),
      .m_axis_rec_tvalid_o  (m_axis_rec_tvalid_o),
      .m_axis_rec_tready_i  (m_axis_rec_tready_i),
      .m_axis_rec_tdata_o   (m_axis_rec_tdata_o),
      .m_axis_rec_tlast_o   (m_axis_rec_tlast_o)
  );

  // COUNTERS
  logic                  snap;
  logic [COUNT_BITS-1:0] records_ok_q;
  logic [COUNT_BITS-1:0] records_not_held_q;
  logic [COUNT_BITS-1:0] records_ok_snap_q;
  logic [COUNT_BITS-1:0] records_not_held_snap_q;
  logic                  not_held_q;  // record of this crossing

  assign snap = marker_i.valid && marker_i.snap && at_phase[POP_PHASE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_ok_q            <= '0;
      records_not_held_q      <= '0;
      records_ok_snap_q       <= '0;
      records_not_held_snap_q <= '0;
      not_held_q              <= 1'b0;
    end else begin
      if (capture) begin
        not_held_q <= !record_ok;
        if (record_ok) begin
          records_ok_q <= records_ok_q + 1'b1;
        end else begin
          records_not_held_q <= records_not_held_q + 1'b1;
        end
      end
      if (snap) begin
        records_ok_snap_q       <= records_ok_q;
        records_not_held_snap_q <= records_not_held_q;
      end
    end
  end

  // FAULTS
  tt_calo_fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else if (at_phase[LAST_PHASE]) begin
      fault_q          <= '0;
      fault_q.not_held <= reading_q && not_held_q;
    end
  end

  assign fault_o = fault_q;

  // REGISTER BUS
  // A read sampled in the phase-0 cycle of a snapshot returns the value the copy takes in that
  // cycle, because its answer can complete in phase 2.
  logic                              bus_sample;
  logic             [          11:0] bus_offset;
  logic             [COUNT_BITS-1:0] ok_view;
  logic             [COUNT_BITS-1:0] not_held_view;
  tt_calo_bus_rsp_t                  bus_rsp_q;

  assign bus_offset    = bus_req_i.addr[11:0];
  assign bus_sample    = bus_req_i.valid && !bus_rsp_q.ready;
  assign ok_view       = snap ? records_ok_q : records_ok_snap_q;
  assign not_held_view = snap ? records_not_held_q : records_not_held_snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_rsp_q <= '0;
    end else begin
      bus_rsp_q.ready <= 1'b0;
      if (bus_sample) begin
        bus_rsp_q.ready <= 1'b1;
        bus_rsp_q.err   <= 1'b0;
        bus_rsp_q.rdata <= '0;
        case (bus_offset)
          OFS_RECORDS_OK:       bus_rsp_q.rdata <= ok_view;
          OFS_RECORDS_NOT_HELD: bus_rsp_q.rdata <= not_held_view;
          default:              bus_rsp_q.err <= 1'b1;
        endcase
        if (bus_req_i.write) begin
          bus_rsp_q.err   <= 1'b1;
          bus_rsp_q.rdata <= '0;
        end
      end
    end
  end

  assign bus_rsp_o = bus_rsp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Requests accepted and records started, in order, kept for the checks alone.
  localparam int unsigned SHADOW_DEPTH = 32;
  localparam int unsigned SHADOW_BITS = $clog2(SHADOW_DEPTH);

  logic [TAG_BITS+EVT_BITS-1:0] shadow_q[SHADOW_DEPTH];
  logic [SHADOW_BITS-1:0] shadow_write_q;
  logic [SHADOW_BITS-1:0] shadow_read_q;
  logic [SHADOW_BITS:0] shadow_fill_q;
  logic expect_header_q;
  logic accept;
  logic header_transfer;
  logic slot_written_q;  // stage-L write to the read slot, phase 0 on

  assign accept          = s_axis_req_tvalid_i && s_axis_req_tready_o;
  assign header_transfer = m_axis_rec_tvalid_o && m_axis_rec_tready_i && expect_header_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_write_q  <= '0;
      shadow_read_q   <= '0;
      shadow_fill_q   <= '0;
      expect_header_q <= 1'b1;
      slot_written_q  <= 1'b0;
    end else begin
      if (accept) begin
        shadow_q[shadow_write_q] <= s_axis_req_tdata_i[TAG_BITS+EVT_BITS-1:0];
        shadow_write_q           <= shadow_write_q + 1'b1;
      end
      if (header_transfer) begin
        shadow_read_q <= shadow_read_q + 1'b1;
      end
      shadow_fill_q <= shadow_fill_q + (SHADOW_BITS + 1)'(accept) -
                       (SHADOW_BITS + 1)'(header_transfer);
      if (m_axis_rec_tvalid_o && m_axis_rec_tready_i) begin
        expect_header_q <= m_axis_rec_tlast_o;
      end
      if (pop) begin
        slot_written_q <= store_write && (store_slot == head_evt[SLOT_BITS-1:0]);
      end else if (reading_q && (at_phase[WATCH_LAST_PHASE:HEADER_READ_PHASE] != '0) &&
                   store_write && (store_slot == read_slot)) begin
        slot_written_q <= 1'b1;
      end
    end
  end

  `TT_ASSERT(beat_has_request, (m_axis_rec_tvalid_o && expect_header_q) |-> (shadow_fill_q != '0))
  `TT_ASSERT(
      answered_in_order,
      header_transfer |-> (m_axis_rec_tdata_o[TAG_BITS+EVT_BITS-1:0] == shadow_q[shadow_read_q]))
  `TT_ASSERT(shadow_in_range, shadow_fill_q <= (SHADOW_BITS + 1)'(REQ_DEPTH + N_RECORD_BUFFERS + 1))
  `TT_ASSERT(ok_slot_untouched, (capture && record_ok) |-> !slot_written_q)
`endif

  `TT_ASSERT(init_before_run, (store || finish || reading_q) |-> init_done)
  `TT_ASSERT(header_port_free, !(mark && (complete || header_read)) && !(complete && header_read))
  `TT_ASSERT(column_port_free, (column_write & column_read) == '0)
  `TT_ASSERT(column_index_phase,
             columns_i.col_valid |-> (phase == PHASE_BITS'(columns_i.col_index) + 1'b1))
  `TT_ASSERT(finish_marked, (finish && at_phase[COMPLETE_PHASE]) |-> own_mark)
  `TT_ASSERT(pop_in_phase_0, pop |-> (phase == '0))
  `TT_ASSERT(bus_one_answer, bus_rsp_q.ready |=> !bus_rsp_q.ready)
  `TT_ASSERT(fault_own_bit, (fault_q & ~OWN_FAULTS) == '0)
  `TT_COVER(completion_skipped, finish && at_phase[COMPLETE_PHASE] && complete_skip_q)
  `TT_COVER(record_ok_read, capture && record_ok)
  `TT_COVER(record_not_held_read, capture && !record_ok)
  `TT_COVER(two_records_held, held == HELD_BITS'(N_RECORD_BUFFERS))
  `TT_COVER(request_fifo_full, running && !s_axis_req_tready_o)
  `TT_ASSERT_KNOWN(pop_known, pop)
  `TT_ASSERT_KNOWN(capture_ok_known, capture ? record_ok : 1'b0)
  `TT_ASSERT_KNOWN(fault_known, fault_o)

endmodule
// verilator lint_on SYNCASYNCNET
