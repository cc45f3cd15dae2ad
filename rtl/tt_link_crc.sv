// CRC-16 of a link frame's payload and crossing ID.

module tt_link_crc #(
    parameter int unsigned DATA_BITS = 28,
    parameter logic [15:0] POLY = 16'h1021,  // x^16+x^12+x^5+1
    parameter logic [15:0] INIT = 16'hFFFF
) (
    input  logic [DATA_BITS-1:0] data_i,
    output logic [         15:0] crc_o
);

  logic [15:0] remainder;
  logic        feedback;

  // SERIAL DIVISION, MOST SIGNIFICANT BIT FIRST
  always_comb begin
    remainder = INIT;
    feedback  = 1'b0;
    for (int b = DATA_BITS - 1; b >= 0; b--) begin
      feedback  = remainder[15] ^ data_i[b];
      remainder = {remainder[14:0], 1'b0} ^ (feedback ? POLY : '0);
    end
  end

  assign crc_o = remainder;

endmodule
