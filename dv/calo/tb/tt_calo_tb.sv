module tt_calo_tb;

  import tt_calo_pkg::*;
  import tt_calo_tb_pkg::*;

  localparam int unsigned HALF_PERIOD = 1389;  // 360 MHz
  localparam int unsigned HISTORY = 8192;  // crossings kept for the ID and delay checks

  // DUT PORTS
  logic                                      clk_i = 1'b0;
  logic                                      rst_ni = 1'b1;
  logic                                      bc_strobe_i = 1'b0;
  logic [N_ETA-1:0]                          link_valid_i = '0;
  logic [N_ETA-1:0][IN_FRAME_BITS-1:0]       link_frame_i = '0;
  logic                                      psel_i = 1'b0;
  logic                                      penable_i = 1'b0;
  logic                                      pwrite_i = 1'b0;
  logic [APB_ADDR_BITS-1:0]                  paddr_i = '0;
  logic [31:0]                               pwdata_i = '0;
  logic [3:0]                                pstrb_i = '0;
  logic [2:0]                                pprot_i = '0;
  logic [31:0]                               prdata_o;
  logic                                      pready_o;
  logic                                      pslverr_o;
  logic [N_OUT-1:0]                          out_valid_o;
  logic [N_OUT-1:0][OUT_FRAME_BITS-1:0]      out_frame_o;
  logic                                      s_axis_req_tvalid_i = 1'b0;
  logic                                      s_axis_req_tready_o;
  logic [REQ_BITS-1:0]                       s_axis_req_tdata_i = '0;
  logic                                      m_axis_rec_tvalid_o;
  logic                                      m_axis_rec_tready_i = 1'b0;
  logic [RECORD_BITS-1:0]                    m_axis_rec_tdata_o;
  logic                                      m_axis_rec_tlast_o;
  logic                                      irq_o;

  always #(HALF_PERIOD) clk_i = ~clk_i;

  tattler_calo u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .bc_strobe_i        (bc_strobe_i),
      .link_valid_i       (link_valid_i),
      .link_frame_i       (link_frame_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .out_valid_o        (out_valid_o),
      .out_frame_o        (out_frame_o),
      .s_axis_req_tvalid_i(s_axis_req_tvalid_i),
      .s_axis_req_tready_o(s_axis_req_tready_o),
      .s_axis_req_tdata_i (s_axis_req_tdata_i),
      .m_axis_rec_tvalid_o(m_axis_rec_tvalid_o),
      .m_axis_rec_tready_i(m_axis_rec_tready_i),
      .m_axis_rec_tdata_o (m_axis_rec_tdata_o),
      .m_axis_rec_tlast_o (m_axis_rec_tlast_o),
      .irq_o              (irq_o)
  );

  // RUN CONTROL
  string       test_name = "smoke";
  int unsigned seed = 1;
  longint      watchdog_cycles = 400000;
  longint      cycle_count = 0;  // index of the cycle being driven and sampled
  int          error_count = 0;
  int          max_errors = 1;
  string       first_error = "";
  bit          finished = 1'b0;
  bit          finish_requested = 1'b0;
  bit          test_started = 1'b0;
  bit          test_done = 1'b0;
  bit          verbose = 1'b0;

  // TIMEBASE
  bit     locked = 1'b0;
  longint lock_cycle = -1;  // cycle of the locking strobe
  int     phase = 0;
  longint q = -1;
  int     strobe_count = 0;
  int     reset_hold = 5;
  bit     after_reset = 1'b0;
  int     reset_count = 0;

  // CROSSING IDS AND DELAY SEEN BY THE TESTBENCH
  typedef struct {
    bit     pending;
    longint due;
    longint last_raise;
  } request_track_t;

  logic [XID_BITS-1:0] local_id = '0;  // L(q)
  logic [EVT_BITS-1:0] event_address = '0;  // E(q)
  logic [XID_BITS-1:0] aligned_log[HISTORY];  // A(m)
  logic [EVT_BITS-1:0] event_log[HISTORY];  // E(m)
  int                  delay_log[HISTORY];  // D active for aligned crossing m
  logic [XID_BITS-1:0] latency_active = 12'd4;
  logic [XID_BITS-1:0] latency_shadow = 12'd4;
  int                  delay_active = 0;
  int                  delay_shadow = 0;
  logic [XID_BITS-1:0] xid_load_value = '0;
  logic [EVT_BITS-1:0] evt_reset_value = '0;
  request_track_t      swap_track;
  request_track_t      xid_track;
  request_track_t      ptr_track;

  `include "tt_calo_tb_drivers.svh"
  `include "tt_calo_tb_monitor.svh"
  `include "tt_calo_tb_tests.svh"
  `include "tt_calo_tb_tests_config.svh"
  `include "tt_calo_tb_tests_readout.svh"
  `include "tt_calo_tb_tests_edges.svh"

  // ERRORS AND END OF TEST
  function automatic void fail(string message);
    error_count++;
    if (error_count == 1) first_error = message;
    $display("[%0t] ERROR crossing %0d phase %0d: %s", $time, q, phase, message);
    if (error_count >= max_errors) finish_requested = 1'b1;
  endfunction

  function automatic void finish_test();
    if (finished) return;
    finished = 1'b1;
    print_figures();
    if (error_count == 0 && !test_done) begin
      fail("test ended before its last step");
    end
    if (error_count == 0 && (frames_measured == 0 || apb_reads == 0)) begin
      fail($sformatf("test checked too little: %0d frames measured, %0d reads", frames_measured,
                     apb_reads));
    end
    if (error_count == 0) begin
      $display("PASS %s seed=%0d", test_name, seed);
    end else begin
      $display("FAIL %s seed=%0d: %s (%0d errors)", test_name, seed, first_error, error_count);
    end
    $finish;
  endfunction

  // WATCHDOG AND ASSERTIONS
  always @(posedge clk_i) begin
    if (tt_tb_error_count() > 0 && !finished && error_count == 0) begin
      fail("assertion failed (see the %Error line above)");
    end
    if (watchdog_cycles > 0 && cycle_count > watchdog_cycles) begin
      fail($sformatf("watchdog expired after %0d cycles", cycle_count));
      finish_requested = 1'b1;
    end
    if (finish_requested) finish_test();
  end

  // POWER-UP RESET
  // The reset falls before the first clock edge, so every flop leaves its random initial
  // value through the asynchronous reset.
  initial begin
    #1 rst_ni = 1'b0;
    on_reset_assert();
  end

  // MAIN
  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    verbose = $test$plusargs("VERBOSE");
    rng_seed(seed);
    tt_tb_error_limit(1000000);
    $display("TEST %s seed=%0d n_eta=%0d align_depth=%0d ring_depth=%0d hot_window_log2=%0d",
             test_name, seed, N_ETA, ALIGN_DEPTH, RING_DEPTH, HOT_WINDOW_LOG2);
    run_test();
    if (!test_started) begin
      fail($sformatf("unknown test %s", test_name));
      finish_requested = 1'b1;
    end
  end

endmodule
