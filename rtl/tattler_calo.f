+incdir+${TT_ROOT}/rtl
${TT_ROOT}/rtl/tt_calo_pkg.sv
${TT_ROOT}/rtl/tt_ram_sp.sv
${TT_ROOT}/rtl/tt_phase_copy.sv
${TT_ROOT}/rtl/tt_init_count.sv
${TT_ROOT}/rtl/tt_link_crc.sv
${TT_ROOT}/rtl/tt_calo_regs.sv
${TT_ROOT}/rtl/tt_calo_link_check.sv
${TT_ROOT}/rtl/tt_calo_link_csr.sv
${TT_ROOT}/rtl/tt_calo_link_rx.sv
${TT_ROOT}/rtl/tt_calo_lut_lane.sv
${TT_ROOT}/rtl/tt_calo_lut.sv
${TT_ROOT}/rtl/tt_calo_cluster.sv
${TT_ROOT}/rtl/tt_calo_jet.sv
${TT_ROOT}/rtl/tt_calo_out.sv
${TT_ROOT}/rtl/tt_calo_ring_req.sv
${TT_ROOT}/rtl/tt_calo_ring_send.sv
${TT_ROOT}/rtl/tt_calo_ring.sv
${TT_ROOT}/rtl/tattler_calo.sv
