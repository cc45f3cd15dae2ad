// Double-banked action table with C1 reads, bank copy after a swap and a software port.

module tt_cmd_action
  import tt_pkg::*;
#(
    localparam int unsigned ROW_BITS = $clog2(ACTION_ROWS)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Each submodule acts in a few phases of the shared decode.
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [    PHASES-1:0] at_phase_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        swap_raise_i,      // port crossing carries a swap
    input  logic                        c1_swap_i,         // C1 crossing carries a swap, phase 2
    input  logic       [CLASS_BITS-1:0] winner_i,          // phase 2
    output tt_action_t                  class_action_o,    // phases 4 to 8
    output tt_action_t                  minbias_action_o,  // phases 5 to 8
    // software access to the shadow bank
    input  logic                        sw_req_i,          // held until sw_done_o
    input  logic                        sw_write_i,
    input  logic       [  ROW_BITS-1:0] sw_row_i,
    input  tt_action_t                  sw_wdata_i,
    output logic                        sw_done_o,
    output tt_action_t                  sw_rdata_o,
    output logic                        swap_busy_o,
    output logic                        init_done_o
);

  `include "tt_assert.svh"

  localparam int unsigned DEPTH = 2 * ACTION_ROWS;
  localparam int unsigned ADDR_BITS = $clog2(DEPTH);

  typedef enum logic [1:0] {
    COPY_IDLE,
    COPY_READ,
    COPY_WRITE
  } copy_state_e;

  typedef enum logic [1:0] {
    SW_IDLE,
    SW_CAPTURE,
    SW_DONE
  } sw_state_e;

  function automatic logic [ADDR_BITS-1:0] row_addr(logic bank, logic [ROW_BITS-1:0] row);
    return bank ? ADDR_BITS'(row) + ADDR_BITS'(ACTION_ROWS) : ADDR_BITS'(row);
  endfunction

  // INITIALISATION
  // Both banks are cleared to Ignore with a zero mask.
  logic                 init_done;
  logic [ADDR_BITS-1:0] init_addr;

  tt_init_count #(
      .DEPTH(DEPTH)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_o(init_addr),
      .done_o(init_done)
  );

  assign init_done_o = init_done;

  // BANK SELECT
  // The bank flips in phase 2 of the flagged crossing's C1, and that crossing already reads
  // the new bank.
  logic active_bank_q;
  logic c1_bank;
  logic flip;

  assign flip    = at_phase_i[2] && c1_swap_i;
  assign c1_bank = active_bank_q ^ flip;

  // RAM PORT
  logic                        ram_ce;
  logic                        ram_we;
  logic        [ADDR_BITS-1:0] ram_addr;
  tt_action_t                  ram_wdata;
  tt_action_t                  ram_rdata;
  logic                        class_read;
  logic                        minbias_read;
  logic                        copy_read;
  logic                        copy_write;
  logic                        sw_access;
  copy_state_e                 copy_state_q;
  logic        [ ROW_BITS-1:0] copy_row_q;
  sw_state_e                   sw_state_q;

  // A copy read needs the next cycle free for its write, so it avoids phases 1 to 3.
  assign class_read = init_done && at_phase_i[2];
  assign minbias_read = init_done && at_phase_i[3];
  assign copy_write = init_done && (copy_state_q == COPY_WRITE);
  assign sw_access = init_done && (sw_state_q == SW_IDLE) && sw_req_i &&
                     !(|at_phase_i[3:2]) && !copy_write;
  assign copy_read = init_done && (copy_state_q == COPY_READ) && !sw_req_i && !(|at_phase_i[3:1]);

  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (!init_done) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_addr;
    end else if (class_read) begin
      ram_ce   = 1'b1;
      ram_addr = row_addr(c1_bank, ROW_BITS'(winner_i));
    end else if (minbias_read) begin
      ram_ce   = 1'b1;
      ram_addr = row_addr(active_bank_q, ROW_BITS'(MINBIAS_ENTRY));
    end else if (copy_write) begin
      ram_ce    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = row_addr(!active_bank_q, copy_row_q);
      ram_wdata = ram_rdata;
    end else if (sw_access) begin
      ram_ce    = 1'b1;
      ram_we    = sw_write_i;
      ram_addr  = row_addr(!active_bank_q, sw_row_i);
      ram_wdata = sw_wdata_i;
    end else if (copy_read) begin
      ram_ce   = 1'b1;
      ram_addr = row_addr(active_bank_q, copy_row_q);
    end
  end

  tt_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH($bits(tt_action_t))
  ) u_table_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // C1 ENTRIES
  logic       class_read_q;
  logic       minbias_read_q;
  tt_action_t class_action_q;
  tt_action_t minbias_action_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_read_q     <= 1'b0;
      minbias_read_q   <= 1'b0;
      class_action_q   <= '0;
      minbias_action_q <= '0;
    end else begin
      class_read_q   <= class_read;
      minbias_read_q <= minbias_read;
      if (at_phase_i[3]) begin
        class_action_q <= class_read_q ? ram_rdata : '0;
      end
      if (at_phase_i[4]) begin
        minbias_action_q <= minbias_read_q ? ram_rdata : '0;
      end
    end
  end

  assign class_action_o   = class_action_q;
  assign minbias_action_o = minbias_action_q;

  // SWAP AND BANK COPY
  // After the flip, the new active bank is copied row by row into the new shadow bank. Table
  // requests wait from the raise of the swap until the copy ends.
  logic swap_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q <= 1'b0;
      swap_wait_q   <= 1'b0;
      copy_state_q  <= COPY_IDLE;
      copy_row_q    <= '0;
    end else begin
      if (flip) begin
        active_bank_q <= !active_bank_q;
        swap_wait_q   <= 1'b0;
        copy_state_q  <= COPY_READ;
        copy_row_q    <= '0;
      end else begin
        if (swap_raise_i) begin
          swap_wait_q <= 1'b1;
        end
        if (copy_read) begin
          copy_state_q <= COPY_WRITE;
        end else if (copy_write) begin
          copy_row_q <= copy_row_q + 1'b1;
          if (32'(copy_row_q) == ACTION_ROWS - 1) begin
            copy_state_q <= COPY_IDLE;
          end else begin
            copy_state_q <= COPY_READ;
          end
        end
      end
    end
  end

  assign swap_busy_o = swap_wait_q || (copy_state_q != COPY_IDLE);

  // SOFTWARE ACCESS
  tt_action_t sw_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_state_q <= SW_IDLE;
      sw_rdata_q <= '0;
    end else begin
      case (sw_state_q)
        SW_IDLE: begin
          if (sw_access) begin
            sw_state_q <= sw_write_i ? SW_DONE : SW_CAPTURE;
          end
        end
        SW_CAPTURE: begin
          sw_rdata_q <= ram_rdata;
          sw_state_q <= SW_DONE;
        end
        SW_DONE: begin
          sw_state_q <= SW_IDLE;
        end
        default: begin
          sw_state_q <= SW_IDLE;
        end
      endcase
    end
  end

  assign sw_done_o  = (sw_state_q == SW_DONE);
  assign sw_rdata_o = sw_rdata_q;

  // ASSERTIONS
  `TT_ASSERT(copy_write_clear_of_c1, copy_write |-> !(|at_phase_i[3:2]))
  `TT_ASSERT(sw_row_in_range, sw_req_i |-> (32'(sw_row_i) < ACTION_ROWS))
  `TT_ASSERT(sw_req_stable, (sw_req_i && !sw_done_o) |=> (sw_req_i && $stable(sw_row_i) && $stable
                            (sw_write_i)))
  `TT_ASSERT(sw_not_during_copy, (sw_access && sw_write_i) |-> (copy_state_q == COPY_IDLE))
  `TT_ASSERT(no_flip_during_copy, flip |-> (copy_state_q == COPY_IDLE))
  `TT_ASSERT(
      table_command_legal,
      (class_read_q && at_phase_i[3]) |-> (ram_rdata.trig_cmd inside {CMD_IGNORE, CMD_INITIATE}))
  `TT_ASSERT_KNOWN(swap_busy_known, swap_busy_o)
  `TT_COVER(copy_finished, copy_write && (32'(copy_row_q) == ACTION_ROWS - 1))

endmodule
