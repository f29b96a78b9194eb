yosys -import

set out $::env(SYNTH_DIR)
set liberty {}
foreach lib $::env(SYNTH_LIBS) {
  lappend liberty -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

foreach lib $::env(SYNTH_LIBS) {
  read_liberty -lib $lib
}
read_slang -F $::env(SYNTH_FILELIST) --top dvl_top --keep-hierarchy
hierarchy -check -top dvl_top

# every dvl_ram_1r1w instance becomes a black box named after its shape, for the macro
# models that ramstub.py writes; read_slang --blackboxed-module would give all instances
# the port widths of the first one
source [file join [file dirname [info script]] ram_blackbox.tcl]
yosys proc
ram_blackbox $out
flatten
synth -top dvl_top
yosys rename -wire -suffix _reg t:\$_*DFF*

# technology mapping
dfflibmap {*}$liberty {*}$dont_use

# abc buffers and sizes only when given a driver and a load (the asap7 platform values)
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -D 2500 -constr $out/abc.constr {*}$liberty {*}$dont_use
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
