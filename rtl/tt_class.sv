// Class evaluation, busy filter and minimum-bias generator.

module tt_class
  import tt_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic          [  PHASE_BITS-1:0] phase_i,
    input  tt_cfg_class_t                    cfg_i,
    input  tt_aligned_t                      aligned_i,
    input  logic          [N_PARTITIONS-1:0] busy_i,
    output tt_class_res_t                    class_res_o,
    input  tt_bus_req_t                      bus_req_i,
    output tt_bus_rsp_t                      bus_rsp_o,
    output tt_fault_t                        fault_o,
    output logic                             swap_busy_o,
    output logic                             init_done_o
);

  `include "tt_assert.svh"

  // SIZES
  localparam int unsigned ROWS = N_CLASS_CYCLES;
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned LANE_BITS = $clog2(N_LANES);
  localparam int unsigned LAST_PHASE = PHASES - 1;
  // Lanes per RAM, limited by the reads that fit in phases 1 to 8
  localparam int unsigned SHARE = (4 * ROWS <= LAST_PHASE) ? 4 : (2 * ROWS <= LAST_PHASE) ? 2 : 1;
  localparam int unsigned SHARE_BITS = $clog2(SHARE);
  localparam int unsigned SUB_BITS = (SHARE > 1) ? SHARE_BITS : 1;
  localparam int unsigned SLOT_BITS = ROW_BITS + SHARE_BITS;
  localparam int unsigned N_RAMS = N_LANES / SHARE;
  localparam int unsigned RAM_BITS = (N_RAMS > 1) ? $clog2(N_RAMS) : 1;
  localparam int unsigned RAM_DEPTH = 2 * ROWS * SHARE;
  localparam int unsigned RAM_ADDR_BITS = $clog2(RAM_DEPTH);
  localparam int unsigned INIT_CYCLES = 2 * ROWS;
  localparam int unsigned INDEX_BITS = ROW_BITS + LANE_BITS;
  localparam int unsigned REG_BITS = 32;
  localparam int unsigned PARTITION_BITS = $clog2(N_PARTITIONS);
  localparam int unsigned RESULT_PHASE = 1;  // class result loads at its end
  localparam int unsigned STEP_PHASE = 1;  // minimum-bias add
  localparam int unsigned DECIDE_PHASE = 2;  // minimum-bias compare, mask update
  localparam int unsigned LAST_READ_PHASE = ROWS * SHARE;

  // PAGE 2 OFFSETS
  localparam logic [11:0] OFFSET_STAGE_MASK = 12'h000;
  localparam logic [11:0] OFFSET_STAGE_VALUE = 12'h020;
  localparam logic [11:0] OFFSET_STAGE_IDLE = 12'h040;
  localparam logic [11:0] OFFSET_STAGE_ENABLE = 12'h044;
  localparam logic [11:0] OFFSET_ROW_WRITE = 12'h080;
  localparam logic [11:0] OFFSET_ROW_READ = 12'h084;
  localparam logic [11:0] OFFSET_GLITCHES = 12'h100;

  // PHASE COPY
  logic [    PHASES-1:0] at_phase;
  logic [PHASE_BITS-1:0] phase;
  logic                  phase0;
  logic                  swap_now;

  tt_phase_copy u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .at_phase_o(at_phase),
      .phase_o   (phase)
  );

  assign phase0   = at_phase[0];
  assign swap_now = phase0 && aligned_i.marker.swap;

  // INITIALISATION
  // The lane RAMs are not cleared, because a row that was never written is flagged blank. The
  // lanes still hold the unit for 2*ROWS cycles after reset, as a clear pass over the two banks of
  // one lane would, so the ready cycle does not depend on how many lanes share a RAM. The unit
  // answers once the glitch counters are cleared as well.
  logic                 lanes_ready;
  logic                 counts_ready;
  logic                 init_done;

  // Only the end of the count is used.
`pragma diagnostic push
`pragma diagnostic ignore="-Wempty-output-connection"
  // verilator lint_off PINCONNECTEMPTY
  tt_init_count #(
      .DEPTH(INIT_CYCLES)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(),
      .done_o(lanes_ready)
  );
  // verilator lint_on PINCONNECTEMPTY
`pragma diagnostic pop

  assign init_done   = lanes_ready && counts_ready;
  assign init_done_o = init_done;

  // BUSY FILTER
  logic [    N_PARTITIONS-1:0] filtered;
  logic                        glitch;
  logic                        glitch_pending_q;
  logic [  PARTITION_BITS-1:0] glitch_partition_q;
  logic                        glitch_done;
  logic [FAULT_COUNT_BITS-1:0] glitch_data;

  tt_class_busy u_busy (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .at_phase_i      (at_phase),
      .swap_i          (swap_now),
      .hold_i          (cfg_i.busy_hold),
      .run_i           (aligned_i.marker.run),
      .snap_i          (aligned_i.marker.snap),
      .busy_i          (busy_i),
      .filtered_o      (filtered),
      .read_i          (glitch_pending_q),
      .read_partition_i(glitch_partition_q),
      .read_done_o     (glitch_done),
      .read_data_o     (glitch_data),
      .glitch_o        (glitch),
      .init_done_o     (counts_ready)
  );

  always_comb begin
    fault_o             = '0;
    fault_o.busy_glitch = glitch;
  end

  // C0 REGISTER
  // Word, bad bits and busy are kept through phase 0 of the next crossing, where the read data of
  // the last row arrives.
  logic [   WORD_BITS-1:0] bad;
  logic [   WORD_BITS-1:0] word_q;
  logic [   WORD_BITS-1:0] bad_q;
  logic [N_PARTITIONS-1:0] busy_q;

  always_comb begin
    for (int unsigned c = 0; c < N_CHANNELS; c++) begin
      bad[c*CHANNEL_BITS+:CHANNEL_BITS] = aligned_i.masked[c*CHANNEL_BITS+:CHANNEL_BITS] |
                                          {CHANNEL_BITS{!aligned_i.chan_valid[c]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase0) begin
      word_q <= aligned_i.word;
      bad_q  <= bad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (phase0) begin
      busy_q <= filtered;
    end
  end

  // ACTIVE CONFIGURATION
  // The interaction mask changes after the last row of the previous crossing has been folded in.
  logic [N_CLASSES-1:0]    interaction_mask_q;
  logic [MINBIAS_BITS-1:0] minbias_factor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interaction_mask_q <= '0;
      minbias_factor_q   <= '0;
    end else begin
      if (at_phase[DECIDE_PHASE] && aligned_i.marker.swap) begin
        interaction_mask_q <= cfg_i.interaction_mask[N_CLASSES-1:0];
      end
      if (swap_now) begin
        minbias_factor_q <= cfg_i.minbias_factor;
      end
    end
  end

  // BANK POINTERS
  // Each row has its own active bank. A committed row goes to the inactive bank and is marked
  // dirty, and a swap flips the dirty rows, so no bank copy is needed after a swap.
  logic        [    N_CLASSES-1:0] active_bank_q;
  logic        [    N_CLASSES-1:0] dirty_q;
  logic        [    N_CLASSES-1:0] blank_q;  // bank 0 of the row never written

  // SOFTWARE ROW ACCESS
  tt_bus_rsp_t                     rsp_q;
  logic                            answered_q;
  logic                            sw_pending_q;
  logic                            sw_write_q;
  logic        [   CLASS_BITS-1:0] sw_class_q;
  logic                            sw_in_range;
  logic        [   INDEX_BITS-1:0] sw_index;
  logic        [    LANE_BITS-1:0] sw_lane;
  logic        [     RAM_BITS-1:0] sw_ram;
  logic        [     ROW_BITS-1:0] sw_row;
  logic                            sw_bank;
  logic                            sw_blank;
  logic        [RAM_ADDR_BITS-1:0] sw_addr;
  logic                            sw_go;
  logic                            sw_capture_q;
  logic                            sw_capture_hit_q;
  logic        [     RAM_BITS-1:0] sw_capture_ram_q;

  if (N_CLASSES < MAX_CLASSES) begin : g_class_range
    assign sw_in_range = (sw_class_q < CLASS_BITS'(N_CLASSES));
  end else begin : g_class_full
    assign sw_in_range = 1'b1;
  end

  assign sw_index = sw_class_q[INDEX_BITS-1:0];
  assign sw_lane = sw_class_q[LANE_BITS-1:0];
  assign sw_row = sw_index[INDEX_BITS-1:LANE_BITS];
  assign sw_bank  = sw_write_q ? !active_bank_q[sw_index] :
                                 (active_bank_q[sw_index] ^ dirty_q[sw_index]);
  assign sw_blank = blank_q[sw_index] && !sw_bank;

  // SHARE is a power of two, so a lane splits into its RAM and its place in that RAM's rows
  if (SHARE > 1) begin : g_sw_shared
    logic [SUB_BITS-1:0] sw_sub;

    assign sw_ram  = sw_lane[LANE_BITS-1:SHARE_BITS];
    assign sw_sub  = sw_lane[SHARE_BITS-1:0];
    assign sw_addr = {sw_row, sw_sub, sw_bank};
  end else begin : g_sw_alone
    assign sw_ram  = sw_lane;
    assign sw_addr = {sw_row, sw_bank};
  end

  // Phase 0 belongs to software. Before the first valid crossing the RAMs carry no evaluation,
  // so an access is taken at once there and does not depend on the phase being locked.
  // A row commit is answered at once and written at the first phase 0 after the answer, with
  // the staging row held as its buffer. A commit completed in crossing c therefore reaches the
  // RAM in phase 0 of c+1, ahead of the bank flip of a swap raised at c+1, and a commit in the
  // crossing of the flip itself waits for the next slot.
  assign sw_go = sw_pending_q && !rsp_q.ready && (phase0 || !aligned_i.marker.valid) && !swap_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q <= '0;
      dirty_q       <= '0;
    end else if (swap_now) begin
      active_bank_q <= active_bank_q ^ dirty_q;
      dirty_q       <= '0;
    end else if (sw_go && sw_write_q && sw_in_range) begin
      dirty_q[sw_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_q <= '1;
    end else if (sw_go && sw_write_q && sw_in_range && !sw_bank) begin
      blank_q[sw_index] <= 1'b0;
    end
  end

  // LANES
  // Lane l keeps its rows in RAM l/SHARE at address ((row*SHARE + l%SHARE)*2 + bank). Every RAM
  // reads one row per phase from phase 1 on, the lanes of a row in turn, so a row of eight
  // classes is complete after SHARE reads and the last row is read in phase ROWS*SHARE.
  logic [   SLOT_BITS-1:0]                    eval_slot;
  logic                                       eval_read;
  logic [    ROW_BITS-1:0]                    eval_row;
  logic [    SUB_BITS-1:0]                    eval_sub;
  logic                                       eval_valid_q;
  logic [    ROW_BITS-1:0]                    eval_row_q;
  logic [    SUB_BITS-1:0]                    eval_sub_q;
  logic [      N_RAMS-1:0]                    ram_ce;
  logic [      N_RAMS-1:0]                    ram_we;
  logic [      N_RAMS-1:0]                    ram_sw;
  logic [      N_RAMS-1:0][RAM_ADDR_BITS-1:0] ram_addr;
  logic [      N_RAMS-1:0]                    eval_blank_q;
  logic [      N_RAMS-1:0][    WORD_BITS-1:0] row_mask;
  logic [      N_RAMS-1:0][    WORD_BITS-1:0] row_value;
  logic [      N_RAMS-1:0][ N_PARTITIONS-1:0] row_idle;
  logic [      N_RAMS-1:0]                    row_enable;
  logic [     N_LANES-1:0]                    clean;
  logic [     N_LANES-1:0]                    fire;

  logic [   WORD_BITS-1:0]                    stage_mask_q;
  logic [   WORD_BITS-1:0]                    stage_value_q;
  logic [N_PARTITIONS-1:0]                    stage_idle_q;
  logic                                       stage_enable_q;

  assign eval_read = lanes_ready && (|at_phase[LAST_READ_PHASE:1]);
  assign eval_slot = SLOT_BITS'(phase - 1'b1);
  if (SHARE > 1) begin : g_eval_shared
    assign eval_row = eval_slot[SLOT_BITS-1:SHARE_BITS];
    assign eval_sub = eval_slot[SHARE_BITS-1:0];
  end else begin : g_eval_alone
    assign eval_row = eval_slot;
    assign eval_sub = '0;
  end

  for (genvar ram = 0; ram < N_RAMS; ram++) begin : g_lane
    localparam int unsigned RAM_INDEX = ram;
    localparam int unsigned FIRST_LANE = RAM_INDEX * SHARE;

    logic [   INDEX_BITS-1:0] eval_index;
    logic                     eval_bank;
    logic [RAM_ADDR_BITS-1:0] eval_addr;

    assign eval_index = INDEX_BITS'(32'(eval_row) * N_LANES + FIRST_LANE + 32'(eval_sub));
    assign eval_bank = active_bank_q[eval_index];
    assign ram_sw[ram] = sw_go && sw_in_range && (32'(sw_ram) == RAM_INDEX);
    assign ram_ce[ram] = ram_sw[ram] || eval_read;
    assign ram_we[ram] = ram_sw[ram] && sw_write_q;

    if (SHARE > 1) begin : g_addr_shared
      assign eval_addr = {eval_row, eval_sub, eval_bank};
    end else begin : g_addr_alone
      assign eval_addr = {eval_row, eval_bank};
    end
    assign ram_addr[ram] = ram_sw[ram] ? sw_addr : eval_addr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eval_blank_q[ram] <= 1'b0;
      end else begin
        eval_blank_q[ram] <= blank_q[eval_index] && !eval_bank;
      end
    end

    tt_class_lane #(
        .SHARE(SHARE),
        .DEPTH(RAM_DEPTH)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .ram_ce_i      (ram_ce[ram]),
        .ram_we_i      (ram_we[ram]),
        .ram_addr_i    (ram_addr[ram]),
        .stage_mask_i  (stage_mask_q),
        .stage_value_i (stage_value_q),
        .stage_idle_i  (stage_idle_q),
        .stage_enable_i(stage_enable_q),
        .row_mask_o    (row_mask[ram]),
        .row_value_o   (row_value[ram]),
        .row_idle_o    (row_idle[ram]),
        .row_enable_o  (row_enable[ram]),
        .match_en_i    (eval_valid_q),
        .match_sub_i   (eval_sub_q),
        .match_blank_i (eval_blank_q[ram]),
        .word_i        (word_q),
        .bad_i         (bad_q),
        .busy_i        (busy_q),
        .clean_o       (clean[ram*SHARE+:SHARE]),
        .fire_o        (fire[ram*SHARE+:SHARE])
    );
  end

  // PRIORITY
  logic                  match_valid_q;
  logic [  ROW_BITS-1:0] match_row_q;
  logic [ LANE_BITS-1:0] first_lane;
  logic                  found_q;
  logic                  found_d;
  logic [CLASS_BITS-1:0] winner_q;
  logic [CLASS_BITS-1:0] winner_d;
  logic [ N_CLASSES-1:0] input_match_q;
  logic [ N_CLASSES-1:0] input_match_d;
  logic                  interaction_q;
  logic                  interaction_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q  <= 1'b0;
      eval_row_q    <= '0;
      eval_sub_q    <= '0;
      match_valid_q <= 1'b0;
      match_row_q   <= '0;
    end else begin
      eval_valid_q  <= eval_read;
      eval_row_q    <= eval_row;
      eval_sub_q    <= eval_sub;
      match_valid_q <= eval_valid_q && (eval_sub_q == SUB_BITS'(SHARE - 1));
      match_row_q   <= eval_row_q;
    end
  end

  always_comb begin
    first_lane = '0;
    for (int unsigned lane = N_LANES; lane > 0; lane--) begin
      if (fire[lane-1]) begin
        first_lane = LANE_BITS'(lane - 1);
      end
    end
  end

  always_comb begin
    found_d       = found_q;
    winner_d      = winner_q;
    input_match_d = input_match_q;
    interaction_d = interaction_q;
    if (match_valid_q) begin
      input_match_d[{match_row_q, LANE_BITS'(0)}+:N_LANES] = clean;
      interaction_d = interaction_q ||
                      |(clean & interaction_mask_q[{match_row_q, LANE_BITS'(0)}+:N_LANES]);
      if (!found_q && |fire) begin
        found_d = 1'b1;
        winner_d = '0;
        winner_d[INDEX_BITS-1:0] = {match_row_q, first_lane};
      end
    end
  end

  // MINIMUM BIAS
  logic [MINBIAS_BITS-1:0] minbias_count_q;
  logic [MINBIAS_BITS-1:0] minbias_step_q;
  logic                    minbias_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      minbias_count_q <= '0;
      minbias_step_q  <= '0;
      minbias_q       <= 1'b0;
    end else if (at_phase[STEP_PHASE]) begin
      minbias_step_q <= minbias_count_q + 1'b1;
    end else if (at_phase[DECIDE_PHASE]) begin
      minbias_q <= 1'b0;
      if (aligned_i.marker.run) begin
        if (minbias_factor_q == '0) begin
          minbias_count_q <= '0;
        end else if (minbias_step_q >= minbias_factor_q) begin
          minbias_count_q <= '0;
          minbias_q       <= 1'b1;
        end else begin
          minbias_count_q <= minbias_step_q;
        end
      end
    end
  end

  // CLASS RESULT
  tt_marker_t                       res_marker_q;
  logic          [N_PARTITIONS-1:0] res_busy_q;
  logic          [  N_CHANNELS-1:0] res_chan_valid_q;
  tt_class_res_t                    res_d;
  tt_class_res_t                    class_res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_marker_q     <= '0;
      res_busy_q       <= '0;
      res_chan_valid_q <= '0;
    end else if (at_phase[LAST_PHASE]) begin
      res_marker_q     <= aligned_i.marker;
      res_busy_q       <= busy_q;
      res_chan_valid_q <= aligned_i.chan_valid;
    end
  end

  always_comb begin
    res_d                            = '0;
    res_d.marker                     = res_marker_q;
    res_d.winner_valid               = res_marker_q.run && found_d;
    res_d.winner                     = res_d.winner_valid ? winner_d : '0;
    res_d.minbias                    = minbias_q;
    res_d.interaction                = res_marker_q.run && interaction_d;
    res_d.busy                       = res_busy_q;
    res_d.input_match[N_CLASSES-1:0] = res_marker_q.run ? input_match_d : '0;
    res_d.chan_valid[N_CHANNELS-1:0] = res_chan_valid_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q       <= 1'b0;
      winner_q      <= '0;
      input_match_q <= '0;
      interaction_q <= 1'b0;
      class_res_q   <= '0;
    end else if (at_phase[RESULT_PHASE]) begin
      found_q       <= 1'b0;
      winner_q      <= '0;
      input_match_q <= '0;
      interaction_q <= 1'b0;
      class_res_q   <= res_d;
    end else begin
      found_q       <= found_d;
      winner_q      <= winner_d;
      input_match_q <= input_match_d;
      interaction_q <= interaction_d;
    end
  end

  assign class_res_o = class_res_q;
  assign swap_busy_o = 1'b0;  // no bank copy runs after a swap

  // REGISTER BUS
  logic [         11:0] offset;
  logic                 bus_take;
  logic                 on_word;
  logic                 hit_mask;
  logic                 hit_value;
  logic                 hit_idle;
  logic                 hit_enable;
  logic                 hit_row_write;
  logic                 hit_row_read;
  logic                 hit_glitch;
  logic                 deferred;
  logic [          2:0] word_index;
  logic [          4:0] partition;
  logic [WORD_BITS-1:0] stage_mask_d;
  logic [WORD_BITS-1:0] stage_value_d;
  logic [ REG_BITS-1:0] rdata;
  logic                 err;

  assign offset = bus_req_i.addr[11:0];
  assign on_word = (offset[1:0] == 2'b00);
  assign word_index = offset[4:2];
  assign partition = offset[6:2];
  assign hit_mask = on_word && (offset[11:5] == OFFSET_STAGE_MASK[11:5]);
  assign hit_value = on_word && (offset[11:5] == OFFSET_STAGE_VALUE[11:5]);
  assign hit_idle = (offset == OFFSET_STAGE_IDLE);
  assign hit_enable = (offset == OFFSET_STAGE_ENABLE);
  assign hit_row_write = (offset == OFFSET_ROW_WRITE);
  assign hit_row_read = (offset == OFFSET_ROW_READ);
  assign hit_glitch = on_word && (offset[11:7] == OFFSET_GLITCHES[11:7]);

  // A requester that registers the answer may still show valid in the cycle after ready, so
  // that cycle is skipped as well.
  assign bus_take = bus_req_i.valid && init_done && !rsp_q.ready && !answered_q &&
                    !sw_pending_q && !sw_capture_q && !glitch_pending_q;
  assign deferred = bus_req_i.write ? hit_row_read : hit_glitch;

  always_comb begin
    stage_mask_d  = stage_mask_q;
    stage_value_d = stage_value_q;
    for (int unsigned b = 0; b < WORD_BITS; b++) begin
      if (word_index == 3'(b / REG_BITS)) begin
        stage_mask_d[b]  = bus_req_i.wdata[b%REG_BITS];
        stage_value_d[b] = bus_req_i.wdata[b%REG_BITS];
      end
    end
  end

  always_comb begin
    rdata = '0;
    if (hit_mask || hit_value) begin
      for (int unsigned b = 0; b < WORD_BITS; b++) begin
        if (word_index == 3'(b / REG_BITS)) begin
          rdata[b%REG_BITS] = hit_mask ? stage_mask_q[b] : stage_value_q[b];
        end
      end
    end else if (hit_idle) begin
      rdata = stage_idle_q;
    end else if (hit_enable) begin
      rdata = REG_BITS'(stage_enable_q);
    end
  end

  assign err = !(hit_mask || hit_value || hit_idle || hit_enable || hit_row_write ||
                 hit_row_read || hit_glitch) || (bus_req_i.write && hit_glitch);

  // STAGING ROW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_mask_q   <= '0;
      stage_value_q  <= '0;
      stage_idle_q   <= '0;
      stage_enable_q <= 1'b0;
    end else if (sw_capture_q) begin
      if (sw_capture_hit_q) begin
        stage_mask_q   <= row_mask[sw_capture_ram_q];
        stage_value_q  <= row_value[sw_capture_ram_q];
        stage_idle_q   <= row_idle[sw_capture_ram_q];
        stage_enable_q <= row_enable[sw_capture_ram_q];
      end else begin
        stage_mask_q   <= '0;
        stage_value_q  <= '0;
        stage_idle_q   <= '0;
        stage_enable_q <= 1'b0;
      end
    end else if (bus_take && bus_req_i.write) begin
      if (hit_mask) begin
        stage_mask_q <= stage_mask_d;
      end
      if (hit_value) begin
        stage_value_q <= stage_value_d;
      end
      if (hit_idle) begin
        stage_idle_q <= bus_req_i.wdata;
      end
      if (hit_enable) begin
        stage_enable_q <= bus_req_i.wdata[0];
      end
    end
  end

  // ROW REQUESTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_pending_q     <= 1'b0;
      sw_write_q       <= 1'b0;
      sw_class_q       <= '0;
      sw_capture_q     <= 1'b0;
      sw_capture_hit_q <= 1'b0;
      sw_capture_ram_q <= '0;
    end else begin
      sw_capture_q <= sw_go && !sw_write_q;
      if (sw_go) begin
        sw_pending_q     <= 1'b0;
        sw_capture_hit_q <= sw_in_range && !sw_blank;
        sw_capture_ram_q <= sw_ram;
      end else if (bus_take && bus_req_i.write && (hit_row_write || hit_row_read)) begin
        sw_pending_q <= 1'b1;
        sw_write_q   <= hit_row_write;
        sw_class_q   <= bus_req_i.wdata[CLASS_BITS-1:0];
      end
    end
  end

  // GLITCHES READS
  // A snapshot counter is read from the counter RAM in a cycle the glitch update leaves free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glitch_pending_q   <= 1'b0;
      glitch_partition_q <= '0;
    end else if (glitch_done) begin
      glitch_pending_q <= 1'b0;
    end else if (bus_take && !bus_req_i.write && hit_glitch) begin
      glitch_pending_q   <= 1'b1;
      glitch_partition_q <= partition;
    end
  end

  // ANSWER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q      <= '0;
      answered_q <= 1'b0;
    end else begin
      answered_q <= rsp_q.ready;
      rsp_q      <= '0;
      if (bus_take && !deferred) begin
        rsp_q.ready <= 1'b1;
        rsp_q.err   <= err;
        rsp_q.rdata <= bus_req_i.write ? '0 : rdata;
      end else if (sw_capture_q) begin
        rsp_q.ready <= 1'b1;
      end else if (glitch_done) begin
        rsp_q.ready <= 1'b1;
        rsp_q.rdata <= glitch_data;
      end
    end
  end

  assign bus_rsp_o = rsp_q;

  // ASSERTIONS
  // verilog_format: off
  `TT_ASSERT(phase_tracks, aligned_i.marker.valid |-> (phase == phase_i))
  `TT_ASSERT(bus_page, bus_req_i.valid |-> (bus_req_i.addr[15:12] == PAGE_CLASS))
  `TT_ASSERT(bus_held, (bus_req_i.valid && !bus_rsp_o.ready && !answered_q) |=>
                       (bus_req_i.valid && $stable(bus_req_i)))
  `TT_ASSERT(ready_pulse, bus_rsp_o.ready |=> !bus_rsp_o.ready)
  `TT_ASSERT(ready_for_request, bus_rsp_o.ready |-> $past(bus_req_i.valid))
  `TT_ASSERT(no_answer_in_init, !init_done |-> !bus_rsp_o.ready)
  `TT_ASSERT(init_done_stays, init_done |=> init_done)
  `TT_ASSERT(init_before_run, aligned_i.marker.run |-> init_done)
  `TT_ASSERT(one_deferred_access, !(glitch_pending_q && (sw_pending_q || sw_capture_q)))
  `TT_ASSERT(glitch_answer_alone, glitch_done |-> (glitch_pending_q && !sw_capture_q))
  `TT_ASSERT(software_in_own_slot, sw_go |-> (phase0 || !aligned_i.marker.valid))
  `TT_ASSERT(one_software_ram, $onehot0(ram_sw))
  `TT_ASSERT(staging_held, (sw_pending_q && sw_write_q) |=>
                           $stable({stage_mask_q, stage_value_q, stage_idle_q, stage_enable_q}))
  `TT_ASSERT(match_row_range, match_valid_q |-> (32'(match_row_q) < ROWS))
  `TT_ASSERT(result_holds, (aligned_i.marker.valid && !at_phase[RESULT_PHASE]) |=>
                           $stable(class_res_o))
  `TT_ASSERT(winner_runs, class_res_o.winner_valid |-> class_res_o.marker.run)
  `TT_ASSERT(winner_range, class_res_o.winner_valid |-> (32'(class_res_o.winner) < N_CLASSES))
  `TT_ASSERT(winner_matched, class_res_o.winner_valid |->
                             class_res_o.input_match[class_res_o.winner])
  `TT_ASSERT(minbias_runs, class_res_o.minbias |-> class_res_o.marker.run)
  `TT_ASSERT(interaction_runs, class_res_o.interaction |-> class_res_o.marker.run)
  `TT_ASSERT(fire_is_clean, (fire & ~clean) == '0)
  `TT_ASSERT_KNOWN(result_known, class_res_o)
  `TT_ASSERT_KNOWN(answer_known, bus_rsp_o)
  // verilog_format: on

  if (N_CLASSES < MAX_CLASSES) begin : g_unused_classes
    `TT_ASSERT(input_match_width, class_res_o.input_match[MAX_CLASSES-1:N_CLASSES] == '0)
  end

  `TT_COVER(winner_found, class_res_o.winner_valid)
  `TT_COVER(minbias_fired, class_res_o.minbias)
  `TT_COVER(interaction_seen, class_res_o.interaction)
  `TT_COVER(row_written, sw_go && sw_write_q)
  `TT_COVER(row_read, sw_capture_q)
  `TT_COVER(swap_applied, swap_now)
  // The flip of the dirty rows takes the software slot of the swap crossing, and a row request
  // pending then waits for the next slot.
  `TT_COVER(access_waits_flip, sw_pending_q && !rsp_q.ready && swap_now)

endmodule
