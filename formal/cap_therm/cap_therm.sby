# =============================================================================
# cap_therm.sby : thermal ceilings, fail-safe and trip, unbounded
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL pnc_pkg.sv pnc_cap_therm.sv formal_cap_therm.sv --top pnc_formal_cap_therm
prep -top pnc_formal_cap_therm

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_cap_therm.sv
formal_cap_therm.sv
