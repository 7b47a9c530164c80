# =============================================================================
# sta.tcl : post-synthesis timing of pnc_top at both corners
# =============================================================================
# Wire load is not modelled before placement, so these figures bound logic
# depth only; the routed figures come from make pnr.

set results $::env(RESULTS_DIR)
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $results/1_synth.v
link_design pnc_top
read_sdc $::env(SDC_FILE)
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -group_path_count 1
report_worst_slack -max
report_worst_slack -min
report_tns
