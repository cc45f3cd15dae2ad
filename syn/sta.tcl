source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset net has no buffer tree before placement, so its recovery and removal checks
# are left to the layout run, which times them on the buffered net.
set_false_path -from [get_ports rst_ni]

set worst_path_count 10
set report_fields {fanout cap slew}
set report_files {}
foreach name {setup hold units} {
  set path $::env(REPORTS_DIR)/synth_sta_$name.txt
  file delete -force $path
  dict set report_files $name $path
}

# UNIT INSTANCES
if { $::env(DESIGN_NAME) eq "tattler_tcu" } {
  set units {
    tt_regs u_regs
    tt_link_rx u_link_rx
    tt_class u_class
    tt_prescale u_prescale
    tt_cmd u_cmd
    tt_token u_token
    tt_history u_history
    tt_lumi u_lumi
  }
} elseif { $::env(DESIGN_NAME) eq "tattler_calo" } {
  set units {
    tt_calo_regs u_regs
    tt_calo_link_rx u_link_rx
    tt_calo_lut u_lut
    tt_calo_cluster u_cluster
    tt_calo_jet u_jet
    tt_calo_out u_out
    tt_calo_ring u_ring
  }
} else {
  set units [list $::env(DESIGN_NAME) {}]
}

# PATH GROUPS
# Port paths go to their own groups, so the clock group holds register-to-register paths only.
# The groups live in this session alone and never reach the flow's SDC.
group_path -name inputs -from [all_inputs -no_clocks]
group_path -name outputs -to [all_outputs]
set internal_group clk

proc macro_cells { } {
  return [get_cells -quiet -hierarchical -filter "ref_name =~ fakeram*"]
}

# Flop D pins and RAM macro inputs. The asynchronous set and reset pins are left out, and
# the macros are added by hand because all_registers does not list them.
proc unit_endpoints { prefix } {
  set candidates {}
  foreach pin [all_registers -edge_triggered -data_pins] {
    if { [get_property $pin name] ni {SETN RESETN} } {
      lappend candidates $pin
    }
  }
  foreach macro [macro_cells] {
    foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
      if { [get_property $pin name] ne "clk" && [llength [get_nets -quiet -of_objects $pin]] } {
        lappend candidates $pin
      }
    }
  }
  set pins {}
  foreach pin $candidates {
    if { $prefix eq "" || [string match "${prefix}/*" [get_full_name $pin]] } {
      lappend pins $pin
    }
  }
  return $pins
}

proc report_slack_summary { scene check } {
  set worst [sta::worst_slack -scene $scene -$check]
  set total [sta::total_negative_slack -scene $scene -$check]
  puts [format "worst slack %s %.1f" $check $worst]
  puts [format "tns %s %.1f" $check $total]
  puts [format "violating endpoints %s %d" $check [sta::endpoint_violation_count $check]]
}

# WHOLE DESIGN
sta::redirect_file_begin [dict get $report_files setup]
puts "=== summary setup WC"
report_slack_summary WC max
puts [format "max slew violations %d" [sta::max_slew_violation_count]]
puts [format "max capacitance violations %d" [sta::max_capacitance_violation_count]]
puts "=== paths setup WC"
report_checks -path_delay max -scenes WC -group_path_count $worst_path_count \
  -fields $report_fields -digits 1 -no_line_splits
puts "=== internal setup WC"
report_checks -path_delay max -scenes WC -path_group $internal_group \
  -group_path_count $worst_path_count -fields $report_fields -digits 1 -no_line_splits
set macro_clocks [get_pins -quiet -of_objects [macro_cells] -filter "name == clk"]
puts "=== macro setup WC [llength $macro_clocks]"
if { [llength $macro_clocks] } {
  report_checks -path_delay max -scenes WC -from $macro_clocks -path_group $internal_group \
    -group_path_count $worst_path_count -fields $report_fields -digits 1 -no_line_splits
}
sta::redirect_file_end

sta::redirect_file_begin [dict get $report_files hold]
puts "=== summary hold BC"
report_slack_summary BC min
puts "=== paths hold BC"
report_checks -path_delay min -scenes BC -group_path_count $worst_path_count \
  -fields $report_fields -digits 1 -no_line_splits
sta::redirect_file_end

# WORST PATHS PER UNIT
# Each unit shows its worst path from anywhere and its worst register-to-register path, so a
# unit whose paths all pass still shows its margin apart from the port budgets.
sta::redirect_file_begin [dict get $report_files units]
foreach {unit prefix} $units {
  set pins [unit_endpoints $prefix]
  puts "=== unit $unit endpoints [llength $pins]"
  if { [llength $pins] == 0 } {
    continue
  }
  puts "=== unit $unit setup WC"
  report_checks -path_delay max -scenes WC -to $pins -fields $report_fields -digits 1 \
    -no_line_splits
  puts "=== unit $unit internal WC"
  report_checks -path_delay max -scenes WC -path_group $internal_group -to $pins \
    -fields $report_fields -digits 1 -no_line_splits
  puts "=== unit $unit hold BC"
  report_checks -path_delay min -scenes BC -to $pins -fields $report_fields -digits 1 \
    -no_line_splits
}
sta::redirect_file_end

puts "Timing reports written to $::env(REPORTS_DIR)"
