# =============================================================================
# rush_arb_wait.sby : rush arbiter grant order and waiting bound, unbounded
# =============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCHECK_WAIT pnc_pkg.sv pnc_rush_arb.sv formal_rush_arb.sv --top pnc_formal_rush_arb
prep -top pnc_formal_rush_arb

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_rush_arb.sv
formal_rush_arb.sv
