// Tower link receiver: frame check, crossing-ID alignment in slot RAMs and link counters.

module tt_calo_link_rx
  import tt_calo_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic             [PHASE_BITS-1:0]                    phase_i,
    input  tt_calo_marker_t                                      marker_i,
    input  logic             [     N_ETA-1:0]                    link_valid_i,
    input  logic             [     N_ETA-1:0][IN_FRAME_BITS-1:0] link_frame_i,
    output tt_calo_aligned_t                                     aligned_o,
    input  tt_calo_bus_req_t                                     bus_req_i,
    output tt_calo_bus_rsp_t                                     bus_rsp_o,
    output tt_calo_fault_t                                       fault_o
);

  `include "tt_assert.svh"

  localparam int unsigned INDEX_BITS = $clog2(ALIGN_DEPTH);
  localparam int unsigned SLOT_BITS = ROW_BITS + XID_BITS;  // payload and crossing ID
  localparam logic [INDEX_BITS-1:0] LAST_SLOT = INDEX_BITS'(ALIGN_DEPTH - 1);

  // SLOT RAM GROUPS
  // Four links share one single-port RAM. In every crossing link k of a group writes the frame
  // that won its slot in the previous crossing at phase k and reads its aligned slot at phase
  // 4+k, so every write of a crossing lands before every read and no read has to look into the
  // input buffers. Phase 8 is left idle.
  localparam int unsigned LINKS_PER_RAM = 4;
  localparam int unsigned N_GROUPS = N_ETA / LINKS_PER_RAM;
  localparam int unsigned LINK_SELECT_BITS = $clog2(LINKS_PER_RAM);
  localparam int unsigned RAM_DEPTH = LINKS_PER_RAM * (2 ** INDEX_BITS);
  localparam int unsigned RAM_ADDR_BITS = LINK_SELECT_BITS + INDEX_BITS;
  localparam int unsigned WRITE_PHASE = 0;
  localparam int unsigned READ_PHASE = WRITE_PHASE + LINKS_PER_RAM;
  localparam int unsigned LAST_PHASE = PHASES - 1;
  localparam int unsigned MISSING_PHASE = 1;

  // PHASE COPY
  logic [    PHASES-1:0] at_phase;
  logic [PHASE_BITS-1:0] phase_copy;

  tt_phase_copy #(
      .PHASES    (PHASES),
      .PHASE_BITS(PHASE_BITS)
  ) u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .phase_i   (phase_i),
      .at_phase_o(at_phase),
      .phase_o   (phase_copy)
  );

  // CROSSING CONTROL
  // The read index and the buffer parity step at the end of every crossing from crossing 0 on.
  logic                  crossing_start;
  logic                  crossing_end;
  logic                  flush;
  logic [INDEX_BITS-1:0] read_index_q;
  logic                  parity_q;

  assign crossing_start = marker_i.valid && at_phase[0];
  assign crossing_end   = marker_i.valid && at_phase[LAST_PHASE];
  assign flush          = crossing_start && marker_i.xid_jump;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
      parity_q     <= 1'b0;
    end else if (crossing_end) begin
      read_index_q <= (read_index_q == LAST_SLOT) ? '0 : read_index_q + 1'b1;
      parity_q     <= !parity_q;
    end
  end

  // LINK CHECKS
  logic [N_ETA-1:0]                 write;
  logic [N_ETA-1:0][INDEX_BITS-1:0] write_index;
  logic [N_ETA-1:0][ SLOT_BITS-1:0] write_data;
  logic [N_ETA-1:0]                 read_valid;
  logic [N_ETA-1:0]                 crc_error;
  logic [N_ETA-1:0]                 slip;

  for (genvar r = 0; r < N_ETA; r++) begin : g_link
    tt_calo_link_check u_check (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .frame_valid_i   (link_valid_i[r]),
        .frame_i         (tt_calo_in_frame_t'(link_frame_i[r])),
        .crossing_valid_i(marker_i.valid),
        .crossing_start_i(crossing_start),
        .flush_i         (flush),
        .parity_i        (parity_q),
        .aligned_xid_i   (marker_i.xid),
        .read_index_i    (read_index_q),
        .write_slot_i    (marker_i.valid && at_phase[WRITE_PHASE+r%LINKS_PER_RAM]),
        .write_o         (write[r]),
        .write_index_o   (write_index[r]),
        .write_data_o    (write_data[r]),
        .read_valid_o    (read_valid[r]),
        .crc_error_o     (crc_error[r]),
        .slip_o          (slip[r])
    );
  end

  // SLOT RAMS
  typedef logic [N_PHI-1:0][TOWER_BITS-1:0] row_towers_t;

  row_towers_t [   N_ETA-1:0]                      slot_payload;  // valid at the last phase

  logic        [N_GROUPS-1:0][2*LINKS_PER_RAM-1:0] group_accesses;
  logic        [N_GROUPS-1:0]                      group_xid_wrong;

  for (genvar g = 0; g < N_GROUPS; g++) begin : g_group
    logic                     ram_ce;
    logic                     ram_we;
    logic [RAM_ADDR_BITS-1:0] ram_addr;
    logic [    SLOT_BITS-1:0] ram_wdata;
    logic [    SLOT_BITS-1:0] ram_rdata;
    logic [LINKS_PER_RAM-1:0] ram_read;

    always_comb begin
      ram_ce    = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = '0;
      ram_wdata = '0;
      for (int unsigned k = 0; k < LINKS_PER_RAM; k++) begin
        ram_read[k] = marker_i.valid && at_phase[READ_PHASE+k] && read_valid[g*LINKS_PER_RAM+k];
        if (write[g*LINKS_PER_RAM+k]) begin
          ram_ce    = 1'b1;
          ram_we    = 1'b1;
          ram_addr  = {LINK_SELECT_BITS'(k), write_index[g*LINKS_PER_RAM+k]};
          ram_wdata = write_data[g*LINKS_PER_RAM+k];
        end
        if (ram_read[k]) begin
          ram_ce   = 1'b1;
          ram_addr = {LINK_SELECT_BITS'(k), read_index_q};
        end
      end
    end

    tt_ram_sp #(
        .DEPTH       (RAM_DEPTH),
        .WIDTH       (SLOT_BITS),
        .FORCE_MACROS(1'b1),
        .READ_HOLD   (1'b0)
    ) u_slots (
        .clk_i  (clk_i),
        .ce_i   (ram_ce),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );

    // READ STAGING
    // Read data is valid only in the cycle after the read. The last link of the group is read
    // at phase 7 and goes straight into the aligned register.
    row_towers_t [LINKS_PER_RAM-2:0] stage_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < LINKS_PER_RAM - 1; k++) begin
        if (at_phase[READ_PHASE+k+1]) begin
          stage_q[k] <= row_towers_t'(ram_rdata[SLOT_BITS-1-:ROW_BITS]);
        end
      end
    end

    for (genvar k = 0; k < LINKS_PER_RAM - 1; k++) begin : g_staged
      assign slot_payload[g*LINKS_PER_RAM+k] = stage_q[k];
    end
    assign slot_payload[g*LINKS_PER_RAM+LINKS_PER_RAM-1] = row_towers_t'(
        ram_rdata[SLOT_BITS-1-:ROW_BITS]
    );

    // ACCESS CHECKS
    logic [LINKS_PER_RAM-1:0] read_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= '0;
      end else begin
        read_q <= ram_read;
      end
    end

    assign group_accesses[g]  = {ram_read, write[g*LINKS_PER_RAM+:LINKS_PER_RAM]};
    assign group_xid_wrong[g] = (read_q != '0) && (ram_rdata[XID_BITS-1:0] != marker_i.xid);
  end

  // ALIGNED CROSSING
  tt_calo_aligned_t aligned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_q <= '0;
    end else if (crossing_end) begin
      aligned_q.marker                <= marker_i;
      aligned_q.link_valid            <= '0;
      aligned_q.link_valid[N_ETA-1:0] <= read_valid;
      for (int unsigned r = 0; r < N_ETA; r++) begin
        if (read_valid[r]) begin
          aligned_q.towers[r] <= slot_payload[r];
        end else begin
          aligned_q.towers[r] <= '0;
        end
      end
    end
  end

  assign aligned_o = aligned_q;

  // EVENTS OF RUNNING CROSSINGS
  logic             running;
  logic [N_ETA-1:0] missing;
  logic [N_ETA-1:0] crc_event_q;
  logic [N_ETA-1:0] slip_event_q;
  logic [N_ETA-1:0] missing_event_q;

  assign running = marker_i.valid && marker_i.run;
  assign missing = (running && at_phase[MISSING_PHASE]) ? ~read_valid : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_event_q     <= '0;
      slip_event_q    <= '0;
      missing_event_q <= '0;
    end else begin
      crc_event_q     <= running ? crc_error : '0;
      slip_event_q    <= running ? slip : '0;
      missing_event_q <= missing;
    end
  end

  // COUNTERS AND REGISTER PAGE
  tt_calo_link_csr u_csr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .snap_i     (crossing_start && marker_i.snap),
      .crc_error_i(crc_event_q),
      .slip_i     (slip_event_q),
      .missing_i  (missing_event_q),
      .bus_req_i  (bus_req_i),
      .bus_rsp_o  (bus_rsp_o)
  );

  // FAULTS
  // Frame events of the last cycle are taken straight from the checks, so a frame presented at
  // phase 8 still belongs to its own crossing.
  tt_calo_fault_t fault_now;
  tt_calo_fault_t fault_seen_q;
  tt_calo_fault_t fault_q;

  always_comb begin
    fault_now         = '0;
    fault_now.crc     = running && (crc_error != '0);
    fault_now.slip    = running && (slip != '0);
    fault_now.missing = missing != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_seen_q <= '0;
      fault_q      <= '0;
    end else if (crossing_end) begin
      fault_seen_q <= '0;
      fault_q      <= fault_seen_q | fault_now;
    end else begin
      fault_seen_q <= fault_seen_q | fault_now;
    end
  end

  assign fault_o = fault_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  tt_calo_fault_t other_faults;

  always_comb begin
    other_faults         = '1;
    other_faults.crc     = 1'b0;
    other_faults.slip    = 1'b0;
    other_faults.missing = 1'b0;
  end

  logic [N_ETA-1:0] invalid_nonzero;
  logic             accesses_overlap;

  always_comb begin
    for (int unsigned r = 0; r < N_ETA; r++) begin
      invalid_nonzero[r] = !aligned_o.link_valid[r] && (aligned_o.towers[r] != '0);
    end
  end

  always_comb begin
    accesses_overlap = 1'b0;
    for (int unsigned g = 0; g < N_GROUPS; g++) begin
      accesses_overlap = accesses_overlap || !$onehot0(group_accesses[g]);
    end
  end

  // A slot read returns the frame of exactly the aligned ID.
  `TT_ASSERT(slot_holds_aligned_xid, group_xid_wrong == '0)
  `TT_ASSERT(one_access_per_cycle, !accesses_overlap)
  `TT_ASSERT(phase_copy_in_step, marker_i.valid |-> (phase_copy == phase_i))
  `TT_ASSERT(only_link_faults, (fault_o & other_faults) == '0)
  `TT_ASSERT(aligned_only_at_phase_0, !$stable(aligned_o) |-> (phase_i == '0))
  `TT_ASSERT(fault_only_at_phase_0, !$stable(fault_o) |-> (phase_i == '0))
  `TT_ASSERT(marker_only_at_phase_0, (marker_i.valid && !$stable(marker_i)) |-> (phase_i == '0))
  `TT_ASSERT(invalid_links_read_zero, invalid_nonzero == '0)
  `TT_ASSERT(rows_beyond_build_invalid, (32'(aligned_o.link_valid) >> N_ETA) == '0)
`endif

  `TT_ASSERT_KNOWN(aligned_known, aligned_o)
  `TT_ASSERT_KNOWN(fault_known, fault_o)
  `TT_COVER(flush_seen, flush)
  `TT_COVER(missing_seen, missing != '0)

endmodule
