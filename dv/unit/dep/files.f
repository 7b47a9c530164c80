rtl/pnc_pkg.sv
rtl/pnc_rush_arb.sv
rtl/pnc_dep.sv
dv/unit/dep/tb_dep.sv
