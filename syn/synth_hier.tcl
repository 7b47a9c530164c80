# =============================================================================
# synth_hier.tcl : cells and area of every unit of pnc_top
# =============================================================================
# Reads the netlist of the flow's hierarchical synthesis and gives each module
# with its submodules included.

yosys -import

foreach lib $::env(LIB_FILES) {
  read_liberty -lib -overwrite $lib
}
read_verilog -sv $::env(HIER_NETLIST)
hierarchy -top pnc_top

set liberty_args {}
foreach lib $::env(LIB_FILES) {
  lappend liberty_args -liberty $lib
}
tee -o $::env(HIER_REPORT) stat -hierarchy {*}$liberty_args
