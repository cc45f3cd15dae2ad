// Stale-token FIFO read by software.

module tt_token_stale
  import tt_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [TOKEN_BITS-1:0] push_token_i,
    input  logic [  XID_BITS-1:0] push_xid_i,
    input  logic                  pop_i,
    output logic                  full_o,
    output logic                  empty_o,
    output logic [TOKEN_BITS-1:0] head_token_o,
    output logic [  XID_BITS-1:0] head_xid_o
);

  `include "tt_assert.svh"

  localparam int unsigned PTR_BITS = $clog2(STALE_DEPTH);

  // STORAGE
  logic [STALE_DEPTH-1:0][TOKEN_BITS-1:0] token_q;
  logic [STALE_DEPTH-1:0][  XID_BITS-1:0] xid_q;
  logic [   PTR_BITS-1:0]                 read_ptr_q;
  logic [   PTR_BITS-1:0]                 write_ptr_q;
  logic [     PTR_BITS:0]                 count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q     <= '0;
      xid_q       <= '0;
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        token_q[write_ptr_q] <= push_token_i;
        xid_q[write_ptr_q]   <= push_xid_i;
        write_ptr_q          <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign full_o       = (count_q == (PTR_BITS + 1)'(STALE_DEPTH));
  assign empty_o      = (count_q == '0);
  assign head_token_o = token_q[read_ptr_q];
  assign head_xid_o   = xid_q[read_ptr_q];

  // ASSERTIONS
  `TT_ASSERT(no_overflow, push_i |-> !full_o)
  `TT_ASSERT(no_underflow, pop_i |-> !empty_o)
  `TT_ASSERT(count_in_range, count_q <= (PTR_BITS + 1)'(STALE_DEPTH))

endmodule
