// Row RAM of a set of class lanes and the registered match of each row read.

module tt_class_lane
  import tt_pkg::*;
#(
    parameter int unsigned SHARE = 1,  // lanes whose rows share the RAM
    parameter int unsigned DEPTH = 2 * N_CLASS_CYCLES * SHARE,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned SUB_BITS = (SHARE > 1) ? $clog2(SHARE) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // row access
    input  logic                    ram_ce_i,
    input  logic                    ram_we_i,
    input  logic [   ADDR_BITS-1:0] ram_addr_i,
    input  logic [   WORD_BITS-1:0] stage_mask_i,
    input  logic [   WORD_BITS-1:0] stage_value_i,
    input  logic [N_PARTITIONS-1:0] stage_idle_i,
    input  logic                    stage_enable_i,
    output logic [   WORD_BITS-1:0] row_mask_o,
    output logic [   WORD_BITS-1:0] row_value_o,
    output logic [N_PARTITIONS-1:0] row_idle_o,
    output logic                    row_enable_o,
    // match
    input  logic                    match_en_i,      // read data holds a row to evaluate
    input  logic [    SUB_BITS-1:0] match_sub_i,     // lane of that row within the set
    input  logic                    match_blank_i,   // that row was never written
    input  logic [   WORD_BITS-1:0] word_i,
    input  logic [   WORD_BITS-1:0] bad_i,           // masked bits and bits of invalid channels
    input  logic [N_PARTITIONS-1:0] busy_i,
    output logic [       SHARE-1:0] clean_o,
    output logic [       SHARE-1:0] fire_o
);

  `include "tt_assert.svh"

  // ROW LAYOUT
  typedef struct packed {
    logic                    enable;
    logic [N_PARTITIONS-1:0] idle;
    logic [WORD_BITS-1:0]    value;
    logic [WORD_BITS-1:0]    mask;
  } row_t;

  row_t wdata;
  row_t rdata;

  always_comb begin
    wdata.enable = stage_enable_i;
    wdata.idle   = stage_idle_i;
    wdata.value  = stage_value_i;
    wdata.mask   = stage_mask_i;
  end

  // The rows stay in macros at every size to keep the unit small. Read data is used only in the
  // cycle after its read, so the wrapper needs no read hold.
  tt_ram_sp #(
      .DEPTH       (DEPTH),
      .WIDTH       ($bits(row_t)),
      .FORCE_MACROS(1'b1),
      .READ_HOLD   (1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce_i),
      .we_i   (ram_we_i),
      .addr_i (ram_addr_i),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  assign row_mask_o   = rdata.mask;
  assign row_value_o  = rdata.value;
  assign row_idle_o   = rdata.idle;
  assign row_enable_o = rdata.enable;

  // MATCH
  // A masked bit or a bit of an invalid channel under the mask spoils the match in the same way
  // as a differing bit, so one reduction gives the clean match. A blank row stands for the
  // disabled row with an empty mask, which matches cleanly and never fires.
  logic             miss;
  logic             blocked;
  logic [SHARE-1:0] clean_q;
  logic [SHARE-1:0] fire_q;

  assign miss    = |(rdata.mask & ((word_i ^ rdata.value) | bad_i));
  assign blocked = |(rdata.idle & busy_i);

  for (genvar sub = 0; sub < SHARE; sub++) begin : g_sub
    localparam int unsigned SUB = sub;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clean_q[sub] <= 1'b0;
        fire_q[sub]  <= 1'b0;
      end else if (match_en_i && (32'(match_sub_i) == SUB)) begin
        clean_q[sub] <= match_blank_i || !miss;
        fire_q[sub]  <= !match_blank_i && !miss && rdata.enable && !blocked;
      end
    end
  end

  assign clean_o = clean_q;
  assign fire_o  = fire_q;

  // ASSERTIONS
  `TT_ASSERT(fire_needs_clean, (fire_q & ~clean_q) == '0)
  `TT_ASSERT(sub_in_range, match_en_i |-> (32'(match_sub_i) < SHARE))
  `TT_ASSERT(row_known, (match_en_i && !match_blank_i) |-> !$isunknown(rdata))

endmodule
