// One look-up lane: table RAM, calibrated column output and the hot monitors of its eight towers.

module tt_calo_lut_lane
  import tt_calo_pkg::*;
#(
    localparam int unsigned LANE_ENTRIES   = LANE_TOWERS * (1 << TOWER_BITS),
    localparam int unsigned LANE_ADDR_BITS = $clog2(LANE_ENTRIES)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic [           PHASES-1:0]                 at_phase_i,
    input  logic [COLUMN_INDEX_BITS-1:0]                 column_i,        // binary phase in 0 to 7
    // initialisation pass
    input  logic                                         init_done_i,
    input  logic [   LANE_ADDR_BITS-1:0]                 init_addr_i,
    // look-up
    input  logic [      LANE_TOWERS-1:0][TOWER_BITS-1:0] raw_i,           // stable from phase 0
    input  logic [      LANE_TOWERS-1:0]                 keep_i,          // sampled in phase 0
    output logic [       TOWER_BITS-1:0]                 column_o,        // column p in phase p+1
    // software slot
    input  logic                                         table_ce_i,
    input  logic                                         table_we_i,
    input  logic [   LANE_ADDR_BITS-1:0]                 table_addr_i,
    input  logic [       TOWER_BITS-1:0]                 table_wdata_i,
    output logic [       TOWER_BITS-1:0]                 table_rdata_o,   // phase 0 after the slot
    // hot monitors, phases 1 to 8
    input  logic                                         monitor_en_i,
    input  logic                                         window_first_i,
    input  logic                                         window_last_i,
    input  logic [       TOWER_BITS-1:0]                 threshold_i,
    input  logic [   HOT_LIMIT_BITS-1:0]                 limit_i,
    input  logic [      LANE_TOWERS-1:0]                 hot_i,
    output logic [      LANE_TOWERS-1:0]                 flags_o,         // complete in phase 8
    output logic                                         newly_hot_o
);

  `include "tt_assert.svh"

  localparam logic [HOT_COUNT_BITS-1:0] WINDOW_CROSSINGS = HOT_COUNT_BITS'(1) << HOT_WINDOW_LOG2;

  // LOOK-UP ADDRESS
  logic [TOWER_BITS-1:0] raw;

  always_comb begin
    raw = '0;
    for (int unsigned p = 0; p < LANE_TOWERS; p++) begin
      if (at_phase_i[p]) begin
        raw = raw | raw_i[p];
      end
    end
  end

  // RAM PORT
  logic                      ram_ce;
  logic                      ram_we;
  logic [LANE_ADDR_BITS-1:0] ram_addr;
  logic [    TOWER_BITS-1:0] ram_wdata;
  logic [    TOWER_BITS-1:0] ram_rdata;

  always_comb begin
    if (!init_done_i) begin
      ram_ce    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_addr_i;
      ram_wdata = init_addr_i[TOWER_BITS-1:0];
    end else if (at_phase_i[SW_PHASE]) begin
      ram_ce    = table_ce_i;
      ram_we    = table_we_i;
      ram_addr  = table_addr_i;
      ram_wdata = table_wdata_i;
    end else begin
      ram_ce    = 1'b1;
      ram_we    = 1'b0;
      ram_addr  = {column_i, raw};
      ram_wdata = '0;
    end
  end

  tt_ram_sp #(
      .DEPTH       (LANE_ENTRIES),
      .WIDTH       (TOWER_BITS),
      .FORCE_MACROS(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign table_rdata_o = ram_rdata;

  // MASKING
  // The keep bits of the crossing are taken in phase 0 and shifted out one per column, so the
  // bit of column p is at the bottom in phase p+1, next to its read data.
  logic [LANE_TOWERS-1:0] keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_q <= '0;
    end else if (at_phase_i[0]) begin
      keep_q <= keep_i;
    end else begin
      keep_q <= keep_q >> 1;
    end
  end

  assign column_o = keep_q[0] ? ram_rdata : '0;

  // PRESENT TOWER
  logic [   LANE_TOWERS-1:0] at_column;  // column p is out in phase p+1
  logic                      column_out;
  logic [HOT_COUNT_BITS-1:0] count_q                                    [LANE_TOWERS];
  logic [HOT_COUNT_BITS-1:0] count;
  logic                      was_hot;

  assign at_column  = at_phase_i[LANE_TOWERS:1];
  assign column_out = |at_column;

  always_comb begin
    count   = '0;
    was_hot = 1'b0;
    for (int unsigned p = 0; p < LANE_TOWERS; p++) begin
      if (at_column[p]) begin
        count   = count | count_q[p];
        was_hot = was_hot | hot_i[p];
      end
    end
  end

  // HOT MONITOR
  // The limit test is split around the threshold hit, so the read data only pass the threshold
  // comparator before the last gates of the flag and the counter.
  logic [HOT_COUNT_BITS-1:0] base;
  logic [HOT_LIMIT_BITS-1:0] base_wide;
  logic [HOT_COUNT_BITS-1:0] count_next;
  logic                      hit;
  logic                      over_limit;
  logic                      at_limit;
  logic                      flag;

  assign base = window_first_i ? '0 : count;

  always_comb begin
    base_wide                     = '0;
    base_wide[HOT_COUNT_BITS-1:0] = base;
  end

  assign hit        = column_o >= threshold_i;
  assign count_next = hit ? base + 1'b1 : base;
  assign over_limit = base_wide > limit_i;
  assign at_limit   = base_wide == limit_i;
  assign flag       = over_limit || (hit && at_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < LANE_TOWERS; p++) begin
        count_q[p] <= '0;
      end
    end else if (monitor_en_i) begin
      for (int unsigned p = 0; p < LANE_TOWERS; p++) begin
        if (at_column[p]) begin
          count_q[p] <= count_next;
        end
      end
    end
  end

  // WINDOW END FLAGS
  // The last column is still in flight in phase 8 and joins the stored flags there.
  logic [LANE_TOWERS-2:0] flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else if (monitor_en_i && window_last_i) begin
      for (int unsigned p = 0; p < LANE_TOWERS - 1; p++) begin
        if (at_column[p]) begin
          flags_q[p] <= flag;
        end
      end
    end
  end

  assign flags_o     = {flag, flags_q};
  assign newly_hot_o = monitor_en_i && window_last_i && column_out && flag && !was_hot;

  // ASSERTIONS
  for (genvar p = 0; p < LANE_TOWERS; p++) begin : g_count_check
    `TT_ASSERT(count_in_window, count_q[p] <= WINDOW_CROSSINGS)
  end
  `TT_ASSERT(table_in_slot, table_ce_i |-> at_phase_i[SW_PHASE])
  `TT_ASSERT(table_after_init, table_ce_i |-> init_done_i)

endmodule
