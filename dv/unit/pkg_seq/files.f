rtl/pnc_pkg.sv
rtl/pnc_pkg_seq.sv
dv/unit/pkg_seq/tb_pkg_seq.sv
