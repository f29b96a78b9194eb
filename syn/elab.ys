hierarchy -check -top dvl_top
proc

log DVL-LATCH-BEGIN
dump t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH* t:$_SR_*
log DVL-LATCH-END

memory -nomap
log DVL-MEMORY-BEGIN
dump t:$mem_v2 t:$mem
log DVL-MEMORY-END

flatten
check -assert
log DVL-ELAB-END
