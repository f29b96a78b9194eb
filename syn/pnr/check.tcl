# run by the flow's run target after finish, one figure a line in PNR_CHECK_OUT
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(PNR_CHECK_ODB) $::env(PNR_CHECK_SDC)
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
  set parasitics "extracted"
} elseif { [catch { estimate_parasitics -global_routing }] == 0 } {
  set parasitics "global route estimate"
} else {
  estimate_parasitics -placement
  set parasitics "placement estimate"
}

set out [open $::env(PNR_CHECK_OUT) w]
puts $out "parasitics: $parasitics"

# nets with two or more pins and no routed wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { $unrouted <= 20 } {
      puts $out "unrouted net: [$net getName]"
    }
  }
}
puts $out "signal nets: $signal_nets"
puts $out "unrouted nets: $unrouted"

set instances [llength [$block getInsts]]
set std_cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "CORE" } {
    incr std_cells
  }
}
puts $out "instances: $instances"
puts $out "core cells: $std_cells"

# worst slack of each corner in ps (sta returns seconds), and its worst paths
foreach scene $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $scene] $min_max]
    puts $out [format "%s %s worst slack: %.1f ps" $scene $check [expr {$slack * 1e12}]]
    report_checks -path_delay $min_max -scenes $scene -group_path_count 5 -digits 1 \
      > $::env(REPORTS_DIR)/dvl_${scene}_${check}.rpt
  }
}

# unconstrained endpoints, unclocked flops and loops
check_setup -verbose > $::env(REPORTS_DIR)/dvl_check_setup.rpt
set fh [open $::env(REPORTS_DIR)/dvl_check_setup.rpt r]
set setup_text [string trim [read $fh]]
close $fh
if { $setup_text eq "" } {
  puts $out "check_setup lines: 0"
} else {
  puts $out "check_setup lines: [llength [split $setup_text \n]]"
  puts $out "check_setup: [lindex [split $setup_text \n] 0]"
}
close $out
