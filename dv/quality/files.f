-f rtl/pnc.f
dv/bfm/pnc_core_bfm.sv
dv/bfm/pnc_domain_bfm.sv
dv/bfm/pnc_rail_bfm.sv
dv/bfm/pnc_pll_bfm.sv
dv/bfm/pnc_apb_bfm.sv
dv/quality/pnc_qual_energy_pkg.sv
dv/quality/pnc_qual_l2.sv
dv/quality/pnc_qual_meter.sv
dv/top/pnc_harness.sv
dv/quality/tb_quality.sv
