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

set slack [worst_slack -max]
set cells [llength [get_cells -hierarchical *]]
set report [open $out/timing.txt w]
puts $report "clock period: 2500 ps, slow corner (rvt, ss)"
puts $report "cells: $cells"
puts $report [format "worst setup slack: %.1f ps" $slack]
puts $report [expr {$slack >= 0 ? "setup slack met" : "setup slack negative"}]
puts $report ""
set paths [open $out/paths.txt r]
puts $report [read $paths]
close $paths
close $report
puts [format "sta: %d cells, worst setup slack %.1f ps" $cells $slack]
