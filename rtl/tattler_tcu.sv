// Level-0 trigger control unit top level.

module tattler_tcu
  import tt_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     bc_strobe_i,
    // links
    input  logic [   N_CHANNELS-1:0]                 link_valid_i,
    input  logic [   N_CHANNELS-1:0][FRAME_BITS-1:0] link_frame_i,
    // busy, luminosity, polarization
    input  logic [ N_PARTITIONS-1:0]                 busy_i,
    input  logic [    LUMI_BITS-1:0]                 lumi_i,
    input  logic [     POL_BITS-1:0]                 polarization_i,
    // APB4
    input  logic                                     psel_i,
    input  logic                                     penable_i,
    input  logic                                     pwrite_i,
    input  logic [APB_ADDR_BITS-1:0]                 paddr_i,
    input  logic [             31:0]                 pwdata_i,
    input  logic [              3:0]                 pstrb_i,
    input  logic [              2:0]                 pprot_i,
    output logic [             31:0]                 prdata_o,
    output logic                                     pready_o,
    output logic                                     pslverr_o,
    // trigger-type records
    output logic                                     m_axis_tt_tvalid_o,
    input  logic                                     m_axis_tt_tready_i,
    output logic [            127:0]                 m_axis_tt_tdata_o,
    output logic                                     m_axis_tt_tlast_o,
    // responses
    input  logic                                     s_axis_resp_tvalid_i,
    output logic                                     s_axis_resp_tready_o,
    input  logic [             63:0]                 s_axis_resp_tdata_i,
    // token returns
    input  logic                                     s_axis_ret_l1_tvalid_i,
    output logic                                     s_axis_ret_l1_tready_o,
    input  logic [             31:0]                 s_axis_ret_l1_tdata_i,
    input  logic                                     s_axis_ret_l2_tvalid_i,
    output logic                                     s_axis_ret_l2_tready_o,
    input  logic [             31:0]                 s_axis_ret_l2_tdata_i,
    input  logic                                     s_axis_ret_daq_tvalid_i,
    output logic                                     s_axis_ret_daq_tready_o,
    input  logic [             31:0]                 s_axis_ret_daq_tdata_i,
    // commands
    output logic                                     cmd_valid_o,
    output logic [             63:0]                 cmd_word_o,
    // interrupt
    output logic                                     irq_o
);

  `include "tt_assert.svh"

  // TIMEBASE AND CONFIGURATION
  logic          [ PHASE_BITS-1:0] phase;
  tt_marker_t                      marker;
  tt_cfg_t                         cfg;

  // PARAMETER RANGES
  if (N_CHANNELS < 4 || N_CHANNELS > 16) begin : g_check_channels
    $fatal(1, "N_CHANNELS is %0d, outside 4 to 16", N_CHANNELS);
  end
  if (N_CLASSES < 16 || N_CLASSES > 64 || N_CLASSES % 8 != 0) begin : g_check_classes
    $fatal(1, "N_CLASSES is %0d, not a multiple of 8 from 16 to 64", N_CLASSES);
  end
  if (N_TOKENS < 256 || N_TOKENS > 4096 || (N_TOKENS & (N_TOKENS - 1)) != 0) begin : g_check_tokens
    $fatal(1, "N_TOKENS is %0d, not a power of two from 256 to 4096", N_TOKENS);
  end
  if (ALIGN_DEPTH < 4 || ALIGN_DEPTH > 32) begin : g_check_depth
    $fatal(1, "ALIGN_DEPTH is %0d, outside 4 to 32", ALIGN_DEPTH);
  end

  // REGISTER BUS
  tt_bus_req_t   [N_BUS_UNITS-1:0] bus_req;
  tt_bus_rsp_t   [N_BUS_UNITS-1:0] bus_rsp;

  // PIPELINE
  tt_aligned_t                     aligned;
  tt_class_res_t                   class_res;
  tt_decision_t                    decision;
  logic                            pass;
  logic                            token_avail;
  logic          [ TOKEN_BITS-1:0] issue_token;
  logic                            hist_full;

  // TOKEN HANDSHAKES
  tt_check_req_t                   resp_check;
  logic                            resp_check_ok;
  logic                            resp_fifo_empty;
  logic                            resp_fifo_room;
  tt_token_msg_t                   marker_push;
  tt_token_msg_t                   release_msg;

  // STATUS
  tt_fault_t                       fault_link;
  tt_fault_t                       fault_class;
  tt_fault_t                       fault_token;
  tt_fault_t                       fault_cmd;
  tt_fault_t                       fault_all;
  logic                            swap_busy_class;
  logic                            swap_busy_cmd;
  logic                            snap_busy_prescale;
  logic                            snap_busy_lumi;
  logic                            lumi_busy;
  logic                            init_done_class;
  logic                            init_done_prescale;
  logic                            init_done_token;
  logic                            init_done_cmd;
  logic                            init_done_history;
  logic                            init_done_lumi;

  assign fault_all = fault_link | fault_class | fault_token | fault_cmd;

  // REGISTERS AND TIMEBASE
  tt_regs u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bc_strobe_i(bc_strobe_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .phase_o(phase),
      .marker_o(marker),
      .cfg_o(cfg),
      .bus_req_o(bus_req),
      .bus_rsp_i(bus_rsp),
      .fault_i(fault_all),
      .swap_busy_i(swap_busy_class | swap_busy_cmd),
      .snap_busy_i(snap_busy_prescale | snap_busy_lumi),
      .lumi_busy_i(lumi_busy),
      .init_done_i(init_done_class & init_done_prescale & init_done_token &
                   init_done_cmd & init_done_history & init_done_lumi),
      .irq_o(irq_o)
  );

  // STAGE A
  tt_link_rx u_link_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .phase_i     (phase),
      .marker_i    (marker),
      .cfg_i       (cfg.link),
      .link_valid_i(link_valid_i),
      .link_frame_i(link_frame_i),
      .aligned_o   (aligned),
      .bus_req_i   (bus_req[BUS_LINK]),
      .bus_rsp_o   (bus_rsp[BUS_LINK]),
      .fault_o     (fault_link)
  );

  // STAGE C0
  tt_class u_class (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .phase_i    (phase),
      .cfg_i      (cfg.class_cfg),
      .aligned_i  (aligned),
      .busy_i     (busy_i),
      .class_res_o(class_res),
      .bus_req_i  (bus_req[BUS_CLASS]),
      .bus_rsp_o  (bus_rsp[BUS_CLASS]),
      .fault_o    (fault_class),
      .swap_busy_o(swap_busy_class),
      .init_done_o(init_done_class)
  );

  // STAGE C1
  tt_prescale u_prescale (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .phase_i    (phase),
      .class_res_i(class_res),
      .decision_i (decision),
      .pass_o     (pass),
      .bus_req_i  (bus_req[BUS_PRESCALE]),
      .bus_rsp_o  (bus_rsp[BUS_PRESCALE]),
      .snap_busy_o(snap_busy_prescale),
      .init_done_o(init_done_prescale)
  );

  // STAGES C1 TO C3
  tt_cmd u_cmd (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .phase_i             (phase),
      .marker_i            (marker),
      .cfg_i               (cfg.cmd),
      .class_res_i         (class_res),
      .pass_i              (pass),
      .token_avail_i       (token_avail),
      .hist_full_i         (hist_full),
      .issue_token_i       (issue_token),
      .decision_o          (decision),
      .resp_check_o        (resp_check),
      .resp_check_ok_i     (resp_check_ok),
      .resp_fifo_empty_o   (resp_fifo_empty),
      .resp_fifo_room_o    (resp_fifo_room),
      .marker_push_i       (marker_push),
      .release_o           (release_msg),
      .s_axis_resp_tvalid_i(s_axis_resp_tvalid_i),
      .s_axis_resp_tready_o(s_axis_resp_tready_o),
      .s_axis_resp_tdata_i (s_axis_resp_tdata_i),
      .cmd_valid_o         (cmd_valid_o),
      .cmd_word_o          (cmd_word_o),
      .bus_req_i           (bus_req[BUS_CMD]),
      .bus_rsp_o           (bus_rsp[BUS_CMD]),
      .fault_o             (fault_cmd),
      .swap_busy_o         (swap_busy_cmd),
      .init_done_o         (init_done_cmd)
  );

  // TOKENS
  tt_token u_token (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .phase_i                (phase),
      .marker_i               (marker),
      .cfg_i                  (cfg.token),
      .decision_i             (decision),
      .token_avail_o          (token_avail),
      .issue_token_o          (issue_token),
      .resp_check_i           (resp_check),
      .resp_check_ok_o        (resp_check_ok),
      .resp_fifo_empty_i      (resp_fifo_empty),
      .resp_fifo_room_i       (resp_fifo_room),
      .marker_push_o          (marker_push),
      .release_i              (release_msg),
      .s_axis_ret_l1_tvalid_i (s_axis_ret_l1_tvalid_i),
      .s_axis_ret_l1_tready_o (s_axis_ret_l1_tready_o),
      .s_axis_ret_l1_tdata_i  (s_axis_ret_l1_tdata_i),
      .s_axis_ret_l2_tvalid_i (s_axis_ret_l2_tvalid_i),
      .s_axis_ret_l2_tready_o (s_axis_ret_l2_tready_o),
      .s_axis_ret_l2_tdata_i  (s_axis_ret_l2_tdata_i),
      .s_axis_ret_daq_tvalid_i(s_axis_ret_daq_tvalid_i),
      .s_axis_ret_daq_tready_o(s_axis_ret_daq_tready_o),
      .s_axis_ret_daq_tdata_i (s_axis_ret_daq_tdata_i),
      .bus_req_i              (bus_req[BUS_TOKEN]),
      .bus_rsp_o              (bus_rsp[BUS_TOKEN]),
      .fault_o                (fault_token),
      .init_done_o            (init_done_token)
  );

  // RECORDS
  tt_history u_history (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .phase_i           (phase),
      .cfg_i             (cfg.history),
      .class_res_i       (class_res),
      .decision_i        (decision),
      .issue_token_i     (issue_token),
      .hist_full_o       (hist_full),
      .m_axis_tt_tvalid_o(m_axis_tt_tvalid_o),
      .m_axis_tt_tready_i(m_axis_tt_tready_i),
      .m_axis_tt_tdata_o (m_axis_tt_tdata_o),
      .m_axis_tt_tlast_o (m_axis_tt_tlast_o),
      .bus_req_i         (bus_req[BUS_HISTORY]),
      .bus_rsp_o         (bus_rsp[BUS_HISTORY]),
      .init_done_o       (init_done_history)
  );

  // LUMINOSITY
  tt_lumi u_lumi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase),
      .cfg_i         (cfg.lumi),
      .class_res_i   (class_res),
      .lumi_i        (lumi_i),
      .polarization_i(polarization_i),
      .bus_req_i     (bus_req[BUS_LUMI]),
      .bus_rsp_o     (bus_rsp[BUS_LUMI]),
      .lumi_busy_o   (lumi_busy),
      .snap_busy_o   (snap_busy_lumi),
      .init_done_o   (init_done_lumi)
  );

  // TOP-LEVEL INVARIANTS
  `TT_ASSERT(cmd_only_on_phase0, cmd_valid_o |-> (phase == '0))
  `TT_ASSERT(cmd_every_crossing,
             (marker.valid && phase == '0 && (marker.run || marker.xnum >= 4)) |-> cmd_valid_o)
  `TT_ASSERT(record_last, m_axis_tt_tvalid_o |-> m_axis_tt_tlast_o)
  `TT_ASSERT(record_stable,
             (m_axis_tt_tvalid_o && !m_axis_tt_tready_i) |=> (m_axis_tt_tvalid_o && $stable
             (m_axis_tt_tdata_o)))

endmodule
