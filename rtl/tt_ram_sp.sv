// Single-port RAM wrapper with registered read data.

module tt_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] addr_i,
    input  logic [WIDTH-1:0]     wdata_i,
    output logic [WIDTH-1:0]     rdata_o
);

`include "tt_assert.svh"

  // BEHAVIOURAL ARRAY
  // Read data is held across write cycles and idle cycles, as the macro does.
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  // ASSERTIONS
  `TT_ASSERT(addr_in_range, ce_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)
  `TT_ASSERT_KNOWN(ce_known, ce_i, clk_i, 1'b1)

endmodule
