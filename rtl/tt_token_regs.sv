// Token page registers, return and stale counters with their snapshot copies.

module tt_token_regs
  import tt_pkg::*;
#(
    localparam int unsigned COUNT_BITS = TOKEN_INDEX_BITS + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,  // unit initialised
    input logic read_window_i,  // read state is stable to the crossing end
    input logic snapshot_i,
    // events
    input logic [N_RETURN_PORTS-1:0] count_valid_i,
    input logic [N_RETURN_PORTS-1:0] count_unknown_i,
    input logic [N_RETURN_PORTS-1:0] count_duplicate_i,
    input logic count_stale_i,  // a cycle after the scan, in phase 0 of the next crossing
    // live values
    input logic copy_i,  // counts are final for the crossing
    input logic [COUNT_BITS-1:0] free_count_i,
    input logic [COUNT_BITS-1:0] allocated_count_i,
    // stale FIFO head
    input logic stale_empty_i,
    input logic [TOKEN_BITS-1:0] stale_token_i,
    input logic [XID_BITS-1:0] stale_xid_i,
    output logic stale_pop_o,
    // reclaim through the return arbiter
    output logic reclaim_request_o,
    output tt_return_t reclaim_data_o,
    input logic reclaim_accept_i,
    input tt_bus_req_t bus_req_i,
    output tt_bus_rsp_t bus_rsp_o
);

  `include "tt_assert.svh"

  // REGISTER OFFSETS
  localparam logic [11:0] OFFSET_RECLAIM = 12'h000;
  localparam logic [11:0] OFFSET_STALE = 12'h004;
  localparam logic [11:0] OFFSET_FREE_COUNT = 12'h008;
  localparam logic [11:0] OFFSET_ALLOCATED_COUNT = 12'h00C;
  localparam logic [7:0] BLOCK_RET_VALID = 8'h10;  // offset bits 11:4, source in bits 3:2
  localparam logic [7:0] BLOCK_RET_UNKNOWN = 8'h12;
  localparam logic [7:0] BLOCK_RET_DUPLICATE = 8'h14;
  localparam logic [11:0] OFFSET_STALE_FOUND = 12'h160;

  typedef logic [FAULT_COUNT_BITS-1:0] counter_t;

  // COUNTERS
  counter_t [N_RETURN_PORTS-1:0] valid_q;
  counter_t [N_RETURN_PORTS-1:0] unknown_q;
  counter_t [N_RETURN_PORTS-1:0] duplicate_q;
  counter_t                      stale_found_q;
  counter_t [N_RETURN_PORTS-1:0] valid_snap_q;
  counter_t [N_RETURN_PORTS-1:0] unknown_snap_q;
  counter_t [N_RETURN_PORTS-1:0] duplicate_snap_q;
  counter_t                      stale_found_snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      unknown_q     <= '0;
      duplicate_q   <= '0;
      stale_found_q <= '0;
    end else begin
      for (int unsigned s = 0; s < N_RETURN_PORTS; s++) begin
        if (count_valid_i[s]) begin
          valid_q[s] <= valid_q[s] + 1'b1;
        end
        if (count_unknown_i[s]) begin
          unknown_q[s] <= unknown_q[s] + 1'b1;
        end
        if (count_duplicate_i[s]) begin
          duplicate_q[s] <= duplicate_q[s] + 1'b1;
        end
      end
      if (count_stale_i) begin
        stale_found_q <= stale_found_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_snap_q       <= '0;
      unknown_snap_q     <= '0;
      duplicate_snap_q   <= '0;
      stale_found_snap_q <= '0;
    end else if (snapshot_i) begin
      valid_snap_q       <= valid_q;
      unknown_snap_q     <= unknown_q;
      duplicate_snap_q   <= duplicate_q;
      stale_found_snap_q <= stale_found_q + counter_t'(count_stale_i);
    end
  end

  // LIVE COPIES
  // The counts are copied once they are final for the crossing, so every read of a crossing
  // returns the same value. Reads start a cycle after the initialisation, when the copies
  // already hold the filled list.
  logic [COUNT_BITS-1:0] free_copy_q;
  logic [COUNT_BITS-1:0] allocated_copy_q;
  logic                  ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_copy_q      <= '0;
      allocated_copy_q <= '0;
      ready_q          <= 1'b0;
    end else begin
      ready_q <= ready_i;
      if (copy_i) begin
        free_copy_q      <= free_count_i;
        allocated_copy_q <= allocated_count_i;
      end
    end
  end

  // REQUEST DECODE
  tt_bus_rsp_t        response_q;
  logic               answered_q;
  logic               pending;
  logic        [11:0] offset;
  logic        [ 1:0] source;
  logic               is_reclaim_write;
  logic               take;
  logic               mapped;
  logic               writable;
  logic        [31:0] read_data;

  // The cycle of an answer and the one after it are masked, because the register block
  // may still hold valid for a cycle after it saw ready.
  assign pending = bus_req_i.valid && !response_q.ready && !answered_q;
  assign offset = bus_req_i.addr[11:0];
  assign source = offset[3:2];
  assign is_reclaim_write = bus_req_i.write && (offset == OFFSET_RECLAIM);

  assign reclaim_request_o = pending && ready_i && is_reclaim_write;
  assign reclaim_data_o = tt_return_t'(bus_req_i.wdata);

  // Reads are taken only inside the read window. Snapshot copies and the stale FIFO change at
  // the crossing boundary, so a read answered in the window returns what the crossing holds.
  assign take = pending && ready_q && read_window_i && !is_reclaim_write;

  always_comb begin
    mapped    = 1'b1;
    writable  = 1'b0;
    read_data = '0;
    if (offset[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (offset == OFFSET_RECLAIM) begin
      writable = 1'b1;
    end else if (offset == OFFSET_STALE) begin
      if (!stale_empty_i) begin
        read_data = {1'b1, 7'b0, stale_token_i, stale_xid_i};
      end
    end else if (offset == OFFSET_FREE_COUNT) begin
      read_data = 32'(free_copy_q);
    end else if (offset == OFFSET_ALLOCATED_COUNT) begin
      read_data = 32'(allocated_copy_q);
    end else if (offset[11:4] == BLOCK_RET_VALID) begin
      read_data = valid_snap_q[source];
    end else if (offset[11:4] == BLOCK_RET_UNKNOWN) begin
      read_data = unknown_snap_q[source];
    end else if (offset[11:4] == BLOCK_RET_DUPLICATE) begin
      read_data = duplicate_snap_q[source];
    end else if (offset == OFFSET_STALE_FOUND) begin
      read_data = stale_found_snap_q;
    end else begin
      mapped = 1'b0;
    end
  end

  assign stale_pop_o = take && !bus_req_i.write && (offset == OFFSET_STALE) && !stale_empty_i;

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= '0;
      answered_q <= 1'b0;
    end else begin
      response_q.ready <= take;
      response_q.err   <= take && (!mapped || (bus_req_i.write && !writable));
      response_q.rdata <= (take && !bus_req_i.write) ? read_data : '0;
      answered_q       <= bus_rsp_o.ready;
    end
  end

  always_comb begin
    bus_rsp_o       = response_q;
    bus_rsp_o.ready = response_q.ready || reclaim_accept_i;
  end

  // ASSERTIONS
  `TT_ASSERT(reclaim_accept_requested, reclaim_accept_i |-> reclaim_request_o)
  `TT_ASSERT(one_answer, !(response_q.ready && reclaim_accept_i))
  `TT_ASSERT(ready_pulse, bus_rsp_o.ready |=> !bus_rsp_o.ready)
  `TT_ASSERT(answer_requested, response_q.ready |-> bus_req_i.valid)
  `TT_ASSERT(pop_only_in_window, stale_pop_o |-> read_window_i)
  `TT_ASSERT_KNOWN(ready_known, bus_rsp_o.ready)

endmodule
