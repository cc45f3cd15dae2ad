// Simulation checks of token conservation and exclusive ownership, bound into tt_token.

module tt_token_sva
  import tt_pkg::*;
#(
    localparam int unsigned COUNT_BITS = TOKEN_INDEX_BITS + 1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_last_i,
    input logic                           init_done_i,
    input logic                           issue_i,
    input logic          [TOKEN_BITS-1:0] head_i,
    input logic                           free_push_i,
    input logic          [TOKEN_BITS-1:0] free_token_i,
    input logic          [COUNT_BITS-1:0] free_count_i,
    input logic          [COUNT_BITS-1:0] allocated_i,
    input tt_token_msg_t                  marker_push_i,
    input tt_token_msg_t                  release_i,
    input logic                           lookup_i,
    input logic          [TOKEN_BITS-1:0] lookup_token_i,
    input logic                           row_outstanding_i,
    input logic                           row_returned_i
);

  `include "tt_assert.svh"

  function automatic logic token_legal(logic [TOKEN_BITS-1:0] token);
    return (token != '0) && (32'(token) < N_TOKENS);
  endfunction

  function automatic logic [TOKEN_INDEX_BITS-1:0] index(logic [TOKEN_BITS-1:0] token);
    return token[TOKEN_INDEX_BITS-1:0];
  endfunction

  // SHADOW SETS
  // Built from the pops and pushes alone, so a free list that loses, duplicates or corrupts
  // a token disagrees with them at its next pop or in the count.
  logic [N_TOKENS-1:0] free_q;
  logic [N_TOKENS-1:0] outstanding_q;
  logic [N_TOKENS-1:0] marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q        <= '0;
      outstanding_q <= '0;
      marked_q      <= '0;
    end else if (init_last_i) begin
      free_q        <= ~N_TOKENS'(1);
      outstanding_q <= '0;
      marked_q      <= '0;
    end else begin
      if (issue_i) begin
        free_q[index(head_i)]        <= 1'b0;
        outstanding_q[index(head_i)] <= 1'b1;
      end
      if (free_push_i) begin
        free_q[index(free_token_i)]        <= 1'b1;
        outstanding_q[index(free_token_i)] <= 1'b0;
        marked_q[index(free_token_i)]      <= 1'b0;
      end
      if (marker_push_i.valid) begin
        marked_q[index(marker_push_i.token)] <= 1'b1;
      end
    end
  end

  // CONSERVATION
  int free_total;
  int outstanding_total;

  assign free_total        = $countones(free_q);
  assign outstanding_total = $countones(outstanding_q);

  `TT_ASSERT(token_conservation,
             ({1'b0, free_count_i} + {1'b0, allocated_i}) == (COUNT_BITS + 1)'(N_TOKENS))
  `TT_ASSERT(free_count_matches, init_done_i |-> (free_total == int'(free_count_i)))
  `TT_ASSERT(allocated_matches, init_done_i |-> (outstanding_total + 1 == int'(allocated_i)))

  // EXCLUSIVE OWNERSHIP
  // The state row read for a return must agree with the shadow sets.
  logic [TOKEN_INDEX_BITS-1:0] head_index;
  logic [TOKEN_INDEX_BITS-1:0] push_index;
  logic [TOKEN_INDEX_BITS-1:0] lookup_index;
  logic                        head_free;
  logic                        push_legal;
  logic                        push_allocated;
  logic                        row_owner;

  assign head_index = index(head_i);
  assign push_index = index(free_token_i);
  assign lookup_index = index(lookup_token_i);
  assign head_free = token_legal(head_i) && free_q[head_index] && !outstanding_q[head_index];
  assign push_legal = token_legal(free_token_i);
  assign push_allocated = push_legal && !free_q[push_index] && outstanding_q[push_index];
  assign row_owner = (row_outstanding_i == outstanding_q[lookup_index]) &&
      !(row_outstanding_i && free_q[lookup_index]);

  `TT_ASSERT(issue_of_free_token, issue_i |-> head_free)
  `TT_ASSERT(free_of_allocated_token, free_push_i |-> push_allocated)
  `TT_ASSERT(row_matches_owner, (lookup_i && init_done_i) |-> row_owner)
  `TT_ASSERT(issued_never_free, issue_i |=> !free_q[$past(head_index)])

  // RELEASE MARKERS
  logic [TOKEN_INDEX_BITS-1:0] marker_index;
  logic [TOKEN_INDEX_BITS-1:0] release_index;
  logic                        marker_legal;
  logic                        marker_new;
  logic                        release_marked;

  assign marker_index = index(marker_push_i.token);
  assign release_index = index(release_i.token);
  assign marker_legal = token_legal(marker_push_i.token);
  assign marker_new = marker_legal && outstanding_q[marker_index] && !marked_q[marker_index];
  assign release_marked = token_legal(release_i.token) && marked_q[release_index];

  `TT_ASSERT(marker_of_outstanding, marker_push_i.valid |-> marker_new)
  `TT_ASSERT(release_of_marker, release_i.valid |-> release_marked)
  `TT_ASSERT(release_frees_token,
             release_i.valid |-> (free_push_i && (free_token_i == release_i.token)))
  `TT_ASSERT(row_returned_marked,
             (lookup_i && init_done_i) |-> (row_returned_i == marked_q[lookup_index]))

endmodule

bind tt_token tt_token_sva u_token_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .init_last_i      (init_last),
    .init_done_i      (init_done),
    .issue_i          (issue),
    .head_i           (head),
    .free_push_i      (free_push),
    .free_token_i     (free_token),
    .free_count_i     (free_count),
    .allocated_i      (allocated_q),
    .marker_push_i    (marker_push_o),
    .release_i        (release_i),
    .lookup_i         (current_lookup),
    .lookup_token_i   (current_token),
    .row_outstanding_i(row.outstanding),
    .row_returned_i   (row.returned)
);
