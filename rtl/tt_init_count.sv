// Address counter of a RAM initialisation pass that runs once after reset.

module tt_init_count #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    output logic [ADDR_BITS-1:0] addr_o,
    output logic                 done_o
);

  `include "tt_assert.svh"

  localparam logic [ADDR_BITS-1:0] LAST_ADDR = ADDR_BITS'(DEPTH - 1);

  // PASS
  logic [ADDR_BITS-1:0] addr_q;
  logic                 done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      done_q <= 1'b0;
    end else if (!done_q) begin
      addr_q <= addr_q + 1'b1;
      if (addr_q == LAST_ADDR) begin
        done_q <= 1'b1;
      end
    end
  end

  assign addr_o = addr_q;
  assign done_o = done_q;

  // ASSERTIONS
  `TT_ASSERT(addr_in_range, !done_q |-> (32'(addr_q) < DEPTH))
  `TT_ASSERT(done_stays, done_q |=> done_q)

endmodule
