rtl/pnc_pkg.sv
rtl/pnc_datapath.sv
rtl/pnc_breakeven.sv
rtl/pnc_rf_1r1w.sv
rtl/pnc_est_count.sv
rtl/pnc_est_energy.sv
rtl/pnc_power_est.sv
dv/model/pnc_model_est_pkg.sv
dv/unit/power_est/tb_power_est.sv
dv/unit/power_est_big/tb_power_est_big.sv
