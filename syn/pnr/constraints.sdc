set period 2500
create_clock -name clk -period $period [get_ports clk]

# The neighbours are leaves of the same clock tree as the unit, so port delays are taken from the
# clock arrival at one register of the unit (the first clock pin by name). The arrival is propagated
# at each corner, so launch and capture of a port path come from the same tree at the same corner.
# A virtual clock with a fixed latency window paired the fast corner's earliest leaf with the slow
# corner's tree, which made every registered input miss hold by about 90 ps at the slow corner.
set names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend names [get_full_name $pin]
}
set reference [get_pins [lindex [lsort $names] 0]]

# port budgets: each net between units has one arrival time, which is the receiver's input
# delay, and the driver's output delay is the rest of the cycle, so the two budgets of a path
# between units add up to the cycle
source $::env(PNR_BUDGETS)
set unit [string range $::env(DESIGN_NAME) 4 end]
if {![dict exists $budget_arrival $unit]} {
  error "constraints: no port budgets for $unit"
}
set arrivals [dict get $budget_arrival $unit]

# a receiver assumes its inputs hold for 50 ps after the clock, and every driver is held to it
set hold_window 50

proc port_arrival {arrivals unit port} {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} name
  if {![dict exists $arrivals $name]} {
    error "constraints: no budget for port $name of $unit"
  }
  return [dict get $arrivals $name]
}

set inputs [all_inputs -no_clocks]
foreach port $inputs {
  set arrival [port_arrival $arrivals $unit $port]
  set_input_delay -clock clk -reference_pin $reference -max $arrival $port
  set_input_delay -clock clk -reference_pin $reference -min $hold_window $port
}
foreach port [all_outputs] {
  set arrival [port_arrival $arrivals $unit $port]
  set_output_delay -clock clk -reference_pin $reference -max [expr {$period - $arrival}] $port
  set_output_delay -clock clk -reference_pin $reference -min [expr {-$hold_window}] $port
}

# port drive and load, the platform's synthesis values
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
