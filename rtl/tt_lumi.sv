// Luminosity tables with read-modify-write accumulation, and per-class input counters.

// Pages 7 to 15 are read-only, so the write data is not used.
// verilator lint_off UNUSEDSIGNAL
module tt_lumi
  import tt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [PHASE_BITS-1:0] phase_i,
    input  tt_cfg_lumi_t                   cfg_i,
    input  tt_class_res_t                  class_res_i,
    input  logic          [ LUMI_BITS-1:0] lumi_i,
    input  logic          [  POL_BITS-1:0] polarization_i,
    input  tt_bus_req_t                    bus_req_i,
    output tt_bus_rsp_t                    bus_rsp_o,
    output logic                           lumi_busy_o,
    output logic                           snap_busy_o,
    output logic                           init_done_o
);
  // verilator lint_on UNUSEDSIGNAL

  `include "tt_assert.svh"

  localparam int unsigned HIGH_BITS = EVENT_COUNT_BITS - 32;
  localparam int unsigned N_BIN_PAGES = 8;
  localparam int unsigned BIN_PAGE_BITS = 3;
  localparam logic [11:0] INPUT_COUNT_END = 12'h200;

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_BIN_READ,
    BUS_DONE
  } bus_state_e;

  // LOCAL PHASE
  logic [    PHASES-1:0] at_phase;
  logic [PHASE_BITS-1:0] phase;  // checked only

  tt_phase_copy u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .at_phase_o(at_phase),
      .phase_o   (phase)
  );

  // BIN TABLES
  logic                        bin_read_req;
  logic [   LUMI_BIN_BITS-1:0] bin_read_bin_q;
  logic                        bin_read_ack;
  logic [EVENT_COUNT_BITS-1:0] bin_read_sum;

  tt_lumi_acc u_acc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .at_phase_i    (at_phase),
      .cfg_i         (cfg_i),
      .class_res_i   (class_res_i),
      .lumi_i        (lumi_i),
      .polarization_i(polarization_i),
      .read_req_i    (bin_read_req),
      .read_bin_i    (bin_read_bin_q),
      .read_ack_o    (bin_read_ack),
      .read_sum_o    (bin_read_sum),
      .busy_o        (lumi_busy_o),
      .init_done_o   (init_done_o)
  );

  // INPUT COUNTERS
  logic [      CLASS_BITS-1:0] count_class;
  logic [EVENT_COUNT_BITS-1:0] count_value;

  tt_lumi_inputs u_inputs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .at_phase_i  (at_phase),
      .class_res_i (class_res_i),
      .read_class_i(count_class),
      .read_count_o(count_value)
  );

  // Input counter snapshots are flop copies taken in one cycle.
  assign snap_busy_o = 1'b0;

  // REGISTER BUS
  // Page 7 and each of pages 8 to 15 keep their own high-word latch.
  logic        [    HIGH_BITS-1:0] count_latch_q;
  logic        [    HIGH_BITS-1:0] bin_latch_q   [N_BIN_PAGES];

  logic        [             11:0] offset;
  logic                            word_aligned;
  logic                            hit_count;
  logic                            hit_bin;
  logic                            high_word;
  logic        [BIN_PAGE_BITS-1:0] bin_page;
  logic        [BIN_PAGE_BITS-1:0] bin_page_q;
  bus_state_e                      bus_state_q;
  tt_bus_rsp_t                     bus_rsp_q;

  assign offset = bus_req_i.addr[11:0];
  assign word_aligned = (bus_req_i.addr[1:0] == 2'b00);
  assign hit_count = word_aligned && (bus_req_i.addr[15:12] == PAGE_LUMI) &&
                     (offset < INPUT_COUNT_END);
  assign hit_bin = word_aligned && bus_req_i.addr[15];
  assign high_word = bus_req_i.addr[2];
  assign bin_page = bus_req_i.addr[14:12];
  assign count_class = offset[CLASS_BITS+2:3];
  assign bin_read_req = (bus_state_q == BUS_BIN_READ);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state_q    <= BUS_IDLE;
      bus_rsp_q      <= '0;
      bin_read_bin_q <= '0;
      bin_page_q     <= '0;
      count_latch_q  <= '0;
      bin_latch_q    <= '{default: '0};
    end else begin
      bus_rsp_q.ready <= 1'b0;
      case (bus_state_q)
        BUS_IDLE: begin
          if (bus_req_i.valid) begin
            bus_rsp_q   <= '{ready: 1'b1, err: 1'b0, rdata: '0};
            bus_state_q <= BUS_DONE;
            if (bus_req_i.write || !(hit_count || hit_bin)) begin
              bus_rsp_q.err <= 1'b1;
            end else if (hit_count && high_word) begin
              bus_rsp_q.rdata <= 32'(count_latch_q);
            end else if (hit_count) begin
              bus_rsp_q.rdata <= count_value[31:0];
              count_latch_q   <= count_value[EVENT_COUNT_BITS-1:32];
            end else if (high_word) begin
              bus_rsp_q.rdata <= 32'(bin_latch_q[bin_page]);
            end else begin
              bus_rsp_q.ready <= 1'b0;
              bin_read_bin_q  <= bus_req_i.addr[LUMI_BIN_BITS+2:3];
              bin_page_q      <= bin_page;
              bus_state_q     <= BUS_BIN_READ;
            end
          end
        end
        BUS_BIN_READ: begin
          if (bin_read_ack) begin
            bus_rsp_q <= '{ready: 1'b1, err: 1'b0, rdata: bin_read_sum[31:0]};
            bin_latch_q[bin_page_q] <= bin_read_sum[EVENT_COUNT_BITS-1:32];
            bus_state_q <= BUS_DONE;
          end
        end
        BUS_DONE: begin
          bus_state_q <= BUS_IDLE;
        end
        default: begin
          bus_state_q <= BUS_IDLE;
        end
      endcase
    end
  end

  assign bus_rsp_o = bus_rsp_q;

  // ASSERTIONS
  `TT_ASSERT(bus_ready_single, bus_rsp_o.ready |=> !bus_rsp_o.ready)
  `TT_ASSERT(phase_copy_in_step, class_res_i.marker.valid |-> (phase == phase_i))
  `TT_ASSERT(bin_ack_when_asked, bin_read_ack |-> bin_read_req)
  `TT_ASSERT(bus_page_routed,
             bus_req_i.valid |-> (bus_req_i.addr[15] || (bus_req_i.addr[15:12] == PAGE_LUMI)))
  `TT_ASSERT_KNOWN(lumi_busy_known, lumi_busy_o)

endmodule
