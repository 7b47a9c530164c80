rtl/pnc_pkg.sv
rtl/pnc_dvfs_rail.sv
rtl/pnc_dvfs.sv
dv/unit/dvfs/tb_dvfs.sv
