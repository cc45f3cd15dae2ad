# Response order, loss and release markers in the response FIFO of tt_cmd (tt_cmd_resp), at
# the full depth of 256 entries. The prove task is k-induction (unbounded). The cover task
# must reach every cover within 56 cycles. The bmc task is bounded at 40 cycles and is used
# for the deliberate test bugs. The deep task drives a fixed schedule that fills the FIFO
# from reset and leaves out the properties on entry contents. Its assertions are checked from
# cycle 738 on, since the FIFO gains at most three entries a crossing and cannot come near its
# room limit of 250 entries earlier.

[tasks]
prove
cover
bmc
deep

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 56
bmc: mode bmc
bmc: depth 40
deep: mode bmc
deep: depth 900
deep: skip 738

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: smtbmc bitwuzla
deep: btor btormc

[script]
~deep: read_slang -f files.f
deep: read_slang -D TT_FORMAL_FILL -f files.f
prep -top tt_cmd_resp_formal

[file files.f]
--top tt_cmd_resp_formal
tt_pkg.sv
tt_ram_sp.sv
tt_cmd_resp.sv
tt_cmd_resp_formal.sv

[files]
tt_formal.svh
../rtl/tt_pkg.sv
../rtl/tt_assert.svh
../rtl/tt_ram_sp.sv
../rtl/tt_cmd_resp.sv
tt_cmd_resp_formal.sv
