# =============================================================================
# crossing.tcl : timing of the paths between the two clocks
# =============================================================================

# One line per direction, then every endpoint with its worst path. An
# endpoint counts as bounded when that path is timed against a max delay.
proc pnc_report_crossings {args} {
  if {[llength [get_clocks -quiet ref_clk]] == 0} {
    return
  }
  foreach {from to} {clk ref_clk ref_clk clk} {
    set ends [find_timing_paths {*}$args -from [get_clocks $from] -to [get_clocks $to] \
                -unconstrained -group_path_count 100000 -endpoint_path_count 1]
    set bounded 0
    set worst   none
    foreach end $ends {
      if {[$end is_unconstrained]} {
        continue
      }
      if {[$end is_path_delay]} {
        incr bounded
      }
      set slack [get_property $end slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst ne "none"} {
      set worst [format %.1f $worst]
    }
    puts "crossing $from to $to endpoints [llength $ends] bounded $bounded slack $worst"
    report_checks {*}$args -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 100000 -endpoint_path_count 1 -format end
  }
}
