// Calorimeter clustering and jet trigger top level.

module tattler_calo
  import tt_calo_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         bc_strobe_i,
    // tower links
    input  logic [        N_ETA-1:0]                     link_valid_i,
    input  logic [        N_ETA-1:0][ IN_FRAME_BITS-1:0] link_frame_i,
    // APB4
    input  logic                                         psel_i,
    input  logic                                         penable_i,
    input  logic                                         pwrite_i,
    input  logic [APB_ADDR_BITS-1:0]                     paddr_i,
    input  logic [             31:0]                     pwdata_i,
    input  logic [              3:0]                     pstrb_i,
    input  logic [              2:0]                     pprot_i,
    output logic [             31:0]                     prdata_o,
    output logic                                         pready_o,
    output logic                                         pslverr_o,
    // trigger word links
    output logic [        N_OUT-1:0]                     out_valid_o,
    output logic [        N_OUT-1:0][OUT_FRAME_BITS-1:0] out_frame_o,
    // readout requests
    input  logic                                         s_axis_req_tvalid_i,
    output logic                                         s_axis_req_tready_o,
    input  logic [     REQ_BITS-1:0]                     s_axis_req_tdata_i,
    // readout records
    output logic                                         m_axis_rec_tvalid_o,
    input  logic                                         m_axis_rec_tready_i,
    output logic [  RECORD_BITS-1:0]                     m_axis_rec_tdata_o,
    output logic                                         m_axis_rec_tlast_o,
    // interrupt
    output logic                                         irq_o
);

  `include "tt_assert.svh"

  // PARAMETER RANGES
  if (N_ETA < 8 || N_ETA > 16 || N_ETA % 4 != 0) begin : g_check_eta
    $fatal(1, "N_ETA is %0d, not a multiple of 4 from 8 to 16", N_ETA);
  end
  if (ALIGN_DEPTH < 4 || ALIGN_DEPTH > 32) begin : g_check_align
    $fatal(1, "ALIGN_DEPTH is %0d, outside 4 to 32", ALIGN_DEPTH);
  end
  if (RING_DEPTH < 64 || RING_DEPTH > 1024 || (RING_DEPTH & (RING_DEPTH - 1)) != 0) begin : g_check_ring
    $fatal(1, "RING_DEPTH is %0d, not a power of two from 64 to 1024", RING_DEPTH);
  end
  if (HOT_WINDOW_LOG2 < 8 || HOT_WINDOW_LOG2 > 16) begin : g_check_window
    $fatal(1, "HOT_WINDOW_LOG2 is %0d, outside 8 to 16", HOT_WINDOW_LOG2);
  end

  // TIMEBASE AND CONFIGURATION
  logic                 [     PHASE_BITS-1:0] phase;
  tt_calo_marker_t                            marker;
  tt_calo_cfg_t                               cfg;
  logic                                       started;

  // REGISTER BUS AND FAULTS
  tt_calo_bus_req_t     [    N_BUS_UNITS-1:0] bus_req;
  tt_calo_bus_rsp_t     [    N_BUS_UNITS-1:0] bus_rsp;
  tt_calo_fault_t       [    N_BUS_UNITS-1:0] fault;

  // PIPELINE
  tt_calo_aligned_t                           aligned;
  tt_calo_columns_t                           columns;
  tt_calo_cluster_res_t                       cluster_res;
  tt_calo_jet_res_t                           jet_res;
  tt_calo_trigger_t                           trigger;

  // REGISTERS AND TIMEBASE
  tt_calo_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bc_strobe_i(bc_strobe_i),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .phase_o    (phase),
      .marker_o   (marker),
      .cfg_o      (cfg),
      .started_o  (started),
      .bus_req_o  (bus_req),
      .bus_rsp_i  (bus_rsp),
      .fault_i    (fault),
      .irq_o      (irq_o)
  );

  // STAGE A
  tt_calo_link_rx u_link_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .phase_i     (phase),
      .marker_i    (marker),
      .link_valid_i(link_valid_i),
      .link_frame_i(link_frame_i),
      .aligned_o   (aligned),
      .bus_req_i   (bus_req[BUS_LINK]),
      .bus_rsp_o   (bus_rsp[BUS_LINK]),
      .fault_o     (fault[BUS_LINK])
  );

  // STAGE L
  tt_calo_lut u_lut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase),
      .marker_i (marker),
      .cfg_i    (cfg),
      .started_i(started),
      .aligned_i(aligned),
      .columns_o(columns),
      .bus_req_i(bus_req[BUS_LUT]),
      .bus_rsp_o(bus_rsp[BUS_LUT]),
      .fault_o  (fault[BUS_LUT])
  );

  // STAGES S AND M
  tt_calo_cluster u_cluster (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase),
      .cfg_i    (cfg),
      .columns_i(columns),
      .result_o (cluster_res)
  );

  tt_calo_jet u_jet (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase),
      .cfg_i    (cfg),
      .columns_i(columns),
      .result_o (jet_res)
  );

  // STAGE O AND THE OUTPUT DELAY LINE
  tt_calo_out u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .phase_i    (phase),
      .marker_i   (marker),
      .cfg_i      (cfg),
      .cluster_i  (cluster_res),
      .jet_i      (jet_res),
      .trigger_o  (trigger),
      .out_valid_o(out_valid_o),
      .out_frame_o(out_frame_o),
      .bus_req_i  (bus_req[BUS_OUT]),
      .bus_rsp_o  (bus_rsp[BUS_OUT]),
      .fault_o    (fault[BUS_OUT])
  );

  // STORAGE RING AND READOUT
  tt_calo_ring u_ring (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phase_i            (phase),
      .marker_i           (marker),
      .columns_i          (columns),
      .trigger_i          (trigger),
      .s_axis_req_tvalid_i(s_axis_req_tvalid_i),
      .s_axis_req_tready_o(s_axis_req_tready_o),
      .s_axis_req_tdata_i (s_axis_req_tdata_i),
      .m_axis_rec_tvalid_o(m_axis_rec_tvalid_o),
      .m_axis_rec_tready_i(m_axis_rec_tready_i),
      .m_axis_rec_tdata_o (m_axis_rec_tdata_o),
      .m_axis_rec_tlast_o (m_axis_rec_tlast_o),
      .bus_req_i          (bus_req[BUS_RING]),
      .bus_rsp_o          (bus_rsp[BUS_RING]),
      .fault_o            (fault[BUS_RING])
  );

  // ASSERTIONS
  `TT_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `TT_ASSERT_KNOWN(pready_known, pready_o)
  `TT_ASSERT_KNOWN(req_tready_known, s_axis_req_tready_o)
  `TT_ASSERT_KNOWN(rec_tvalid_known, m_axis_rec_tvalid_o)
  `TT_ASSERT_KNOWN(irq_known, irq_o)
  `TT_ASSERT(out_valid_together, (out_valid_o == '0) || (out_valid_o == '1))
  `TT_ASSERT(out_valid_at_phase_0, (out_valid_o != '0) |-> (phase == '0))

endmodule
