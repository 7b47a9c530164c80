+define+GLS
+incdir+dv/top
rtl/pnc_pkg.sv
dv/model/pnc_model_seq_pkg.sv
dv/model/pnc_model_cap_pkg.sv
dv/model/pnc_model_est_pkg.sv
dv/model/pnc_model_dec_pkg.sv
dv/bfm/pnc_bfm_pkg.sv
dv/model/pnc_model_pkgslp_pkg.sv
dv/bfm/pnc_core_bfm.sv
dv/bfm/pnc_l2_bfm.sv
dv/bfm/pnc_domain_bfm.sv
dv/bfm/pnc_rail_bfm.sv
dv/bfm/pnc_pll_bfm.sv
dv/bfm/pnc_sensor_bfm.sv
dv/top/pnc_cap_plant.sv
dv/bfm/pnc_apb_bfm.sv
dv/top/pnc_checkers.sv
dv/top/pnc_harness.sv
dv/top/tb_top.sv
dv/gls/tb_gls_reset.sv
