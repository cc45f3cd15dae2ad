// Frame check, alignment slots and arrival offset of one link channel.

module tt_link_channel
  import tt_pkg::*;
#(
    localparam int unsigned INDEX_BITS = (ALIGN_DEPTH > 1) ? $clog2(ALIGN_DEPTH) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // link port
    input  logic                         frame_valid_i,
    input  tt_frame_t                    frame_i,
    // crossing of the registered frame
    input  logic                         arrival_valid_i,
    input  logic                         arrival_run_i,
    input  logic      [  INDEX_BITS-1:0] arrival_slot_i,   // slot read in crossing c
    input  logic      [    XID_BITS-1:0] arrival_xid_i,    // A(c)
    input  logic      [    XID_BITS-1:0] arrival_local_i,  // L(c)
    // stage-A slot read
    input  logic                         read_i,
    input  logic                         flush_i,
    input  logic      [  INDEX_BITS-1:0] read_index_i,
    input  logic      [    XID_BITS-1:0] read_xid_i,       // assertions only
    output logic                         read_valid_o,
    output logic      [CHANNEL_BITS-1:0] read_payload_o,
    // events of running crossings
    output logic                         crc_error_o,
    output logic                         slip_o
);

  `include "tt_assert.svh"

  localparam int unsigned DISTANCE_BITS = INDEX_BITS + 1;
  localparam logic [DISTANCE_BITS-1:0] DEPTH = DISTANCE_BITS'(ALIGN_DEPTH);

  // INPUT REGISTER
  logic      frame_valid_q;
  tt_frame_t frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
    end else begin
      frame_valid_q <= frame_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_valid_i) begin
      frame_q <= frame_i;
    end
  end

  // CRC, WINDOW AND OFFSET
  // A frame at distance d = x - A(c) belongs to the slot read d crossings after its arrival, so
  // the ring stays in order across the 4095 to 0 wrap for any depth.
  logic                     crc_good;
  logic [     XID_BITS-1:0] distance;
  logic                     in_window;
  logic [     XID_BITS-1:0] offset;
  logic [DISTANCE_BITS-1:0] slot_sum;
  logic [   INDEX_BITS-1:0] frame_index;

  logic [15:0] crc_calc;

  tt_link_crc #(
      .DATA_BITS(FRAME_BITS - 16),
      .POLY     (CRC_POLY),
      .INIT     (CRC_INIT)
  ) u_crc (
      .data_i({frame_q.payload, frame_q.xid}),
      .crc_o (crc_calc)
  );

  assign crc_good = (crc_calc == frame_q.crc);

  assign distance = frame_q.xid - arrival_xid_i;
  assign in_window = distance != '0 && 32'(distance) <= ALIGN_DEPTH;
  assign offset = arrival_local_i - frame_q.xid;
  assign slot_sum = {1'b0, arrival_slot_i} + distance[DISTANCE_BITS-1:0];
  assign frame_index = INDEX_BITS'((slot_sum >= DEPTH) ? slot_sum - DEPTH : slot_sum);

  // CHECK STAGE REGISTERS
  logic                    check_valid_q;
  logic                    check_run_q;
  logic                    check_good_q;
  logic                    check_in_window_q;
  logic [    XID_BITS-1:0] check_offset_q;
  logic [  INDEX_BITS-1:0] check_index_q;
  logic [CHANNEL_BITS-1:0] check_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_run_q   <= 1'b0;
    end else begin
      check_valid_q <= frame_valid_q && arrival_valid_i;
      check_run_q   <= arrival_run_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_valid_q) begin
      check_good_q      <= crc_good;
      check_in_window_q <= in_window;
      check_offset_q    <= offset;
      check_index_q     <= frame_index;
      check_payload_q   <= frame_q.payload;
    end
  end

  // SLOT CHECK
  // In the read cycle the frame belongs to the new crossing, so it sees the read slot (or every
  // slot on a flush) already refilled with a placeholder and the offset already forgotten.
  logic                    slot_valid_q   [ALIGN_DEPTH];
  logic [CHANNEL_BITS-1:0] slot_payload_q [ALIGN_DEPTH];
  logic                    offset_valid_q;
  logic [    XID_BITS-1:0] offset_q;
  logic                    slot_taken;
  logic                    offset_known;
  logic                    accept;
  logic                    write;
  logic                    slip;

  assign slot_taken = slot_valid_q[check_index_q] &&
                      !(read_i && (flush_i || check_index_q == read_index_i));
  assign offset_known = offset_valid_q && !flush_i;
  assign accept = check_valid_q && check_good_q;
  assign write = accept && check_in_window_q && !slot_taken;
  assign slip = accept &&
                (!check_in_window_q || slot_taken || (offset_known && check_offset_q != offset_q));

  // SLOTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < ALIGN_DEPTH; i++) begin
        slot_valid_q[i] <= 1'b0;
      end
    end else begin
      for (int unsigned i = 0; i < ALIGN_DEPTH; i++) begin
        if (write && check_index_q == INDEX_BITS'(i)) begin
          slot_valid_q[i] <= 1'b1;
        end else if (read_i && (flush_i || read_index_i == INDEX_BITS'(i))) begin
          slot_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      slot_payload_q[check_index_q] <= check_payload_q;
    end
  end

  // ARRIVAL OFFSET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q <= 1'b0;
      offset_q       <= '0;
    end else if (accept) begin
      offset_valid_q <= 1'b1;
      offset_q       <= check_offset_q;
    end else if (flush_i) begin
      offset_valid_q <= 1'b0;
    end
  end

  // READ PORT
  logic                    read_valid_q;
  logic [CHANNEL_BITS-1:0] read_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else if (read_i) begin
      read_valid_q <= slot_valid_q[read_index_i] && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_payload_q <= slot_payload_q[read_index_i];
    end
  end

  assign read_valid_o   = read_valid_q;
  assign read_payload_o = read_payload_q;

  // EVENTS
  logic crc_error_q;
  logic slip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_error_q <= 1'b0;
      slip_q      <= 1'b0;
    end else begin
      crc_error_q <= check_valid_q && !check_good_q && check_run_q;
      slip_q      <= slip && check_run_q;
    end
  end

  assign crc_error_o = crc_error_q;
  assign slip_o      = slip_q;

  // ASSERTIONS
  logic bad_frame;

  assign bad_frame = check_valid_q && !check_good_q && !flush_i;

  `TT_ASSERT(read_index_in_range, read_i |-> (32'(read_index_i) < ALIGN_DEPTH))
  `TT_ASSERT(written_index_in_range, write |-> (32'(check_index_q) < ALIGN_DEPTH))
  `TT_ASSERT(flush_only_on_read, flush_i |-> read_i)
  `TT_ASSERT(bad_frame_keeps_offset, bad_frame |=> $stable({offset_valid_q, offset_q}))
  `TT_COVER(frame_for_read_slot, write && read_i && check_index_q == read_index_i)

`ifndef SYNTHESIS
  // A valid slot read returns the frame of exactly the aligned ID.
  logic [XID_BITS-1:0] check_xid_q;
  logic [XID_BITS-1:0] slot_xid_q  [ALIGN_DEPTH];
  logic                read_hit;

  always_ff @(posedge clk_i) begin
    if (frame_valid_q) begin
      check_xid_q <= frame_q.xid;
    end
    if (write) begin
      slot_xid_q[check_index_q] <= check_xid_q;
    end
  end

  assign read_hit = read_i && !flush_i && slot_valid_q[read_index_i];

  `TT_ASSERT(read_slot_holds_aligned_xid, read_hit |-> (slot_xid_q[read_index_i] == read_xid_i))
`endif

endmodule
