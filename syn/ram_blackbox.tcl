# turn every dvl_ram_1r1w instance into a black box named after its shape,
# after read_slang --keep-hierarchy; ramstub.py writes the timing models
proc ram_blackbox {out} {
  yosys tee -q -o $out/ram_modules.txt select -list dvl_ram_1r1w\$*
  set fh [open $out/ram_modules.txt r]
  set modules [split [string trim [read $fh]] "\n"]
  close $fh
  set index 0
  set shapes {}
  foreach module $modules {
    set module [string trim $module]
    if {$module eq "" || [string first "/" $module] >= 0} { continue }
    yosys tee -q -o $out/ram_ports.txt dump -n "$module/w:wr_data" "$module/w:wr_addr" "$module/c:*"
    set fh [open $out/ram_ports.txt r]
    set text [read $fh]
    close $fh
    regexp {wire width (\d+) input \d+ \\wr_data} $text -> width
    regexp {wire width (\d+) input \d+ \\wr_addr} $text -> addr_width
    if {![regexp {parameter \\SIZE (\d+)} $text -> depth]} {
      set depth [expr {1 << $addr_width}]
    }
    set name "dvl_ram_1r1w_D${depth}_W${width}_$index"
    incr index
    yosys blackbox $module
    yosys rename $module $name
    yosys chtype -map $module $name
    lappend shapes "$name [string map {dvl_ram_1r1w$ {}} $module] $depth $width $addr_width"
  }
  set fh [open $out/ram_shapes.txt w]
  puts $fh [join $shapes "\n"]
  close $fh
}
