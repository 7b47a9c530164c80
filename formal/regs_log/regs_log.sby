# =============================================================================
# regs_log.sby : event log FIFO, unbounded
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL pnc_pkg.sv pnc_rf_1r1w.sv pnc_regs_log.sv formal_regs_log.sv --top pnc_formal_regs_log
prep -top pnc_formal_regs_log

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_rf_1r1w.sv
../../rtl/pnc_regs_log.sv
formal_regs_log.sv
