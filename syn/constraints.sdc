set clock_port clk_i
set clock_uncertainty 50

# The flow reads the ABC delay target from a line of exactly this form.
set clk_period 2778

# PORT BUDGETS
set input_max 800
set input_min 50
set output_max 800
set output_min 50
set driving_cell BUFx2_ASAP7_75t_R
set output_load 4

create_clock -name clk -period $clk_period [get_ports $clock_port]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# PORT BUDGETS ON EVERY INPUT
# The reset input gets the same budgets as the data inputs, so its recovery and removal
# checks are timed once the flow has buffered the reset net.
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_driving_cell -lib_cell $driving_cell -pin Y $inputs
set_load $output_load [all_outputs]
