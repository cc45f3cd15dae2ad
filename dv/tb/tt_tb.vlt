`verilator_config
// Testbench arithmetic mixes int, longint and field widths on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
