# =============================================================================
# constraint.sdc : clocks, port delays and clock crossings of pnc_top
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

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------
# The clocks are asynchronous, so every path between them is timed against a
# data-path bound instead of a clock relationship, with clock latency left
# out. Hold is not checked between them, because their phase is unknown and
# every receiving flop takes an early arrival safely. A synchronizer stage
# does so by design, and a package sleep flop because the deadline is held
# from the request until the acknowledge. A clock group or a setup false path
# between the clocks would override every bound here.
set tick_w          32
set sync_to_ref_max $clk_period
set deadline_max    $ref_clk_period
set sync_to_clk_max [expr {$clk_period / 2}]

if {[llength $ref_clk_port] > 0} {
  # The deadline starts at input ports in the pnc_rst_clk run. In the whole
  # block it starts at the flops driving the deadline nets, which synthesis
  # names after a sequencer port. A short list stops the run, because the
  # missing paths would fall under the tighter bound. The patterns carry no
  # bus subscript, since get_ports fails on one that matches no port.
  set deadline_from [get_ports -quiet {i_pkg_deadline*}]
  if {[llength $deadline_from] == 0} {
    set deadline_nets [get_nets -quiet {pkg_deadline*}]
    set deadline_pins [get_pins -quiet -of_objects $deadline_nets -filter "direction == output"]
    set deadline_from [get_cells -quiet -of_objects $deadline_pins]
  }
  if {[llength $deadline_from] != $tick_w + 1} {
    error "[llength $deadline_from] of [expr {$tick_w + 1}] deadline sources found"
  }

  # Every path into the reference domain but the deadline ends at a first
  # synchronizer stage (request, restart acknowledge, control reset and the
  # OR of the cancel and the wake sources). The OR can glitch low for as long
  # as the skew between two of its inputs, which the design absorbs as one
  # reference cycle of delay at most. One control period keeps that skew far
  # below a reference period.
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks ref_clk] $sync_to_ref_max

  # The deadline and its valid bit reach the package sleep flops with no
  # synchronizer. They are launched with the request, and those flops first
  # read them two reference edges after the request synchronizer takes the
  # request, so one reference period leaves a period in hand.
  set_max_delay -ignore_clock_latency -from $deadline_from -to [get_clocks ref_clk] $deadline_max

  # Every path into the control domain ends at a first synchronizer stage
  # (Gray time base, restart flag, package acknowledge and slept flag, control
  # reset release). After an always-on reset the restart flag must be taken
  # no more than one control cycle after the first torn Gray bit, so each path
  # is held to half a control period and the other half is left to skew.
  set_max_delay -ignore_clock_latency -from [get_clocks ref_clk] -to [get_clocks clk] $sync_to_clk_max

  # No hold check across
  set_false_path -hold -from [get_clocks clk] -to [get_clocks ref_clk]
  set_false_path -hold -from [get_clocks ref_clk] -to [get_clocks clk]
}
