# =============================================================================
# aon_wake.sby : always-on wake and clock confirmation, unbounded
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top pnc_formal_aon pnc_pkg.sv pnc_sync.sv pnc_rst_sync.sv pnc_aon.sv formal_clk_ctrl.sv formal_aon.sv
prep -top pnc_formal_aon

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_sync.sv
../../rtl/pnc_rst_sync.sv
../../rtl/pnc_aon.sv
formal_clk_ctrl.sv
formal_aon.sv
