  // INTERACTION MASK AT THE CLASS COUNT
  typedef struct {
    bit past;
    bit future;
  } edge_flags_t;

  localparam int EDGE_WINDOW = 6;

  int          edge_classes = N_CLASSES;  // a variable, so the class loops are not unrolled
  bit          edge_watch = 1'b0;
  edge_flags_t edge_records[longint];  // by aligned crossing number
  longint      edge_checked = 0;

  always @(posedge clk_i) begin
    if (edge_watch && m_axis_tt_tvalid_o && m_axis_tt_tready_i) begin
      edge_flags_t flags;
      flags.past = m_axis_tt_tdata_o[84];
      flags.future = m_axis_tt_tdata_o[85];
      edge_records[longint'(m_axis_tt_tdata_o[127:102])] = flags;
    end
  end

  function automatic void edge_expect(longint crossing, bit past, bit future, string why);
    edge_checked++;
    if (!edge_records.exists(crossing)) begin
      fail($sformatf("%s: no record of crossing %0d", why, crossing));
    end else if (edge_records[crossing].past != past || edge_records[crossing].future != future) begin
      fail($sformatf("%s: record of crossing %0d has past %0d and future %0d, expected %0d and %0d",
                     why, crossing, edge_records[crossing].past, edge_records[crossing].future,
                     past, future));
    end
  endfunction

  task automatic edge_mask(input logic [63:0] mask);
    apb_write(REG_INTERACTION_LO, mask[31:0]);
    apb_write(REG_INTERACTION_HI, mask[63:32]);
    swap_now();
    apb_touch(REG_INTERACTION_LO);
    apb_touch(REG_INTERACTION_HI);
  endtask

  task automatic test_interaction_classes();
    logic [63:0] beyond;
    logic [63:0] top;
    int          other;
    longint      base;
    longint      t;
    watchdog_cycles = 1000000;
    beyond = N_CLASSES == 64 ? '0 : ~((64'h1 << N_CLASSES) - 1);
    top = 64'h1 << (N_CLASSES - 1);
    other = 0;
    while ((other % N_CHANNELS) == ((N_CLASSES - 1) % N_CHANNELS)) other++;
    wait_lock();
    links_quiet();
    configure_demand_classes(N_CLASSES);
    apb_write(REG_PAST_WINDOW, EDGE_WINDOW);
    apb_write(REG_FUTURE_WINDOW, EDGE_WINDOW);
    arm_swap_at_start();
    rec_ready_pct = 100;
    ret_valid_pct = 100;
    gen_returns = 1'b1;
    edge_watch = 1'b1;
    run_crossings(8);

    // only classes beyond the build's count in the mask, so no crossing is an interaction
    edge_mask(beyond);
    base = q + 8;
    for (int k = 0; k < edge_classes; k++) fire_at(base + 3 * k, k);
    wait_until_crossing(base + 3 * N_CLASSES + EDGE_WINDOW + 8);
    for (int k = 0; k < edge_classes; k++) edge_expect(base + 3 * k, 1'b0, 1'b0, "mask beyond the classes");

    // the last class alone makes the interaction, also where it does not win
    edge_mask(beyond | top);
    t = q + 2 * EDGE_WINDOW + 8;
    fire_at(t - 4, other);
    fire_at(t, N_CLASSES - 1);
    fire_at(t + 4, other);
    fire_at(t + 40, other);
    fire_at(t + 60, other);
    fire_at(t + 60, N_CLASSES - 1);
    fire_at(t + 62, other);
    fire_at(t + 80, other);
    wait_until_crossing(t + 80 + EDGE_WINDOW + 8);
    edge_expect(t - 4, 1'b0, 1'b1, "before the last class");
    edge_expect(t, 1'b0, 1'b0, "last class");
    edge_expect(t + 4, 1'b1, 1'b0, "after the last class");
    edge_expect(t + 40, 1'b0, 1'b0, "far from the last class");
    edge_expect(t + 60, 1'b0, 1'b0, "last class beaten by a lower one");
    edge_expect(t + 62, 1'b1, 1'b0, "after the beaten last class");
    edge_expect(t + 80, 1'b0, 1'b0, "far from the beaten last class");

    $display("FIGURE interaction mask at the class count: %0d records checked, class %0d of %0d classes in the mask",
             edge_checked, N_CLASSES - 1, N_CLASSES);
    edge_watch = 1'b0;
    drain_and_finish(EDGE_WINDOW);
  endtask

  initial begin
    #1;
    if (test_name == "interaction_classes") begin
      test_started = 1'b1;
      test_interaction_classes();
      finish_requested = 1'b1;
    end
  end
