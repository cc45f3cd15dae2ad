// Link receiver register page: bit masks, flags and fault counters with snapshot copies.

module tt_link_csr
  import tt_pkg::*;
#(
    localparam int unsigned EVENT_BITS = $clog2(CHANNEL_BITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic answer_ok_i,  // bus answers allowed
    input logic crossing_start_i,
    input logic snap_i,
    // events of running crossings
    input logic [N_CHANNELS-1:0] crc_error_i,
    input logic [N_CHANNELS-1:0] slip_i,
    input logic [N_CHANNELS-1:0] missing_i,
    input logic rate_report_i,
    input logic [N_CHANNELS-1:0][EVENT_BITS-1:0] hot_events_i,
    input logic [N_CHANNELS-1:0][EVENT_BITS-1:0] stuck_events_i,
    input logic [WORD_BITS-1:0] auto_set_i,  // valid with rate_report_i
    // rate flags
    input logic [WORD_BITS-1:0] hot_i,
    input logic [WORD_BITS-1:0] stuck1_i,
    input logic [WORD_BITS-1:0] stuck0_i,
    // masks
    output logic [WORD_BITS-1:0] sw_mask_o,
    output logic [WORD_BITS-1:0] auto_mask_o,
    // register bus
    input tt_bus_req_t bus_req_i,
    output tt_bus_rsp_t bus_rsp_o
);

  `include "tt_assert.svh"

  localparam int unsigned OFFSET_BITS = 12;
  localparam int unsigned CHANNEL_INDEX_BITS = $clog2(N_CHANNELS);
  localparam int unsigned MAX_WORD_BITS = MAX_CHANNELS * CHANNEL_BITS;

  // REGISTER GROUPS
  // Vectors sit at 0x000 + 0x20 v and counters at 0x100 + 0x40 k, one word per index.
  localparam int unsigned N_VECTORS = 5;
  localparam logic [2:0] VEC_SW_MASK = 3'd0;
  localparam logic [2:0] VEC_AUTO_MASK = 3'd1;
  localparam logic [2:0] VEC_HOT = 3'd2;
  localparam logic [2:0] VEC_STUCK1 = 3'd3;
  localparam logic [2:0] VEC_STUCK0 = 3'd4;

  localparam int unsigned N_KINDS = 5;
  localparam int unsigned KIND_CRC = 0;
  localparam int unsigned KIND_SLIP = 1;
  localparam int unsigned KIND_MISSING = 2;
  localparam int unsigned KIND_HOT = 3;
  localparam int unsigned KIND_STUCK = 4;
  localparam logic [3:0] COUNTER_FIRST_BLOCK = 4'h4;

  // BUS STATES
  localparam logic [1:0] BUS_IDLE = 2'd0;
  localparam logic [1:0] BUS_DECODE = 2'd1;
  localparam logic [1:0] BUS_ANSWER = 2'd2;

  // FAULT COUNTERS
  logic [      EVENT_BITS-1:0] step      [N_KINDS][N_CHANNELS];
  logic [FAULT_COUNT_BITS-1:0] count_q   [N_KINDS][N_CHANNELS];
  logic [FAULT_COUNT_BITS-1:0] snapshot_q[N_KINDS][N_CHANNELS];

  always_comb begin
    for (int unsigned c = 0; c < N_CHANNELS; c++) begin
      step[KIND_CRC][c]     = EVENT_BITS'(crc_error_i[c]);
      step[KIND_SLIP][c]    = EVENT_BITS'(slip_i[c]);
      step[KIND_MISSING][c] = EVENT_BITS'(missing_i[c]);
      step[KIND_HOT][c]     = rate_report_i ? hot_events_i[c] : '0;
      step[KIND_STUCK][c]   = rate_report_i ? stuck_events_i[c] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < N_KINDS; k++) begin
        for (int unsigned c = 0; c < N_CHANNELS; c++) begin
          count_q[k][c]    <= '0;
          snapshot_q[k][c] <= '0;
        end
      end
    end else begin
      for (int unsigned k = 0; k < N_KINDS; k++) begin
        for (int unsigned c = 0; c < N_CHANNELS; c++) begin
          count_q[k][c] <= count_q[k][c] + FAULT_COUNT_BITS'(step[k][c]);
          if (snap_i) begin
            snapshot_q[k][c] <= count_q[k][c];
          end
        end
      end
    end
  end

  // REQUEST
  logic [            1:0] bus_state_q;
  logic                   request_write_q;
  logic [OFFSET_BITS-1:0] request_offset_q;
  logic [           31:0] request_wdata_q;

  // DECODE
  logic                   word_aligned;
  logic                   vector_hit;
  logic                   counter_hit;
  logic [            2:0] vector_select;
  logic [            2:0] word_select;
  logic [            3:0] counter_block;
  logic [            3:0] counter_channel;
  logic [            2:0] counter_kind;
  logic                   writable;
  logic                   error;
  logic                   commit;
  logic                   write_sw_mask;
  logic                   clear_auto_mask;

  assign word_aligned = request_offset_q[1:0] == 2'b00;
  assign vector_select = request_offset_q[7:5];
  assign word_select = request_offset_q[4:2];
  assign counter_block = request_offset_q[9:6];
  assign counter_channel = request_offset_q[5:2];
  assign counter_kind = 3'(counter_block - COUNTER_FIRST_BLOCK);
  assign vector_hit = word_aligned && request_offset_q[11:8] == '0 &&
                      32'(vector_select) < N_VECTORS;
  assign counter_hit = word_aligned && request_offset_q[11:10] == '0 &&
                       counter_block >= COUNTER_FIRST_BLOCK &&
                       32'(counter_block - COUNTER_FIRST_BLOCK) < N_KINDS;
  assign writable = vector_hit && (vector_select == VEC_SW_MASK || vector_select == VEC_AUTO_MASK);
  assign error = !(vector_hit || counter_hit) || (request_write_q && !writable);
  assign commit = bus_state_q == BUS_DECODE && answer_ok_i;
  assign write_sw_mask = commit && request_write_q && !error && vector_select == VEC_SW_MASK;
  assign clear_auto_mask = commit && request_write_q && !error && vector_select == VEC_AUTO_MASK;

  // MASKS
  // Words above the build's width take the write and keep reading zero.
  logic [WORD_BITS-1:0] sw_mask_q;
  logic [WORD_BITS-1:0] auto_mask_q;
  logic [WORD_BITS-1:0] sw_mask_written;
  logic [WORD_BITS-1:0] clear_bits;
  logic [WORD_BITS-1:0] clear_now;
  logic [WORD_BITS-1:0] cleared_q;  // clears completed in this crossing

  always_comb begin
    sw_mask_written = sw_mask_q;
    clear_bits      = '0;
    for (int unsigned b = 0; b < WORD_BITS; b++) begin
      if (word_select == 3'(b / 32)) begin
        sw_mask_written[b] = request_wdata_q[b%32];
        clear_bits[b]      = request_wdata_q[b%32];
      end
    end
  end

  // The report of a window end comes late in its crossing, after the clears of that crossing,
  // which must still win over the masks it sets. So the clears of a crossing are kept until it
  // ends.
  assign clear_now = clear_auto_mask ? clear_bits : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_mask_q   <= '0;
      auto_mask_q <= '0;
      cleared_q   <= '0;
    end else begin
      if (write_sw_mask) begin
        sw_mask_q <= sw_mask_written;
      end
      auto_mask_q <= (auto_mask_q & ~clear_now) |
                     (rate_report_i ? auto_set_i & ~(cleared_q | clear_now) : '0);
      cleared_q   <= (crossing_start_i ? '0 : cleared_q) | clear_now;
    end
  end

  assign sw_mask_o   = sw_mask_q;
  assign auto_mask_o = auto_mask_q;

  // READ MUX
  logic [MAX_WORD_BITS-1:0] vector_bits;
  logic [             31:0] read_data;

  always_comb begin
    vector_bits = '0;
    case (vector_select)
      VEC_SW_MASK:   vector_bits[WORD_BITS-1:0] = sw_mask_q;
      VEC_AUTO_MASK: vector_bits[WORD_BITS-1:0] = auto_mask_q;
      VEC_HOT:       vector_bits[WORD_BITS-1:0] = hot_i;
      VEC_STUCK1:    vector_bits[WORD_BITS-1:0] = stuck1_i;
      VEC_STUCK0:    vector_bits[WORD_BITS-1:0] = stuck0_i;
      default:       vector_bits = '0;
    endcase
  end

  always_comb begin
    read_data = '0;
    if (vector_hit) begin
      read_data = vector_bits[{word_select, 5'b0}+:32];
    end else if (counter_hit && 32'(counter_channel) < N_CHANNELS) begin
      read_data = snapshot_q[counter_kind][counter_channel[CHANNEL_INDEX_BITS-1:0]];
    end
  end

  // BUS
  // The request is latched, decoded in the next cycle and answered there once the phase allows
  // it. The answer cycle ignores valid, which the register block still holds.
  tt_bus_rsp_t response_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state_q      <= BUS_IDLE;
      request_write_q  <= 1'b0;
      request_offset_q <= '0;
      request_wdata_q  <= '0;
      response_q       <= '0;
    end else begin
      response_q.ready <= 1'b0;
      case (bus_state_q)
        BUS_IDLE: begin
          if (bus_req_i.valid) begin
            request_write_q  <= bus_req_i.write;
            request_offset_q <= bus_req_i.addr[OFFSET_BITS-1:0];
            request_wdata_q  <= bus_req_i.wdata;
            bus_state_q      <= BUS_DECODE;
          end
        end
        BUS_DECODE: begin
          if (answer_ok_i) begin
            response_q.ready <= 1'b1;
            response_q.err   <= error;
            response_q.rdata <= (request_write_q || error) ? '0 : read_data;
            bus_state_q      <= BUS_ANSWER;
          end
        end
        default: begin
          bus_state_q <= BUS_IDLE;
        end
      endcase
    end
  end

  assign bus_rsp_o = response_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [3:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!bus_req_i.valid || bus_rsp_o.ready) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 4'd1;
    end
  end

  `TT_ASSERT(answer_in_bounded_time, wait_q < 4'd12)

  logic [3:0] request_page;

  assign request_page = bus_req_i.addr[APB_ADDR_BITS-1-:4];

  `TT_ASSERT(request_on_own_page, bus_req_i.valid |-> (request_page == PAGE_LINK))
`endif

  `TT_ASSERT(answer_is_pulse, bus_rsp_o.ready |=> !bus_rsp_o.ready)
  `TT_ASSERT(answer_only_to_request, bus_rsp_o.ready |-> bus_req_i.valid)
  `TT_ASSERT(request_held, (bus_req_i.valid && !bus_rsp_o.ready) |=> bus_req_i.valid)
  `TT_ASSERT_KNOWN(answer_known, bus_rsp_o.ready)

endmodule
