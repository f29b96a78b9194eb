yosys -import

set out $::env(SYNTH_DIR)
set liberty {}
foreach lib $::env(SYNTH_LIBS) {
  lappend liberty -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*}

foreach lib $::env(SYNTH_LIBS) {
  read_liberty -lib $lib
}
read_slang -F $::env(SYNTH_FILELIST) --top dvl_top
hierarchy -check -top dvl_top
synth -top dvl_top

# technology mapping
dfflibmap {*}$liberty {*}$dont_use
abc -D 2500 {*}$liberty {*}$dont_use
opt_clean -purge

# ties and buffers, so the netlist has no constants or assigns for sta
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
splitnets -ports
insbuf -buf BUFx2_ASAP7_75t_R A Y
opt_clean -purge
check -assert

tee -q -o $out/stat.txt stat {*}$liberty
write_verilog -noattr -noexpr -nohex -nodec $out/dvl_top.v
