+incdir+${TT_ROOT}/rtl
${TT_ROOT}/rtl/tt_pkg.sv
${TT_ROOT}/rtl/tt_ram_sp.sv
${TT_ROOT}/rtl/tt_phase_copy.sv
${TT_ROOT}/rtl/tt_init_count.sv
${TT_ROOT}/rtl/tt_class.sv
${TT_ROOT}/rtl/tt_class_busy.sv
${TT_ROOT}/rtl/tt_class_lane.sv
${TT_ROOT}/rtl/tt_cmd.sv
${TT_ROOT}/rtl/tt_cmd_action.sv
${TT_ROOT}/rtl/tt_cmd_deadtime.sv
${TT_ROOT}/rtl/tt_cmd_resp.sv
${TT_ROOT}/rtl/tt_history.sv
${TT_ROOT}/rtl/tt_link_channel.sv
${TT_ROOT}/rtl/tt_link_crc.sv
${TT_ROOT}/rtl/tt_link_csr.sv
${TT_ROOT}/rtl/tt_link_rate.sv
${TT_ROOT}/rtl/tt_link_rx.sv
${TT_ROOT}/rtl/tt_lumi.sv
${TT_ROOT}/rtl/tt_lumi_acc.sv
${TT_ROOT}/rtl/tt_lumi_inputs.sv
${TT_ROOT}/rtl/tt_prescale.sv
${TT_ROOT}/rtl/tt_regs.sv
${TT_ROOT}/rtl/tt_regs_irq.sv
${TT_ROOT}/rtl/tt_regs_timebase.sv
${TT_ROOT}/rtl/tt_token.sv
${TT_ROOT}/rtl/tt_token_arb.sv
${TT_ROOT}/rtl/tt_token_free.sv
${TT_ROOT}/rtl/tt_token_regs.sv
${TT_ROOT}/rtl/tt_token_stale.sv
${TT_ROOT}/rtl/tattler_tcu.sv
