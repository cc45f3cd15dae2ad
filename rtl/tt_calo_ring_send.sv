// Record buffers of the storage ring and the beat sender of the record stream.

module tt_calo_ring_send
  import tt_calo_pkg::*;
#(
    localparam int unsigned HELD_BITS = 2
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // record reads
    input  logic                                      read_i,                 // read starts
    input  logic                                      header_load_i,
    input  logic [  N_COLUMNS-1:0]                    column_load_i,
    input  logic                                      capture_i,              // record complete
    input  logic                                      capture_ok_i,
    input  logic [   TAG_BITS-1:0]                    capture_tag_i,
    input  logic [   EVT_BITS-1:0]                    capture_evt_i,
    input  logic [   XID_BITS-1:0]                    capture_xid_i,
    input  logic [    MAX_ETA-1:0]                    capture_link_status_i,
    input  logic [      N_OUT-1:0][OUT_WORD_BITS-1:0] capture_words_i,
    input  logic [  N_COLUMNS-1:0][  COLUMN_BITS-1:0] capture_columns_i,
    output logic [  HELD_BITS-1:0]                    held_o,
    // record stream
    output logic                                      m_axis_rec_tvalid_o,
    input  logic                                      m_axis_rec_tready_i,
    output logic [RECORD_BITS-1:0]                    m_axis_rec_tdata_o,
    output logic                                      m_axis_rec_tlast_o
);

  `include "tt_assert.svh"

  localparam int unsigned BEAT_BITS = 4;
  localparam logic [BEAT_BITS-1:0] LAST_BEAT = BEAT_BITS'(N_COLUMNS);
  localparam logic [HELD_BITS-1:0] HELD_MAX = HELD_BITS'(N_RECORD_BUFFERS);

  typedef struct packed {
    logic [TAG_BITS-1:0]                 tag;
    logic [EVT_BITS-1:0]                 evt;
    logic [XID_BITS-1:0]                 xid;
    logic [MAX_ETA-1:0]                  link_status;
    logic [N_OUT-1:0][OUT_WORD_BITS-1:0] words;
  } record_info_t;

  typedef struct packed {
    logic [RECORD_BITS-1:192]            zero_high;
    logic [N_OUT-1:0][OUT_WORD_BITS-1:0] words;
    logic [MAX_ETA-1:0]                  link_status;
    logic [47:40]                        zero_low;
    logic [3:0]                          status;
    logic [XID_BITS-1:0]                 xid;
    logic [TAG_BITS-1:0]                 tag;
    logic [EVT_BITS-1:0]                 evt;
  } header_beat_t;

  // BUFFERS
  // Two records can be held. The buffer filled next is always the one after the oldest held
  // record, so a read only starts into a buffer whose last beat has left. The RAM read data is
  // taken in the cycle after each read, because the macros do not hold it over a write.
  record_info_t info_q[N_RECORD_BUFFERS];
  logic [N_COLUMNS-1:0][COLUMN_BITS-1:0] columns_q[N_RECORD_BUFFERS];
  logic [N_RECORD_BUFFERS-1:0] filled_q;  // captured, beats still to load
  logic [N_RECORD_BUFFERS-1:0] ok_q;
  logic fill_q;
  logic send_q;
  logic [BEAT_BITS-1:0] beat_q;
  logic [HELD_BITS-1:0] held_q;
  record_info_t incoming;

  assign incoming.tag         = capture_tag_i;
  assign incoming.evt         = capture_evt_i;
  assign incoming.xid         = capture_xid_i;
  assign incoming.link_status = capture_link_status_i;
  assign incoming.words       = capture_words_i;

  always_ff @(posedge clk_i) begin
    if (header_load_i) begin
      info_q[fill_q] <= incoming;
    end
    for (int unsigned p = 0; p < N_COLUMNS; p++) begin
      if (column_load_i[p]) begin
        columns_q[fill_q][p] <= capture_columns_i[p];
      end
    end
  end

  // BEAT SELECTION
  record_info_t                   send_info;
  logic                           send_ok;
  header_beat_t                   header_beat;
  logic         [RECORD_BITS-1:0] beat_data;
  logic                           beat_last;
  logic                           load;
  logic                           transfer;
  logic                           record_done;

  assign send_info = info_q[send_q];
  assign send_ok   = ok_q[send_q];

  always_comb begin
    header_beat        = '0;
    header_beat.evt    = send_info.evt;
    header_beat.tag    = send_info.tag;
    header_beat.status = send_ok ? STATUS_OK : STATUS_NOT_HELD;
    if (send_ok) begin
      header_beat.xid         = send_info.xid;
      header_beat.link_status = send_info.link_status;
      header_beat.words       = send_info.words;
    end
  end

  always_comb begin
    beat_data = '0;
    if (beat_q == '0) begin
      beat_data = header_beat;
    end else begin
      beat_data[COLUMN_BITS-1:0] = columns_q[send_q][COLUMN_INDEX_BITS'(beat_q-1'b1)];
    end
  end

  assign beat_last = (beat_q == LAST_BEAT) || !send_ok;

  // OUTPUT REGISTER
  logic                   tvalid_q;
  logic                   tlast_q;
  logic [RECORD_BITS-1:0] tdata_q;

  assign transfer    = tvalid_q && m_axis_rec_tready_i;
  assign load        = filled_q[send_q] && (!tvalid_q || m_axis_rec_tready_i);
  assign record_done = transfer && tlast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      tlast_q  <= 1'b0;
      tdata_q  <= '0;
      beat_q   <= '0;
      send_q   <= 1'b0;
    end else if (load) begin
      tvalid_q <= 1'b1;
      tlast_q  <= beat_last;
      tdata_q  <= beat_data;
      if (beat_last) begin
        beat_q <= '0;
        send_q <= !send_q;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end else if (transfer) begin
      tvalid_q <= 1'b0;
    end
  end

  assign m_axis_rec_tvalid_o = tvalid_q;
  assign m_axis_rec_tdata_o  = tdata_q;
  assign m_axis_rec_tlast_o  = tlast_q;

  // HELD RECORDS
  // A record is held from its read until the cycle of its last transfer, inclusive.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
      fill_q   <= 1'b0;
      ok_q     <= '0;
      held_q   <= '0;
    end else begin
      for (int unsigned b = 0; b < N_RECORD_BUFFERS; b++) begin
        if (capture_i && (fill_q == 1'(b))) begin
          filled_q[b] <= 1'b1;
          ok_q[b]     <= capture_ok_i;
        end else if (load && beat_last && (send_q == 1'(b))) begin
          filled_q[b] <= 1'b0;
        end
      end
      if (capture_i) begin
        fill_q <= !fill_q;
      end
      held_q <= held_q + HELD_BITS'(read_i) - HELD_BITS'(record_done);
    end
  end

  assign held_o = held_q;

  // ASSERTIONS
  logic capturing_q;  // between a read and its capture

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capturing_q <= 1'b0;
    end else if (read_i) begin
      capturing_q <= 1'b1;
    end else if (capture_i) begin
      capturing_q <= 1'b0;
    end
  end

  `TT_ASSERT(read_has_room, read_i |-> (held_q < HELD_MAX))
  `TT_ASSERT(held_in_range, held_q <= HELD_MAX)
  `TT_ASSERT(capture_after_read, capture_i |-> (capturing_q && !read_i))
  `TT_ASSERT(read_after_capture, read_i |-> !capturing_q)
  `TT_ASSERT(capture_into_free, capture_i |-> !filled_q[fill_q])
  `TT_ASSERT(load_into_free,
             (header_load_i || (column_load_i != '0)) |-> (capturing_q && !filled_q[fill_q]))
  `TT_ASSERT(beat_needs_record, tvalid_q |-> (held_q != '0))
  `TT_ASSERT(held_accounting, held_q == HELD_BITS'(capturing_q) + HELD_BITS'(unsigned'($countones
             (filled_q))) + HELD_BITS'(tvalid_q && tlast_q))
  `TT_ASSERT(buffers_in_order, (fill_q ^ send_q) == ^filled_q)
  `TT_ASSERT(beat_in_range, beat_q <= LAST_BEAT)
  `TT_ASSERT(stream_stable, (tvalid_q && !m_axis_rec_tready_i) |=> (tvalid_q && $stable(tdata_q)
                            && $stable(tlast_q)))
  `TT_ASSERT_KNOWN(tvalid_known, m_axis_rec_tvalid_o)
  `TT_ASSERT_KNOWN(tlast_known, m_axis_rec_tvalid_o ? m_axis_rec_tlast_o : 1'b0)
  `TT_ASSERT_KNOWN(tdata_known, m_axis_rec_tvalid_o ? m_axis_rec_tdata_o : '0)

endmodule
