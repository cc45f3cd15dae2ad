// Link counters with snapshot copies and the read-only register page of the tower links.

module tt_calo_link_csr
  import tt_calo_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         snap_i,       // phase 0 of the snapshot crossing
    // events of running crossings, one cycle old
    input  logic             [N_ETA-1:0] crc_error_i,
    input  logic             [N_ETA-1:0] slip_i,
    input  logic             [N_ETA-1:0] missing_i,
    // register bus
    // Every register of the page is read-only, so the write data is not used.
    // verilator lint_off UNUSEDSIGNAL
    input  tt_calo_bus_req_t             bus_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output tt_calo_bus_rsp_t             bus_rsp_o
);

  `include "tt_assert.svh"

  localparam int unsigned OFFSET_BITS = 12;
  localparam int unsigned ROW_SELECT_BITS = 4;

  // COUNTER KINDS
  // Offsets 0x000, 0x040 and 0x080 hold one word per row, and 0x0C0 to 0xFFF are unmapped.
  localparam int unsigned N_KINDS = 3;
  localparam int unsigned KIND_CRC = 0;
  localparam int unsigned KIND_SLIP = 1;
  localparam int unsigned KIND_MISSING = 2;

  // COUNTERS
  // An event reaches the counter one cycle after its crossing's last cycle at the latest, so the
  // snapshot at phase 0 copies the counter with its pending step.
  logic [N_KINDS-1:0][N_ETA-1:0]                 step;
  logic [N_KINDS-1:0][N_ETA-1:0][COUNT_BITS-1:0] count_q;
  logic [N_KINDS-1:0][N_ETA-1:0][COUNT_BITS-1:0] count_d;
  logic [N_KINDS-1:0][N_ETA-1:0][COUNT_BITS-1:0] snapshot_q;

  assign step[KIND_CRC]     = crc_error_i;
  assign step[KIND_SLIP]    = slip_i;
  assign step[KIND_MISSING] = missing_i;

  always_comb begin
    for (int unsigned k = 0; k < N_KINDS; k++) begin
      for (int unsigned r = 0; r < N_ETA; r++) begin
        count_d[k][r] = count_q[k][r] + COUNT_BITS'(step[k][r]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      snapshot_q <= '0;
    end else begin
      count_q <= count_d;
      if (snap_i) begin
        snapshot_q <= count_d;
      end
    end
  end

  // DECODE
  logic [    OFFSET_BITS-1:2] offset;  // word offset
  logic [                1:0] kind;
  logic [ROW_SELECT_BITS-1:0] row;
  logic                       mapped;
  logic                       error;

  assign offset = bus_req_i.addr[OFFSET_BITS-1:2];
  assign kind   = offset[7:6];
  assign row    = offset[5:2];
  assign mapped = (offset[OFFSET_BITS-1:8] == '0) && (32'(kind) < N_KINDS);
  assign error  = !mapped || bus_req_i.write;

  // READ MUX
  // In the snapshot cycle the answer carries the new copy, because the register block can pass
  // it on a cycle later, when the old copy may no longer be returned.
  logic [COUNT_BITS-1:0] read_data;

  always_comb begin
    read_data = '0;
    for (int unsigned k = 0; k < N_KINDS; k++) begin
      for (int unsigned r = 0; r < N_ETA; r++) begin
        if (!error && (kind == 2'(k)) && (row == ROW_SELECT_BITS'(r))) begin
          read_data = snap_i ? count_d[k][r] : snapshot_q[k][r];
        end
      end
    end
  end

  // ANSWER
  // Every access is answered in the cycle after its request. The request is still held in the
  // answer cycle, which takes no new one.
  tt_calo_bus_rsp_t rsp_q;
  logic             take;

  assign take = bus_req_i.valid && !rsp_q.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= take;
      if (take) begin
        rsp_q.err   <= error;
        rsp_q.rdata <= read_data;
      end
    end
  end

  assign bus_rsp_o = rsp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [3:0] request_page;

  assign request_page = bus_req_i.addr[APB_ADDR_BITS-1-:4];

  `TT_ASSERT(request_on_own_page, bus_req_i.valid |-> (request_page == PAGE_LINK))
  `TT_ASSERT(request_word_aligned, bus_req_i.valid |-> (bus_req_i.addr[1:0] == 2'b00))
`endif

  `TT_ASSERT(answer_is_pulse, bus_rsp_o.ready |=> !bus_rsp_o.ready)
  `TT_ASSERT(answer_next_cycle, (bus_req_i.valid && !bus_rsp_o.ready) |=> bus_rsp_o.ready)
  `TT_ASSERT(answer_only_to_request, bus_rsp_o.ready |-> $past(bus_req_i.valid))
  `TT_ASSERT_KNOWN(answer_known, bus_rsp_o.ready)
  `TT_COVER(snapshot_read_in_snap_cycle, snap_i && take && !error)

endmodule
