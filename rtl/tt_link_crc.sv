// CRC-16 check of one link frame.

module tt_link_crc
  import tt_pkg::*;
(
    input  tt_frame_t frame_i,
    output logic      good_o
);

  `include "tt_assert.svh"

  localparam int unsigned CRC_BITS = $bits(frame_i.crc);
  localparam int unsigned DATA_BITS = FRAME_BITS - CRC_BITS;

  logic [DATA_BITS-1:0] data;
  logic [ CRC_BITS-1:0] remainder;
  logic                 feedback;

  assign data = {frame_i.payload, frame_i.xid};

  // SERIAL DIVISION, MOST SIGNIFICANT BIT FIRST
  always_comb begin
    remainder = CRC_INIT;
    feedback  = 1'b0;
    for (int b = DATA_BITS - 1; b >= 0; b--) begin
      feedback  = remainder[CRC_BITS-1] ^ data[b];
      remainder = {remainder[CRC_BITS-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
  end

  assign good_o = (remainder == frame_i.crc);

endmodule
