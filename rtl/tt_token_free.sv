// Free-token FIFO in a single-port RAM with the head held in a register.

module tt_token_free
  import tt_pkg::*;
#(
    localparam int unsigned COUNT_BITS = TOKEN_INDEX_BITS + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        fill_i,        // initial fill, one row per cycle
    input  logic [TOKEN_INDEX_BITS-1:0] fill_addr_i,
    input  logic                        pop_i,
    input  logic                        push_i,
    input  logic [      TOKEN_BITS-1:0] push_token_i,
    output logic [      TOKEN_BITS-1:0] head_o,
    output logic                        head_valid_o,
    output logic [      COUNT_BITS-1:0] count_o
);

  `include "tt_assert.svh"

  localparam logic [TOKEN_INDEX_BITS-1:0] LAST_ROW = TOKEN_INDEX_BITS'(N_TOKENS - 1);
  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(N_TOKENS - 1);

  // STATE
  logic [TOKEN_INDEX_BITS-1:0] read_ptr_q;
  logic [TOKEN_INDEX_BITS-1:0] write_ptr_q;
  logic [      COUNT_BITS-1:0] count_q;
  logic [      TOKEN_BITS-1:0] head_q;
  logic                        head_valid_q;
  logic                        store_q;  // push waiting for its RAM write
  logic [      TOKEN_BITS-1:0] store_token_q;
  logic                        refill_q;  // head read in flight

  logic                        fill_last;
  logic                        body_empty;
  logic                        store_to_head;
  logic                        store_to_ram;
  logic                        refill;

  logic                        ram_ce;
  logic                        ram_we;
  logic [TOKEN_INDEX_BITS-1:0] ram_addr;
  logic [      TOKEN_BITS-1:0] ram_wdata;
  logic [      TOKEN_BITS-1:0] ram_rdata;

  assign fill_last = fill_i && (fill_addr_i == LAST_ROW);
  assign body_empty = (read_ptr_q == write_ptr_q);

  // STORAGE DECISION
  // A push into an empty list goes straight to the head. The refill read is held off while a
  // push is written and only starts when the head is empty, so it can never meet a pop.
  assign store_to_head = store_q && !head_valid_q && body_empty && !refill_q;
  assign store_to_ram = store_q && !store_to_head;
  assign refill = !fill_i && !store_q && !head_valid_q && !refill_q && !body_empty;

  // RAM PORT
  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = read_ptr_q;
    ram_wdata = store_token_q;
    if (fill_i) begin
      ram_ce    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = fill_addr_i;
      ram_wdata = '0;
      ram_wdata[TOKEN_INDEX_BITS-1:0] = fill_addr_i;
    end else if (store_to_ram) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = write_ptr_q;
    end else if (refill) begin
      ram_ce = 1'b1;
    end
  end

  tt_ram_sp #(
      .DEPTH(N_TOKENS),
      .WIDTH(TOKEN_BITS)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // POINTERS, HEAD AND COUNT
  // The fill writes row a with token a. Rows 1 to N_TOKENS-1 then form the body, and the
  // first refill loads token 1 into the head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q    <= '0;
      write_ptr_q   <= '0;
      count_q       <= '0;
      head_q        <= '0;
      head_valid_q  <= 1'b0;
      store_q       <= 1'b0;
      store_token_q <= '0;
      refill_q      <= 1'b0;
    end else begin
      store_q  <= push_i;
      refill_q <= refill;
      if (push_i) begin
        store_token_q <= push_token_i;
      end

      if (fill_last) begin
        read_ptr_q <= TOKEN_INDEX_BITS'(1);
      end else if (refill) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (store_to_ram) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end

      if (refill_q) begin
        head_q       <= ram_rdata;
        head_valid_q <= 1'b1;
      end else if (store_to_head) begin
        head_q       <= store_token_q;
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end

      if (fill_last) begin
        count_q <= FULL_COUNT;
      end else if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign head_o       = head_q;
  assign head_valid_o = head_valid_q;
  assign count_o      = count_q;

  // ASSERTIONS
  logic [TOKEN_INDEX_BITS-1:0] body_count;
  logic [      COUNT_BITS-1:0] held_count;
  assign body_count = write_ptr_q - read_ptr_q;
  assign held_count = COUNT_BITS'(body_count) + COUNT_BITS'(head_valid_q) +
      COUNT_BITS'(store_q) + COUNT_BITS'(refill_q);

  `TT_ASSERT(pop_needs_head, pop_i |-> head_valid_q)
  `TT_ASSERT(no_underflow, pop_i |-> (count_q != '0))
  `TT_ASSERT(no_overflow, (push_i && !pop_i) |-> (count_q < FULL_COUNT))
  `TT_ASSERT(count_in_range, count_q <= FULL_COUNT)
  `TT_ASSERT(count_matches_storage, !fill_i |-> (held_count == count_q))
  `TT_ASSERT(no_traffic_in_fill, fill_i |-> !(push_i || pop_i || store_q || refill_q))
  `TT_ASSERT(push_token_legal, push_i |-> ((push_token_i != '0) && (32'(push_token_i) < N_TOKENS)))
  `TT_ASSERT(head_token_legal, head_valid_q |-> ((head_q != '0) && (32'(head_q) < N_TOKENS)))
  `TT_ASSERT(refill_on_empty_head, refill_q |-> !head_valid_q)
  `TT_ASSERT_KNOWN(head_valid_known, head_valid_q)
  `TT_ASSERT_KNOWN(count_known, count_q)

endmodule
