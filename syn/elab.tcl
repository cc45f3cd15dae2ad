# Elaboration check: no latch, no combinational loop, no undriven or multiply driven net.
set root $::env(TT_ROOT)
set top $::env(TT_ELAB_TOP)
set files {}
set fh [open "$root/rtl/$top.f" r]
foreach line [split [read $fh] "\n"] {
    set line [string trim [string map [list {${TT_ROOT}} $root] $line]]
    if {$line eq "" || [string match "+incdir+*" $line]} { continue }
    lappend files $line
}
close $fh
yosys read_slang -D SYNTHESIS -I $root/rtl --top $top {*}$files
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -noinit
yosys stat
