rtl/pnc_pkg.sv
rtl/pnc_datapath.sv
rtl/pnc_breakeven.sv
rtl/pnc_cap_pi.sv
rtl/pnc_cap_therm.sv
rtl/pnc_cap_throttle.sv
rtl/pnc_cap.sv
dv/model/pnc_model_cap_pkg.sv
dv/unit/cap/tb_cap.sv
