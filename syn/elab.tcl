# =============================================================================
# elab.tcl : whole-design elaboration checks in Yosys
# =============================================================================
# Fails on any latch, combinational loop, undriven or multiply driven net.

set files [split [string trim [read [open rtl/pnc.f]]] "\n"]
yosys read_slang -D SYNTHESIS -I rtl --top pnc_top {*}$files
yosys hierarchy -check -top pnc_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -noinit
yosys stat
