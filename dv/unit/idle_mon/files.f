rtl/pnc_pkg.sv
rtl/pnc_rf_1r1w.sv
rtl/pnc_ram_sp.sv
rtl/pnc_idle_mon.sv
rtl/pnc_pattern_table.sv
rtl/pnc_predict_depth.sv
rtl/pnc_predict.sv
dv/unit/idle_mon/tb_idle_mon.sv
