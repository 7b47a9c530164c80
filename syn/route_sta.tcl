# =============================================================================
# route_sta.tcl : timing and wiring of the routed block per corner
# =============================================================================

# The routed block is timed with its extracted parasitics. An earlier stage
# can be named in STA_STAGE, and is then timed with the parasitics the flow
# estimates from global routes or from placement.
set stage 6_final
if {[info exists ::env(STA_STAGE)]} {
  set stage $::env(STA_STAGE)
}
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] crossing.tcl]
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]
if {$stage eq "6_final"} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif {$stage eq "5_1_grt"} {
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
}
puts "stage $stage"

# -----------------------------------------------------------------------------
# Wiring
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire was left unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets $unrouted"

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts "corner $corner"
  puts "setup slack [format %.1f [sta::worst_slack -scene $corner -max]]"
  puts "setup tns   [format %.1f [sta::total_negative_slack -scene $corner -max]]"
  puts "hold slack  [format %.1f [sta::worst_slack -scene $corner -min]]"
  puts "hold tns    [format %.1f [sta::total_negative_slack -scene $corner -min]]"
  report_checks -scenes $corner -path_delay max -group_path_count 10 -format summary
  report_checks -scenes $corner -path_delay min -group_path_count 10 -format summary
  pnc_report_crossings -scenes $corner
}

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------
# Fillers, tap cells and decaps are left out of the count and the area.
set cells 0
set macros 0
set area 0.0
set block [ord::get_db_block]
set dbu [$block getDefUnits]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER}} {
    continue
  }
  if {[string match "*DECAP*" [$master getName]] || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts "cells $cells"
puts "macros $macros"
puts "cell area [format %.1f $area]"
report_design_area
