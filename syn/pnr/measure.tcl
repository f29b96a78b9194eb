foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NET)
link_design $::env(TOP)

# every port at the clock edge, so each delay is the unit's own
set period 2500
create_clock -name clk -period $period [get_ports clk]
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk 0 $inputs
set_output_delay -clock clk 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

proc base {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

proc buses {ports} {
  set groups [dict create]
  foreach port $ports {
    dict lappend groups [base [get_full_name $port]] $port
  }
  return $groups
}

proc worst {args} {
  set paths [find_timing_paths {*}$args -group_path_count 1]
  if {[llength $paths] == 0} {
    return ""
  }
  return [expr {$::period - [get_property [lindex $paths 0] slack]}]
}

set out [open $::env(OUT) w]

# register to output
dict for {name ports} [buses [all_outputs]] {
  set delay [worst -from [all_registers -clock_pins] -to $ports]
  if {$delay ne ""} {
    puts $out "OUT $name $delay"
  }
}

# input to register, setup included
dict for {name ports} [buses $inputs] {
  set delay [worst -from $ports -to [all_registers -data_pins]]
  if {$delay ne ""} {
    puts $out "IN $name $delay"
  }
}

# input to output, the worst path from each input bus to each output bit
dict for {name ports} [buses $inputs] {
  set paths [find_timing_paths -from $ports -to [all_outputs] -group_path_count 1000000 -endpoint_path_count 1]
  foreach path $paths {
    set target [base [get_full_name [get_property $path endpoint]]]
    puts $out "FT $name $target [expr {$period - [get_property $path slack]}]"
  }
}
close $out
