[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -G N_RAIL_PLL=1 -G HAS_IO=0 -G ACK_RACE=1 --top pnc_formal_dvfs_rail pnc_pkg.sv pnc_dvfs_rail.sv formal_dvfs_rail.sv
prep -top pnc_formal_dvfs_rail

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_dvfs_rail.sv
formal_dvfs_rail.sv
