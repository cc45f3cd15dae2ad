`verilator_config
// Testbench arithmetic mixes int, longint and field widths on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/calo/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/calo/tb/*"
