# =============================================================================
# place_sta.tcl : timing of the placed block at the slow corner
# =============================================================================
# Parasitics are estimated from placement and clocks are ideal, so these
# figures precede clock-tree synthesis and routing.

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/3_place.odb
read_sdc $::env(RESULTS_DIR)/3_place.sdc
source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl
estimate_parasitics -placement
report_checks -path_delay max -group_path_count 3
report_worst_slack -max
report_worst_slack -min
report_tns
