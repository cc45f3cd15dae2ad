// APB4 register port, crossing timebase, shadow configuration and request flags.

module tt_regs
  import tt_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            bc_strobe_i,
    // APB4
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic        [APB_ADDR_BITS-1:0] paddr_i,
    input  logic        [             31:0] pwdata_i,
    input  logic        [              3:0] pstrb_i,
    // Waiver: the protection attributes carry no meaning for this block.
    // verilator lint_off UNUSEDSIGNAL
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
    input  logic        [              2:0] pprot_i,
`pragma diagnostic pop
    // verilator lint_on UNUSEDSIGNAL
    output logic        [             31:0] prdata_o,
    output logic                            pready_o,
    output logic                            pslverr_o,
    // timebase
    output logic        [   PHASE_BITS-1:0] phase_o,
    output tt_marker_t                      marker_o,
    output tt_cfg_t                         cfg_o,
    // units
    output tt_bus_req_t [  N_BUS_UNITS-1:0] bus_req_o,
    input  tt_bus_rsp_t [  N_BUS_UNITS-1:0] bus_rsp_i,
    input  tt_fault_t                       fault_i,
    input  logic                            swap_busy_i,
    input  logic                            snap_busy_i,
    input  logic                            lumi_busy_i,
    input  logic                            init_done_i,
    output logic                            irq_o
);

  `include "tt_assert.svh"

  // REQUEST INDICES
  localparam int unsigned N_REQUESTS = 5;
  localparam int unsigned REQ_SWAP = 0;
  localparam int unsigned REQ_SNAP = 1;
  localparam int unsigned REQ_LUMI = 2;
  localparam int unsigned REQ_PTR = 3;
  localparam int unsigned REQ_XID = 4;

  // PAGE 0 OFFSETS
  localparam int unsigned OFFSET_BITS = 12;
  localparam logic [OFFSET_BITS-1:0] OFS_ID = 12'h000;
  localparam logic [OFFSET_BITS-1:0] OFS_PARAMS = 12'h004;
  localparam logic [OFFSET_BITS-1:0] OFS_STATUS = 12'h00C;
  localparam logic [OFFSET_BITS-1:0] OFS_IRQ_STATUS = 12'h010;
  localparam logic [OFFSET_BITS-1:0] OFS_IRQ_ENABLE = 12'h014;
  localparam logic [OFFSET_BITS-1:0] OFS_XNUM = 12'h018;
  localparam logic [OFFSET_BITS-1:0] OFS_XID = 12'h01C;
  localparam logic [OFFSET_BITS-1:0] OFS_SWAP_AT = 12'h040;
  localparam logic [OFFSET_BITS-1:0] OFS_SNAP_AT = 12'h044;
  localparam logic [OFFSET_BITS-1:0] OFS_LUMI_SWAP_AT = 12'h048;
  localparam logic [OFFSET_BITS-1:0] OFS_PTR_RESET_AT = 12'h04C;
  localparam logic [OFFSET_BITS-1:0] OFS_XID_LOAD_AT = 12'h050;
  localparam logic [OFFSET_BITS-1:0] OFS_EVT_RESET_VALUE = 12'h054;
  localparam logic [OFFSET_BITS-1:0] OFS_XID_LOAD_VALUE = 12'h058;
  localparam logic [OFFSET_BITS-1:0] OFS_TIMING_FAULTS = 12'h060;
  localparam logic [OFFSET_BITS-1:0] OFS_LATE_REQUESTS = 12'h064;
  localparam logic [OFFSET_BITS-1:0] OFS_ALIGN_LATENCY = 12'h100;
  localparam logic [OFFSET_BITS-1:0] OFS_HOT_THRESHOLD = 12'h104;
  localparam logic [OFFSET_BITS-1:0] OFS_LINK_CTRL = 12'h108;
  localparam logic [OFFSET_BITS-1:0] OFS_BUSY_HOLD = 12'h10C;
  localparam logic [OFFSET_BITS-1:0] OFS_MINBIAS_FACTOR = 12'h110;
  localparam logic [OFFSET_BITS-1:0] OFS_INTERACTION_LO = 12'h114;
  localparam logic [OFFSET_BITS-1:0] OFS_INTERACTION_HI = 12'h118;
  localparam logic [OFFSET_BITS-1:0] OFS_MIN_GAP = 12'h11C;
  localparam logic [OFFSET_BITS-1:0] OFS_BUCKET0_SIZE = 12'h120;
  localparam logic [OFFSET_BITS-1:0] OFS_BUCKET0_PERIOD = 12'h124;
  localparam logic [OFFSET_BITS-1:0] OFS_BUCKET1_SIZE = 12'h128;
  localparam logic [OFFSET_BITS-1:0] OFS_BUCKET1_PERIOD = 12'h12C;
  localparam logic [OFFSET_BITS-1:0] OFS_PAST_WINDOW = 12'h130;
  localparam logic [OFFSET_BITS-1:0] OFS_FUTURE_WINDOW = 12'h134;
  localparam logic [OFFSET_BITS-1:0] OFS_AGE_LIMIT = 12'h138;
  localparam logic [OFFSET_BITS-1:0] OFS_UNASSIGNED = 12'h13C;  // hole among the shadows
  localparam logic [OFFSET_BITS-1:0] OFS_NOFIRE = 12'h140;  // 16 words
  localparam logic [OFFSET_BITS-1:0] OFS_GROUP_MASK = 12'h180;  // 8 words
  localparam logic [OFFSET_BITS-1:0] OFS_SHADOW_END = 12'h1A0;

  // UNIT OFFSETS THAT HOLD DURING A SWAP
  localparam logic [OFFSET_BITS-1:0] OFS_CLASS_ROW_WRITE = 12'h080;
  localparam logic [OFFSET_BITS-1:0] OFS_PRESCALE_FACTOR_END = 12'h100;
  localparam logic [OFFSET_BITS-1:0] OFS_ACTION_END = 12'h400;

  // CONSTANTS
  localparam logic [31:0] ID_VALUE = 32'h5454_0101;
  localparam logic [31:0] PARAMS_VALUE = {
    2'b0, 6'(ALIGN_DEPTH), 4'b0, 4'(TOKEN_INDEX_BITS), 1'b0, 7'(N_CLASSES), 3'b0, 5'(N_CHANNELS)
  };
  localparam logic [XID_BITS-1:0] ALIGN_LATENCY_RESET = XID_BITS'(4);
  localparam logic [RATE_BITS-1:0] HOT_THRESHOLD_RESET = 17'h10000;
  localparam logic [MAX_CLASSES-1:0] CLASS_USED = MAX_CLASSES'((65'd1 << N_CLASSES) - 1);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(PHASES - 1);
  localparam logic [PHASE_BITS-1:0] LAST_WRITE_PHASE = PHASE_BITS'(4);
  localparam int unsigned HOLD_COUNT_BITS = 3;
  localparam logic [HOLD_COUNT_BITS-1:0] SWAP_HOLD_XINGS = 3'd5;  // crossing starts after the raise
  localparam logic [HOLD_COUNT_BITS-1:0] SNAP_HOLD_XINGS = 3'd4;

  // TIMEBASE
  logic                        locked;
  logic       [PHASE_BITS-1:0] phase;
  logic                        crossing_end;
  tt_marker_t                  marker;
  logic       [  XID_BITS-1:0] local_xid;
  logic       [  EVT_BITS-1:0] evt_addr;
  logic                        timing_count;
  logic       [N_REQUESTS-1:0] req_write;
  logic       [N_REQUESTS-1:0] req_pending;
  logic       [N_REQUESTS-1:0] req_raise;
  logic                        req_late_count;
  logic                        swap_soon;
  logic                        lumi_open;
  logic                        lumi_recent;
  logic                        run_next;
  tt_cfg_t                     cfg_q;
  logic       [  EVT_BITS-1:0] evt_reset_value_q;
  logic       [  XID_BITS-1:0] xid_load_value_q;
  logic       [          31:0] apb_wdata_q;

  tt_regs_timebase #(
      .N_REQUESTS(N_REQUESTS)
  ) u_timebase (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bc_strobe_i      (bc_strobe_i),
      .req_write_i      (req_write),
      .req_value_i      (apb_wdata_q),
      .align_latency_i  (cfg_q.link.align_latency),
      .evt_reset_value_i(evt_reset_value_q),
      .xid_load_value_i (xid_load_value_q),
      .req_pending_o    (req_pending),
      .req_raise_o      (req_raise),
      .req_late_count_o (req_late_count),
      .swap_soon_o      (swap_soon),
      .lumi_open_o      (lumi_open),
      .lumi_recent_o    (lumi_recent),
      .locked_o         (locked),
      .phase_o          (phase),
      .crossing_end_o   (crossing_end),
      .run_next_o       (run_next),
      .marker_o         (marker),
      .local_xid_o      (local_xid),
      .evt_addr_o       (evt_addr),
      .timing_count_o   (timing_count)
  );

  assign phase_o  = phase;
  assign marker_o = marker;
  assign cfg_o    = cfg_q;

  // SWAP AND SNAPSHOT HOLDS
  logic                       swap_hold_q;
  logic                       snap_hold_q;
  logic [HOLD_COUNT_BITS-1:0] swap_xings_q;
  logic [HOLD_COUNT_BITS-1:0] snap_xings_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_hold_q  <= 1'b0;
      swap_xings_q <= '0;
    end else if (req_raise[REQ_SWAP]) begin
      swap_hold_q  <= 1'b1;
      swap_xings_q <= '0;
    end else if (swap_hold_q) begin
      if (crossing_end && (swap_xings_q != SWAP_HOLD_XINGS)) begin
        swap_xings_q <= swap_xings_q + 1'b1;
      end
      if ((swap_xings_q == SWAP_HOLD_XINGS) && !swap_busy_i) begin
        swap_hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_hold_q  <= 1'b0;
      snap_xings_q <= '0;
    end else if (req_raise[REQ_SNAP]) begin
      snap_hold_q  <= 1'b1;
      snap_xings_q <= '0;
    end else if (snap_hold_q) begin
      if (crossing_end && (snap_xings_q != SNAP_HOLD_XINGS)) begin
        snap_xings_q <= snap_xings_q + 1'b1;
      end
      if ((snap_xings_q == SNAP_HOLD_XINGS) && !snap_busy_i) begin
        snap_hold_q <= 1'b0;
      end
    end
  end

  // LUMINOSITY TABLE AND BUSY
  // The unit reports its scrub only from the crossing after the raise, so the busy bit is also
  // held for the four crossings from the raise.
  logic lumi_table_q;
  logic lumi_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lumi_table_q <= 1'b0;
    end else if (req_raise[REQ_LUMI]) begin
      lumi_table_q <= !lumi_table_q;
    end
  end

  assign lumi_busy = lumi_recent || lumi_busy_i;

  // APB CAPTURE AND DECODE
  typedef enum logic [2:0] {
    APB_IDLE,
    APB_DECODE,
    APB_READ,
    APB_WRITE,
    APB_FORWARD,
    APB_DONE
  } apb_state_e;

  apb_state_e                           apb_state_q;
  logic                                 apb_write_q;
  logic       [      APB_ADDR_BITS-1:0] apb_addr_q;
  logic       [                    3:0] apb_strb_q;
  logic       [        OFFSET_BITS-1:0] offset;
  logic       [                    3:0] page;
  logic                                 local_mapped;
  logic                                 local_read_only;
  logic                                 local_swap_wait;
  logic                                 local_snap_wait;
  logic                                 table_write;
  logic       [$clog2(N_BUS_UNITS)-1:0] unit;
  logic                                 startup_page;
  logic                                 access_error;

  assign offset = apb_addr_q[OFFSET_BITS-1:0];
  assign page   = apb_addr_q[APB_ADDR_BITS-1:OFFSET_BITS];

  always_comb begin
    local_mapped    = 1'b0;
    local_read_only = 1'b0;
    case (offset)
      OFS_ID, OFS_PARAMS, OFS_STATUS, OFS_XNUM, OFS_XID, OFS_TIMING_FAULTS, OFS_LATE_REQUESTS: begin
        local_mapped    = 1'b1;
        local_read_only = 1'b1;
      end
      OFS_IRQ_STATUS, OFS_IRQ_ENABLE, OFS_SWAP_AT, OFS_SNAP_AT, OFS_LUMI_SWAP_AT,
      OFS_PTR_RESET_AT, OFS_XID_LOAD_AT, OFS_EVT_RESET_VALUE, OFS_XID_LOAD_VALUE: begin
        local_mapped = 1'b1;
      end
      default: begin
        local_mapped = (offset >= OFS_ALIGN_LATENCY) && (offset < OFS_SHADOW_END) &&
                       (offset != OFS_UNASSIGNED) && (offset[1:0] == 2'b00);
      end
    endcase
  end

  assign local_swap_wait = ((offset >= OFS_ALIGN_LATENCY) && (offset < OFS_SHADOW_END)) ||
                           (offset == OFS_SWAP_AT);
  assign local_snap_wait = (offset == OFS_SNAP_AT);

  always_comb begin
    case (page)
      PAGE_LINK:     unit = ($clog2(N_BUS_UNITS))'(BUS_LINK);
      PAGE_CLASS:    unit = ($clog2(N_BUS_UNITS))'(BUS_CLASS);
      PAGE_PRESCALE: unit = ($clog2(N_BUS_UNITS))'(BUS_PRESCALE);
      PAGE_TOKEN:    unit = ($clog2(N_BUS_UNITS))'(BUS_TOKEN);
      PAGE_CMD:      unit = ($clog2(N_BUS_UNITS))'(BUS_CMD);
      PAGE_HISTORY:  unit = ($clog2(N_BUS_UNITS))'(BUS_HISTORY);
      default:       unit = ($clog2(N_BUS_UNITS))'(BUS_LUMI);
    endcase
  end

  assign table_write = apb_write_q &&
                       (((page == PAGE_CLASS) && (offset == OFS_CLASS_ROW_WRITE)) ||
                        ((page == PAGE_PRESCALE) && (offset < OFS_PRESCALE_FACTOR_END)) ||
                        ((page == PAGE_CMD) && (offset < OFS_ACTION_END)));

  assign startup_page = (page == PAGE_TOKEN) || (page >= PAGE_LUMI);

  // Misaligned addresses and partial writes are refused on every page, so a
  // unit never sees them. Page 0 also refuses its own holes and read-only words.
  // A refusal completes in the cycle after the decode, and run_next is high in
  // the last cycle before crossing 1024, so the token and luminosity pages are
  // refused exactly up to the end of the start-up interval.
  assign access_error = (apb_addr_q[1:0] != 2'b00) || (apb_write_q && (apb_strb_q != 4'hF)) ||
                        ((page == PAGE_REGS) && (!local_mapped ||
                                                 (apb_write_q && local_read_only))) ||
                        (startup_page && !run_next);

  // APB SEQUENCE
  logic                   decoded_local_q;
  logic                   swap_wait_q;
  logic                   snap_wait_q;
  logic                   table_wait_q;
  logic [N_BUS_UNITS-1:0] fwd_valid_q;
  logic [N_BUS_UNITS-1:0] fwd_select_q;
  logic                   pready_q;
  logic                   pslverr_q;
  logic [           31:0] prdata_q;
  logic [           31:0] read_data;
  logic                   read_slot;
  logic                   write_slot;
  logic                   write_held;
  logic                   fwd_held;
  logic                   fwd_ready;
  logic                   fwd_err;
  logic [           31:0] fwd_rdata;
  logic                   local_write;

  // Local reads sample in phases 1 to 7 and complete in the same crossing, so a
  // value copied at the start of a crossing is never returned one crossing late.
  // Local writes complete in phases 0 to 4 only, which leaves the timebase time
  // to schedule requests and build the next marker.
  assign read_slot  = (phase != '0) && (phase != LAST_PHASE);
  assign write_slot = (phase == LAST_PHASE) || (phase < LAST_WRITE_PHASE);
  assign write_held = (swap_wait_q && swap_hold_q) || (snap_wait_q && snap_hold_q);
  // A table write is not forwarded when a swap is due within three crossings,
  // so a write already passed to a unit has completed before the raise.
  assign fwd_held   = table_wait_q && (swap_hold_q || swap_soon);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q     <= APB_IDLE;
      apb_write_q     <= 1'b0;
      apb_addr_q      <= '0;
      apb_wdata_q     <= '0;
      apb_strb_q      <= '0;
      decoded_local_q <= 1'b0;
      swap_wait_q     <= 1'b0;
      snap_wait_q     <= 1'b0;
      table_wait_q    <= 1'b0;
      fwd_valid_q     <= '0;
      fwd_select_q    <= '0;
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= '0;
    end else begin
      pready_q <= 1'b0;
      case (apb_state_q)
        APB_IDLE: begin
          if (psel_i) begin
            apb_write_q <= pwrite_i;
            apb_addr_q  <= paddr_i;
            apb_wdata_q <= pwdata_i;
            apb_strb_q  <= pstrb_i;
            apb_state_q <= APB_DECODE;
          end
        end
        APB_DECODE: begin
          decoded_local_q <= (page == PAGE_REGS);
          swap_wait_q     <= local_swap_wait;
          snap_wait_q     <= local_snap_wait;
          table_wait_q    <= table_write;
          fwd_select_q    <= {{(N_BUS_UNITS - 1) {1'b0}}, 1'b1} << unit;
          if (access_error) begin
            apb_state_q <= APB_DONE;
            pready_q    <= 1'b1;
            pslverr_q   <= 1'b1;
            prdata_q    <= '0;
          end else if (page == PAGE_REGS) begin
            apb_state_q <= apb_write_q ? APB_WRITE : APB_READ;
          end else begin
            apb_state_q <= APB_FORWARD;
          end
        end
        APB_READ: begin
          if (read_slot) begin
            apb_state_q <= APB_DONE;
            pready_q    <= 1'b1;
            pslverr_q   <= 1'b0;
            prdata_q    <= read_data;
          end
        end
        APB_WRITE: begin
          if (write_slot && !write_held) begin
            apb_state_q <= APB_DONE;
            pready_q    <= 1'b1;
            pslverr_q   <= 1'b0;
            prdata_q    <= '0;
          end
        end
        APB_FORWARD: begin
          if (fwd_ready) begin
            fwd_valid_q <= '0;
            apb_state_q <= APB_IDLE;
          end else if ((fwd_valid_q == '0) && !fwd_held) begin
            fwd_valid_q <= fwd_select_q;
          end
        end
        APB_DONE: begin
          apb_state_q <= APB_IDLE;
        end
        default: begin
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // FORWARDED ANSWER
  always_comb begin
    fwd_ready = 1'b0;
    fwd_err   = 1'b0;
    fwd_rdata = '0;
    for (int unsigned u = 0; u < N_BUS_UNITS; u++) begin
      if (fwd_valid_q[u] && bus_rsp_i[u].ready) begin
        fwd_ready = 1'b1;
        fwd_err   = fwd_err | bus_rsp_i[u].err;
        fwd_rdata = fwd_rdata | bus_rsp_i[u].rdata;
      end
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < N_BUS_UNITS; u++) begin
      bus_req_o[u].valid = fwd_valid_q[u];
      bus_req_o[u].write = apb_write_q;
      bus_req_o[u].addr  = apb_addr_q;
      bus_req_o[u].wdata = apb_wdata_q;
    end
  end

  // The answer of a unit completes the access in its own cycle, so the unit and
  // the requester agree on the crossing of every forwarded access.
  assign pready_o  = pready_q || fwd_ready;
  assign pslverr_o = (pready_q && pslverr_q) || (fwd_ready && fwd_err);
  assign prdata_o  = (pready_q ? prdata_q : '0) | fwd_rdata;

  // PAGE 0 WRITES
  logic [  N_FAULTS-1:0]       irq_enable_q;
  logic [  N_FAULTS-1:0]       irq_clear;
  logic [N_REQUESTS-1:0][31:0] req_value_q;
  logic [           3:0]       nofire_index;
  logic [           2:0]       group_index;

  assign local_write  = pready_q && apb_write_q && !pslverr_q && decoded_local_q;
  assign nofire_index = offset[5:2];
  assign group_index  = offset[4:2];

  always_comb begin
    req_write = '0;
    if (local_write) begin
      case (offset)
        OFS_SWAP_AT:      req_write[REQ_SWAP] = 1'b1;
        OFS_SNAP_AT:      req_write[REQ_SNAP] = 1'b1;
        OFS_LUMI_SWAP_AT: req_write[REQ_LUMI] = 1'b1;
        OFS_PTR_RESET_AT: req_write[REQ_PTR] = 1'b1;
        OFS_XID_LOAD_AT:  req_write[REQ_XID] = 1'b1;
        default:          req_write = '0;
      endcase
    end
  end

  assign irq_clear = (local_write && (offset == OFS_IRQ_STATUS)) ? apb_wdata_q[N_FAULTS-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_value_q <= '0;
    end else begin
      for (int unsigned r = 0; r < N_REQUESTS; r++) begin
        if (req_write[r]) begin
          req_value_q[r] <= apb_wdata_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q      <= '0;
      evt_reset_value_q <= '0;
      xid_load_value_q  <= '0;
    end else if (local_write) begin
      case (offset)
        OFS_IRQ_ENABLE:      irq_enable_q <= apb_wdata_q[N_FAULTS-1:0];
        OFS_EVT_RESET_VALUE: evt_reset_value_q <= apb_wdata_q[EVT_BITS-1:0];
        OFS_XID_LOAD_VALUE:  xid_load_value_q <= apb_wdata_q[XID_BITS-1:0];
        default:             ;
      endcase
    end
  end

  // SHADOW CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q                    <= '0;
      cfg_q.link.align_latency <= ALIGN_LATENCY_RESET;
      cfg_q.link.hot_threshold <= HOT_THRESHOLD_RESET;
    end else if (local_write) begin
      case (offset)
        OFS_ALIGN_LATENCY:  cfg_q.link.align_latency <= apb_wdata_q[XID_BITS-1:0];
        OFS_HOT_THRESHOLD:  cfg_q.link.hot_threshold <= apb_wdata_q[RATE_BITS-1:0];
        OFS_LINK_CTRL: begin
          cfg_q.link.auto_mask_en   <= apb_wdata_q[0];
          cfg_q.link.stuck0_mask_en <= apb_wdata_q[1];
        end
        OFS_BUSY_HOLD:      cfg_q.class_cfg.busy_hold <= apb_wdata_q[HOLD_BITS-1:0];
        OFS_MINBIAS_FACTOR: cfg_q.class_cfg.minbias_factor <= apb_wdata_q[MINBIAS_BITS-1:0];
        OFS_INTERACTION_LO: begin
          cfg_q.class_cfg.interaction_mask[31:0] <= apb_wdata_q & CLASS_USED[31:0];
        end
        OFS_INTERACTION_HI: begin
          cfg_q.class_cfg.interaction_mask[63:32] <= apb_wdata_q & CLASS_USED[63:32];
        end
        OFS_MIN_GAP:        cfg_q.cmd.min_gap <= apb_wdata_q[GAP_BITS-1:0];
        OFS_BUCKET0_SIZE:   cfg_q.cmd.bucket_size[0] <= apb_wdata_q[BUCKET_BITS-1:0];
        OFS_BUCKET0_PERIOD: cfg_q.cmd.bucket_period[0] <= apb_wdata_q[PERIOD_BITS-1:0];
        OFS_BUCKET1_SIZE:   cfg_q.cmd.bucket_size[1] <= apb_wdata_q[BUCKET_BITS-1:0];
        OFS_BUCKET1_PERIOD: cfg_q.cmd.bucket_period[1] <= apb_wdata_q[PERIOD_BITS-1:0];
        OFS_PAST_WINDOW:    cfg_q.history.past_window <= apb_wdata_q[WINDOW_BITS-1:0];
        OFS_FUTURE_WINDOW:  cfg_q.history.future_window <= apb_wdata_q[WINDOW_BITS-1:0];
        OFS_AGE_LIMIT:      cfg_q.token.age_limit <= apb_wdata_q[AGE_BITS-1:0];
        default: begin
          // Words of channels beyond the build read as zero and ignore writes.
          if ((offset[OFFSET_BITS-1:6] == OFS_NOFIRE[OFFSET_BITS-1:6]) &&
              (32'(nofire_index) < N_CHANNELS)) begin
            cfg_q.link.nofire[nofire_index] <= apb_wdata_q[CHANNEL_BITS-1:0];
          end
          if (offset[OFFSET_BITS-1:5] == OFS_GROUP_MASK[OFFSET_BITS-1:5]) begin
            cfg_q.lumi.group_mask[group_index] <= apb_wdata_q;
          end
        end
      endcase
    end
  end

  // FAULTS AND INTERRUPT
  logic [        N_FAULTS-1:0] irq_status;
  logic [FAULT_COUNT_BITS-1:0] timing_snap;
  logic [FAULT_COUNT_BITS-1:0] late_snap;

  tt_regs_irq u_irq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase),
      .crossing_valid_i(marker.valid),
      .crossing_end_i  (crossing_end),
      .snapshot_i      (locked && (phase == '0) && marker.valid && marker.snap),
      .fault_i         (fault_i),
      .timing_count_i  (timing_count),
      .late_count_i    (req_late_count),
      .irq_clear_i     (irq_clear),
      .irq_enable_i    (irq_enable_q),
      .irq_status_o    (irq_status),
      .timing_faults_o (timing_snap),
      .late_requests_o (late_snap),
      .irq_o           (irq_o)
  );

  // READ MUX
  logic [31:0] status_word;

  always_comb begin
    status_word     = '0;
    // Read data is taken a cycle before the read completes, so the locking strobe itself
    // raises the bit to read one from the cycle after it.
    status_word[0]  = locked || bc_strobe_i;
    status_word[1]  = marker.run;
    status_word[2]  = req_pending[REQ_SWAP];
    status_word[3]  = swap_hold_q;
    status_word[4]  = req_pending[REQ_SNAP];
    status_word[5]  = snap_hold_q;
    status_word[6]  = req_pending[REQ_LUMI];
    status_word[7]  = lumi_busy;
    status_word[8]  = req_pending[REQ_PTR];
    status_word[9]  = req_pending[REQ_XID];
    status_word[10] = lumi_table_q;
  end

  always_comb begin
    read_data = '0;
    case (offset)
      OFS_ID:              read_data = ID_VALUE;
      OFS_PARAMS:          read_data = PARAMS_VALUE;
      OFS_STATUS:          read_data = status_word;
      OFS_IRQ_STATUS:      read_data = 32'(irq_status);
      OFS_IRQ_ENABLE:      read_data = 32'(irq_enable_q);
      OFS_XNUM:            read_data = marker.valid ? marker.xnum : '0;
      OFS_XID: begin
        if (marker.valid) begin
          read_data = {evt_addr, 4'b0, local_xid};
        end
      end
      OFS_SWAP_AT:         read_data = req_value_q[REQ_SWAP];
      OFS_SNAP_AT:         read_data = req_value_q[REQ_SNAP];
      OFS_LUMI_SWAP_AT:    read_data = req_value_q[REQ_LUMI];
      OFS_PTR_RESET_AT:    read_data = req_value_q[REQ_PTR];
      OFS_XID_LOAD_AT:     read_data = req_value_q[REQ_XID];
      OFS_EVT_RESET_VALUE: read_data = 32'(evt_reset_value_q);
      OFS_XID_LOAD_VALUE:  read_data = 32'(xid_load_value_q);
      OFS_TIMING_FAULTS:   read_data = timing_snap;
      OFS_LATE_REQUESTS:   read_data = late_snap;
      OFS_ALIGN_LATENCY:   read_data = 32'(cfg_q.link.align_latency);
      OFS_HOT_THRESHOLD:   read_data = 32'(cfg_q.link.hot_threshold);
      OFS_LINK_CTRL:       read_data = {30'b0, cfg_q.link.stuck0_mask_en, cfg_q.link.auto_mask_en};
      OFS_BUSY_HOLD:       read_data = 32'(cfg_q.class_cfg.busy_hold);
      OFS_MINBIAS_FACTOR:  read_data = 32'(cfg_q.class_cfg.minbias_factor);
      OFS_INTERACTION_LO:  read_data = cfg_q.class_cfg.interaction_mask[31:0];
      OFS_INTERACTION_HI:  read_data = cfg_q.class_cfg.interaction_mask[63:32];
      OFS_MIN_GAP:         read_data = 32'(cfg_q.cmd.min_gap);
      OFS_BUCKET0_SIZE:    read_data = 32'(cfg_q.cmd.bucket_size[0]);
      OFS_BUCKET0_PERIOD:  read_data = 32'(cfg_q.cmd.bucket_period[0]);
      OFS_BUCKET1_SIZE:    read_data = 32'(cfg_q.cmd.bucket_size[1]);
      OFS_BUCKET1_PERIOD:  read_data = 32'(cfg_q.cmd.bucket_period[1]);
      OFS_PAST_WINDOW:     read_data = 32'(cfg_q.history.past_window);
      OFS_FUTURE_WINDOW:   read_data = 32'(cfg_q.history.future_window);
      OFS_AGE_LIMIT:       read_data = 32'(cfg_q.token.age_limit);
      default: begin
        if (offset[OFFSET_BITS-1:6] == OFS_NOFIRE[OFFSET_BITS-1:6]) begin
          read_data = 32'(cfg_q.link.nofire[nofire_index]);
        end
        if (offset[OFFSET_BITS-1:5] == OFS_GROUP_MASK[OFFSET_BITS-1:5]) begin
          read_data = cfg_q.lumi.group_mask[group_index];
        end
      end
    endcase
  end

  // ASSERTIONS
  logic [N_BUS_UNITS-1:0] rsp_ready;

  always_comb begin
    for (int unsigned u = 0; u < N_BUS_UNITS; u++) begin
      rsp_ready[u] = bus_rsp_i[u].ready;
    end
  end

  `TT_ASSERT(pready_in_access, pready_o |-> (psel_i && penable_i))
  `TT_ASSERT(one_unit_at_a_time, $onehot0(fwd_valid_q))
  `TT_ASSERT(request_held, ((fwd_valid_q != '0) && !fwd_ready) |=> ($stable(fwd_valid_q) && $stable
                           (apb_addr_q) && $stable(apb_wdata_q) && $stable(apb_write_q)))
  `TT_ASSERT(answer_only_when_asked, (rsp_ready & ~fwd_valid_q) == '0)
  `TT_ASSERT(no_shadow_write_in_swap, (local_write && swap_wait_q) |-> !swap_hold_q)
  `TT_ASSERT(no_table_request_in_swap, ($rose(fwd_valid_q != '0) && table_wait_q) |-> !swap_hold_q)
  `TT_ASSERT(init_before_run, marker.run |-> init_done_i)
  `TT_ASSERT(scrub_done_at_lumi_limit, (crossing_end && lumi_open) |-> !lumi_busy_i)
  `TT_ASSERT(startup_pages_refused, ($rose(fwd_valid_q != '0) && startup_page) |-> marker.run)
  `TT_ASSERT_KNOWN(pready_known, pready_o)

endmodule
