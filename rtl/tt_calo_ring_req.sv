// Readout request FIFO of the storage ring, held in flops.

module tt_calo_ring_req
  import tt_calo_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                run_i,
    input  logic                s_axis_req_tvalid_i,
    output logic                s_axis_req_tready_o,
    // verilator lint_off UNUSEDSIGNAL
    // Bits 31:24 of a request are ignored.
    input  logic [REQ_BITS-1:0] s_axis_req_tdata_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                pop_i,
    output logic                empty_o,
    output logic [TAG_BITS-1:0] head_tag_o,
    output logic [EVT_BITS-1:0] head_evt_o
);

  `include "tt_assert.svh"

  localparam int unsigned INDEX_BITS = $clog2(REQ_DEPTH);
  localparam int unsigned FILL_BITS = INDEX_BITS + 1;
  localparam logic [FILL_BITS-1:0] FULL = FILL_BITS'(REQ_DEPTH);

  typedef struct packed {
    logic [TAG_BITS-1:0] tag;
    logic [EVT_BITS-1:0] evt;
  } request_t;

  // STATE
  request_t                  entries_q   [REQ_DEPTH];
  logic     [INDEX_BITS-1:0] write_ptr_q;
  logic     [INDEX_BITS-1:0] read_ptr_q;
  logic     [ FILL_BITS-1:0] fill_q;
  logic                      accept;
  request_t                  incoming;

  assign s_axis_req_tready_o = run_i && (fill_q < FULL);
  assign accept = s_axis_req_tvalid_i && s_axis_req_tready_o;
  assign incoming.tag = s_axis_req_tdata_i[EVT_BITS+:TAG_BITS];
  assign incoming.evt = s_axis_req_tdata_i[EVT_BITS-1:0];

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fill_q      <= '0;
    end else begin
      if (accept) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      fill_q <= fill_q + FILL_BITS'(accept) - FILL_BITS'(pop_i);
    end
  end

  // ENTRIES
  always_ff @(posedge clk_i) begin
    if (accept) begin
      entries_q[write_ptr_q] <= incoming;
    end
  end

  assign empty_o    = (fill_q == '0);
  assign head_tag_o = entries_q[read_ptr_q].tag;
  assign head_evt_o = entries_q[read_ptr_q].evt;

  // ASSERTIONS
  `TT_ASSERT(no_overflow, accept |-> (fill_q < FULL))
  `TT_ASSERT(no_underflow, pop_i |-> (fill_q != '0))
  `TT_ASSERT(fill_in_range, fill_q <= FULL)
  `TT_ASSERT(pointers_agree, (read_ptr_q + fill_q[INDEX_BITS-1:0]) == write_ptr_q)
  `TT_ASSERT(accept_running, accept |-> run_i)
  `TT_ASSERT_KNOWN(tready_known, s_axis_req_tready_o)
  `TT_ASSERT_KNOWN(pop_known, pop_i)

endmodule
