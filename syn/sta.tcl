set out $::env(SYNTH_DIR)
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog $out/dvl_top.v
link_design dvl_top
read_sdc [file join [file dirname [info script]] constraints.sdc]

report_checks -path_delay max -group_path_count 20 -digits 1 > $out/paths.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $out/paths_min.txt
check_setup -verbose > $out/check_setup.txt

# paths from the reset port
set reset [get_ports rst]
report_checks -from $reset -path_delay max -group_path_count 20 -digits 1 > $out/paths_rst.txt
report_checks -from $reset -to [all_outputs] -path_delay max -group_path_count 20 -format end -digits 1 >> $out/paths_rst.txt
report_checks -from $reset -path_delay min -group_path_count 5 -digits 1 > $out/paths_rst_min.txt

# the path ends of one search are freed by the next, so each slack is read at once
set reset_slack {}
foreach {name delay} {setup max hold min} {
  set ends [find_timing_paths -from $reset -path_delay $delay]
  if {[llength $ends] > 0} {
    lappend reset_slack $name [get_property [lindex $ends 0] slack]
  }
}

set slack [worst_slack -max]
set cells [llength [get_cells -hierarchical *]]
set report [open $out/timing.txt w]
puts $report "clock period: 2500 ps, slow corner (rvt, ss)"
puts $report "cells: $cells"
puts $report [format "worst setup slack: %.1f ps" $slack]
puts $report [expr {$slack >= 0 ? "setup slack met" : "setup slack negative"}]
puts $report "rst port loads: [llength [get_pins -of_objects [get_nets rst]]]"
foreach {name value} $reset_slack {
  puts $report [format "reset %s slack: %.1f ps" $name $value]
}
puts $report ""
foreach name {paths paths_rst} {
  set paths [open $out/$name.txt r]
  puts $report [read $paths]
  close $paths
}
close $report
puts [format "sta: %d cells, worst setup slack %.1f ps" $cells $slack]
