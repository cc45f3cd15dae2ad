# Token conservation and exclusive ownership in tt_token.
# The pool is reduced through TT_N_TOKENS to 8, 16 or 32 tokens, below the build range of 256
# to 4096, because the ownership invariant compares every free-list row with every token and
# its cost grows with the square of the pool. The prove tasks are k-induction (unbounded).
# prove32 is run on request only. The cover task must reach every
# cover within 50 cycles. The bmc task is bounded at 60 cycles and is used for the deliberate
# test bugs.

[tasks]
prove
prove16
prove32
cover
bmc

[options]
prove: mode prove
prove: depth 12
prove16: mode prove
prove16: depth 12
prove32: mode prove
prove32: depth 12
cover: mode cover
cover: depth 50
bmc: mode bmc
bmc: depth 60

[engines]
prove: smtbmc bitwuzla
prove16: smtbmc bitwuzla
prove32: smtbmc bitwuzla
cover: smtbmc yices
bmc: abc bmc3

[script]
prove: read_slang -D TT_N_TOKENS=8 -f files.f
prove16: read_slang -D TT_N_TOKENS=16 -f files.f
prove32: read_slang -D TT_N_TOKENS=32 -f files.f
cover: read_slang -D TT_N_TOKENS=8 -f files.f
bmc: read_slang -D TT_N_TOKENS=8 -f files.f
prep -top tt_token_formal

[file files.f]
--top tt_token_formal
tt_pkg.sv
tt_ram_sp.sv
tt_phase_copy.sv
tt_init_count.sv
tt_token_free.sv
tt_token_arb.sv
tt_token_stale.sv
tt_token_regs.sv
tt_token.sv
tt_token_formal.sv

[files]
tt_formal.svh
../rtl/tt_pkg.sv
../rtl/tt_assert.svh
../rtl/tt_ram_sp.sv
../rtl/tt_phase_copy.sv
../rtl/tt_init_count.sv
../rtl/tt_token_free.sv
../rtl/tt_token_arb.sv
../rtl/tt_token_stale.sv
../rtl/tt_token_regs.sv
../rtl/tt_token.sv
tt_token_formal.sv
