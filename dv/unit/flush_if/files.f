rtl/pnc_pkg.sv
rtl/pnc_flush_if.sv
dv/unit/flush_if/tb_flush_if.sv
