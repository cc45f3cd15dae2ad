// Single-port RAM wrapper with registered read data.

module tt_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit FORCE_MACROS = 1'b0,  // tile arrays of any size when macros are used
    parameter bit READ_HOLD = 1'b1,  // read data stays until the next read
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  `include "tt_assert.svh"

  localparam int unsigned BITS = DEPTH * WIDTH;

  // MACRO SELECTION
  // Arrays up to 4,096 bits stay in flops unless FORCE_MACROS is set. Larger ones are tiled from
  // one ASAP7 fakeram kind, chosen by depth, when TT_RAM_MACROS is defined (synthesis).
  localparam int unsigned KIND_FLOPS = 0;
  localparam int unsigned KIND_64X256 = 1;
  localparam int unsigned KIND_256X64 = 2;
  localparam int unsigned KIND_2048X39 = 3;

`ifdef TT_RAM_MACROS
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif
  localparam int unsigned KIND = (!USE_MACROS || (BITS <= 4096 && !FORCE_MACROS)) ? KIND_FLOPS :
                                 (DEPTH <= 64) ? KIND_64X256 :
                                 (DEPTH <= 256) ? KIND_256X64 : KIND_2048X39;

  localparam int unsigned TILE_DEPTH = (KIND == KIND_64X256) ? 64 :
                                       (KIND == KIND_256X64) ? 256 : 2048;
  localparam int unsigned TILE_WIDTH = (KIND == KIND_64X256) ? 256 :
                                       (KIND == KIND_256X64) ? 64 : 39;
  localparam int unsigned TILE_ADDR_BITS = $clog2(TILE_DEPTH);
  localparam int unsigned TILES_WIDE = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned TILES_DEEP = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned SELECT_BITS = (TILES_DEEP > 1) ? $clog2(TILES_DEEP) : 1;

  if (KIND == KIND_FLOPS) begin : g_flops

    // BEHAVIOURAL ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

`ifdef VERILATOR
    // Under --x-initial unique, Verilator 5.052 starts every word of an array at one shared
    // random value, so each word draws its own from the run's seed to give a read before the
    // first write a value of its own.
    initial begin
      for (int word = 0; word < DEPTH; word++) begin
        for (int chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
          mem_q[word] = WIDTH'({mem_q[word], $urandom});
        end
      end
    end
`endif

    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // TILE ADDRESSING
    logic [   SELECT_BITS-1:0] select;
    logic [TILE_ADDR_BITS-1:0] tile_addr;
    logic [   SELECT_BITS-1:0] select_q;
    logic [         WIDTH-1:0] tile_rdata[TILES_DEEP];

    if (TILES_DEEP > 1) begin : g_select
      assign select = SELECT_BITS'(addr_i >> TILE_ADDR_BITS);
    end else begin : g_no_select
      assign select = '0;
    end
    assign tile_addr = TILE_ADDR_BITS'(addr_i);

    for (genvar row = 0; row < TILES_DEEP; row++) begin : g_row
      logic [TILES_WIDE*TILE_WIDTH-1:0] wide_wdata;
      logic [TILES_WIDE*TILE_WIDTH-1:0] wide_rdata;
      logic                             tile_ce;

      assign wide_wdata = (TILES_WIDE * TILE_WIDTH)'(wdata_i);
      assign tile_ce = ce_i && (select == SELECT_BITS'(row));
      assign tile_rdata[row] = wide_rdata[WIDTH-1:0];

      for (genvar col = 0; col < TILES_WIDE; col++) begin : g_col
        if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (wide_rdata[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (wide_rdata[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wide_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (wide_rdata[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // READ HOLD
    // The macros may change rd_out on write cycles, so the wrapper keeps the last read value
    // itself and shows the macro output only in the cycle after a read. Without READ_HOLD the
    // read data is valid in that cycle alone.
    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        select_q <= select;
      end
    end

    if (READ_HOLD) begin : g_hold
      logic             read_q;
      logic [WIDTH-1:0] held_q;

      always_ff @(posedge clk_i) begin
        read_q <= ce_i && !we_i;
        if (read_q) begin
          held_q <= tile_rdata[select_q];
        end
      end

      assign rdata_o = read_q ? tile_rdata[select_q] : held_q;
    end else begin : g_no_hold
      assign rdata_o = tile_rdata[select_q];
    end

  end

  // ASSERTIONS
  `TT_ASSERT(addr_in_range, ce_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)
  `TT_ASSERT_KNOWN(ce_known, ce_i, clk_i, 1'b1)

endmodule
