module tt_tb;

  import tt_pkg::*;
  import tt_tb_pkg::*;

  localparam int unsigned HALF_PERIOD = 1389;  // 360 MHz
  localparam int unsigned RING = 65536;  // crossings kept for the ID checks
  localparam int unsigned APB_WAIT_LIMIT = 576;  // 64 crossings, setup to completing cycle
  localparam int unsigned LUMI_BIN_WAIT = 26;  // low word of a luminosity bin
  localparam int unsigned LOG2_TOKENS = $clog2(N_TOKENS);

  // DUT PORTS
  logic                                  clk_i = 1'b0;
  logic                                  rst_ni = 1'b1;
  logic                                  bc_strobe_i = 1'b0;
  logic [N_CHANNELS-1:0]                 link_valid_i = '0;
  logic [N_CHANNELS-1:0][FRAME_BITS-1:0] link_frame_i = '0;
  logic [N_PARTITIONS-1:0]               busy_i = '0;
  logic [LUMI_BITS-1:0]                  lumi_i = '0;
  logic [POL_BITS-1:0]                   polarization_i = '0;
  logic                                  psel_i = 1'b0;
  logic                                  penable_i = 1'b0;
  logic                                  pwrite_i = 1'b0;
  logic [APB_ADDR_BITS-1:0]              paddr_i = '0;
  logic [31:0]                           pwdata_i = '0;
  logic [3:0]                            pstrb_i = '0;
  logic [2:0]                            pprot_i = '0;
  logic [31:0]                           prdata_o;
  logic                                  pready_o;
  logic                                  pslverr_o;
  logic                                  m_axis_tt_tvalid_o;
  logic                                  m_axis_tt_tready_i = 1'b0;
  logic [127:0]                          m_axis_tt_tdata_o;
  logic                                  m_axis_tt_tlast_o;
  logic                                  s_axis_resp_tvalid_i = 1'b0;
  logic                                  s_axis_resp_tready_o;
  logic [63:0]                           s_axis_resp_tdata_i = '0;
  logic [2:0]                            ret_tvalid = '0;
  logic [2:0]                            ret_tready;
  logic [2:0][31:0]                      ret_tdata = '0;
  logic                                  cmd_valid_o;
  logic [63:0]                           cmd_word_o;
  logic                                  irq_o;

  always #(HALF_PERIOD) clk_i = ~clk_i;

  tattler_tcu u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .bc_strobe_i            (bc_strobe_i),
      .link_valid_i           (link_valid_i),
      .link_frame_i           (link_frame_i),
      .busy_i                 (busy_i),
      .lumi_i                 (lumi_i),
      .polarization_i         (polarization_i),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .paddr_i                (paddr_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pprot_i                (pprot_i),
      .prdata_o               (prdata_o),
      .pready_o               (pready_o),
      .pslverr_o              (pslverr_o),
      .m_axis_tt_tvalid_o     (m_axis_tt_tvalid_o),
      .m_axis_tt_tready_i     (m_axis_tt_tready_i),
      .m_axis_tt_tdata_o      (m_axis_tt_tdata_o),
      .m_axis_tt_tlast_o      (m_axis_tt_tlast_o),
      .s_axis_resp_tvalid_i   (s_axis_resp_tvalid_i),
      .s_axis_resp_tready_o   (s_axis_resp_tready_o),
      .s_axis_resp_tdata_i    (s_axis_resp_tdata_i),
      .s_axis_ret_l1_tvalid_i (ret_tvalid[0]),
      .s_axis_ret_l1_tready_o (ret_tready[0]),
      .s_axis_ret_l1_tdata_i  (ret_tdata[0]),
      .s_axis_ret_l2_tvalid_i (ret_tvalid[1]),
      .s_axis_ret_l2_tready_o (ret_tready[1]),
      .s_axis_ret_l2_tdata_i  (ret_tdata[1]),
      .s_axis_ret_daq_tvalid_i(ret_tvalid[2]),
      .s_axis_ret_daq_tready_o(ret_tready[2]),
      .s_axis_ret_daq_tdata_i (ret_tdata[2]),
      .cmd_valid_o            (cmd_valid_o),
      .cmd_word_o             (cmd_word_o),
      .irq_o                  (irq_o)
  );

  // RUN CONTROL
  string   test_name = "smoke";
  int unsigned seed = 1;
  longint  watchdog_cycles = 3000000;
  longint  cycle_count = 0;
  int      error_count = 0;
  int      max_errors = 1;
  string   first_error = "";
  bit      finished = 1'b0;
  bit      finish_requested = 1'b0;  // taken at the next rising edge
  bit      verbose = 1'b0;
  longint  trace_from = -1;  // crossings whose inputs are printed
  longint  trace_to = -1;
  bit      test_started = 1'b0;

  // TIMEBASE
  bit      locked = 1'b0;
  int      phase = 0;  // phase of the cycle being driven and sampled
  longint  q = -1;  // its port crossing, -1 before crossing 0
  int      strobe_count = 0;  // free-running strobe generator
  int      reset_hold = 5;  // cycles left with rst_ni low
  bit      after_reset = 1'b0;  // first cycle after a release
  int      reset_count = 0;

  // PER-CROSSING IDS SEEN BY THE TESTBENCH
  logic [XID_BITS-1:0] local_id[RING];
  logic [XID_BITS-1:0] aligned_id[RING];
  logic [EVT_BITS-1:0] event_addr[RING];
  logic [XID_BITS-1:0] latency_active = 12'd4;
  logic [XID_BITS-1:0] latency_shadow = 12'd4;
  logic [XID_BITS-1:0] xid_load_value = '0;
  logic [EVT_BITS-1:0] evt_reset_value = '0;
  bit      swap_pending = 1'b0;
  longint  swap_raise = 0;
  bit      xid_pending = 1'b0;
  longint  xid_raise = 0;
  bit      ptr_pending = 1'b0;
  longint  ptr_raise = 0;
  longint  swaps_raised = 0;
  longint  swap_raise_log[$];
  longint  last_swap_raised = -1;
  bit      snap_pending = 1'b0;
  longint  snap_raise = 0;
  longint  snap_capture_at = -1;  // port crossing s+3 of the latest snapshot
  bit      lumi_pending = 1'b0;
  longint  lumi_raise = 0;

  `include "tt_tb_drivers.svh"
  `include "tt_tb_monitor.svh"
  `include "tt_tb_spec.svh"
  `include "tt_tb_config.svh"
  `include "tt_tb_tests.svh"
  `include "tt_tb_tests_faults.svh"
  `include "tt_tb_tests_config.svh"
  `include "tt_tb_tests_veto.svh"
  `include "tt_tb_tests_model.svh"
  `include "tt_tb_tests_meet.svh"
  `include "tt_tb_tests_realign.svh"
  `include "tt_tb_tests_release.svh"
  `include "tt_tb_tests_requests.svh"
  `include "tt_tb_tests_closure.svh"
  `include "tt_tb_tests_rows.svh"
  `include "tt_tb_tests_access.svh"
  `include "tt_tb_tests_wrap.svh"
  `include "tt_tb_tests_staging.svh"
  `include "tt_tb_tests_edges.svh"
  `include "tt_tb_tests_worst.svh"
  `include "tt_tb_tests_windows.svh"
  `include "tt_tb_tests_mixed.svh"
  `include "tt_tb_tests_counters.svh"
  `include "tt_tb_tests_early.svh"

  // ERRORS AND END OF TEST
  function automatic void fail(string message);
    error_count++;
    if (error_count == 1) first_error = message;
    $display("[%0t] ERROR crossing %0d phase %0d: %s", $time, q, phase, message);
    if (error_count >= max_errors) finish_requested = 1'b1;
  endfunction

  function automatic void print_figures();
    $display("FIGURE slots compared with the model: %0d", slots_compared);
    $display("FIGURE fixed latency: %0d of %0d slots at phase 0 carry the aligned ID of crossing n-4 (27 cycles after its aligned input), cmd_valid_o low in the %0d other cycles",
             slots_id_ok, slots_id_checked, cmd_low_checked);
    $display("FIGURE records compared with the model: %0d, with their Initiate: %0d", records_compared,
             records_matched);
    $display("FIGURE responses issued: %0d, bound checked: %0d, longest delay %0d crossings (k=%0d, bound %0d), worst delay/bound %0d/%0d",
             responses_issued, responses_bounded, worst_delay, worst_delay_ahead,
             4 * (worst_delay_ahead + 1), worst_ratio_delay, worst_ratio_bound);
    $display("FIGURE response bound 4(k+1): %0d responses checked, largest k %0d, smallest margin %0d crossings (delay %0d with k=%0d), smallest margin to slot a+4+3k %0d",
             responses_bounded, largest_ahead, smallest_margin, smallest_margin_delay,
             smallest_margin_ahead, smallest_tight_margin);
    $display("FIGURE deepest response backlog seen by the model: %0d entries ahead", deepest_ahead);
    $display("FIGURE token conservation checks (free + allocated = %0d): %0d, FREE_COUNT equal to the model: %0d",
             N_TOKENS, conservation_checks, free_count_checks);
    $display("FIGURE APB reads predicted by the model: %0d of %0d (%0d of them live values, %0d that may show either copy not compared), writes: %0d",
             apb_reads_predicted, apb_reads, apb_reads_live, apb_reads_either, apb_writes);
    $display("FIGURE irq_o compared with the model in %0d cycles, high in %0d", irq_cycles,
             irq_high_cycles);
    print_wait_figure();
    $display("FIGURE crossings run: %0d, Initiates seen: %0d, resets: %0d", q + 1, initiates_seen,
             reset_count);
    print_spec_figures();
  endfunction

  function automatic void finish_test();
    if (finished) return;
    finished = 1'b1;
    print_figures();
    if (error_count == 0) begin
      $display("PASS %s seed=%0d", test_name, seed);
    end else begin
      $display("FAIL %s seed=%0d: %s (%0d errors)", test_name, seed, first_error, error_count);
    end
    $finish;
  endfunction

  // WATCHDOG AND ASSERTIONS
  // A failure or the end of a test only sets finish_requested, and this block ends the run.
  // Functions are inlined at every call site, and a finish_test behind every fail call made
  // the generated C++ ten times larger.
  always @(posedge clk_i) begin
    cycle_count++;
    if (tt_tb_error_count() > 0 && !finished) begin
      fail("RTL assertion failed (see the %Error line above)");
      finish_requested = 1'b1;
    end
    if (watchdog_cycles > 0 && cycle_count > watchdog_cycles) begin
      fail($sformatf("watchdog expired after %0d cycles", cycle_count));
      finish_requested = 1'b1;
    end
    if (finish_requested) finish_test();
  end

  // POWER-UP RESET
  // The reset falls before the first clock edge, so every flop leaves its random initial
  // value through the asynchronous reset, as it does in silicon.
  initial begin
    #1 rst_ni = 1'b0;
  end

  // MAIN
  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    verbose = $test$plusargs("VERBOSE");
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    rng_seed(seed);
    tt_tb_error_limit(1000000);
    tt_model_init(N_CHANNELS, N_CLASSES, N_TOKENS, ALIGN_DEPTH);
    $display("TEST %s seed=%0d channels=%0d classes=%0d tokens=%0d depth=%0d", test_name, seed,
             N_CHANNELS, N_CLASSES, N_TOKENS, ALIGN_DEPTH);
    fork
      reclaim_process();
    join_none
    #2;
    if (!test_started) begin
      fail($sformatf("unknown test %s", test_name));
      finish_requested = 1'b1;
    end
  end

endmodule
