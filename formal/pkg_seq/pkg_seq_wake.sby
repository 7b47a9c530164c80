# =============================================================================
# pkg_seq_wake.sby : wake restarts the control clock across the crossing, unbounded
# =============================================================================

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -G CHECK_ENTRY=0 -G CHECK_STOP=0 --top pnc_formal_pkg_seq pnc_pkg.sv pnc_sync.sv pnc_rst_sync.sv pnc_aon.sv pnc_pkg_seq.sv formal_clk_ctrl.sv formal_pkg_seq.sv
prep -top pnc_formal_pkg_seq

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_sync.sv
../../rtl/pnc_rst_sync.sv
../../rtl/pnc_aon.sv
../../rtl/pnc_pkg_seq.sv
formal_clk_ctrl.sv
formal_pkg_seq.sv
