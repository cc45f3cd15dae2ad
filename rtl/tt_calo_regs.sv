// APB register port, crossing timebase, requests, shadow configuration and interrupt.

module tt_calo_regs
  import tt_calo_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 bc_strobe_i,
    // APB4
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic             [APB_ADDR_BITS-1:0] paddr_i,
    input  logic             [             31:0] pwdata_i,
    input  logic             [              3:0] pstrb_i,
    // Waiver: the protection attributes carry no meaning for this block.
    // verilator lint_off UNUSEDSIGNAL
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
    input  logic             [              2:0] pprot_i,
`pragma diagnostic pop
    // verilator lint_on UNUSEDSIGNAL
    output logic             [             31:0] prdata_o,
    output logic                                 pready_o,
    output logic                                 pslverr_o,
    // timebase and configuration
    output logic             [   PHASE_BITS-1:0] phase_o,
    output tt_calo_marker_t                      marker_o,
    output tt_calo_cfg_t                         cfg_o,
    output logic                                 started_o,
    // units
    output tt_calo_bus_req_t [  N_BUS_UNITS-1:0] bus_req_o,
    input  tt_calo_bus_rsp_t [  N_BUS_UNITS-1:0] bus_rsp_i,
    input  tt_calo_fault_t   [  N_BUS_UNITS-1:0] fault_i,
    output logic                                 irq_o
);

  `include "tt_assert.svh"

  // REQUEST INDICES
  localparam int unsigned N_REQUESTS = 4;
  localparam int unsigned REQ_SWAP = 0;
  localparam int unsigned REQ_SNAP = 1;
  localparam int unsigned REQ_PTR = 2;
  localparam int unsigned REQ_XID = 3;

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
  localparam logic [OFFSET_BITS-1:0] OFS_PTR_RESET_AT = 12'h04C;
  localparam logic [OFFSET_BITS-1:0] OFS_XID_LOAD_AT = 12'h050;
  localparam logic [OFFSET_BITS-1:0] OFS_EVT_RESET_VALUE = 12'h054;
  localparam logic [OFFSET_BITS-1:0] OFS_XID_LOAD_VALUE = 12'h058;
  localparam logic [OFFSET_BITS-1:0] OFS_TIMING_FAULTS = 12'h060;
  localparam logic [OFFSET_BITS-1:0] OFS_LATE_REQUESTS = 12'h064;
  localparam logic [OFFSET_BITS-1:0] OFS_ALIGN_LATENCY = 12'h100;
  localparam logic [OFFSET_BITS-1:0] OFS_HOT_THRESHOLD = 12'h104;
  localparam logic [OFFSET_BITS-1:0] OFS_HOT_LIMIT = 12'h108;
  localparam logic [OFFSET_BITS-1:0] OFS_HOT_CTRL = 12'h10C;
  localparam logic [OFFSET_BITS-1:0] OFS_HT0 = 12'h110;
  localparam logic [OFFSET_BITS-1:0] OFS_HT1 = 12'h114;
  localparam logic [OFFSET_BITS-1:0] OFS_HT2 = 12'h118;
  localparam logic [OFFSET_BITS-1:0] OFS_CLUSTER_SEED = 12'h11C;
  localparam logic [OFFSET_BITS-1:0] OFS_CT0 = 12'h120;
  localparam logic [OFFSET_BITS-1:0] OFS_CT1 = 12'h124;
  localparam logic [OFFSET_BITS-1:0] OFS_CT2 = 12'h128;
  localparam logic [OFFSET_BITS-1:0] OFS_JP0 = 12'h12C;
  localparam logic [OFFSET_BITS-1:0] OFS_JP1 = 12'h130;
  localparam logic [OFFSET_BITS-1:0] OFS_JP2 = 12'h134;
  localparam logic [OFFSET_BITS-1:0] OFS_ET0 = 12'h138;
  localparam logic [OFFSET_BITS-1:0] OFS_ET1 = 12'h13C;
  localparam logic [OFFSET_BITS-1:0] OFS_OUT_DELAY = 12'h140;
  localparam logic [OFFSET_BITS-1:0] OFS_SW_MASK = 12'h180;  // 16 words
  localparam int unsigned ROW_INDEX_BITS = 4;
  localparam int unsigned SW_MASK_WORD_BITS = ROW_INDEX_BITS + 2;

  // CONSTANTS
  localparam logic [31:0] ID_VALUE = 32'h5443_0001;
  localparam logic [31:0] PARAMS_VALUE = {
    5'(HOT_WINDOW_LOG2), 11'(RING_DEPTH), 2'b0, 6'(ALIGN_DEPTH), 3'b0, 5'(N_ETA)
  };
  localparam logic [XID_BITS-1:0] ALIGN_LATENCY_RESET = XID_BITS'(4);
  localparam logic [HOT_LIMIT_BITS-1:0] HOT_LIMIT_RESET = 17'h10000;
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(PHASES - 1);
  localparam logic [XNUM_BITS-1:0] RUN_XNUM = INIT_XINGS;
  localparam int unsigned GAP_BITS = $clog2(SWAP_SPACING);
  localparam logic [GAP_BITS-1:0] GAP_OPEN = GAP_BITS'(SWAP_SPACING - 1);

  // PHASE LOCK
  // The phase runs freely until the first strobe, which places phase 1 in the next cycle, so
  // crossing 0 starts nine cycles after the locking strobe.
  logic                             locked_q;
  logic            [PHASE_BITS-1:0] phase_q;
  logic                             crossing_end;
  logic                             crossing_step;
  tt_calo_marker_t                  marker_q;

  assign crossing_end  = locked_q && (phase_q == LAST_PHASE);
  assign crossing_step = crossing_end && marker_q.valid;  // a port crossing ends

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      phase_q  <= '0;
    end else if (!locked_q && bc_strobe_i) begin
      locked_q <= 1'b1;
      phase_q  <= PHASE_BITS'(1);
    end else begin
      phase_q <= (phase_q == LAST_PHASE) ? '0 : phase_q + 1'b1;
    end
  end

  // WRITE CROSSING
  // A request is measured from the crossing after the one its write completes in. Writes before
  // crossing 0 count as written in crossing 0, so the base starts at one and does not step at
  // the start of crossing 0.
  logic [XNUM_BITS-1:0] base_q;
  logic [XNUM_BITS-1:0] base_next_q;  // base plus one

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q      <= 'd1;
      base_next_q <= 'd2;
    end else if (crossing_step) begin
      base_q      <= base_next_q;
      base_next_q <= base_next_q + 1'b1;
    end
  end

  // APB DECODE
  // Address, data and strobes are stable from the setup cycle, so the access is decoded there
  // and a page 0 access completes in its first access cycle. The distance of a request write
  // is also taken in the setup cycle, against the crossing of that first access cycle.
  logic                   apb_setup;
  logic [            3:0] page_in;
  logic [OFFSET_BITS-1:0] offset_in;
  logic                   local_mapped;
  logic                   local_read_only;
  logic                   refuse_in;
  logic [N_BUS_UNITS-1:0] unit_in;
  logic [  XNUM_BITS-1:0] request_base;
  logic [  XNUM_BITS-1:0] request_ahead;

  assign apb_setup = psel_i && !penable_i;
  assign page_in   = paddr_i[APB_ADDR_BITS-1:OFFSET_BITS];
  assign offset_in = paddr_i[OFFSET_BITS-1:0];

  always_comb begin
    local_mapped    = 1'b0;
    local_read_only = 1'b0;
    case ({
      offset_in[OFFSET_BITS-1:2], 2'b00
    })
      OFS_ID, OFS_PARAMS, OFS_STATUS, OFS_XNUM, OFS_XID, OFS_TIMING_FAULTS, OFS_LATE_REQUESTS: begin
        local_mapped    = 1'b1;
        local_read_only = 1'b1;
      end
      OFS_IRQ_STATUS, OFS_IRQ_ENABLE, OFS_SWAP_AT, OFS_SNAP_AT, OFS_PTR_RESET_AT,
      OFS_XID_LOAD_AT, OFS_EVT_RESET_VALUE, OFS_XID_LOAD_VALUE: begin
        local_mapped = 1'b1;
      end
      default: begin
        local_mapped = ((offset_in >= OFS_ALIGN_LATENCY) && (offset_in <= OFS_OUT_DELAY)) ||
                       (offset_in[OFFSET_BITS-1:SW_MASK_WORD_BITS] ==
                        OFS_SW_MASK[OFFSET_BITS-1:SW_MASK_WORD_BITS]);
      end
    endcase
  end

  always_comb begin
    unit_in = '0;
    case (page_in)
      PAGE_LINK: unit_in[BUS_LINK] = 1'b1;
      PAGE_LUT:  unit_in[BUS_LUT] = 1'b1;
      PAGE_OUT:  unit_in[BUS_OUT] = 1'b1;
      PAGE_RING: unit_in[BUS_RING] = 1'b1;
      default:   unit_in = '0;
    endcase
  end

  assign refuse_in = (paddr_i[1:0] != 2'b00) || (pwrite_i && (pstrb_i != 4'hF)) ||
                     ((page_in == PAGE_REGS) && (!local_mapped ||
                                                 (pwrite_i && local_read_only))) ||
                     ((page_in != PAGE_REGS) && (unit_in == '0));

  assign request_base = crossing_step ? base_next_q : base_q;
  assign request_ahead = pwdata_i - request_base;

  // APB ACCESS
  logic                     access_q;
  logic                     write_q;
  logic [APB_ADDR_BITS-1:0] addr_q;
  logic [             31:0] wdata_q;
  logic                     local_q;
  logic                     refuse_q;
  logic                     request_late_q;
  logic                     request_now_q;  // due at the base crossing
  logic                     request_next_q;  // due one crossing after the base
  logic [  N_BUS_UNITS-1:0] unit_valid_q;
  logic [  OFFSET_BITS-1:0] offset;
  logic                     local_done;
  logic                     local_write;
  logic                     unit_ready;
  logic                     unit_err;
  logic [             31:0] unit_rdata;
  logic [             31:0] read_data;

  assign offset = addr_q[OFFSET_BITS-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q       <= 1'b0;
      write_q        <= 1'b0;
      addr_q         <= '0;
      wdata_q        <= '0;
      local_q        <= 1'b0;
      refuse_q       <= 1'b0;
      request_late_q <= 1'b0;
      request_now_q  <= 1'b0;
      request_next_q <= 1'b0;
    end else if (apb_setup) begin
      access_q       <= 1'b1;
      write_q        <= pwrite_i;
      addr_q         <= paddr_i;
      wdata_q        <= pwdata_i;
      local_q        <= (page_in == PAGE_REGS) && !refuse_in;
      refuse_q       <= refuse_in;
      request_late_q <= request_ahead[XNUM_BITS-1];
      request_now_q  <= request_ahead[XNUM_BITS-1] || (request_ahead == '0);
      request_next_q <= (request_ahead == 'd1);
    end else if (pready_o) begin
      access_q <= 1'b0;
    end
  end

  // UNIT REQUESTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_valid_q <= '0;
    end else begin
      for (int unsigned u = 0; u < N_BUS_UNITS; u++) begin
        if (apb_setup) begin
          unit_valid_q[u] <= unit_in[u] && !refuse_in;
        end else if (bus_rsp_i[u].ready) begin
          unit_valid_q[u] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < N_BUS_UNITS; u++) begin
      bus_req_o[u].valid = unit_valid_q[u];
      bus_req_o[u].write = write_q;
      bus_req_o[u].addr  = addr_q;
      bus_req_o[u].wdata = wdata_q;
    end
  end

  always_comb begin
    unit_ready = 1'b0;
    unit_err   = 1'b0;
    unit_rdata = '0;
    for (int unsigned u = 0; u < N_BUS_UNITS; u++) begin
      if (unit_valid_q[u] && bus_rsp_i[u].ready) begin
        unit_ready = 1'b1;
        unit_err   = unit_err | bus_rsp_i[u].err;
        unit_rdata = unit_rdata | bus_rsp_i[u].rdata;
      end
    end
  end

  // A unit answer completes the access in its own cycle, so a table access answered at phase 0
  // also completes at phase 0.
  assign local_done  = access_q && (local_q || refuse_q);
  assign local_write = access_q && local_q && write_q;
  assign pready_o    = local_done || unit_ready;
  assign pslverr_o   = (access_q && refuse_q) || (unit_ready && unit_err);
  assign prdata_o    = (access_q && local_q && !write_q) ? read_data : unit_rdata;

  // PAGE 0 WRITES
  logic [    N_REQUESTS-1:0]                req_write;
  logic [    N_REQUESTS-1:0][XNUM_BITS-1:0] req_at_q;
  logic [      N_FAULTS-1:0]                irq_enable_q;
  logic [      EVT_BITS-1:0]                evt_reset_value_q;
  logic [      EVT_BITS-1:0]                evt_reset_value_d;
  logic [      XID_BITS-1:0]                xid_load_value_q;
  logic [      XID_BITS-1:0]                xid_load_value_d;
  logic                                     irq_write;
  logic [ROW_INDEX_BITS-1:0]                row;

  assign row = offset[SW_MASK_WORD_BITS-1:2];

  always_comb begin
    req_write = '0;
    if (local_write) begin
      case (offset)
        OFS_SWAP_AT:      req_write[REQ_SWAP] = 1'b1;
        OFS_SNAP_AT:      req_write[REQ_SNAP] = 1'b1;
        OFS_PTR_RESET_AT: req_write[REQ_PTR] = 1'b1;
        OFS_XID_LOAD_AT:  req_write[REQ_XID] = 1'b1;
        default:          req_write = '0;
      endcase
    end
  end

  assign irq_write = local_write && (offset == OFS_IRQ_STATUS);

  // The next values feed the marker, so a load value written in the last cycle of a crossing
  // is used by a raise at the start of the next one.
  assign evt_reset_value_d = (local_write && (offset == OFS_EVT_RESET_VALUE)) ?
      wdata_q[EVT_BITS-1:0] : evt_reset_value_q;
  assign xid_load_value_d = (local_write && (offset == OFS_XID_LOAD_VALUE)) ?
      wdata_q[XID_BITS-1:0] : xid_load_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_at_q          <= '0;
      irq_enable_q      <= '0;
      evt_reset_value_q <= '0;
      xid_load_value_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < N_REQUESTS; r++) begin
        if (req_write[r]) begin
          req_at_q[r] <= wdata_q;
        end
      end
      if (local_write && (offset == OFS_IRQ_ENABLE)) begin
        irq_enable_q <= wdata_q[N_FAULTS-1:0];
      end
      evt_reset_value_q <= evt_reset_value_d;
      xid_load_value_q  <= xid_load_value_d;
    end
  end

  // SHADOW CONFIGURATION
  tt_calo_cfg_t shadow_q;
  tt_calo_cfg_t shadow_d;

  always_comb begin
    shadow_d = shadow_q;
    if (local_write) begin
      case (offset)
        OFS_ALIGN_LATENCY: shadow_d.align_latency = wdata_q[XID_BITS-1:0];
        OFS_HOT_THRESHOLD: shadow_d.hot_threshold = wdata_q[TOWER_BITS-1:0];
        OFS_HOT_LIMIT:     shadow_d.hot_limit = wdata_q[HOT_LIMIT_BITS-1:0];
        OFS_HOT_CTRL:      shadow_d.auto_mask_en = wdata_q[0];
        OFS_HT0:           shadow_d.ht[0] = wdata_q[TOWER_BITS-1:0];
        OFS_HT1:           shadow_d.ht[1] = wdata_q[TOWER_BITS-1:0];
        OFS_HT2:           shadow_d.ht[2] = wdata_q[TOWER_BITS-1:0];
        OFS_CLUSTER_SEED:  shadow_d.cluster_seed = wdata_q[CLUSTER_BITS-1:0];
        OFS_CT0:           shadow_d.ct[0] = wdata_q[CLUSTER_BITS-1:0];
        OFS_CT1:           shadow_d.ct[1] = wdata_q[CLUSTER_BITS-1:0];
        OFS_CT2:           shadow_d.ct[2] = wdata_q[CLUSTER_BITS-1:0];
        OFS_JP0:           shadow_d.jp[0] = wdata_q[PATCH_BITS-1:0];
        OFS_JP1:           shadow_d.jp[1] = wdata_q[PATCH_BITS-1:0];
        OFS_JP2:           shadow_d.jp[2] = wdata_q[PATCH_BITS-1:0];
        OFS_ET0:           shadow_d.et[0] = wdata_q[TOTAL_BITS-1:0];
        OFS_ET1:           shadow_d.et[1] = wdata_q[TOTAL_BITS-1:0];
        OFS_OUT_DELAY:     shadow_d.out_delay = wdata_q[DELAY_BITS-1:0];
        default: begin
          // Rows beyond the build read as zero and ignore writes.
          if ((offset[OFFSET_BITS-1:SW_MASK_WORD_BITS] ==
               OFS_SW_MASK[OFFSET_BITS-1:SW_MASK_WORD_BITS]) && (32'(row) < N_ETA)) begin
            shadow_d.sw_mask[row] = wdata_q[N_PHI-1:0];
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q               <= '0;
      shadow_q.align_latency <= ALIGN_LATENCY_RESET;
      shadow_q.hot_limit     <= HOT_LIMIT_RESET;
    end else begin
      shadow_q <= shadow_d;
    end
  end

  // REQUEST SCHEDULE
  // A request is due once its crossing is the base or earlier, and stays due until it is raised.
  // The flag for the crossing after the base is compared again in every cycle from registers,
  // and taken from the setup-cycle decode in the cycle of a write. At a crossing step the
  // next-crossing flag becomes due.
  logic [N_REQUESTS-1:0] req_armed_q;
  logic [N_REQUESTS-1:0] req_due_q;
  logic [N_REQUESTS-1:0] req_next_q;
  logic [N_REQUESTS-1:0] req_due;
  logic [N_REQUESTS-1:0] req_next;
  logic [N_REQUESTS-1:0] req_open;
  logic [N_REQUESTS-1:0] req_raise;
  logic [  GAP_BITS-1:0] swap_gap_q;  // crossings since the last swap, saturating
  logic [  GAP_BITS-1:0] snap_gap_q;

  always_comb begin
    for (int unsigned r = 0; r < N_REQUESTS; r++) begin
      req_due[r]  = req_write[r] ? request_now_q : req_due_q[r];
      req_next[r] = req_write[r] ? request_next_q : req_next_q[r];
    end
    req_open           = '1;
    req_open[REQ_SWAP] = (swap_gap_q == GAP_OPEN);
    req_open[REQ_SNAP] = (snap_gap_q == GAP_OPEN);
    req_raise          = crossing_step ? (req_due & req_open) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_armed_q <= '0;
      req_due_q   <= '0;
      req_next_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < N_REQUESTS; r++) begin
        if (req_raise[r]) begin
          req_armed_q[r] <= 1'b0;
          req_due_q[r]   <= 1'b0;
          req_next_q[r]  <= 1'b0;
        end else if (crossing_step) begin
          req_armed_q[r] <= req_armed_q[r] || req_write[r];
          req_due_q[r]   <= req_due[r] || req_next[r];
          req_next_q[r]  <= 1'b0;
        end else if (req_write[r]) begin
          req_armed_q[r] <= 1'b1;
          req_due_q[r]   <= request_now_q;
          req_next_q[r]  <= request_next_q;
        end else begin
          req_next_q[r] <= req_armed_q[r] && (req_at_q[r] == base_next_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_gap_q <= GAP_OPEN;
      snap_gap_q <= GAP_OPEN;
    end else if (crossing_step) begin
      if (req_raise[REQ_SWAP]) begin
        swap_gap_q <= '0;
      end else if (swap_gap_q != GAP_OPEN) begin
        swap_gap_q <= swap_gap_q + 1'b1;
      end
      if (req_raise[REQ_SNAP]) begin
        snap_gap_q <= '0;
      end else if (snap_gap_q != GAP_OPEN) begin
        snap_gap_q <= snap_gap_q + 1'b1;
      end
    end
  end

  // NEXT MARKER
  // Crossing 0 is flagged as a jump because it has no predecessor.
  tt_calo_marker_t                marker_d;
  logic            [XID_BITS-1:0] local_xid_q;
  logic            [XID_BITS-1:0] local_xid_d;
  logic            [XID_BITS-1:0] align_d;
  tt_calo_cfg_t                   cfg_q;
  logic                           started_q;

  always_comb begin
    local_xid_d    = '0;
    marker_d       = '0;
    marker_d.valid = 1'b1;
    marker_d.run   = marker_q.run || (marker_q.valid && (base_q == RUN_XNUM));
    marker_d.swap  = req_raise[REQ_SWAP];
    marker_d.snap  = req_raise[REQ_SNAP];
    if (marker_q.valid) begin
      marker_d.xnum     = base_q;
      marker_d.evt_addr = req_raise[REQ_PTR] ? evt_reset_value_d : marker_q.evt_addr + 1'b1;
      local_xid_d       = req_raise[REQ_XID] ? xid_load_value_d : local_xid_q + 1'b1;
    end
    align_d           = req_raise[REQ_SWAP] ? shadow_d.align_latency : cfg_q.align_latency;
    marker_d.xid      = local_xid_d - align_d;
    marker_d.xid_jump = !marker_q.valid || (marker_d.xid != marker_q.xid + 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_q    <= '0;
      local_xid_q <= '0;
    end else if (crossing_end) begin
      marker_q    <= marker_d;
      local_xid_q <= local_xid_d;
    end
  end

  // ACTIVE CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q               <= '0;
      cfg_q.align_latency <= ALIGN_LATENCY_RESET;
      cfg_q.hot_limit     <= HOT_LIMIT_RESET;
      started_q           <= 1'b0;
    end else if (req_raise[REQ_SWAP]) begin
      cfg_q     <= shadow_d;
      started_q <= 1'b1;
    end
  end

  assign phase_o   = phase_q;
  assign marker_o  = marker_q;
  assign cfg_o     = cfg_q;
  assign started_o = started_q;

  // OWN EVENTS AND COUNTERS
  tt_calo_fault_t                  own_event;
  logic           [COUNT_BITS-1:0] timing_count_q;
  logic           [COUNT_BITS-1:0] timing_snap_q;
  logic           [COUNT_BITS-1:0] late_count_q;
  logic           [COUNT_BITS-1:0] late_snap_q;
  logic                            snapshot;

  always_comb begin
    own_event              = '0;
    own_event.timing       = locked_q && bc_strobe_i && (phase_q != '0) && marker_q.run;
    own_event.late_request = (req_write != '0) && request_late_q && marker_q.run;
  end

  // The copy is taken at the end of the phase-0 cycle, when the counters hold every event of
  // the crossings before the snapshot and none of its own.
  assign snapshot = marker_q.valid && marker_q.snap && (phase_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_count_q <= '0;
      timing_snap_q  <= '0;
      late_count_q   <= '0;
      late_snap_q    <= '0;
    end else begin
      if (own_event.timing) begin
        timing_count_q <= timing_count_q + 1'b1;
      end
      if (own_event.late_request) begin
        late_count_q <= late_count_q + 1'b1;
      end
      if (snapshot) begin
        timing_snap_q <= timing_count_q;
        late_snap_q   <= late_count_q;
      end
    end
  end

  // STICKY BITS AND INTERRUPT
  // Own events of crossing q are gathered over q and held over q+1 as the units hold theirs,
  // and every source is taken at the end of q+1.
  logic [N_FAULTS-1:0] own_gather_q;
  logic [N_FAULTS-1:0] own_fault_q;
  logic [N_FAULTS-1:0] fault_set;
  logic [N_FAULTS-1:0] fault_fresh_q;  // set at the last crossing end
  logic [N_FAULTS-1:0] irq_clear;
  logic [N_FAULTS-1:0] irq_status_q;
  logic                irq_q;

  always_comb begin
    fault_set = own_fault_q;
    for (int unsigned u = 0; u < N_BUS_UNITS; u++) begin
      fault_set = fault_set | N_FAULTS'(fault_i[u]);
    end
  end

  // A clear in the phase-0 cycle spares the bits set at that cycle's start.
  assign irq_clear = irq_write ? (wdata_q[N_FAULTS-1:0] & ~fault_fresh_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_gather_q  <= '0;
      own_fault_q   <= '0;
      fault_fresh_q <= '0;
      irq_status_q  <= '0;
      irq_q         <= 1'b0;
    end else begin
      if (crossing_end) begin
        own_gather_q  <= '0;
        own_fault_q   <= own_gather_q | N_FAULTS'(own_event);
        fault_fresh_q <= fault_set;
        irq_status_q  <= (irq_status_q & ~irq_clear) | fault_set;
      end else begin
        own_gather_q  <= own_gather_q | N_FAULTS'(own_event);
        fault_fresh_q <= '0;
        irq_status_q  <= irq_status_q & ~irq_clear;
      end
      irq_q <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  assign irq_o = irq_q;

  // READ MUX
  logic [31:0] status_word;

  always_comb begin
    status_word    = '0;
    status_word[0] = locked_q;
    status_word[1] = marker_q.run;
    status_word[2] = req_armed_q[REQ_SWAP];
    status_word[3] = started_q;
    status_word[4] = req_armed_q[REQ_SNAP];
    status_word[8] = req_armed_q[REQ_PTR];
    status_word[9] = req_armed_q[REQ_XID];
  end

  always_comb begin
    read_data = '0;
    case (offset)
      OFS_ID:              read_data = ID_VALUE;
      OFS_PARAMS:          read_data = PARAMS_VALUE;
      OFS_STATUS:          read_data = status_word;
      OFS_IRQ_STATUS:      read_data = 32'(irq_status_q);
      OFS_IRQ_ENABLE:      read_data = 32'(irq_enable_q);
      OFS_XNUM:            read_data = marker_q.xnum;
      OFS_XID:             read_data = {marker_q.evt_addr, 4'b0, local_xid_q};
      OFS_SWAP_AT:         read_data = req_at_q[REQ_SWAP];
      OFS_SNAP_AT:         read_data = req_at_q[REQ_SNAP];
      OFS_PTR_RESET_AT:    read_data = req_at_q[REQ_PTR];
      OFS_XID_LOAD_AT:     read_data = req_at_q[REQ_XID];
      OFS_EVT_RESET_VALUE: read_data = 32'(evt_reset_value_q);
      OFS_XID_LOAD_VALUE:  read_data = 32'(xid_load_value_q);
      OFS_TIMING_FAULTS:   read_data = timing_snap_q;
      OFS_LATE_REQUESTS:   read_data = late_snap_q;
      OFS_ALIGN_LATENCY:   read_data = 32'(shadow_q.align_latency);
      OFS_HOT_THRESHOLD:   read_data = 32'(shadow_q.hot_threshold);
      OFS_HOT_LIMIT:       read_data = 32'(shadow_q.hot_limit);
      OFS_HOT_CTRL:        read_data = 32'(shadow_q.auto_mask_en);
      OFS_HT0:             read_data = 32'(shadow_q.ht[0]);
      OFS_HT1:             read_data = 32'(shadow_q.ht[1]);
      OFS_HT2:             read_data = 32'(shadow_q.ht[2]);
      OFS_CLUSTER_SEED:    read_data = 32'(shadow_q.cluster_seed);
      OFS_CT0:             read_data = 32'(shadow_q.ct[0]);
      OFS_CT1:             read_data = 32'(shadow_q.ct[1]);
      OFS_CT2:             read_data = 32'(shadow_q.ct[2]);
      OFS_JP0:             read_data = 32'(shadow_q.jp[0]);
      OFS_JP1:             read_data = 32'(shadow_q.jp[1]);
      OFS_JP2:             read_data = 32'(shadow_q.jp[2]);
      OFS_ET0:             read_data = 32'(shadow_q.et[0]);
      OFS_ET1:             read_data = 32'(shadow_q.et[1]);
      OFS_OUT_DELAY:       read_data = 32'(shadow_q.out_delay);
      default: begin
        if (offset[OFFSET_BITS-1:SW_MASK_WORD_BITS] ==
            OFS_SW_MASK[OFFSET_BITS-1:SW_MASK_WORD_BITS]) begin
          read_data = 32'(shadow_q.sw_mask[row]);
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

  `TT_ASSUME(apb_held, (access_q && !pready_o) |=> (psel_i && penable_i && (paddr_i == addr_q)))
  `TT_ASSERT(pready_in_access, pready_o |-> access_q)
  `TT_ASSERT(one_unit_at_a_time, $onehot0(unit_valid_q))
  `TT_ASSERT(unit_only_when_accepted, (unit_valid_q != '0) |-> (access_q && !local_q && !refuse_q))
  `TT_ASSERT(answer_only_when_asked, (rsp_ready & ~unit_valid_q) == '0)
  `TT_ASSERT(phase_in_range, phase_q <= LAST_PHASE)
  `TT_ASSERT(marker_holds, (locked_q && !crossing_end) |=> $stable(marker_q))
  `TT_ASSERT(marker_steps, crossing_step |=> (marker_q.xnum == $past(marker_q.xnum) + 1'b1))
  `TT_ASSERT(run_stays, marker_q.run |=> marker_q.run)
  `TT_ASSERT(raise_at_crossing_step, (req_raise != '0) |-> crossing_step)
  `TT_ASSERT(due_only_when_armed, ((req_due_q | req_next_q) & ~req_armed_q) == '0)
  `TT_ASSERT(cfg_changes_at_swap, !req_raise[REQ_SWAP] |=> $stable(cfg_q))
  `TT_ASSERT(set_at_crossing_end, ((irq_status_q & ~$past(irq_status_q)) != '0) |-> $past
                                  (crossing_end))
  `TT_ASSERT_KNOWN(marker_known, marker_q)
  `TT_ASSERT_KNOWN(pready_known, pready_o)
  `TT_ASSERT_KNOWN(irq_known, irq_o)
  `TT_COVER(swap_held_by_spacing, crossing_step && req_due[REQ_SWAP] && !req_open[REQ_SWAP])
  `TT_COVER(raise_from_last_cycle_write, (req_raise & req_write) != '0)
  `TT_COVER(clear_spares_new_bit, irq_write && ((wdata_q[N_FAULTS-1:0] & fault_fresh_q) != '0))

endmodule
