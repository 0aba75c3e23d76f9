set top [expr {[info exists ::env(ELAB_TOP)] ? $::env(ELAB_TOP) : "acg_link_endpoint"}]
set flist [expr {[info exists ::env(ELAB_FILES)] ? $::env(ELAB_FILES) : "rtl/endpoint.f"}]

# behavioral RAM models stand in for the macros; elaboration checks logic, not the tiling
yosys read_slang -DSYNTHESIS -f $flist --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# no unintended latch, loop, undriven or multiply driven net
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -initdrv
yosys log "ELAB PASSED $top"
