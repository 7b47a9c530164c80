rtl/pnc_pkg.sv
rtl/pnc_ram_sp.sv
rtl/pnc_pattern_table.sv
rtl/pnc_predict_depth.sv
rtl/pnc_predict.sv
rtl/pnc_datapath.sv
rtl/pnc_breakeven.sv
dv/model/pnc_model_dec_pkg.sv
dv/unit/predict/tb_predict.sv
