# =============================================================================
# dep.sby : domain tree rules, unbounded
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL pnc_pkg.sv pnc_rush_arb.sv pnc_dep.sv formal_dep.sv --top pnc_formal_dep
prep -top pnc_formal_dep

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_rush_arb.sv
../../rtl/pnc_dep.sv
formal_dep.sv
