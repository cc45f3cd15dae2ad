set clock_port clk_i
set setup_uncertainty 50
# After clock-tree synthesis the tree is propagated, so skew is computed rather than estimated,
# and cycle-to-cycle jitter does not apply to a hold check between launch and capture on the
# same edge. The 20 ps covers the on-chip variation that the corners do not model.
set hold_uncertainty 20

# The flow reads the ABC delay target from a line of exactly this form.
set clk_period 2778

# PORT BUDGETS
# An input assumes that its driver holds the old value for input_min after the clock edge. The
# negative minimum output delay makes every output hold its old value for as long, so the budgets
# compose where the output of one unit drives the input of another.
set input_max 800
set input_min 50
set output_max 800
set output_min -50
set driving_cell BUFx2_ASAP7_75t_R
set output_load 4

# Insertion delay of the clock tree, assumed for the registers on the far side of every port.
set tree_latency 150

create_clock -name clk -period $clk_period [get_ports $clock_port]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# PORT CLOCK
# The registers that drive and take the ports sit on the same clock tree as this side's, so the
# budgets count from the clock as it reaches a register. The ports are timed against a virtual
# copy of clk that arrives tree_latency after clk_i. Before clock-tree synthesis clk carries the
# same latency as an estimate, which the propagated tree then replaces.
set_clock_latency $tree_latency [get_clocks clk]
create_clock -name clk_ports -period $clk_period
set_clock_latency -source $tree_latency [get_clocks clk_ports]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_ports]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_ports]

# After clock-tree synthesis the layout flow names a register clock pin of this unit in
# tt_port_reference_pin and reads this file again. The budgets then count from the clock as it
# arrives at that register, in every corner, instead of from the virtual port clock.
if { [info exists ::tt_port_reference_pin] } {
  set port_clock [list -clock clk -reference_pin [get_pins $::tt_port_reference_pin]]
} else {
  set port_clock [list -clock clk_ports]
}

# BUDGETS ON EVERY PORT
# The reset input gets the same budgets as the data inputs, so its recovery and removal
# checks are timed once the flow has buffered the reset net.
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max {*}$port_clock $inputs
set_input_delay -min $input_min {*}$port_clock $inputs
set_output_delay -max $output_max {*}$port_clock [all_outputs]
set_output_delay -min $output_min {*}$port_clock [all_outputs]
set_driving_cell -lib_cell $driving_cell -pin Y $inputs
set_load $output_load [all_outputs]
