`timescale 1ps / 1ps

module tt_gate_reset_tb;

  localparam int HALF_PERIOD = 1389;  // 360 MHz
  localparam int STROBE_PERIOD = 9;
  localparam int RESET_CYCLES = 32;
  localparam int CHECK_CYCLES = 600;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic bc_strobe_i = 1'b0;

  wire  pready_o;
  wire  pslverr_o;
  wire  m_axis_tt_tvalid_o;
  wire  s_axis_resp_tready_o;
  wire  s_axis_ret_l1_tready_o;
  wire  s_axis_ret_l2_tready_o;
  wire  s_axis_ret_daq_tready_o;
  wire  cmd_valid_o;
  wire  irq_o;

  always #(HALF_PERIOD) clk_i = ~clk_i;

  // Every data input is held at zero, so an X on a checked output can only come from the
  // netlist's own state.
  tattler_tcu u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .bc_strobe_i            (bc_strobe_i),
      .link_valid_i           ('0),
      .link_frame_i           ('0),
      .busy_i                 ('0),
      .lumi_i                 ('0),
      .polarization_i         ('0),
      .psel_i                 (1'b0),
      .penable_i              (1'b0),
      .pwrite_i               (1'b0),
      .paddr_i                ('0),
      .pwdata_i               ('0),
      .pstrb_i                ('0),
      .pprot_i                ('0),
      .prdata_o               (),
      .pready_o               (pready_o),
      .pslverr_o              (pslverr_o),
      .m_axis_tt_tvalid_o     (m_axis_tt_tvalid_o),
      .m_axis_tt_tready_i     (1'b1),
      .m_axis_tt_tdata_o      (),
      .m_axis_tt_tlast_o      (),
      .s_axis_resp_tvalid_i   (1'b0),
      .s_axis_resp_tready_o   (s_axis_resp_tready_o),
      .s_axis_resp_tdata_i    ('0),
      .s_axis_ret_l1_tvalid_i (1'b0),
      .s_axis_ret_l1_tready_o (s_axis_ret_l1_tready_o),
      .s_axis_ret_l1_tdata_i  ('0),
      .s_axis_ret_l2_tvalid_i (1'b0),
      .s_axis_ret_l2_tready_o (s_axis_ret_l2_tready_o),
      .s_axis_ret_l2_tdata_i  ('0),
      .s_axis_ret_daq_tvalid_i(1'b0),
      .s_axis_ret_daq_tready_o(s_axis_ret_daq_tready_o),
      .s_axis_ret_daq_tdata_i ('0),
      .cmd_valid_o            (cmd_valid_o),
      .cmd_word_o             (),
      .irq_o                  (irq_o)
  );

  // CROSSING STROBE
  int strobe_count = 0;
  always @(posedge clk_i) begin
    strobe_count <= (strobe_count + 1) % STROBE_PERIOD;
    bc_strobe_i <= (strobe_count == STROBE_PERIOD - 1);
  end

  // CHECK
  int cycle = 0;
  int unknown_cycles = 0;
  int first_unknown = -1;
  logic [8:0] controls;
  logic [8:0] unknown_seen = '0;
  string names[9] = '{"irq_o", "cmd_valid_o", "s_axis_ret_daq_tready_o", "s_axis_ret_l2_tready_o",
                      "s_axis_ret_l1_tready_o", "s_axis_resp_tready_o", "m_axis_tt_tvalid_o",
                      "pslverr_o", "pready_o"};

  assign controls = {pready_o, pslverr_o, m_axis_tt_tvalid_o, s_axis_resp_tready_o,
                     s_axis_ret_l1_tready_o, s_axis_ret_l2_tready_o, s_axis_ret_daq_tready_o,
                     cmd_valid_o, irq_o};

  initial begin
    repeat (RESET_CYCLES) @(posedge clk_i);
    #(HALF_PERIOD / 2) rst_ni = 1'b1;

    // Outputs are sampled just before each rising edge, where every flop and macro output
    // has settled.
    repeat (CHECK_CYCLES) begin
      @(posedge clk_i);
      #(2 * HALF_PERIOD - 10);
      cycle++;
      for (int bit_index = 0; bit_index < 9; bit_index++) begin
        if ($isunknown(controls[bit_index])) begin
          unknown_seen[bit_index] = 1'b1;
        end
      end
      if ($isunknown(controls)) begin
        unknown_cycles++;
        if (first_unknown < 0) first_unknown = cycle;
      end
    end

    $display("FIGURE cycles checked after reset: %0d, cycles with an unknown control output: %0d",
             CHECK_CYCLES, unknown_cycles);
    for (int bit_index = 0; bit_index < 9; bit_index++) begin
      if (unknown_seen[bit_index]) $display("unknown: %s", names[bit_index]);
    end
    if (unknown_cycles == 0) begin
      $display("PASS gate reset");
    end else begin
      $display("FAIL gate reset: first unknown control output %0d cycles after release",
               first_unknown);
    end
    $finish;
  end

endmodule
