# =============================================================================
# constraint.sdc : clocks and port delays for pnc_top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# Control clock 480 MHz and always-on reference clock 24 MHz, in ps. Only the
# always-on part of pnc_rst_clk (and pnc_top around it) has the reference clock.
set clk_period     2083
set ref_clk_period 41667

create_clock -name clk -period $clk_period [get_ports i_clk]

set ref_clk_port [get_ports -quiet i_ref_clk]
if {[llength $ref_clk_port] > 0} {
  create_clock -name ref_clk -period $ref_clk_period $ref_clk_port

  # The two clocks only meet through two-flop synchronizers and the Gray-coded
  # time base, so paths between them are not timed.
  set_clock_groups -asynchronous -group {clk} -group {ref_clk}
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Every port faces logic on the same clock tree, so each delay is taken from
# the clock pin of one of the block's own flops (reference pin), which carries
# the tree's insertion delay once clocks are propagated. Before clock-tree
# synthesis that pin sees the ideal edge, exactly like the port.
#
# Maximum delays give 20 % of the period to the logic outside the block.
# The minimum input delay is the fastest neighbour flop's clock-to-output, 32 ps
# for the smallest ASAP7 flop at the fast corner, rounded down. The minimum
# output delay is minus the neighbour flop's hold time, about 11 ps at the fast
# corner, rounded up.
set io_share_max     0.20
set clk_to_out_min   30
set hold_outside_max 15

proc pnc_port_delays {clock period ports} {
  global io_share_max clk_to_out_min hold_outside_max
  set ref_pin [lindex [all_registers -clock $clock -clock_pins] 0]
  set io_max  [expr {round($period * $io_share_max)}]
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay  -clock $clock -reference_pin $ref_pin -max $io_max $port
      set_input_delay  -clock $clock -reference_pin $ref_pin -min $clk_to_out_min $port
    } else {
      set_output_delay -clock $clock -reference_pin $ref_pin -max $io_max $port
      set_output_delay -clock $clock -reference_pin $ref_pin -min [expr {-$hold_outside_max}] $port
    }
  }
}

# Reference clock ports of the always-on part
set ref_ports [get_ports -quiet {i_ref_rst_n i_clk_ready o_clk_req}]
if {[llength $ref_clk_port] == 0} {
  set ref_ports {}
}

# Every other port is on the control clock. The asynchronous inputs land on
# two-flop synchronizers and keep these delays only so that no port is left
# unconstrained.
set clk_ports {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  if {[lsearch -exact $ref_ports $port] < 0} {
    lappend clk_ports $port
  }
}

pnc_port_delays clk $clk_period $clk_ports
if {[llength $ref_ports] > 0} {
  pnc_port_delays ref_clk $ref_clk_period $ref_ports
}
