rtl/pnc_pkg.sv
rtl/pnc_seq_timer.sv
rtl/pnc_seq_event.sv
rtl/pnc_seq_ret.sv
rtl/pnc_domain_seq.sv
rtl/pnc_flush_if.sv
dv/quality/pnc_qual_energy_pkg.sv
dv/quality/pnc_qual_meter.sv
dv/unit/domain_seq/tb_domain_seq.sv
