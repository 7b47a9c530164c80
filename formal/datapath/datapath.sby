# =============================================================================
# datapath.sby : shared datapath issue order and results, unbounded
# =============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL pnc_pkg.sv pnc_datapath.sv pnc_breakeven.sv formal_datapath.sv --top pnc_formal_datapath
prep -top pnc_formal_datapath

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_datapath.sv
../../rtl/pnc_breakeven.sv
formal_datapath.sv
