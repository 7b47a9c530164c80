# =============================================================================
# rush_arb_budget.sby : rush arbiter budget and accounting, bounded
# =============================================================================

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DCHECK_BUDGET -G ACTIVE=27'h0400001 pnc_pkg.sv pnc_rush_arb.sv formal_rush_arb.sv --top pnc_formal_rush_arb
prep -top pnc_formal_rush_arb

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_rush_arb.sv
formal_rush_arb.sv
