set period 2500
create_clock -name clk -period $period [get_ports clk]

# io budgets, shared with the neighbours on the same clock
set input_max [expr {0.2 * $period}]
set input_min 50
set output_max [expr {0.2 * $period}]
set output_min 50

foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst}} {
    set_input_delay -clock clk -max $input_max $port
    set_input_delay -clock clk -min $input_min $port
  }
}
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# the synchronous reset is not buffered before placement, so it is timed there
set_false_path -from [get_ports rst]
