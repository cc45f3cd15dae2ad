// Frame check, arrival offset, slot reservations and input buffers of one tower link.

module tt_calo_link_check
  import tt_calo_pkg::*;
#(
    localparam int unsigned INDEX_BITS = $clog2(ALIGN_DEPTH),
    localparam int unsigned SLOT_BITS  = ROW_BITS + XID_BITS
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // link port
    input  logic                               frame_valid_i,
    input  tt_calo_in_frame_t                  frame_i,
    // crossing in progress
    input  logic                               crossing_valid_i,
    input  logic                               crossing_start_i,  // phase 0, slot read
    input  logic                               flush_i,           // ID jump, with crossing_start_i
    input  logic                               parity_i,
    input  logic              [  XID_BITS-1:0] aligned_xid_i,     // A(c)
    input  logic              [INDEX_BITS-1:0] read_index_i,      // slot read in this crossing
    // slot write of the previous crossing's frame
    input  logic                               write_slot_i,
    output logic                               write_o,
    output logic              [INDEX_BITS-1:0] write_index_o,
    output logic              [ SLOT_BITS-1:0] write_data_o,
    // slot read, from phase 1 on
    output logic                               read_valid_o,
    // events of this cycle
    output logic                               crc_error_o,
    output logic                               slip_o
);

  `include "tt_assert.svh"

  localparam int unsigned SLOT_SPAN = 2 ** INDEX_BITS;
  localparam int unsigned DISTANCE_BITS = INDEX_BITS + 1;
  localparam logic [DISTANCE_BITS-1:0] DEPTH = DISTANCE_BITS'(ALIGN_DEPTH);
  localparam logic [SLOT_SPAN-1:0] USED_SLOTS = {SLOT_SPAN{1'b1}} >> (SLOT_SPAN - ALIGN_DEPTH);

  // CRC
  // The check runs in the arrival cycle, because the events of a frame presented at phase 8 must
  // reach the fault register of its own crossing at the next phase 0.
  logic [15:0] crc_calc;
  logic        present;
  logic        good;

  tt_link_crc #(
      .DATA_BITS(ROW_BITS + XID_BITS),
      .POLY     (CRC_POLY),
      .INIT     (CRC_INIT)
  ) u_crc (
      .data_i({frame_i.payload, frame_i.xid}),
      .crc_o (crc_calc)
  );

  assign present = frame_valid_i && crossing_valid_i;
  assign good    = present && (crc_calc == frame_i.crc);

  // SECOND FRAME
  logic seen_q;
  logic seen;
  logic first;

  assign seen  = seen_q && !crossing_start_i;
  assign first = good && !seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else begin
      seen_q <= seen || good;
    end
  end

  // WINDOW AND TARGET SLOT
  // The slot read d crossings from now is d places on in the ring, which keeps the order across
  // the 4095 to 0 wrap at any depth.
  logic [     XID_BITS-1:0] distance;
  logic                     in_window;
  logic [DISTANCE_BITS-1:0] slot_sum;
  logic [   INDEX_BITS-1:0] target;

  assign distance  = frame_i.xid - aligned_xid_i;
  assign in_window = (distance != '0) && (32'(distance) <= ALIGN_DEPTH);
  assign slot_sum  = {1'b0, read_index_i} + distance[DISTANCE_BITS-1:0];
  assign target    = INDEX_BITS'((slot_sum >= DEPTH) ? slot_sum - DEPTH : slot_sum);

  // ARRIVAL OFFSET
  // The offset L(c) - x is kept as the distance x - A(c), which differs from it by the alignment
  // latency, because the unit has no copy of the latency. A latency change forgets the offset
  // through the ID jump it causes, except when a crossing-ID load in the same crossing cancels
  // the jump.
  logic                offset_valid_q;
  logic [XID_BITS-1:0] offset_q;
  logic                moved;

  assign moved = offset_valid_q && !flush_i && (distance != offset_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q <= 1'b0;
      offset_q       <= '0;
    end else if (first) begin
      offset_valid_q <= 1'b1;
      offset_q       <= distance;
    end else if (flush_i) begin
      offset_valid_q <= 1'b0;
    end
  end

  // SLOT FLAGS
  // A flag is set when a frame wins its slot, ahead of the RAM write in the next crossing. In the
  // read cycle a frame already belongs to the new crossing, so the read slot (or every slot on a
  // flush) is a placeholder for it.
  logic [SLOT_SPAN-1:0] reserved_q;
  logic                 taken;
  logic                 reserve;

  assign taken = reserved_q[target] && !(crossing_start_i && (flush_i || (target == read_index_i)));
  assign reserve = first && in_window && !taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned i = 0; i < SLOT_SPAN; i++) begin
        if (reserve && (target == INDEX_BITS'(i))) begin
          reserved_q[i] <= 1'b1;
        end else if (crossing_start_i && (flush_i || (read_index_i == INDEX_BITS'(i)))) begin
          reserved_q[i] <= 1'b0;
        end
      end
    end
  end

  logic read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else if (crossing_start_i) begin
      read_valid_q <= reserved_q[read_index_i] && !flush_i;
    end
  end

  assign read_valid_o = read_valid_q;

  // INPUT BUFFERS
  // A frame that wins its slot in crossing c waits in buffer c mod 2 for the link's write cycle
  // early in crossing c+1, before any slot read of c+1. Two buffers are needed because the next
  // good frame can arrive at phase 0 of c+1, before that write.
  logic [1:0]                 buffer_valid_q;
  logic [1:0][INDEX_BITS-1:0] buffer_index_q;
  logic [1:0][ SLOT_BITS-1:0] buffer_data_q;
  logic                       older;

  assign older = !parity_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
    end else begin
      if (reserve) begin
        buffer_valid_q[parity_i] <= 1'b1;
      end
      if (write_slot_i || flush_i) begin
        buffer_valid_q[older] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve) begin
      buffer_index_q[parity_i] <= target;
      buffer_data_q[parity_i]  <= {frame_i.payload, frame_i.xid};
    end
  end

  assign write_o       = write_slot_i && buffer_valid_q[older] && !flush_i;
  assign write_index_o = buffer_index_q[older];
  assign write_data_o  = buffer_data_q[older];

  // EVENTS
  assign crc_error_o   = present && !good;
  assign slip_o        = (good && seen) || (first && (moved || !in_window || taken));

  // ASSERTIONS
  `TT_ASSERT(flush_only_at_start, flush_i |-> crossing_start_i)
  `TT_ASSERT(buffer_free_at_start, crossing_start_i |-> !buffer_valid_q[parity_i])
  `TT_ASSERT(reserve_in_range, reserve |-> (32'(target) < ALIGN_DEPTH))
  `TT_ASSERT(flags_in_range, (reserved_q & ~USED_SLOTS) == '0)
  `TT_ASSERT(reserve_buffered, reserve |=> buffer_valid_q[$past(parity_i)])
  `TT_ASSERT(reserve_flagged, reserve |=> reserved_q[$past(target)])
  `TT_ASSERT(one_event_per_frame, !(crc_error_o && slip_o))
  `TT_ASSERT_KNOWN(events_known, {crc_error_o, slip_o, write_o})
  `TT_COVER(second_frame_dropped, good && seen)
  `TT_COVER(slot_taken, first && in_window && taken)
  `TT_COVER(reserve_at_depth, reserve && (32'(distance) == ALIGN_DEPTH))
  `TT_COVER(both_buffers_held, buffer_valid_q == 2'b11)

endmodule
