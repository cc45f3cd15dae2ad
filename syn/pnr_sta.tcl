source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_path $::env(REPORTS_DIR)/6_tt_sta.txt
file delete -force $report_path

# PARASITICS
# The flow's final report extracts one SPEF and times every corner with it, so it is read
# here without a corner as well.
set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no parasitics in $spef"
}
read_spef $spef

# CELLS AND NETS
set standard_cells 0
set macros 0
foreach instance [[ord::get_db_block] getInsts] {
  set master [$instance getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![is_physical_only_master $master] } {
    incr standard_cells
  }
}

# A net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { ![$net isSpecial] && $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

# REPORT
set report [open $report_path w]
foreach {check corner} {setup WC setup BC hold WC hold BC} {
  set min_max [expr { $check eq "setup" ? "max" : "min" }]
  puts $report [format "%s %s worst slack %.1f" $check $corner \
    [sta::worst_slack -scene $corner -$min_max]]
  puts $report [format "%s %s tns %.1f" $check $corner \
    [sta::total_negative_slack -scene $corner -$min_max]]
}
puts $report "standard cells $standard_cells"
puts $report "macros $macros"
puts $report "unrouted nets $unrouted"
close $report

foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -fields {fanout cap slew} -digits 1
  report_checks -path_delay min -scenes $corner -fields {fanout cap slew} -digits 1
}
puts "Final timing written to $report_path"
