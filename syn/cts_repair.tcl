# PORT REFERENCE
# The registers on the far side of every port hang on the same clock tree as the registers of
# this unit, so they see the same insertion delay. The port budgets are therefore moved from the
# virtual port clock onto the clock as it arrives at the register of this unit with the median
# latency. The reference follows the propagated tree at WC and at BC, where a single source
# latency on the port clock can match only one corner, and write_sdc carries it into the SDC of
# every later stage.
estimate_parasitics -placement
set register_pins {}
set registers [all_registers -edge_triggered -rise_clock [get_clocks clk]]
foreach pin [get_pins -of_objects $registers -filter "is_clock==1"] {
  set lib_cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
  if { ![string match fakeram* [get_name $lib_cell]] } {
    lappend register_pins [list [get_property $pin arrival_min_rise] $pin]
  }
}
if { [llength $register_pins] == 0 } {
  error "no register clock pin to time the ports against"
}
set median [lindex [lsort -real -index 0 $register_pins] [expr { [llength $register_pins] / 2 }]]
set ::tt_port_reference_pin [get_full_name [lindex $median 1]]
puts [format "Port budgets count from %s, %.1f ps at BC" $::tt_port_reference_pin [lindex $median 0]]
# The flow clears SDC_FILE before this stage.
read_sdc $::env(TT_ROOT)/syn/constraints.sdc
set_propagated_clock [get_clocks clk]

# HOLD AND SETUP REPAIR
# The flow's own repair is skipped so that it runs with the port reference above. Its buffer
# limit of 20 % of the instances is raised because every hold endpoint is padded up to
# HOLD_SLACK_MARGIN.
repair_timing_helper -max_buffer_percent $::env(TT_MAX_BUFFER_PERCENT)

set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
detailed_placement
check_placement -verbose

report_metrics 4 "cts final"
