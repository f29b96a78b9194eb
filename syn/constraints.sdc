set period 2500
create_clock -name clk -period $period [get_ports clk]

# io budgets, shared with the neighbours on the same clock
set input_max [expr {0.2 * $period}]
set input_min 50
set output_max [expr {0.2 * $period}]
set output_min 50

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# port drive and load, the values abc is given
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
