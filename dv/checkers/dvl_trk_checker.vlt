`verilator_config

// the checker takes the whole build parameter set and uses only some
lint_off -rule UNUSEDPARAM -file "*dv/checkers/dvl_trk_checker.sv"
// the tracker table checker binds to the match stages and is kept with the unit's checker
lint_off -rule DECLFILENAME -file "*dv/checkers/dvl_trk_checker.sv"
