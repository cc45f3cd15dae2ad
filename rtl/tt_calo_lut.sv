// Stage L: tower look-up tables, masks, link status, hot-tower monitors and register page 2.

module tt_calo_lut
  import tt_calo_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic             [PHASE_BITS-1:0] phase_i,
    // Only the crossing flags of the port marker are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  tt_calo_marker_t                   marker_i,
    // Only the masks and the hot-tower fields of the configuration are used here.
    input  tt_calo_cfg_t                      cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              started_i,
    input  tt_calo_aligned_t                  aligned_i,
    output tt_calo_columns_t                  columns_o,
    input  tt_calo_bus_req_t                  bus_req_i,
    output tt_calo_bus_rsp_t                  bus_rsp_o,
    output tt_calo_fault_t                    fault_o
);

  `include "tt_assert.svh"

  localparam int unsigned LANE_ENTRIES = LANE_TOWERS * (1 << TOWER_BITS);
  localparam int unsigned LANE_ADDR_BITS = $clog2(LANE_ENTRIES);
  localparam int unsigned LANE_TOWER_BITS = $clog2(LANE_TOWERS);
  localparam int unsigned LANE_INDEX_BITS = TOWER_INDEX_BITS - LANE_TOWER_BITS;
  localparam int unsigned TABLE_ADDR_BITS = TOWER_INDEX_BITS + TOWER_BITS;
  localparam int unsigned ROW_INDEX_BITS = $clog2(MAX_ETA);
  localparam int unsigned PHI_INDEX_BITS = $clog2(N_PHI);
  localparam int unsigned ROW_SELECT_BITS = $clog2(N_ETA);
  localparam int unsigned EVENT_BITS = $clog2(N_LANES + 1);

  // REGISTER OFFSETS
  localparam int unsigned OFFSET_BITS = 12;
  localparam logic [5:0] BLOCK_AUTO_MASK = 6'h00;  // offset bits 11:6, row in bits 5:2
  localparam logic [5:0] BLOCK_HOT = 6'h01;
  localparam logic [OFFSET_BITS-1:0] OFS_HOT_EVENTS = 12'h080;
  localparam logic [OFFSET_BITS-1:0] OFS_TABLE_ADDR = 12'h100;
  localparam logic [OFFSET_BITS-1:0] OFS_TABLE_DATA = 12'h104;

  // HOT WINDOWS
  // W is a power of two, so the position of a crossing in its window depends only on the low
  // bits of xnum.
  localparam logic [HOT_WINDOW_LOG2-1:0] WINDOW_FIRST = HOT_WINDOW_LOG2'(INIT_XINGS);
  localparam logic [HOT_WINDOW_LOG2-1:0] WINDOW_LAST = HOT_WINDOW_LOG2'(INIT_XINGS - 1);

  // PHASE COPY
  logic [    PHASES-1:0] at_phase;
  logic [PHASE_BITS-1:0] phase;

  tt_phase_copy #(
      .PHASES    (PHASES),
      .PHASE_BITS(PHASE_BITS)
  ) u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .at_phase_o(at_phase),
      .phase_o   (phase)
  );

  // ACTIVE CONFIGURATION
  // The copy is loaded at the end of the swap crossing, so it changes in the phase-0 cycle that
  // brings the swap crossing into this stage. Until the first swap the active bank is the reset
  // bank, which cfg_i shows all along.
  logic                                 cfg_load;
  logic [    TOWER_BITS-1:0]            threshold_q;
  logic [HOT_LIMIT_BITS-1:0]            limit_q;
  logic                                 auto_mask_en_q;
  logic [         N_ETA-1:0][N_PHI-1:0] sw_mask_q;

  assign cfg_load = !started_i || (at_phase[SW_PHASE] && marker_i.valid && marker_i.swap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q    <= '0;
      limit_q        <= '0;
      auto_mask_en_q <= 1'b0;
      sw_mask_q      <= '0;
    end else if (cfg_load) begin
      threshold_q    <= cfg_i.hot_threshold;
      limit_q        <= cfg_i.hot_limit;
      auto_mask_en_q <= cfg_i.auto_mask_en;
      sw_mask_q      <= cfg_i.sw_mask[N_ETA-1:0];
    end
  end

  // MASKS AND LINK STATUS
  logic [N_ETA-1:0][N_PHI-1:0] auto_mask_q;
  logic [N_ETA-1:0][N_PHI-1:0] masked;
  logic [N_ETA-1:0][N_PHI-1:0] keep;
  logic [N_ETA-1:0]            link_status;
  logic [N_ETA-1:0]            link_status_q;

  always_comb begin
    for (int unsigned r = 0; r < N_ETA; r++) begin
      masked[r]      = sw_mask_q[r] | auto_mask_q[r];
      keep[r]        = aligned_i.link_valid[r] ? ~masked[r] : '0;
      link_status[r] = !aligned_i.link_valid[r] || (&masked[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_status_q <= '0;
    end else if (at_phase[0]) begin
      link_status_q <= link_status;
    end
  end

  // WINDOW POSITION
  logic monitor_en_q;
  logic window_first_q;
  logic window_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      monitor_en_q   <= 1'b0;
      window_first_q <= 1'b0;
      window_last_q  <= 1'b0;
    end else if (at_phase[0]) begin
      monitor_en_q   <= aligned_i.marker.valid && aligned_i.marker.run;
      window_first_q <= aligned_i.marker.xnum[HOT_WINDOW_LOG2-1:0] == WINDOW_FIRST;
      window_last_q  <= aligned_i.marker.xnum[HOT_WINDOW_LOG2-1:0] == WINDOW_LAST;
    end
  end

  // INITIALISATION PASS
  logic [LANE_ADDR_BITS-1:0] init_addr;
  logic                      init_done;

  tt_init_count #(
      .DEPTH(LANE_ENTRIES)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(init_addr),
      .done_o(init_done)
  );

  // TABLE ACCESS
  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_ANSWER,
    BUS_TABLE_WAIT,
    BUS_TABLE_ANSWER
  } bus_state_e;

  bus_state_e                        bus_state_q;
  logic       [ TABLE_ADDR_BITS-1:0] table_addr_q;
  logic                              table_write_q;
  logic       [      TOWER_BITS-1:0] table_wdata_q;
  logic                              table_error_q;
  logic                              table_read_q;
  logic       [TOWER_INDEX_BITS-1:0] table_tower;
  logic       [ LANE_INDEX_BITS-1:0] table_lane;
  logic                              table_in_build;
  logic       [  ROW_INDEX_BITS-1:0] table_row;
  logic       [  PHI_INDEX_BITS-1:0] table_column;
  logic       [           N_PHI-1:0] swap_row;
  logic                              masked_before;
  logic                              masked_after;
  logic                              table_slot;
  logic                              table_refused;

  assign table_tower = table_addr_q[TABLE_ADDR_BITS-1-:TOWER_INDEX_BITS];
  assign table_lane = table_addr_q[TABLE_ADDR_BITS-1-:LANE_INDEX_BITS];
  assign table_in_build = 32'(table_tower) < N_TOWERS;
  assign table_slot = (bus_state_q == BUS_TABLE_WAIT) && at_phase[SW_PHASE];

  // The copy holds aligned b-1 in the slot of port crossing b. Aligned b runs on cfg_i only when
  // the swap is raised at b, and otherwise on the same bank as b-1.
  assign table_row = table_tower[TOWER_INDEX_BITS-1-:ROW_INDEX_BITS];
  assign table_column = table_tower[PHI_INDEX_BITS-1:0];
  assign swap_row = cfg_i.sw_mask[table_row];
  assign masked_before = sw_mask_q[table_row[ROW_SELECT_BITS-1:0]][table_column];
  assign masked_after = (marker_i.valid && marker_i.swap) ? swap_row[table_column] : masked_before;
  assign table_refused = table_write_q && table_in_build && started_i &&
                         !(masked_before && masked_after);

  // LANES
  logic [N_LANES-1:0][TOWER_BITS-1:0] lane_column;
  logic [N_LANES-1:0][TOWER_BITS-1:0] lane_rdata;
  logic [N_LANES-1:0]                 newly_hot;
  logic [  N_ETA-1:0][     N_PHI-1:0] hot_q;
  logic [  N_ETA-1:0][     N_PHI-1:0] flags;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    localparam int unsigned LANE = l;
    localparam int unsigned ROW = LANE / 2;
    localparam int unsigned FIRST_COLUMN = (LANE % 2) * LANE_TOWERS;

    logic table_ce;

    assign table_ce = table_slot && table_in_build && !table_refused && (32'(table_lane) == LANE);

    tt_calo_lut_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .at_phase_i    (at_phase),
        .column_i      (phase[COLUMN_INDEX_BITS-1:0]),
        .init_done_i   (init_done),
        .init_addr_i   (init_addr),
        .raw_i         (aligned_i.towers[ROW][FIRST_COLUMN+:LANE_TOWERS]),
        .keep_i        (keep[ROW][FIRST_COLUMN+:LANE_TOWERS]),
        .column_o      (lane_column[l]),
        .table_ce_i    (table_ce),
        .table_we_i    (table_write_q),
        .table_addr_i  (table_addr_q[LANE_ADDR_BITS-1:0]),
        .table_wdata_i (table_wdata_q),
        .table_rdata_o (lane_rdata[l]),
        .monitor_en_i  (monitor_en_q),
        .window_first_i(window_first_q),
        .window_last_i (window_last_q),
        .threshold_i   (threshold_q),
        .limit_i       (limit_q),
        .hot_i         (hot_q[ROW][FIRST_COLUMN+:LANE_TOWERS]),
        .flags_o       (flags[ROW][FIRST_COLUMN+:LANE_TOWERS]),
        .newly_hot_o   (newly_hot[l])
    );
  end

  // COLUMN WORDS
  always_comb begin
    columns_o                        = '0;
    columns_o.marker                 = aligned_i.marker;
    columns_o.link_status[N_ETA-1:0] = at_phase[0] ? link_status : link_status_q;
    columns_o.col_valid              = |at_phase[LANE_TOWERS:1];
    if (columns_o.col_valid) begin
      columns_o.col_index = COLUMN_INDEX_BITS'(phase - 1'b1);
    end
    columns_o.col_towers = lane_column;
  end

  // WINDOW END
  // Flags and automatic masks are written at the end of phase 8 of port crossing w+1, so they
  // change in the phase-0 cycle of w+2.
  logic                                 window_end;
  logic [         N_ETA-1:0][N_PHI-1:0] auto_set;
  logic [         N_ETA-1:0][N_PHI-1:0] auto_clear;
  logic                                 clear_q;
  logic [ROW_INDEX_BITS-1:0]            clear_row_q;
  logic [         N_PHI-1:0]            clear_bits_q;

  assign window_end = at_phase[SW_PHASE] && monitor_en_q && window_last_q;

  always_comb begin
    auto_set   = '0;
    auto_clear = '0;
    if (window_end && auto_mask_en_q) begin
      auto_set = flags;
    end
    for (int unsigned r = 0; r < N_ETA; r++) begin
      if (clear_q && (clear_row_q == ROW_INDEX_BITS'(r))) begin
        auto_clear[r] = clear_bits_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      auto_mask_q <= '0;
      hot_q       <= '0;
    end else begin
      auto_mask_q <= (auto_mask_q & ~auto_clear) | auto_set;
      if (window_end) begin
        hot_q <= flags;
      end
    end
  end

  // HOT EVENTS
  // The newly hot bits of a column are added in the next cycle. Those of column 7 land in the
  // phase-0 cycle of the next crossing, so a snapshot there takes the sum being written.
  logic [   N_LANES-1:0] newly_hot_q;
  logic [EVENT_BITS-1:0] event_step;
  logic [COUNT_BITS-1:0] events_q;
  logic [COUNT_BITS-1:0] events_d;
  logic [COUNT_BITS-1:0] snapshot_q;
  logic                  any_newly_q;

  always_comb begin
    event_step = '0;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      event_step = event_step + EVENT_BITS'(newly_hot_q[l]);
    end
  end

  assign events_d = events_q + COUNT_BITS'(event_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newly_hot_q <= '0;
      events_q    <= '0;
      snapshot_q  <= '0;
    end else begin
      newly_hot_q <= newly_hot;
      events_q    <= events_d;
      if (at_phase[0] && marker_i.valid && marker_i.snap) begin
        snapshot_q <= events_d;
      end
    end
  end

  // FAULTS
  tt_calo_fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_newly_q <= 1'b0;
      fault_q     <= '0;
    end else if (at_phase[SW_PHASE]) begin
      any_newly_q <= 1'b0;
      fault_q     <= '0;
      fault_q.hot <= marker_i.valid && marker_i.run && (any_newly_q || (|newly_hot));
    end else begin
      any_newly_q <= any_newly_q || (|newly_hot);
    end
  end

  assign fault_o = fault_q;

  // REGISTER DECODE
  logic [   OFFSET_BITS-1:0] offset;
  logic [ROW_INDEX_BITS-1:0] row;
  logic                      row_in_build;
  logic                      hit_auto_mask;
  logic                      hit_hot;
  logic                      hit_events;
  logic                      hit_table_addr;
  logic                      hit_table_data;
  logic                      error;
  logic [              31:0] read_data;

  assign offset = bus_req_i.addr[OFFSET_BITS-1:0];
  assign row = offset[2+:ROW_INDEX_BITS];
  assign row_in_build = 32'(row) < N_ETA;
  assign hit_auto_mask = offset[OFFSET_BITS-1:6] == BLOCK_AUTO_MASK;
  assign hit_hot = offset[OFFSET_BITS-1:6] == BLOCK_HOT;
  assign hit_events = offset == OFS_HOT_EVENTS;
  assign hit_table_addr = offset == OFS_TABLE_ADDR;
  assign hit_table_data = offset == OFS_TABLE_DATA;
  assign error = !(hit_auto_mask || hit_hot || hit_events || hit_table_addr || hit_table_data) ||
                 (bus_req_i.write && (hit_hot || hit_events));

  always_comb begin
    read_data = '0;
    if (hit_auto_mask && row_in_build) begin
      read_data = 32'(auto_mask_q[row[ROW_SELECT_BITS-1:0]]);
    end else if (hit_hot && row_in_build) begin
      read_data = 32'(hot_q[row[ROW_SELECT_BITS-1:0]]);
    end else if (hit_events) begin
      read_data = snapshot_q;
    end else if (hit_table_addr) begin
      read_data = 32'(table_addr_q);
    end
  end

  // REGISTER BUS
  // TABLE_DATA waits for the software slot in phase 8 and is answered in the next cycle with the
  // read data straight from the lane RAM. Every other access is answered in the cycle after
  // valid. The answer cycles ignore valid, which the register block still holds.
  tt_calo_bus_rsp_t response_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state_q   <= BUS_IDLE;
      response_q    <= '0;
      table_addr_q  <= '0;
      table_write_q <= 1'b0;
      table_wdata_q <= '0;
      table_error_q <= 1'b0;
      table_read_q  <= 1'b0;
      clear_q       <= 1'b0;
      clear_row_q   <= '0;
      clear_bits_q  <= '0;
    end else begin
      response_q <= '0;
      clear_q    <= 1'b0;
      case (bus_state_q)
        BUS_IDLE: begin
          if (bus_req_i.valid) begin
            if (hit_table_data && marker_i.run) begin
              table_write_q <= bus_req_i.write;
              table_wdata_q <= bus_req_i.wdata[TOWER_BITS-1:0];
              bus_state_q   <= BUS_TABLE_WAIT;
            end else begin
              response_q.ready <= 1'b1;
              response_q.err   <= error || hit_table_data;
              if (!bus_req_i.write && !error && !hit_table_data) begin
                response_q.rdata <= read_data;
              end
              if (bus_req_i.write && hit_auto_mask && row_in_build) begin
                clear_q      <= 1'b1;
                clear_row_q  <= row;
                clear_bits_q <= bus_req_i.wdata[N_PHI-1:0];
              end
              if (bus_req_i.write && hit_table_addr) begin
                table_addr_q <= bus_req_i.wdata[TABLE_ADDR_BITS-1:0];
              end
              bus_state_q <= BUS_ANSWER;
            end
          end
        end
        BUS_TABLE_WAIT: begin
          if (at_phase[SW_PHASE]) begin
            table_error_q <= table_refused;
            table_read_q  <= !table_write_q && table_in_build;
            if (!table_refused) begin
              table_addr_q[TOWER_BITS-1:0] <= table_addr_q[TOWER_BITS-1:0] + 1'b1;
            end
            bus_state_q <= BUS_TABLE_ANSWER;
          end
        end
        BUS_ANSWER, BUS_TABLE_ANSWER: begin
          bus_state_q <= BUS_IDLE;
        end
        default: begin
          bus_state_q <= BUS_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    bus_rsp_o = response_q;
    if (bus_state_q == BUS_TABLE_ANSWER) begin
      bus_rsp_o.ready = 1'b1;
      bus_rsp_o.err   = table_error_q;
      bus_rsp_o.rdata = table_read_q ? 32'(lane_rdata[table_lane]) : '0;
    end
  end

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

  `TT_ASSERT(answer_in_bounded_time, wait_q <= 4'd10)
  `TT_ASSERT(request_on_own_page,
             bus_req_i.valid |-> (bus_req_i.addr[APB_ADDR_BITS-1-:4] == PAGE_LUT))
`endif

  `TT_ASSERT(answer_is_pulse, bus_rsp_o.ready |=> !bus_rsp_o.ready)
  `TT_ASSERT(answer_only_to_request, bus_rsp_o.ready |-> bus_req_i.valid)
  `TT_ASSERT(request_held, (bus_req_i.valid && !bus_rsp_o.ready) |=> bus_req_i.valid)
  `TT_ASSERT(table_answer_at_phase_0, (bus_state_q == BUS_TABLE_ANSWER) |-> at_phase[0])
  `TT_ASSERT(slot_after_init, table_slot |-> init_done)
  `TT_ASSERT(fault_at_phase_0, $changed(fault_o) |-> at_phase[0])
  `TT_ASSERT(no_hot_before_run, (hot_q != '0) |-> marker_i.run)
  `TT_COVER(table_write_refused, table_slot && table_refused)
  `TT_COVER(clear_meets_window_end, window_end && auto_mask_en_q && clear_q)
  `TT_ASSERT_KNOWN(answer_known, bus_rsp_o.ready)
  `TT_ASSERT_KNOWN(fault_known, fault_o)

endmodule
