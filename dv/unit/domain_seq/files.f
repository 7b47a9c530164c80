rtl/pnc_pkg.sv
rtl/pnc_domain_seq.sv
rtl/pnc_flush_if.sv
dv/unit/domain_seq/tb_domain_seq.sv
