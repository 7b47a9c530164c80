# =============================================================================
# sta.tcl : post-synthesis timing of pnc_top at one corner
# =============================================================================
# Wire load is not modelled before placement, so these figures bound logic
# depth only; the routed figures come from make pnr.

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design pnc_top
read_sdc $::env(SDC_FILE)
puts "corner $::env(STA_CORNER)"
report_checks -path_delay max -group_path_count 3 -format full_clock_expanded
report_checks -path_delay min -group_path_count 1
report_worst_slack -max
report_worst_slack -min
report_tns

source [file join [file dirname [info script]] crossing.tcl]
pnc_report_crossings
