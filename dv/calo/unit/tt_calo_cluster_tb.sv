// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module tt_calo_cluster_tb;
  import tt_calo_pkg::*;

  import "DPI-C" function void tt_calo_cluster_ref(
    input int rows, input int towers[MAX_ETA*N_PHI], input int ht[N_THRESHOLDS], input int seed,
    input int ct[N_THRESHOLDS], output int max_tower, output int ht_flags, output int mult
  );

  localparam int unsigned HISTORY = 16;  // crossings of stimulus and expected results kept
  localparam int unsigned RESULT_LAG = 4;  // port crossing m+4 shows aligned m
  localparam int unsigned SUM_ROWS = N_ETA - 1;
  localparam int unsigned MAX_SUM = 4 * 255;
  localparam int unsigned MAX_SEED = (1 << CLUSTER_BITS) - 1;

  // CLOCK AND DUT
  logic                 clk;
  logic                 rst_n;
  logic                 [PHASE_BITS-1:0] phase_i;
  tt_calo_cfg_t         cfg_i;
  tt_calo_columns_t     columns_i;
  tt_calo_cluster_res_t result_o;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tt_calo_cluster dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .phase_i  (phase_i),
      .cfg_i    (cfg_i),
      .columns_i(columns_i),
      .result_o (result_o)
  );

  // TEST CONTROL
  string       test_name;
  int unsigned seed;
  int unsigned crossings;
  int unsigned errors;
  longint      cycle;
  longint      max_cycles;
  int unsigned compared;
  int unsigned reported_grids;

  // TIMEBASE
  int q;  // port crossing, -1 before crossing 0
  int unsigned phase;
  bit running;

  // RESETS IN THE RUN
  int reset_at;  // port crossing of the next reset, -1 for none
  int unsigned reset_phase;
  int unsigned resets_done;
  int unsigned compared_before;
  event restart;

  // CONFIGURATION
  tt_calo_cfg_t active_cfg;
  int next_swap;
  int unsigned swaps_raised;
  bit exact_spacing;

  // STIMULUS AND EXPECTED RESULTS BY ALIGNED CROSSING
  int                   work[MAX_ETA*N_PHI];
  int                   grids[HISTORY][MAX_ETA*N_PHI];
  tt_calo_marker_t      markers[HISTORY];
  logic [MAX_ETA-1:0]   statuses[HISTORY];
  tt_calo_cfg_t         configs[HISTORY];
  tt_calo_cluster_res_t expected[HISTORY];

  // STATISTICS FOR THE COVER POINTS
  int unsigned saturated;
  int unsigned flagged_ht;
  int unsigned no_cluster_seen;

  // REPORTING
  function automatic void fail(string msg);
    errors++;
    if (errors <= 30)
      $display("ERROR %s seed %0d crossing %0d phase %0d cycle %0d: %s", test_name, seed, q, phase,
               cycle, msg);
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit - 1, 0);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic void print_grid(int m);
    tt_calo_cfg_t cfg = configs[m%HISTORY];
    $display("  aligned crossing %0d: HT %0d %0d %0d, seed %0d, CT %0d %0d %0d", m, cfg.ht[0],
             cfg.ht[1], cfg.ht[2], cfg.cluster_seed, cfg.ct[0], cfg.ct[1], cfg.ct[2]);
    for (int r = 0; r < int'(N_ETA); r++) begin
      string line = $sformatf("  row %2d:", r);
      for (int c = 0; c < int'(N_PHI); c++) line = {line, $sformatf(" %3d", grids[m%HISTORY][r*N_PHI+c])};
      $display("%s", line);
    end
  endfunction

  // CONFIGURATION BANKS
  function automatic tt_calo_cfg_t reset_config();
    tt_calo_cfg_t cfg = '0;
    cfg.align_latency = 12'd4;
    cfg.hot_limit = 17'h10000;
    return cfg;
  endfunction

  function automatic int pick(int range, int maximum);
    case (rand_below(10))
      0: return 0;
      1: return maximum;
      2: return clamp(range + int'(rand_below(3)) - 1, 0, maximum);
      default: return rand_below(range + 1);
    endcase
  endfunction

  function automatic tt_calo_cfg_t random_config();
    tt_calo_cfg_t cfg;
    int sum_range;
    int tower_range;
    cfg = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
           $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    case (test_name)
      "small": begin
        sum_range = 13;
        tower_range = 4;
      end
      "sparse", "edges", "ties": begin
        sum_range = 600;
        tower_range = 255;
      end
      "saturation": begin
        sum_range = 200;
        tower_range = 255;
      end
      default: begin
        sum_range = MAX_SUM;
        tower_range = 255;
      end
    endcase
    for (int i = 0; i < int'(N_THRESHOLDS); i++) begin
      cfg.ht[i] = TOWER_BITS'(pick(tower_range, 255));
      cfg.ct[i] = CLUSTER_BITS'(pick(sum_range, MAX_SEED));
    end
    cfg.cluster_seed = CLUSTER_BITS'(pick(sum_range, MAX_SEED));
    if (test_name == "saturation") cfg.cluster_seed = CLUSTER_BITS'(rand_below(sum_range));
    return cfg;
  endfunction

  // GRID BUILDING
  // Generators fill work, tower (r, c) at 16r+c.
  function automatic void put(int r, int c, int value);
    if (r < 0 || r >= int'(N_ETA)) return;
    work[r*N_PHI+wrap_column(c)] = clamp(value, 0, 255);
  endfunction

  function automatic int wrap_column(int c);
    return (c % int'(N_PHI) + int'(N_PHI)) % int'(N_PHI);
  endfunction

  // Spreads a sum over a 2x2 block at random, no tower above cap.
  function automatic void plant_block(int r, int c, int sum, int cap);
    int part[4];
    int left = clamp(sum, 0, 4 * cap);
    for (int k = 0; k < 4; k++) part[k] = 0;
    while (left > 0) begin
      int k, step;
      k = rand_below(4);
      step = clamp(1 + int'(rand_below(left < 64 ? left : 64)), 1, left);
      if (part[k] + step > cap) step = cap - part[k];
      part[k] += step;
      left -= step;
    end
    put(r, c, part[0]);
    put(r + 1, c, part[1]);
    put(r, c + 1, part[2]);
    put(r + 1, c + 1, part[3]);
  endfunction

  function automatic void fill(int value);
    for (int t = 0; t < int'(MAX_ETA * N_PHI); t++) work[t] = (t < int'(N_ETA * N_PHI)) ? value : 0;
  endfunction

  function automatic void random_grid(int unsigned mode);
    fill(0);
    for (int t = 0; t < int'(N_ETA * N_PHI); t++) begin
      case (mode)
        0: work[t] = rand_below(256);
        1: work[t] = chance(8) ? int'(rand_below(256)) : 0;
        default: work[t] = rand_below(4);
      endcase
    end
  endfunction

  function automatic int edge_row();
    return chance(50) ? 0 : int'(N_ETA) - 1 - int'(rand_below(2));
  endfunction

  function automatic int edge_column();
    case (rand_below(4))
      0: return 0;
      1: return 15;
      2: return 14;
      default: return rand_below(N_PHI);
    endcase
  endfunction

  function automatic void edge_grid();
    int count = 1 + rand_below(3);
    if (chance(30)) random_grid(2);
    else fill(0);
    for (int k = 0; k < count; k++) begin
      int r, c;
      r = chance(70) ? edge_row() : int'(rand_below(N_ETA));
      c = chance(70) ? edge_column() : int'(rand_below(N_PHI));
      if (chance(40)) put(r, c, 1 + rand_below(255));
      else plant_block(clamp(r, 0, N_ETA - 2), c, 1 + rand_below(MAX_SUM), 255);
    end
  endfunction

  // Two overlapping sums S(r, c) and S(r+dr, c+dc) made equal, the shared towers at one value
  // and the towers of either sum alone at another.
  function automatic void tie_grid();
    int dr = int'(rand_below(3)) - 1;
    int dc = int'(rand_below(3)) - 1;
    int low_row, r, c;
    int shared = rand_below(256);
    int alone = rand_below(256);
    if (chance(25)) random_grid(2);
    else fill(0);
    if (dr == 0 && dc == 0) dc = 1;
    low_row = (dr < 0) ? 1 : 0;
    r = chance(40) ? (chance(50) ? low_row : int'(N_ETA) - 2 - (dr > 0 ? 1 : 0))
        : low_row + int'(rand_below(N_ETA - 2));
    c = chance(40) ? (chance(50) ? 15 : 0) : int'(rand_below(N_PHI));
    if (chance(20)) shared = 0;
    if (chance(20)) alone = 0;
    for (int tr = 0; tr < 2; tr++) begin
      for (int tc = 0; tc < 2; tc++) begin
        int ar, ac, br, bc;
        bit a_in_b, b_in_a;
        ar = r + tr;
        ac = c + tc;
        br = r + dr + tr;
        bc = c + dc + tc;
        a_in_b = (ar - r - dr) inside {0, 1} && wrap_column(ac - c - dc) inside {0, 1};
        b_in_a = (br - r) inside {0, 1} && wrap_column(bc - c) inside {0, 1};
        put(ar, ac, a_in_b ? shared : alone);
        put(br, bc, b_in_a ? shared : alone);
      end
    end
  endfunction

  // Rows r and r+1 constant, so row r of sums is flat.
  function automatic void flat_row_grid();
    int r = rand_below(SUM_ROWS);
    int top = rand_below(256);
    int bottom = chance(50) ? top : int'(rand_below(256));
    random_grid(rand_below(3));
    for (int c = 0; c < int'(N_PHI); c++) begin
      put(r, c, top);
      put(r + 1, c, bottom);
    end
  endfunction

  // Isolated blocks with sums at, below and above the seed and thresholds, and a largest tower
  // at or next to one of the HT values.
  function automatic void threshold_grid(tt_calo_cfg_t cfg);
    int targets[$];
    int pick_ht = rand_below(N_THRESHOLDS);
    int top = clamp(int'(cfg.ht[pick_ht]) + int'(rand_below(3)) - 1, 0, 255);
    int cap = chance(50) ? top : 255;
    int slot = 0;
    fill(0);
    targets.push_back(int'(cfg.cluster_seed) + int'(rand_below(3)) - 1);
    for (int i = 0; i < int'(N_THRESHOLDS); i++)
      targets.push_back(int'(cfg.ct[i]) + int'(rand_below(3)) - 1);
    if (chance(30)) targets.push_back(MAX_SUM);
    targets.shuffle();
    for (int r = 0; r + 1 < int'(N_ETA) && slot < targets.size(); r += 3) begin
      for (int c = 0; c < int'(N_PHI) && slot < targets.size(); c += 4) begin
        if (chance(60)) begin
          plant_block(r, c + int'(rand_below(2)), targets[slot], cap);
          slot++;
        end
      end
    end
    if (cap == top && top > 0) begin
      int r, c;
      r = rand_below(N_ETA);
      c = rand_below(N_PHI);
      if (work[r*N_PHI+c] == 0) put(r, c, top);
    end
  endfunction

  function automatic void saturation_grid(tt_calo_cfg_t cfg);
    int count = rand_below(12);
    int placed = 0;
    int low = int'(cfg.cluster_seed) > int'(cfg.ct[0]) ? int'(cfg.cluster_seed) : int'(cfg.ct[0]);
    if (chance(20)) random_grid(2);
    else fill(0);
    for (int r = 0; r + 1 < int'(N_ETA) && placed < count; r += 3) begin
      for (int c = 0; c < int'(N_PHI) && placed < count; c += 3) begin
        plant_block(r, c, clamp(low + int'(rand_below(300)), 0, MAX_SUM), 255);
        placed++;
      end
    end
  endfunction

  function automatic void make_grid(tt_calo_cfg_t cfg);
    string kind = test_name;
    if (kind == "mixed" || kind == "swaps" || kind == "reset") begin
      string kinds[8] = '{"uniform", "sparse", "small", "edges", "ties", "flat_row",
                          "thresholds", "saturation"};
      kind = kinds[rand_below(8)];
    end
    case (kind)
      "uniform": random_grid(0);
      "sparse": random_grid(1);
      "small": random_grid(2);
      "full": fill(255);
      "zero": fill(0);
      "edges": edge_grid();
      "ties": tie_grid();
      "flat_row": flat_row_grid();
      "thresholds": threshold_grid(cfg);
      "saturation": saturation_grid(cfg);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endfunction

  // CROSSING START
  function automatic void start_crossing();
    tt_calo_marker_t marker;
    int ht[N_THRESHOLDS];
    int ct[N_THRESHOLDS];
    int max_tower, ht_flags, mult;
    int slot = q % HISTORY;
    bit swap = 0;

    if (q == next_swap) begin
      active_cfg = random_config();
      swap = 1;
      swaps_raised++;
      next_swap = q + 8 + (exact_spacing ? 0 : int'(rand_below(5)));
    end
    cfg_i = active_cfg;

    marker = {$urandom, $urandom, $urandom};
    marker.valid = 1'b1;
    marker.swap = swap;
    marker.xnum = q;
    make_grid(active_cfg);
    grids[slot] = work;
    markers[slot] = marker;
    statuses[slot] = MAX_ETA'($urandom) & MAX_ETA'((1 << N_ETA) - 1);
    configs[slot] = active_cfg;

    for (int i = 0; i < int'(N_THRESHOLDS); i++) begin
      ht[i] = active_cfg.ht[i];
      ct[i] = active_cfg.ct[i];
    end
    tt_calo_cluster_ref(N_ETA, work, ht, active_cfg.cluster_seed, ct, max_tower, ht_flags, mult);
    expected[slot].marker = marker;
    expected[slot].link_status = statuses[slot];
    expected[slot].ht_flags = N_THRESHOLDS'(ht_flags);
    expected[slot].max_tower = TOWER_BITS'(max_tower);
    expected[slot].cluster_mult = (N_THRESHOLDS * MULT_BITS)'(mult);
    if (mult[3]) saturated++;
    if (ht_flags != 0) flagged_ht++;
    if (mult[3:0] == 0) no_cluster_seen++;
  endfunction

  // INPUT DRIVE, ONE CYCLE
  // Column words outside phases 1 to 8 carry noise, because the contract leaves them open.
  function automatic void drive_cycle();
    tt_calo_columns_t columns;
    int aligned = q - 1;
    columns = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
               $urandom, $urandom, $urandom, $urandom};
    phase_i = PHASE_BITS'(phase);
    columns.col_valid = 1'b0;
    if (q < 1 || aligned >= int'(crossings)) begin
      columns.marker = '0;
      columns.link_status = '0;
    end else begin
      columns.marker = markers[aligned%HISTORY];
      columns.link_status = statuses[aligned%HISTORY];
      if (phase != 0) begin
        int p;
        p = phase - 1;
        columns.col_valid = 1'b1;
        columns.col_index = COLUMN_INDEX_BITS'(p);
        for (int r = 0; r < int'(N_ETA); r++) begin
          columns.col_towers[2*r] = TOWER_BITS'(grids[aligned%HISTORY][r*N_PHI+p]);
          columns.col_towers[2*r+1] = TOWER_BITS'(grids[aligned%HISTORY][r*N_PHI+p+8]);
        end
      end
    end
    columns_i = columns;
  endfunction

  // RESULT CHECK, EVERY CYCLE OF PORT CROSSING m+4
  function automatic void check_cycle();
    int m = q - int'(RESULT_LAG);
    tt_calo_cluster_res_t want;
    int errors_before = errors;
    if (m < 0 || m >= int'(crossings)) return;
    want = expected[m%HISTORY];
    if (phase == 0) compared++;
    if (result_o === want) return;
    if (result_o.marker !== want.marker)
      fail($sformatf("aligned %0d marker: expected %h, seen %h", m, want.marker, result_o.marker));
    if (result_o.link_status !== want.link_status)
      fail($sformatf("aligned %0d link status: expected %h, seen %h", m, want.link_status,
                     result_o.link_status));
    if (result_o.ht_flags !== want.ht_flags)
      fail($sformatf("aligned %0d HT flags: expected %b, seen %b", m, want.ht_flags,
                     result_o.ht_flags));
    if (result_o.max_tower !== want.max_tower)
      fail($sformatf("aligned %0d largest tower: expected %0d, seen %0d", m, want.max_tower,
                     result_o.max_tower));
    if (result_o.cluster_mult !== want.cluster_mult)
      fail($sformatf("aligned %0d cluster counts CT2..CT0: expected %b, seen %b", m,
                     want.cluster_mult, result_o.cluster_mult));
    if (errors == errors_before) fail($sformatf("aligned %0d result has unknown bits", m));
    if (phase == 0 && reported_grids < 3) begin
      reported_grids++;
      print_grid(m);
    end
  endfunction

  // ENGINE
  always @(negedge clk) begin
    if (running) begin
      cycle++;
      phase = (phase + 1) % PHASES;
      if (phase == 0) begin
        q++;
        if (q < int'(crossings)) start_crossing();
      end
      if (reset_at >= 0 && q == reset_at && phase == reset_phase) begin
        running = 0;
        ->restart;
      end
    end
    if (running) begin
      drive_cycle();
      #1;
      check_cycle();
      if (q >= int'(crossings + RESULT_LAG)) finish_test();
      if (cycle > max_cycles) begin
        fail($sformatf("watchdog: %0d cycles", max_cycles));
        finish_test();
      end
    end
  end

  // Noise on every input during reset, then one quiet cycle. The engine starts on the edge that
  // releases reset, so no noise is seen out of reset whichever process runs first.
  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (2 + rand_below(4)) begin
      @(negedge clk);
      phase_i = PHASE_BITS'($urandom);
      cfg_i = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
               $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      columns_i = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                   $urandom, $urandom, $urandom, $urandom, $urandom};
    end
    @(negedge clk);
    phase_i = PHASE_BITS'(phase);
    cfg_i = active_cfg;
    columns_i = '0;
    running = 1;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Counts every cycle, also while the engine is stopped for a reset
  longint all_cycles = 0;
  always @(posedge clk) begin
    all_cycles++;
    if (all_cycles > 4 * longint'(crossings + 32) * PHASES) begin
      fail($sformatf("watchdog: %0d cycles in all", all_cycles));
      finish_test();
    end
  end

  // Results still in the unit at a reset are not compared.
  function automatic void restart_state();
    compared_before += compared;
    compared = 0;
    resets_done++;
    reset_at = (resets_done < 2) ? 20 + int'(rand_below(crossings / 2)) : -1;
    reset_phase = rand_below(PHASES);
    active_cfg = reset_config();
    next_swap = rand_below(12);
    q = -1;
    phase = rand_below(PHASES);
    max_cycles = cycle + longint'(crossings + RESULT_LAG + 4) * PHASES;
  endfunction

  function automatic void finish_test();
    running = 0;
    compared += compared_before;
    crossings += compared_before;
    $display("%s seed %0d: N_ETA %0d, %0d resets, %0d crossings compared, %0d swaps, %0d saturated, %0d with an HT flag, %0d without a CT0 cluster",
             test_name, seed, N_ETA, resets_done, compared, swaps_raised, saturated, flagged_ht,
             no_cluster_seen);
    if (compared == 0) fail("no crossing compared");
    else if (compared != crossings) fail($sformatf("%0d of %0d crossings compared", compared,
                                                    crossings));
    if (errors == 0) begin
      $display("TEST PASSED %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d: %0d errors", test_name, seed, errors);
      $fatal(1, "test failed");
    end
  endfunction

  // COVER POINTS
  cover property (@(posedge clk) running && phase == 0 && result_o.cluster_mult[0] == 4'h1);
  cover property (@(posedge clk) running && phase == 0 && result_o.cluster_mult[0] == 4'h3);
  cover property (@(posedge clk) running && phase == 0 && result_o.cluster_mult[0] == 4'h7);
  cover property (@(posedge clk) running && phase == 0 && result_o.cluster_mult[0] == 4'hF);
  cover property (@(posedge clk) running && phase == 0 && result_o.cluster_mult[2] == 4'h1);
  cover property (@(posedge clk) running && phase == 0 && result_o.ht_flags == 3'b111);
  cover property (@(posedge clk) running && phase == 0 && result_o.max_tower == 8'hFF);
  cover property (@(posedge clk) running && phase == 0 && columns_i.marker.swap);

  // MAIN
  initial begin
    running = 0;
    errors = 0;
    compared = 0;
    reported_grids = 0;
    cycle = 0;
    saturated = 0;
    flagged_ht = 0;
    no_cluster_seen = 0;
    swaps_raised = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "uniform";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CROSSINGS=%d", crossings)) crossings = 400;
    void'($urandom(seed));
    exact_spacing = (test_name == "swaps") || chance(30);
    max_cycles = longint'(crossings + RESULT_LAG + 4) * PHASES;

    active_cfg = reset_config();
    next_swap = rand_below(12);
    q = -1;
    phase = rand_below(PHASES);
    resets_done = 0;
    compared_before = 0;
    reset_at = (test_name == "reset") ? 20 + int'(rand_below(crossings / 2)) : -1;
    reset_phase = rand_below(PHASES);
    apply_reset();

    forever begin
      @(restart);
      restart_state();
      apply_reset();
    end
  end

endmodule
