set period 2500
create_clock -name clk -period $period [get_ports clk]

# The neighbours are leaves of the same clock tree, so their flops launch and capture port data with
# that tree's insertion delay. Port delays are taken from a virtual clock whose latency spans the
# insertion delay of a unit's own tree after clock tree synthesis, from its earliest leaf at the
# fast corner (about 70 ps) to its latest at the slow corner (about 230 ps). Against the ideal port
# clock every registered input would miss hold by the whole insertion delay.
set tree_early 70
set tree_late 230
create_clock -name clk_io -period $period
set_clock_latency -source -early $tree_early [get_clocks clk_io]
set_clock_latency -source -late $tree_late [get_clocks clk_io]

# io budgets, shared with the neighbours on the same clock
set input_max [expr {0.2 * $period}]
set input_min 50
set output_max [expr {0.2 * $period}]
set output_min 50

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max $input_max $inputs
set_input_delay -clock clk_io -min $input_min $inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]

# port drive and load, the platform's synthesis values
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
