rtl/pnc_pkg.sv
rtl/pnc_sensor.sv
dv/model/pnc_model_est_pkg.sv
dv/unit/sensor/tb_sensor.sv
