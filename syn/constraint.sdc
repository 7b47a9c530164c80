# =============================================================================
# constraint.sdc : clocks and port delays for pnc_top
# =============================================================================

current_design pnc_top

# Control clock 480 MHz and always-on reference clock 24 MHz, in ps
create_clock -name clk     -period 2083  [get_ports i_clk]
create_clock -name ref_clk -period 41667 [get_ports i_ref_clk]

# The two clocks only meet through two-flop synchronizers and the Gray-coded
# time base, so paths between them are not timed.
set_clock_groups -asynchronous -group {clk} -group {ref_clk}

# Port budgets: 20 % of the period outside the block for both edges of
# every synchronous port. Asynchronous inputs land on synchronizers, so
# their budget only keeps them constrained.
set ctrl_inputs [all_inputs -no_clocks]
set_input_delay  -max 417 -clock clk $ctrl_inputs
set_input_delay  -min 0   -clock clk $ctrl_inputs
set_output_delay -max 417 -clock clk [all_outputs]
set_output_delay -min 0   -clock clk [all_outputs]
